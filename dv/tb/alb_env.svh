// Testbench environment: agents, model, scoreboard, host helpers and traffic

class alb_env;
  // Build
  int sessions;
  int orders;
  int instruments;
  int price_scale;

  virtual alb_stream_if client_in_vif;
  virtual alb_stream_if exchange_in_vif;
  virtual alb_stream_if exchange_out_vif;
  virtual alb_stream_if client_out_vif;
  virtual alb_stream_if admin_vif;
  virtual alb_stream_if host_vif;
  virtual alb_stream_if copy_vif;
  virtual alb_axil_if axil_vif;
  virtual alb_ctrl_if ctrl_vif;

  alb_scoreboard sb;
  alb_model model;
  alb_parser parser[2];
  alb_stream_driver driver[2];
  alb_stream_driver host_driver;
  alb_output_monitor exchange_out;
  alb_output_monitor client_out;
  alb_admin_monitor admin;
  alb_copy_monitor copy;
  alb_axil_host host;

  // Set while the design is held in reset
  bit in_reset;

  // Latency, and the order in which ops meet the model
  alb_rx_msg decision_pending[2][$];
  bit order_by_probe = 1;
  longint decision_max[2];
  // Last input beat and length of every complete message, for output bounds
  longint done_cycle[2][$];
  int done_length[2][$];
  int decisions[2];
  // Completion to issue, used only in completion order
  longint issue_offset = 6;
  // Every complete op in completion order, kept only when a test asks
  bit keep_ops;
  alb_rx_msg op_log[$];

  // Traffic shaping per input
  string stream[2][64];
  int segment_min[2];
  int segment_max[2];
  bit paced[2];
  int pace_carry[2];
  int pace_pending[2];
  int next_session[2];
  longint next_seq[2][64];

  // Watchdog
  longint progress_cycle;
  longint cycle_limit = 2_000_000;

  // Exchange model
  bit exchange_auto;
  int exchange_delay_max = 200;
  int fill_percent = 40;
  int replace_reject_percent = 20;
  int cancel_reject_percent = 20;
  int expire_percent = 5;
  int order_counter;

  function new(int sessions, int orders, int instruments, int price_scale);
    this.sessions = sessions;
    this.orders = orders;
    this.instruments = instruments;
    this.price_scale = price_scale;
  endfunction

  function void build();
    sb = new(sessions);
    model = new(sessions, orders, instruments, price_scale, sb);
    model.trace = $test$plusargs("TRACE");
    order_by_probe = !$test$plusargs("COMPLETION_ORDER");
    void'($value$plusargs("CYCLE_LIMIT=%d", cycle_limit));
    parser[0] = new(DIR_CLIENT, sessions);
    parser[1] = new(DIR_EXCHANGE, sessions);
    driver[0] = new("client in", client_in_vif);
    driver[1] = new("exchange in", exchange_in_vif);
    host_driver = new("host in", host_vif);
    exchange_out = new("exchange out", OUT_EXCHANGE, exchange_out_vif, sb, sessions);
    client_out = new("client out", OUT_CLIENT, client_out_vif, sb, sessions);
    model.exchange_out = exchange_out;
    admin = new(admin_vif, sb);
    if (copy_vif != null) copy = new(copy_vif, client_out_vif, axil_vif);
    admin.model = model;
    host = new(axil_vif);
    for (int d = 0; d < 2; d++) begin
      segment_min[d] = 256;
      segment_max[d] = 256;
      paced[d] = 0;
    end
    reset_state();
  endfunction

  function void reset_state();
    sb.reset();
    model.reset();
    parser[0].reset();
    parser[1].reset();
    driver[0].clear();
    driver[1].clear();
    host_driver.clear();
    exchange_out.reset();
    client_out.reset();
    admin.reset();
    if (copy != null) copy.reset();
    op_log.delete();
    for (int d = 0; d < 2; d++) begin
      decision_pending[d].delete();
      for (int s = 0; s < 64; s++) begin
        stream[d][s]   = "";
        next_seq[d][s] = 1;
      end
    end
  endfunction

  // Threads

  task start();
    host.idle();
    fork
      driver[0].run();
      driver[1].run();
      host_driver.run();
      exchange_out.run();
      client_out.run();
      admin.run();
      input_monitor();
      watchdog();
    join_none
    if (copy != null)
      fork
        copy.run();
      join_none
    for (int s = 0; s < 64; s++) begin
      automatic int session = s;
      fork
        exchange_responder(session);
      join_none
    end
  endtask

  // Both inputs in one process, client first, so a tie in one cycle has a fixed order
  task input_monitor();
    forever begin
      @(posedge client_in_vif.clk);
      if (in_reset) continue;
      take_input(DIR_CLIENT, client_in_vif);
      take_input(DIR_EXCHANGE, exchange_in_vif);
    end
  endtask

  function void take_input(int dir, virtual alb_stream_if vif);
    int n = 0;
    if (!(vif.tvalid && vif.tready)) return;
    progress_cycle = g_cycle;
    while (n < 8 && vif.tkeep[n]) n++;
    if (vif.tuser >= sessions || n == 0 || vif.tkeep != 8'((1 << n) - 1) || (n < 8 && !vif.tlast))
    begin
      model.counters[dir_counter(CNT_BAD_BEATS, dir)]++;
      return;
    end
    for (int b = 0; b < n; b++) parser[dir].push_byte(vif.tuser, vif.tdata[8*b+:8], g_cycle);
    // Each direction keeps completion order. Across directions the design may let exchange
    // ops pass client ops that wait for reject credits, so by default the model takes ops in
    // the order of their decisions on the probe.
    while (parser[dir].done.size() > 0) begin
      alb_rx_msg m = parser[dir].done.pop_front();
      if (!m.garbled) begin
        if (keep_ops) op_log.push_back(m);
        decision_pending[dir].push_back(m);
        done_cycle[dir].push_back(m.cycle);
        done_length[dir].push_back(m.text.len());
      end
      if (m.garbled || !order_by_probe) model.process(m, g_cycle + issue_offset);
    end
    model.counters[dir_counter(CNT_DISCARD_BYTES, dir)] += parser[dir].discard_bytes;
    parser[dir].discard_bytes = 0;
  endfunction

  // Decision probe
  function void on_decision(int dir);
    longint latency;
    alb_rx_msg m;
    if (in_reset) return;
    decisions[dir]++;
    if (decision_pending[dir].size() == 0) begin
      alb_log::check(0, $sformatf("decision in direction %0d without a completed message", dir));
      return;
    end
    m = decision_pending[dir].pop_front();
    m.decided = g_cycle;
    sb.check_decision_order(dir, m, decision_pending[1-dir].size() > 0 ?
                            decision_pending[1-dir][0] : null);
    if (key_in_flight(m)) model.hit("ClOrdID match in flight");
    if (dir == DIR_CLIENT) sb.ideal_decision(m.session, m.cycle);
    if (order_by_probe) model.process(m, g_cycle);
    latency = g_cycle - m.cycle;
    if (latency > decision_max[dir]) decision_max[dir] = latency;
    if (sb.trace_latency > 0 && latency > 24)
      $display("decision latency %0d in direction %0d at cycle %0d", latency, dir, g_cycle);
  endfunction

  // An undecided op of the same session names one of this op's ClOrdIDs
  function bit key_in_flight(alb_rx_msg m);
    string keys[$];
    if (m.has(11)) keys.push_back(m.value(11));
    if (m.has(41)) keys.push_back(m.value(41));
    for (int d = 0; d < 2; d++)
      for (int k = 0; k < decision_pending[d].size(); k++) begin
        alb_rx_msg other = decision_pending[d][k];
        if (other.session != m.session) continue;
        foreach (keys[i]) if (other.value(11) == keys[i] || other.value(41) == keys[i]) return 1;
      end
    return 0;
  endfunction

  task watchdog();
    forever begin
      repeat (1000) @(posedge client_in_vif.clk);
      if (g_cycle > cycle_limit || (g_cycle - progress_cycle > 200_000)) begin
        alb_log::check(0, $sformatf("watchdog: no progress by cycle %0d", g_cycle));
        finish_report();
      end
    end
  endtask

  // Every cycle with i_rst_n low, checked at the edge that would take a beat. The first edge
  // is skipped, because no register has seen the reset before it.
  int reset_edges;
  int reset_cycle = 1;

  function void reset_edge();
    if (reset_edges++ == 0) return;
    if (ctrl_vif.rst_n !== 1'b0) reset_cycle = 0;
    else check_reset_cycle(reset_cycle++);
  endfunction

  function void check_reset_cycle(int cycle);
    string high = "";
    string taken = "";
    if (client_in_vif.tready !== 1'b0) high = {high, " s_client_tready"};
    if (exchange_in_vif.tready !== 1'b0) high = {high, " s_exchange_tready"};
    if (host_vif.tready !== 1'b0) high = {high, " s_host_tready"};
    if (exchange_out_vif.tvalid !== 1'b0) high = {high, " m_exchange_tvalid"};
    if (client_out_vif.tvalid !== 1'b0) high = {high, " m_client_tvalid"};
    if (copy_vif != null && copy_vif.tvalid !== 1'b0) high = {high, " m_copy_tvalid"};
    if (admin_vif.tvalid !== 1'b0) high = {high, " m_admin_tvalid"};
    if (axil_vif.bvalid !== 1'b0) high = {high, " s_axil_bvalid"};
    if (axil_vif.rvalid !== 1'b0) high = {high, " s_axil_rvalid"};
    if (ctrl_vif.irq !== 1'b0) high = {high, " o_irq"};
    if (client_in_vif.tvalid && client_in_vif.tready) taken = {taken, " client in"};
    if (exchange_in_vif.tvalid && exchange_in_vif.tready) taken = {taken, " exchange in"};
    if (host_vif.tvalid && host_vif.tready) taken = {taken, " host in"};
    alb_log::check(high == "", $sformatf("reset cycle %0d, not idle:%s%s", cycle, high,
                                         taken == "" ? "" : {", beat taken on", taken}));
  endfunction

  // Synchronous reset of the whole design. Streams stop and every expectation is dropped. With
  // offer, both inputs show a beat in every reset cycle, which the design must not take.
  task reset_dut(int cycles, bit offer = 0);
    reset_assert(offer);
    reset_hold(cycles);
    reset_release();
  endtask

  task reset_assert(bit offer = 0);
    driver[0].paused = 1;
    driver[1].paused = 1;
    host_driver.paused = 1;
    @(negedge ctrl_vif.clk);
    in_reset = 1;
    ctrl_vif.rst_n = 0;
    driver[0].clear();
    driver[1].clear();
    host_driver.clear();
    host_vif.tvalid = 0;
    offer_beat(client_in_vif, offer);
    offer_beat(exchange_in_vif, offer);
  endtask

  // The first beat of a message on session 0
  function void offer_beat(virtual alb_stream_if vif, bit offer);
    string text = "8=FIX.4.";
    vif.tvalid = offer;
    for (int b = 0; b < 8; b++) vif.tdata[8*b+:8] = text[b];
    vif.tkeep = 8'hff;
    vif.tlast = 0;
    vif.tuser = 0;
  endfunction

  // Holds reset for the given cycles in all. It returns one cycle before the release with the
  // inputs idle, the drivers running again and every expectation dropped.
  task reset_hold(int cycles);
    repeat (cycles - 1) @(posedge ctrl_vif.clk);
    @(negedge ctrl_vif.clk);
    client_in_vif.tvalid = 0;
    exchange_in_vif.tvalid = 0;
    reset_state();
    driver[0].paused = 0;
    driver[1].paused = 0;
    host_driver.paused = 0;
  endtask

  task reset_release();
    @(negedge ctrl_vif.clk);
    ctrl_vif.rst_n = 1;
    in_reset = 0;
    progress_cycle = g_cycle;
  endtask

  // Host helpers

  task reg_write(int address, bit [31:0] data, bit [1:0] want = 0);
    bit [1:0] response;
    host.write(address, data, response);
    alb_log::require(response == want, $sformatf(
                     "register write 0x%04x answered %0d, expected %0d", address, response, want));
  endtask

  task reg_read(int address, output bit [31:0] data);
    bit [1:0] response;
    host.read(address, data, response);
    alb_log::require(response == 0, $sformatf("register read 0x%04x answered %0d", address, response
                     ));
  endtask

  // CMD_RESULT polled until busy clears, at most 5000 reads
  task command_poll(output bit [31:0] result, output int polls);
    polls = 0;
    do begin
      reg_read(REG_CMD_RESULT, result);
      polls++;
    end while (result[0] && polls < 5000);
  endtask

  task command(int op, int index, bit [31:0] data[16], int words, output int status,
               output bit [31:0] answer[16], input int answer_words = 16);
    bit [31:0] result;
    int polls;
    reg_write(REG_CMD_INDEX, index);
    for (int k = 0; k < words; k++) reg_write(REG_CMD_DATA + 4 * k, data[k]);
    reg_write(REG_CMD, op);
    command_poll(result, polls);
    alb_log::check(!result[0], $sformatf("command %0d never finished", op));
    status = result[2:1];
    for (int k = 0; k < answer_words; k++) reg_read(REG_CMD_RDATA + 4 * k, answer[k]);
    progress_cycle = g_cycle;
  endtask

  task command_expect(int op, int index, bit [31:0] data[16], int words, int want,
                      string what = "");
    int status;
    bit [31:0] answer[16];
    command(op, index, data, words, status, answer, 0);
    alb_log::check(
        status == want, $sformatf(
        "command %0d index %0d %s: status %0d, expected %0d", op, index, what, status, want));
  endtask

  task wait_init();
    bit [31:0] status;
    int polls = 0;
    do begin
      reg_read(REG_STATUS, status);
      polls++;
    end while (!status[0] && polls < 20000);
    alb_log::check(status[0], "init sweep never ended");
  endtask

  function void put_wide(ref bit [31:0] data[16], input int first, input int words,
                         input s192_t value);
    for (int k = 0; k < words; k++) data[first+k] = value[32*k+:32];
  endfunction

  task instrument_write(int index, s192_t tick, s192_t lot, int multiplier, int band,
                        s192_t reference_price, s192_t max_quantity, s192_t position_limit);
    bit [31:0] data[16];
    alb_instrument entry;
    put_wide(data, 0, 2, tick);
    put_wide(data, 2, 2, lot);
    data[4] = {16'(band), 16'(multiplier)};
    put_wide(data, 5, 2, reference_price);
    put_wide(data, 7, 2, max_quantity);
    put_wide(data, 9, 2, position_limit);
    command_expect(CMD_INSTR_WRITE, index, data, 11, CST_OK, "instrument write");
    entry = model.instrument(index);
    entry.tick = tick;
    entry.lot = lot;
    entry.multiplier = multiplier;
    entry.band = band;
    entry.reference_price = reference_price;
    entry.max_quantity = max_quantity;
    entry.position_limit = position_limit;
  endtask

  // Places a key in the first free slot of its two buckets
  task key_add(int table_id, string key, int index);
    bit [31:0] data[16];
    for (int way = 0; way < 2; way++) begin
      int bucket = model.bucket_of(table_id, way, key);
      for (int slot = 0; slot < 2; slot++) begin
        int k = model.slot_key(table_id, way, bucket, slot);
        bit taken = table_id == HT_SYMBOL ? model.symbol_slot_key.exists(
            k
        ) : model.account_slot_key.exists(
            k
        );
        if (taken) continue;
        data[0] = {29'd0, 1'b1, 1'(slot), 1'(way)};
        data[1] = index;
        string_words(key, 4, data, 2);
        command_expect(table_id == HT_SYMBOL ? CMD_SYMBOL_SLOT_WR : CMD_ACCOUNT_SLOT_WR, bucket,
                       data, 6, CST_OK, {"slot write ", key});
        model.write_slot(table_id, bucket, way, slot, 1, index, key);
        return;
      end
    end
    alb_log::check(0, {"no free slot for ", key});
  endtask

  task account_write(int index, s192_t open_limit, s192_t gross_limit);
    bit [31:0] data[16];
    put_wide(data, 0, 4, open_limit);
    put_wide(data, 4, 4, gross_limit);
    command_expect(CMD_ACCOUNT_WRITE, index, data, 8, CST_OK, "account write");
    model.open_limit[index]  = open_limit;
    model.gross_limit[index] = gross_limit;
  endtask

  task session_write(int session, int mask, longint client_seq, longint exchange_seq, int rate = 0,
                     int depth = 0);
    bit [31:0] data[16];
    data[0] = mask;
    data[1] = 32'(client_seq);
    data[2] = 32'(exchange_seq);
    data[3] = rate;
    data[4] = depth;
    command_expect(CMD_SESSION_WRITE, session, data, 5, CST_OK, "session write");
    if (mask[0]) model.expected_in[DIR_CLIENT][session] = client_seq;
    if (mask[1]) model.expected_in[DIR_EXCHANGE][session] = exchange_seq;
    if (mask[2]) model.write_tokens(session, rate, depth, g_cycle);
  endtask

  task release_session(int session);
    reg_write(REG_SESSION_RELEASE, session);
    model.stopped[session] = 0;
  endtask

  task read_back(int address, bit [31:0] want, string what);
    bit [31:0] value;
    reg_read(address, value);
    alb_log::check(value == want, $sformatf(
                   "%s at 0x%04x reads %08x, written %08x", what, address, value, want));
  endtask

  task set_session_kill(int session, bit value);
    bit [31:0] word;
    model.session_kill[session] = value;
    for (int s = 0; s < 32; s++) word[s] = model.session_kill[32*(session/32)+s];
    reg_write(REG_SESSION_KILL + 4 * (session / 32), word);
    read_back(REG_SESSION_KILL + 4 * (session / 32), word, "SESSION_KILL");
  endtask

  task set_account_kill(int account, bit value);
    bit [31:0] word;
    model.account_kill[account] = value;
    for (int a = 0; a < 32; a++) word[a] = model.account_kill[32*(account/32)+a];
    reg_write(REG_ACCOUNT_KILL + 4 * (account / 32), word);
    read_back(REG_ACCOUNT_KILL + 4 * (account / 32), word, "ACCOUNT_KILL");
  endtask

  task order_insert(int session, string cl_ord_id, int account, int instrument_index, byte side,
                    s192_t price, s192_t quantity);
    bit [31:0] data[16];
    int want = model.find_order(
        session, cl_ord_id
    ) != null ? CST_EXISTS : (model.table_full(session, cl_ord_id) ? CST_REFUSED : CST_OK);
    string_words(cl_ord_id, 5, data, 0);
    data[5] = account;
    data[6] = instrument_index;
    data[7] = side;
    put_wide(data, 8, 2, price);
    put_wide(data, 10, 2, quantity);
    command_expect(CMD_ORDER_INSERT, session, data, 12, want, {"order insert ", cl_ord_id});
    if (want == CST_OK)
      void'(model.insert_order(
          session, cl_ord_id, account, instrument_index, side, price, quantity, 0
      ));
    // Counter 23 also counts host inserts refused for a full table
    if (want == CST_REFUSED) model.counters[CNT_TABLE_FULL]++;
  endtask

  // Standard setup: every session released with both inbound numbers at 1
  task open_sessions(int count);
    for (int s = 0; s < count; s++) begin
      session_write(s, 3, 1, 1);
      release_session(s);
    end
  endtask

  // Exposure read back through the mailbox
  task check_account(int index);
    int status;
    bit [31:0] data[16];
    bit [31:0] answer[16];
    s192_t open_value = 0;
    s192_t gross_value = 0;
    command(CMD_ACCOUNT_READ, index, data, 0, status, answer);
    for (int k = 0; k < 4; k++) begin
      open_value[32*k+:32]  = answer[8+k];
      gross_value[32*k+:32] = answer[12+k];
    end
    alb_log::check(
        status == CST_OK && open_value == model.open_notional[index] &&
                   gross_value == model.open_notional[index] + model.filled_notional[index],
        $sformatf(
        "account %0d: open %0d gross %0d, model open %0d gross %0d",
        index,
        open_value,
        gross_value,
        model.open_notional[index],
        model.open_notional[index] + model.filled_notional[index]
        ));
  endtask

  task check_position(int index);
    int status;
    bit [31:0] data[16];
    bit [31:0] answer[16];
    bit signed [63:0] net_value;
    bit signed [63:0] buy_value;
    bit signed [63:0] sell_value;
    command(CMD_POSITION_READ, index, data, 0, status, answer, 6);
    net_value  = {answer[1], answer[0]};
    buy_value  = {answer[3], answer[2]};
    sell_value = {answer[5], answer[4]};
    alb_log::check(status == CST_OK && net_value == model.net(index) && buy_value == model.buy_open(
                   index) && sell_value == model.sell_open(index), $sformatf(
                   "instrument %0d: net %0d buy %0d sell %0d, model net %0d buy %0d sell %0d",
                   index,
                   net_value,
                   buy_value,
                   sell_value,
                   model.net(
                       index
                   ),
                   model.buy_open(
                       index
                   ),
                   model.sell_open(
                       index
                   )
                   ));
  endtask

  // Counters that a test checks itself, because their value depends on timing
  bit counter_unchecked[COUNTERS];

  task check_counters();
    bit [31:0] low;
    bit [31:0] high;
    for (int c = 0; c < COUNTERS; c++) begin
      longint value;
      reg_read(REG_COUNTER + 8 * c, low);
      reg_read(REG_COUNTER + 8 * c + 4, high);
      value = {high[15:0], low};
      // Stash use depends on the hash layout, not on the specified behaviour
      if (c == CNT_STASH_INSERTS || c == CNT_STASH_MOVES || counter_unchecked[c]) continue;
      alb_log::check(value == model.counters[c], $sformatf(
                     "counter %0d: %0d, model %0d", c, value, model.counters[c]));
    end
  endtask

  // Host transmit queue: a header beat, then the message
  function void send_host(int destination, int session, bit renumber, string text);
    bit [63:0] header = 0;
    bit valid = session < sessions && text.len() <= MAX_MSG_BYTES;
    header[0] = destination[0];
    header[13:8] = 6'(session);
    header[16] = renumber;
    host_driver.push_beat(header, 8'hff, 0, 0);
    host_driver.push_segment(0, text, 0);
    if (renumber && (find_text(
            text, {string'(SOH), "9="}
        ) < 0 || find_text(
            text, {string'(SOH), "34="}
        ) < 0 || find_text(
            text, {string'(SOH), "10="}
        ) < 0))
      valid = 0;
    if (!valid) begin
      model.counters[CNT_HOST_DROPPED]++;
      return;
    end
    model.counters[CNT_HOST_MESSAGES]++;
    sb.expect_out(destination ? OUT_EXCHANGE : OUT_CLIENT, session, SRC_HOST, text, renumber, 0,
                  "host message");
  endfunction

  // Traffic

  function void send(int dir, int session, string text);
    stream[dir][session] = {stream[dir][session], text};
  endfunction

  // Cuts the pending bytes of every session into segments, sessions in round robin. With
  // whole_only, a session's last piece shorter than segment_max waits for more bytes.
  function void emit(int dir, bit whole_only = 0);
    bit any;
    do begin
      any = 0;
      for (int k = 0; k < 64; k++) begin
        int s = (next_session[dir] + k) % 64;
        int size;
        string piece;
        if (stream[dir][s].len() == 0) continue;
        if (whole_only && stream[dir][s].len() < segment_max[dir]) continue;
        size = $urandom_range(segment_max[dir], segment_min[dir]);
        if (size > stream[dir][s].len()) size = stream[dir][s].len();
        piece = stream[dir][s].substr(0, size - 1);
        stream[dir][s] = size == stream[dir][s].len() ? "" :
            stream[dir][s].substr(size, stream[dir][s].len() - 1);
        driver[dir].push_segment(s, piece, pace_pending[dir]);
        pace_pending[dir] = 0;
        if (paced[dir]) begin
          pace_carry[dir] += size + 78 - 8 * ((size + 7) / 8);
          pace_pending[dir] = pace_carry[dir] / 8;
          pace_carry[dir] -= pace_pending[dir] * 8;
        end
        any = 1;
        next_session[dir] = (s + 1) % 64;
        break;
      end
    end while (any);
  endfunction


  task wait_inputs_idle();
    while (!(driver[0].idle() && driver[1].idle() && host_driver.idle()))
      @(posedge client_in_vif.clk);
  endtask

  // Waits until every input is sent and every expected output has arrived
  task drain(int quiet = 200);
    int still = 0;
    wait_inputs_idle();
    while (still < quiet) begin
      @(posedge client_in_vif.clk);
      if (sb.outstanding() == 0 && decision_pending[0].size() == 0 && driver[0].idle() &&
          driver[1].idle() && host_driver.idle() &&
          decision_pending[1].size() == 0 && !client_out_vif.tvalid && !exchange_out_vif.tvalid &&
          !admin_vif.tvalid && (copy_vif == null || !copy_vif.tvalid) && exchange_quiet())
        still++;
      else still = 0;
      if (g_cycle - progress_cycle > 100_000) break;
    end
  endtask

  function bit exchange_quiet();
    return exchange_busy == 0;
  endfunction

  // Exchange model: answers forwarded orders with a delay

  int exchange_busy;
  string book_symbol[string];
  string book_side[string];
  longint book_leaves[string];

  function alb_fix_msg report_header(int session);
    alb_fix_msg m = new();
    m.add("35", "8");
    m.add("34", $sformatf("%0d", next_seq[DIR_EXCHANGE][session]++));
    m.add("49", "XCHG");
    m.add("56", "GATE");
    m.add("52", "20260101-09:30:00.000");
    return m;
  endfunction

  function string field_of(string text, string tag);
    int start = find_text(text, {string'(SOH), tag, "="});
    int stop;
    if (start < 0) return "";
    start += tag.len() + 2;
    stop = find_text(text, string'(SOH), start);
    return text.substr(start, stop - 1);
  endfunction

  function void send_exchange(int session, alb_fix_msg m);
    send(DIR_EXCHANGE, session, m.build());
    emit(DIR_EXCHANGE);
  endfunction

  function alb_fix_msg execution(int session, string cl_ord_id, string orig, string exec_type,
                                 string status, string symbol, string side, longint leaves);
    alb_fix_msg m = report_header(session);
    m.add("37", $sformatf("X%0d", order_counter++));
    m.add("11", cl_ord_id);
    if (orig != "") m.add("41", orig);
    m.add("17", $sformatf("E%0d", order_counter));
    m.add("150", exec_type);
    m.add("39", status);
    m.add("55", symbol);
    m.add("54", side);
    m.add("151", $sformatf("%0d", leaves));
    return m;
  endfunction

  task exchange_responder(int session);
    string text;
    forever begin
      sb.exchange_seen[session].get(text);
      exchange_busy++;
      fork
        automatic string order_text = text;
        automatic int s = session;
        begin
          repeat ($urandom_range(exchange_delay_max)) @(posedge client_in_vif.clk);
          if (exchange_auto) answer(s, order_text);
          exchange_busy--;
        end
      join_none
    end
  endtask

  function void answer(int s, string text);
    string  msg_type = field_of(text, "35");
    string  id = field_of(text, "11");
    string  orig = field_of(text, "41");
    string  key = $sformatf("%0d:%s", s, id);
    string  orig_key = $sformatf("%0d:%s", s, orig);
    longint quantity = field_of(text, "38").atoi();
    if (msg_type == "D") begin
      book_symbol[key] = field_of(text, "55");
      book_side[key]   = field_of(text, "54");
      book_leaves[key] = quantity;
      send_exchange(s, execution(s, id, "", "0", "0", book_symbol[key], book_side[key], quantity));
      if ($urandom_range(99) < fill_percent && quantity >= 1) begin
        longint fill = $urandom_range(int'(quantity), 1);
        alb_fix_msg m;
        book_leaves[key] -= fill;
        m = execution(
            s,
            id,
            "",
            "F",
            book_leaves[key] == 0 ? "2" : "1",
            book_symbol[key],
            book_side[key],
            book_leaves[key]
        );
        m.add("31", field_of(text, "44"));
        m.add("32", $sformatf("%0d", fill));
        send_exchange(s, m);
        if (book_leaves[key] == 0) book_leaves.delete(key);
      end else if ($urandom_range(99) < expire_percent) begin
        send_exchange(s, execution(s, id, "", "C", "C", book_symbol[key], book_side[key], 0));
        book_leaves.delete(key);
      end
    end else if (msg_type == "G" && book_leaves.exists(orig_key)) begin
      // A fill of the original overtakes the replace
      if ($urandom_range(99) < fill_percent && book_leaves[orig_key] > 1) begin
        alb_fix_msg m;
        book_leaves[orig_key] -= 1;
        m = execution(s, orig, "", "F", "1", book_symbol[orig_key], book_side[orig_key],
                      book_leaves[orig_key]);
        m.add("31", field_of(text, "44"));
        m.add("32", "1");
        send_exchange(s, m);
      end
      send_exchange(
          s, execution(
          s, id, orig, "E", "E", book_symbol[orig_key], book_side[orig_key], book_leaves[orig_key]
          ));
      if ($urandom_range(99) < replace_reject_percent) begin
        alb_fix_msg m = report_header(s);
        m.set("35", "9");
        m.add("37", "X");
        m.add("11", id);
        m.add("41", orig);
        m.add("39", "0");
        m.add("434", "2");
        send_exchange(s, m);
      end else begin
        book_symbol[key] = book_symbol[orig_key];
        book_side[key]   = book_side[orig_key];
        book_leaves[key] = quantity;
        book_leaves.delete(orig_key);
        send_exchange(s, execution(s, id, orig, "5", "0", book_symbol[key], book_side[key], quantity
                      ));
      end
    end else if (msg_type == "F" && book_leaves.exists(
            orig_key
        ) && $urandom_range(
            99
        ) >= cancel_reject_percent) begin
      send_exchange(s, execution(
                    s, id, orig, "4", "4", book_symbol[orig_key], book_side[orig_key], 0));
      book_leaves.delete(orig_key);
    end else if (msg_type == "F") begin
      alb_fix_msg m = report_header(s);
      m.set("35", "9");
      m.add("37", "X");
      m.add("11", id);
      m.add("41", orig);
      m.add("39", "0");
      m.add("434", "1");
      m.add("102", "1");
      send_exchange(s, m);
    end
  endfunction

  // Both inputs stay ready under the target load
  function void check_stalls();
    $display("input stall cycles: client %0d, exchange %0d", driver[0].stalled, driver[1].stalled);
    alb_log::check(driver[0].stalled == 0 && driver[1].stalled == 0, $sformatf(
                   "an input dropped tready under the target load: client in for %0d cycles, exchange in for %0d cycles",
                   driver[0].stalled, driver[1].stalled));
  endfunction

  // End of test

  function void finish_report();
    string line = "cover:";
    foreach (model.cover_count[point])
    line = {line, $sformatf(" [%s] %0d", point, model.cover_count[point])};
    $display("%s", line);
    $display("decision latency max: client %0d, exchange %0d cycles (%0d, %0d decisions)",
             decision_max[0], decision_max[1], decisions[0], decisions[1]);
    $display("first-byte latency max: %0d cycles over %0d forwarded orders", sb.first_byte_max,
             sb.first_byte_count);
    $display("exchange decisions passing a client op that needs a reject credit: %0d (reject credits held at most %0d)",
             sb.credit_passes, sb.credits_max);
    $display("%0d passed, %0d failed", alb_log::passed, alb_log::failed);
`ifdef VERILATOR
    // With +verilator+error+limit+N every failure is counted and the run goes on, and the exit
    // status stays 0, so a failed run ends here. A coverage run passes +EXIT_ZERO and is judged
    // by its log, because Verilator writes no coverage file after $fatal.
    if (alb_log::failed > 0 && !$test$plusargs("EXIT_ZERO"))
      $fatal(1, "%0d checks failed", alb_log::failed);
`endif
    $finish;
  endfunction

  task finish(bit counters = 1);
    drain();
    sb.report_leftovers();
    alb_log::check(decision_pending[0].size() == 0 && decision_pending[1].size() == 0, $sformatf(
                   "messages without a decision: client %0d, exchange %0d",
                   decision_pending[0].size(),
                   decision_pending[1].size()
                   ));
    if (copy != null) copy.final_check();
    exchange_out.final_check();
    client_out.final_check();
    if (counters) check_counters();
    finish_report();
  endtask
endclass
