// Constrained-random order flow, exposure and throughput

class alb_test_random_base extends alb_test;
  int session_count;
  int account_count;
  int instrument_count;
  string account_names[$];
  string symbol_names[$];
  int instrument_index[$];
  int account_index[$];
  string sent_ids[64][$];
  int id_counter;

  function new(alb_env env);
    super.new(env);
  endfunction

  // Scaled integer to decimal text; trailing zeros kept or cut at random
  function string format_value(s192_t value, int scale, bit keep_zeros = 0);
    s192_t magnitude = s192_t'(abs_value(value));
    s192_t unit = 1;
    string whole;
    string fraction;
    for (int i = 0; i < scale; i++) unit = unit * 10;
    whole = $sformatf("%0d", magnitude / unit);
    fraction = $sformatf("%0d", magnitude % unit);
    while (fraction.len() < scale) fraction = {"0", fraction};
    if (!keep_zeros)
      while (fraction.len() > 0 && fraction[fraction.len()-1] == "0")
      fraction = fraction.substr(0, fraction.len() - 2);
    return {value < 0 ? "-" : "", whole, fraction.len() > 0 ? {".", fraction} : ""};
  endfunction

  function string format_price(s192_t value);
    return format_value(value, price_scale, $urandom_range(3) == 0);
  endfunction

  function string format_quantity(s192_t value);
    return format_value(value, 4, $urandom_range(3) == 0);
  endfunction

  task setup_universe(int session_count, int account_count, int instrument_count);
    string ticks[] = '{"0.01", "0.05", "0.25", "1", "0.5", "0.0001"};
    string lots[] = '{"1", "10", "0.5", "100", "1"};
    int multipliers[] = '{1, 5, 50, 100, 1000};
    int bands[] = '{0, 100, 150, 500, 2000};
    this.session_count = session_count;
    this.account_count = account_count;
    this.instrument_count = instrument_count;
    for (int i = 0; i < instrument_count; i++) begin
      s192_t tick = price(ticks[$urandom_range(ticks.size()-1)]);
      s192_t lot = quantity(lots[$urandom_range(lots.size()-1)]);
      s192_t reference_price = tick * $urandom_range(500000, 1000);
      int index = (i * 37 + 5) % instruments_in_build();
      symbol_names.push_back($sformatf("SYM%0d", i));
      instrument_index.push_back(index);
      env.instrument_write(index, tick, lot, multipliers[$urandom_range(multipliers.size()-1)],
                           bands[$urandom_range(bands.size()-1)], reference_price,
                           lot * $urandom_range(100, 20), lot * $urandom_range(400, 60));
      env.key_add(HT_SYMBOL, symbol_names[i], index);
    end
    for (int a = 0; a < account_count; a++) begin
      s192_t typical = s192_t'(1) << $urandom_range(100, 60);
      account_names.push_back($sformatf("ACCT%0d", a));
      account_index.push_back(10 + 3 * a);
      env.key_add(HT_ACCOUNT, account_names[a], account_index[a]);
      env.account_write(account_index[a], typical, typical + (typical >> 1));
    end
    for (int s = 0; s < session_count; s++) begin
      env.session_write(s, 3, 1, 1);
      env.release_session(s);
    end
    tune_limits();
  endtask

  function int instruments_in_build();
    return env.instruments;
  endfunction

  // Account limits near a few orders' notional, so the limits are reached
  task tune_limits();
    for (int a = 0; a < account_count; a++) begin
      alb_instrument entry = env.model.instrument(instrument_index[a%instrument_count]);
      s192_t typical = s192_t'(abs_value(
          entry.reference_price
      )) * entry.max_quantity / 2 * entry.multiplier;
      env.account_write(account_index[a], typical * $urandom_range(12, 3), typical * $urandom_range(
                        30, 8));
    end
  endtask

  // A price near the edges: on tick, off by one tick, off by one unit, at the collar bounds
  function s192_t pick_price(alb_instrument entry);
    s192_t deviation = entry.band == 0 ? entry.tick * 20 : s192_t'(abs_value(
        entry.reference_price
    )) * entry.band / 10000;
    s192_t edge_value = deviation / entry.tick * entry.tick;
    case ($urandom_range(
        7
    ))
      0: return entry.reference_price + edge_value;
      1: return entry.reference_price - edge_value;
      2: return entry.reference_price + edge_value + entry.tick;
      3: return entry.reference_price - edge_value - entry.tick;
      4: return entry.reference_price + entry.tick * $urandom_range(3) + 1;
      default: return entry.reference_price + entry.tick * ($urandom_range(20) - 10);
    endcase
  endfunction

  function s192_t pick_quantity(alb_instrument entry);
    case ($urandom_range(
        7
    ))
      0: return entry.max_quantity;
      1: return entry.max_quantity + entry.lot;
      2: return entry.max_quantity - entry.lot;
      3: return entry.lot * $urandom_range(3, 1) + 1;
      default: return entry.lot * $urandom_range(10, 1);
    endcase
  endfunction

  // Mostly 1 and 2, now and then 3 (Buy minus) and 5 (Sell short)
  function string pick_side();
    case ($urandom_range(7))
      0: return "3";
      1: return "5";
      default: return $urandom_range(1) ? "1" : "2";
    endcase
  endfunction

  virtual function alb_fix_msg random_message(int s);
    int kind = $urandom_range(99);
    int pick = $urandom_range(instrument_count - 1);
    alb_instrument entry = env.model.instrument(instrument_index[pick]);
    string account = $urandom_range(
        49
    ) == 0 ? "NOBODY" : account_names[$urandom_range(
        account_count-1
    )];
    string symbol = $urandom_range(49) == 0 ? "NOSYM" : symbol_names[pick];
    string side = pick_side();
    string id = $sformatf("R%0d", id_counter++);
    alb_fix_msg m;
    if ($urandom_range(99) < 3 && sent_ids[s].size() > 0)
      id = sent_ids[s][$urandom_range(sent_ids[s].size()-1)];
    if (kind < 60 || sent_ids[s].size() == 0) begin
      m = new_order(
          s,
          id,
          account,
          symbol,
          side,
          format_quantity(
              pick_quantity(entry)
          ),
          format_price(
              pick_price(entry))
      );
    end else if (kind < 80) begin
      string orig = sent_ids[s][$urandom_range(sent_ids[s].size()-1)];
      alb_order target = env.model.find_order(s, orig);
      if (target != null) entry = env.model.instrument(target.instrument);
      m = replace(
          s,
          id,
          orig,
          account,
          symbol,
          side,
          format_quantity(
              pick_quantity(entry)
          ),
          format_price(
              pick_price(entry))
      );
    end else if (kind < 92) begin
      m = cancel(s, id, sent_ids[s][$urandom_range(sent_ids[s].size()-1)], symbol, side);
    end else if (kind < 95) begin
      m = header(DIR_CLIENT, s, "0");
    end else if (kind < 97) begin
      m = header(DIR_CLIENT, s, "B");
      m.add("58", "news");
    end else begin
      m = new_order(s, id, account, symbol, side, "1.2.3", format_price(entry.reference_price));
    end
    // Now and then a market order, a missing side or a repeated quantity
    if (m.get("35") == "D" || m.get("35") == "G") begin
      case ($urandom_range(
          99
      ))
        0, 1: begin
          m.set("40", "1");
          m.remove("44");
        end
        2: m.remove("54");
        3: m.add("38", "1");
        default: ;
      endcase
    end
    if ($urandom_range(9) == 0) m.shuffle_body();
    sent_ids[s].push_back(id);
    return m;
  endfunction

  task check_all_exposure();
    for (int a = 0; a < account_count; a++) env.check_account(account_index[a]);
    for (int i = 0; i < instrument_count; i++) env.check_position(instrument_index[i]);
  endtask

  task traffic(int messages);
    int drain_every = 0;
    void'($value$plusargs("DRAIN_EVERY=%d", drain_every));
    for (int n = 0; n < messages; n++) begin
      int s;
      if (drain_every > 0 && n > 0 && n % drain_every == 0) begin
        env.emit(DIR_CLIENT);
        env.drain();
        $display("drained point after %0d messages, cycle %0d", n, g_cycle);
        check_all_exposure();
      end
      s = $urandom_range(session_count - 1);
      env.send(DIR_CLIENT, s, random_message(s).build());
      if (n % 8 == 7) env.emit(DIR_CLIENT);
      if (n % 64 == 63) env.wait_inputs_idle();
    end
    env.emit(DIR_CLIENT);
  endtask
endclass

class alb_test_random_orders extends alb_test_random_base;
  function new(alb_env env);
    super.new(env);
  endfunction

  virtual task run();
    int messages = 800;
    void'($value$plusargs("MESSAGES=%d", messages));
    env.wait_init();
    setup_universe(sessions < 16 ? sessions : 16, 6, 6);
    env.segment_min[DIR_CLIENT] = 16;
    env.segment_max[DIR_CLIENT] = 256;
    env.segment_min[DIR_EXCHANGE] = 24;
    env.segment_max[DIR_EXCHANGE] = 256;
    env.driver[0].gap_percent = 5;
    env.exchange_out.ready_percent = 70;
    env.client_out.ready_percent = 70;
    void'($value$plusargs("READY=%d", env.client_out.ready_percent));
    void'($value$plusargs("READY=%d", env.exchange_out.ready_percent));
    env.sb.watch_exchange = 1;
    env.exchange_auto = !$test$plusargs("NO_EXCHANGE");
    traffic(messages);
    env.drain();
    check_all_exposure();
  endtask
endclass

// Random order flow with exchange refusals (35=3 and 35=j) mixed in. Their 45 names a recent
// message of the session, often a D or G whose entry is still open, an old number, a renumbered
// host message, a number never sent, or no valid number at all.
class alb_test_refusal_random extends alb_test_random_orders;
  bit traffic_done;
  string refused_ids[$];
  int refused_sessions[$];
  int refusals;
  // ClOrdIDs of refused open entries that a later D of the session takes again
  string resubmit[64][$];
  int resubmitted;

  function new(alb_env env);
    super.new(env);
  endfunction

  // A session with a host message still due on exchange out is not refused, and one with a
  // refusal still undecided gets no host message. Otherwise the message that leaves at the
  // lookup point could be either of them until more of it arrives.
  function bit host_due(int s);
    return env.sb.pending[env.sb.slot(OUT_EXCHANGE, s, SRC_HOST)].size() > 0;
  endfunction

  function bit exchange_settled(int s);
    return env.model.expected_in[DIR_EXCHANGE][s] == env.next_seq[DIR_EXCHANGE][s];
  endfunction

  function alb_fix_msg host_heartbeat(int s);
    alb_fix_msg m = new();
    m.add("35", "0");
    m.add("34", "1");
    m.add("49", "GATE");
    m.add("56", "XCHG");
    return m;
  endfunction

  // 45 for one refusal of session s
  function string pick_number(int s);
    longint unsigned next = env.sb.next_seq[OUT_EXCHANGE][s];
    alb_sent_entry open_entries[$];
    alb_sent_entry host_entries[$];
    alb_sent_entry any_entries[$];
    int kind = $urandom_range(99);
    foreach (env.sb.sent_map[s][n]) begin
      alb_sent_entry entry = env.sb.sent_map[s][n];
      if (entry == null) continue;
      any_entries.push_back(entry);
      if (!entry.from_client) host_entries.push_back(entry);
      else if (entry.order != null && env.model.find_order(s, entry.order.cl_ord_id) == entry.order)
        open_entries.push_back(entry);
    end
    if (kind < 40 && open_entries.size() > 0) begin
      alb_sent_entry entry = open_entries[$urandom_range(open_entries.size()-1)];
      refused_ids.push_back(entry.order.cl_ord_id);
      refused_sessions.push_back(s);
      resubmit[s].push_back(entry.order.cl_ord_id);
      return $sformatf("%0d", entry.number);
    end
    if (kind < 50 && host_entries.size() > 0)
      return $sformatf("%0d", host_entries[$urandom_range(host_entries.size()-1)].number);
    // The number leaving now or next, which the lookup sees or not by its first beat
    if (kind < 60) return $sformatf("%0d", next - 1 + $urandom_range(1));
    if (kind < 70 && any_entries.size() > 0)
      return $sformatf("%0d", any_entries[$urandom_range(any_entries.size()-1)].number);
    if (kind < 80 && next > 40) return $sformatf("%0d", next - 16 - $urandom_range(20));
    if (kind < 92) return $sformatf("%0d", next + 200 + $urandom_range(1000));
    if (kind < 96) return "";
    return "12X";
  endfunction

  // Mostly 1 and 2, now and then 3 (Buy minus) and 5 (Sell short)
  function string pick_side();
    case ($urandom_range(7))
      0: return "3";
      1: return "5";
      default: return $urandom_range(1) ? "1" : "2";
    endcase
  endfunction

  virtual function alb_fix_msg random_message(int s);
    alb_fix_msg m = super.random_message(s);
    if (m.get("35") == "D" && resubmit[s].size() > 0 && $urandom_range(1)) begin
      m.set("11", resubmit[s].pop_front());
      resubmitted++;
    end
    return m;
  endfunction

  task refuse(int s);
    string msg_type = $urandom_range(1) ? "3" : "j";
    string number = pick_number(s);
    alb_fix_msg m = header(DIR_EXCHANGE, s, msg_type);
    if (number != "") m.add("45", number);
    if (msg_type == "3") begin
      m.add("373", "5");
    end else begin
      m.add("372", "D");
      m.add("380", "3");
    end
    m.add("58", "refused");
    env.send_exchange(s, m);
    refusals++;
  endtask

  task refusals_and_host();
    while (!traffic_done) begin
      int s;
      s = $urandom_range(session_count - 1);
      repeat ($urandom_range(200, 20)) @(posedge env.client_in_vif.clk);
      if ($urandom_range(99) < 12) begin
        if (exchange_settled(s)) env.send_host(1, s, 1, host_heartbeat(s).build());
      end else if (!host_due(s)) begin
        refuse(s);
      end
    end
  endtask

  // A D and a refusal naming the number that the D will leave with, their last beats offset
  // cycles apart, so that the D's first beat on exchange out falls on either side of the
  // lookup point two cycles after the refusal's last beat
  task edge_sweep(int s);
    alb_instrument entry;
    env.key_add(HT_ACCOUNT, "SWEEP", 40);
    env.account_write(40, huge(), huge());
    env.instrument_write(3, price("0.25"), quantity("1"), 50, 0, price("6012.25"), quantity("100"),
                         quantity("1000000"));
    env.key_add(HT_SYMBOL, "SWEEPSYM", 3);
    entry = env.model.instrument(3);
    for (int offset = 0; offset <= 40; offset++) begin
      string id = $sformatf("W%0d", offset);
      string order_text = new_order(s, id, "SWEEP", "SWEEPSYM", offset % 2 ? "2" : "1",
                                    format_quantity(entry.lot),
                                    format_price(entry.reference_price)).build();
      alb_fix_msg refusal = header(DIR_EXCHANGE, s, offset % 2 ? "3" : "j");
      string refusal_text;
      int delay;
      refusal.add("45", $sformatf("%0d", env.sb.next_seq[OUT_EXCHANGE][s]));
      if (offset % 2) begin
        refusal.add("373", "5");
      end else begin
        refusal.add("372", "D");
        refusal.add("380", "3");
      end
      refusal_text = refusal.build();
      delay = 20 + (order_text.len() + 7) / 8 - (refusal_text.len() + 7) / 8 + offset;
      env.driver[0].push_segment(s, order_text, 20);
      env.driver[1].push_segment(s, refusal_text, delay < 0 ? 0 : delay);
      // Waits a fixed time, because a run without translation never drains
      env.wait_inputs_idle();
      repeat (200) @(posedge env.client_in_vif.clk);
    end
  endtask

  virtual task run();
    int messages = 2000;
    void'($value$plusargs("MESSAGES=%d", messages));
    // Every failure gets its own line, for the known-issues list
    alb_log::quiet_after = 1_000_000;
    env.wait_init();
    setup_universe(sessions < 16 ? sessions : 16, 6, 6);
    env.segment_min[DIR_CLIENT] = 16;
    env.segment_max[DIR_CLIENT] = 256;
    env.segment_min[DIR_EXCHANGE] = 24;
    env.segment_max[DIR_EXCHANGE] = 256;
    env.driver[0].gap_percent = 5;
    env.exchange_out.ready_percent = 70;
    env.client_out.ready_percent = 70;
    env.sb.watch_exchange = 1;
    env.exchange_auto = 1;
    fork
      begin
        traffic(messages);
        traffic_done = 1;
      end
      refusals_and_host();
    join
    env.drain();
    env.exchange_auto = 0;
    edge_sweep(0);
    env.drain();
    env.check_account(40);
    env.check_position(3);
    for (int offset = 0; offset <= 40; offset++) order_read(0, $sformatf("W%0d", offset));
    $display("%0d refusals, %0d of them naming an open entry, %0d of those ClOrdIDs sent again",
             refusals, refused_ids.size(), resubmitted);
    check_all_exposure();
    for (int k = 0; k < refused_ids.size() && k < 40; k++)
      order_read(refused_sessions[k], refused_ids[k]);
  endtask
endclass

// Exposure at drained points, limit edges, host order commands and gross clear
class alb_test_exposure extends alb_test_random_base;
  function new(alb_env env);
    super.new(env);
  endfunction

  task directed_limits();
    alb_instrument entry;
    s192_t order_notional;
    int s = 0;
    bit [31:0] data[16];
    env.instrument_write(3, price("0.5"), quantity("1"), 10, 0, price("100"), quantity("1000"),
                         quantity("25"));
    env.key_add(HT_SYMBOL, "EDGE", 3);
    env.key_add(HT_ACCOUNT, "EDGEACC", 200);
    entry = env.model.instrument(3);
    order_notional = env.model.notional(price("100"), quantity("10"), 10);
    env.account_write(200, order_notional * 2, order_notional * 3);
    env.key_add(HT_ACCOUNT, "EDGEPOS", 201);
    env.account_write(201, huge(), huge());
    env.next_seq[DIR_CLIENT][s] = env.model.expected_in[DIR_CLIENT][s];

    // Open notional: exactly at the limit passes, one unit more fails
    send_client(s, new_order(s, "E1", "EDGEACC", "EDGE", "1", "10", "100"));
    send_client(s, new_order(s, "E2", "EDGEACC", "EDGE", "1", "10", "100.5"));
    send_client(s, new_order(s, "E3", "EDGEACC", "EDGE", "1", "10", "100"));
    env.drain();
    // Position: 20 open buy against a limit of 25, then sells up to the limit
    send_client(s, new_order(s, "E4", "EDGEPOS", "EDGE", "1", "6", "1"));
    send_client(s, new_order(s, "E5", "EDGEPOS", "EDGE", "1", "5", "1"));
    send_client(s, new_order(s, "E6", "EDGEPOS", "EDGE", "2", "25", "1"));
    send_client(s, new_order(s, "E7", "EDGEPOS", "EDGE", "2", "1", "1"));
    env.drain();
    env.check_account(200);
    env.check_account(201);
    env.check_position(3);
    order_read(s, "E1");
    order_read(s, "E2");

    // Host inserts, reads and ends orders
    env.order_insert(s, "H1", 200, 3, "2", price("99.5"), quantity("2"));
    env.order_insert(s, "H1", 200, 3, "2", price("99.5"), quantity("2"));
    order_read(s, "H1");
    env.check_account(200);
    string_words("H1", 5, data, 0);
    env.command_expect(CMD_ORDER_END, s, data, 5, CST_OK, "order end H1");
    env.model.end_order(env.model.find_order(s, "H1"));
    env.command_expect(CMD_ORDER_END, s, data, 5, CST_NOT_FOUND, "order end H1 again");
    order_read(s, "H1");
    env.check_account(200);
    env.check_position(3);

    // Gross clear after a fill
    begin
      alb_fix_msg fill = env.execution(s, "E1", "", "F", "1", "EDGE", "1", 4);
      fill.add("31", "100");
      fill.add("32", "6");
      env.send_exchange(s, fill);
    end
    env.drain();
    env.check_account(200);
    env.check_position(3);
    data[0] = 0;
    env.command_expect(CMD_GROSS_CLEAR, 200, data, 0, CST_OK, "gross clear");
    env.model.filled_notional[200] = 0;
    env.check_account(200);
  endtask

  virtual task run();
    env.wait_init();
    setup_universe(sessions < 8 ? sessions : 8, 5, 5);
    directed_limits();
    env.segment_min[DIR_CLIENT] = 32;
    env.segment_max[DIR_CLIENT] = 200;
    env.exchange_out.ready_percent = 60;
    env.client_out.ready_percent = 80;
    env.sb.watch_exchange = 1;
    env.exchange_auto = 1;
    for (int round = 0; round < 6; round++) begin
      traffic(150);
      env.drain();
      check_all_exposure();
      for (int s = 0; s < session_count; s++)
      if (sent_ids[s].size() > 0) order_read(s, sent_ids[s][$urandom_range(sent_ids[s].size()-1)]);
    end
  endtask
endclass

// The target load on both inputs, with latency maxima against 24 and 28 cycles
class alb_test_throughput extends alb_test;
  // Link pacing and the latency checks of the target load
  bit paced = 1;
  bit check_latency = 1;
  bit check_first_byte = 1;
  int per_session = 12;
  // Share of the cancels from the ninth order on that are refusals of the order instead
  int refusal_percent = 0;

  function new(alb_env env);
    super.new(env);
  endfunction

  // Bytes of a session's nth order and its report, after the previous one's
  virtual function int next_length(int n, int previous);
    // Neighbouring lengths stay within 48 bytes
    int length = previous + $urandom_range(96) - 48;
    if (length < 100) return 100;
    return length > 400 ? 400 : length;
  endfunction

  // Bytes of the report sent beside an order that was padded to target
  virtual function int report_length(int target, int order_bytes);
    return target;
  endfunction

  virtual task run();
    int length[64];
    void'($value$plusargs("MESSAGES=%d", per_session));
    env.wait_init();
    env.instrument_write(9, price("0.01"), quantity("1"), 1, 0, price("50"), quantity("1000000"),
                         quantity("100000000"));
    env.key_add(HT_SYMBOL, "LOAD", 9);
    env.key_add(HT_ACCOUNT, "LOADACC", 7);
    env.account_write(7, huge(), huge());
    env.open_sessions(sessions);
    for (int d = 0; d < 2; d++) begin
      env.segment_min[d] = 256;
      env.segment_max[d] = 256;
      env.paced[d] = paced;
    end
    env.exchange_out.check_quanta = 1;
    foreach (length[s]) length[s] = $urandom_range(400, 100);
    for (int n = 0; n < per_session; n++) begin
      for (int s = 0; s < sessions; s++) begin
        alb_fix_msg order = new_order(
            s, $sformatf("L%0d_%0d", s, n), "LOADACC", "LOAD", "1", "1", "50.25"
        );
        bit refused = refusal_percent > 0 && n >= 8 && $urandom_range(99) < refusal_percent;
        alb_fix_msg report = header(DIR_EXCHANGE, s, refused ? (n % 2 ? "3" : "j") : "8");
        int target;
        length[s] = next_length(n, length[s]);
        target = length[s];
        order.add("58", "x");
        order.set("58", pad_to(order, target));
        env.send(DIR_CLIENT, s, order.build());
        // From the ninth on, a report cancels the order eight back, so the table holds. Exchange
        // out numbers each session's orders from 1, so that order left as n - 7.
        if (refused) begin
          report.add("45", $sformatf("%0d", n - 7));
          if (n % 2) begin
            report.add("373", "5");
          end else begin
            report.add("372", "D");
            report.add("380", "3");
          end
        end else begin
          report.add("37", "X");
          report.add("11", n >= 8 ? $sformatf("L%0d_%0d", s, n - 8) : $sformatf("U%0d_%0d", s, n));
          report.add("17", "E");
          report.add("150", n >= 8 ? "4" : "0");
          report.add("39", n >= 8 ? "4" : "0");
          report.add("151", n >= 8 ? "0" : "1");
        end
        report.add("58", "x");
        report.set("58", pad_to(report, report_length(target, order.build().len())));
        env.send(DIR_EXCHANGE, s, report.build());
      end
    end
    @(negedge env.ctrl_vif.clk);
    env.driver[0].count_stalls = 1;
    env.driver[1].count_stalls = 1;
    env.emit(DIR_CLIENT);
    env.emit(DIR_EXCHANGE);
    env.drain();
    env.check_stalls();
    if (check_latency) begin
      alb_log::check(
          env.decision_max[0] <= 24 && env.decision_max[1] <= 24, $sformatf(
          "decision latency %0d / %0d cycles exceeds 24", env.decision_max[0], env.decision_max[1]));
      if (check_first_byte) begin
        alb_log::check(env.sb.first_byte_max <= 28, $sformatf(
                       "first-byte latency %0d cycles exceeds 28", env.sb.first_byte_max));
        env.sb.check_ideal(3000);
      end
    end
    alb_log::check(
        env.decisions[0] == sessions * per_session && env.decisions[1] == sessions * per_session,
        "decision count under load");
  endtask
endclass

// Both inputs carry a beat every cycle for a burst of 64 sessions x 8
// segments; no input may drop tready
class alb_test_line_rate_burst extends alb_test_throughput;
  function new(alb_env env);
    super.new(env);
    paced = 0;
    check_latency = 0;
    per_session = 8;
  endfunction

  // An output that sends every message from its last input beat on, one beat per cycle and
  // each message in whole beats, still owes this many beats when its input's last beat
  // arrives, so at least that many beats over the longest message are complete and waiting.
  // The input may drop tready once more than 24 complete messages wait for the output.
  function void print_output_bound(int dir, string output_name);
    longint free_cycle = 0;
    longint last_in = 0;
    longint owed;
    int longest = 1;
    foreach (env.done_cycle[dir][i]) begin
      longint start = env.done_cycle[dir][i] + 1;
      int beats = (env.done_length[dir][i] + 7) / 8;
      if (free_cycle > start) start = free_cycle;
      free_cycle = start + beats;
      if (env.done_cycle[dir][i] > last_in) last_in = env.done_cycle[dir][i];
      if (beats > longest) longest = beats;
    end
    owed = free_cycle > last_in + 1 ? free_cycle - last_in - 1 : 0;
    $display("%s", $sformatf(
             "output bound, %s: %0d beats still owed at the input's last beat, so at least %0d complete messages of at most %0d beats are not yet sent, against 24 for tready",
             output_name, owed, (owed + longest - 1) / longest, longest));
  endfunction

  virtual task run();
    super.run();
    print_output_bound(DIR_CLIENT, "exchange out");
    print_output_bound(DIR_EXCHANGE, "client out");
  endtask
endclass

// A replace that meets a fill of its target still in the reverse pipeline, at offsets of
// -12 to +12 cycles between the two messages' last beats. The open limit lets the replace pass
// only when the fill is applied first, so the outcome shows the order the design chose.
class alb_test_replace_race extends alb_test_random_base;
  function new(alb_env env);
    super.new(env);
  endfunction

  task end_if_open(string id);
    bit [31:0] data[16];
    alb_order order = env.model.find_order(3, id);
    string_words(id, 5, data, 0);
    env.command_expect(CMD_ORDER_END, 3, data, 5, order != null ? CST_OK : CST_NOT_FOUND, {
                       "order end ", id});
    if (order != null) env.model.end_order(order);
  endtask

  virtual task run();
    s192_t old_price = price("6012.25");
    s192_t new_price = price("6012.50");
    env.wait_init();
    setup_example(3, 1);
    env.account_write(3, env.model.notional(old_price, quantity("16"), 50) + env.model.notional(
                      new_price, quantity("30"), 50), huge());
    for (int offset = -12; offset <= 12; offset++) begin
      string id = $sformatf("X%0d", offset + 12);
      string new_id = $sformatf("Y%0d", offset + 12);
      alb_fix_msg fill;
      string replace_text;
      string fill_text;
      int replace_beats;
      int fill_beats;

      send_client(3, new_order(3, id, "ACC3", "ESZ6", "1", "20", "6012.25"));
      env.drain(20);

      fill = env.execution(3, id, "", "F", "1", "ESZ6", "1", 12);
      fill.add("31", "6012.25");
      fill.add("32", "8");
      fill_text = fill.build();
      replace_text = replace(3, new_id, id, "ACC3", "ESZ6", "1", "30", "6012.50").build();
      replace_beats = (replace_text.len() + 7) / 8;
      fill_beats = (fill_text.len() + 7) / 8;

      // Start times chosen so the last beats are offset cycles apart
      env.driver[0].push_segment(3, replace_text, 20 + fill_beats - replace_beats + offset);
      env.driver[1].push_segment(3, fill_text, 20);
      env.drain(20);
      env.model.hit(env.model.find_order(3, new_id
                    ) != null ? "replace after the fill" : "replace before the fill");

      // With no reject credit wait, ops meet in completion order across directions
      if (offset != 0)
        alb_log::check((env.model.find_order(3, new_id) != null) == (offset > 0), $sformatf(
                       "replace completing %0d cycles after the fill was decided %s it",
                       offset,
                       env.model.find_order(
                           3, new_id
                       ) != null ? "after" : "before"
                       ));

      // The exchange confirms an accepted replace
      if (env.model.find_order(3, new_id) != null) begin
        env.send_exchange(3, env.execution(3, new_id, id, "E", "E", "ESZ6", "1", 12));
        env.send_exchange(3, env.execution(3, new_id, id, "5", "0", "ESZ6", "1", 22));
        env.drain(20);
      end
      env.check_account(3);
      env.check_position(17);
      end_if_open(id);
      end_if_open(new_id);
      env.check_account(3);
    end
  endtask
endclass

// Random orders with the four-beat quanta of exchange out checked
class alb_test_exchange_quanta extends alb_test_random_orders;
  function new(alb_env env);
    super.new(env);
  endfunction

  virtual task run();
    env.exchange_out.check_quanta = 1;
    super.run();
    alb_log::check(env.exchange_out.quanta_checked > 0,
                   "cover: no exchange-out segment ended inside a message away from a new message");
  endtask
endclass

// Target load variants: uniform lengths, exchange only, host polling
class alb_test_throughput_same extends alb_test;
  function new(alb_env env);
    super.new(env);
  endfunction

  virtual task run();
    int per_session = 12;
    int length[64];
    void'($value$plusargs("MESSAGES=%d", per_session));
    env.wait_init();
    env.instrument_write(9, price("0.01"), quantity("1"), 1, 0, price("50"), quantity("1000000"),
                         quantity("100000000"));
    env.key_add(HT_SYMBOL, "LOAD", 9);
    env.key_add(HT_ACCOUNT, "LOADACC", 7);
    env.account_write(7, huge(), huge());
    env.open_sessions(sessions);
    for (int d = 0; d < 2; d++) begin
      env.segment_min[d] = 256;
      env.segment_max[d] = 256;
      env.paced[d] = 1;
    end
    env.exchange_out.check_quanta = 1;
    foreach (length[s]) length[s] = 100;
    for (int n = 0; n < per_session; n++) begin
      for (int s = 0; s < sessions; s++) begin
        alb_fix_msg order = new_order(
            s, $sformatf("L%0d_%0d", s, n), "LOADACC", "LOAD", "1", "1", "50.25"
        );
        alb_fix_msg report = header(DIR_EXCHANGE, s, "8");
        int target;
        if (length[s] < 100) length[s] = 100;
        if (length[s] > 400) length[s] = 400;
        target = length[s];
        order.add("58", "x");
        order.set("58", pad_to(order, target));
        env.send(DIR_CLIENT, s, order.build());
        report.add("37", "X");
        report.add("11", $sformatf("U%0d_%0d", s, n));
        report.add("17", "E");
        report.add("150", "0");
        report.add("39", "0");
        report.add("151", "1");
        report.add("58", "x");
        report.set("58", pad_to(report, target));
        env.send(DIR_EXCHANGE, s, report.build());
      end
    end
    @(negedge env.ctrl_vif.clk);
    env.driver[0].count_stalls = 1;
    env.driver[1].count_stalls = 1;
    env.emit(DIR_CLIENT);
    env.emit(DIR_EXCHANGE);
    env.drain();
    env.check_stalls();
    alb_log::check(
        env.decision_max[0] <= 24 && env.decision_max[1] <= 24, $sformatf(
        "decision latency %0d / %0d cycles exceeds 24", env.decision_max[0], env.decision_max[1]));
    alb_log::check(env.sb.first_byte_max <= 28, $sformatf(
                   "first-byte latency %0d cycles exceeds 28", env.sb.first_byte_max));
    env.sb.check_ideal(3000);
    alb_log::check(
        env.decisions[0] == sessions * per_session && env.decisions[1] == sessions * per_session,
        "decision count under load");
  endtask
endclass

class alb_test_throughput_xonly extends alb_test;
  function new(alb_env env);
    super.new(env);
  endfunction

  virtual task run();
    int per_session = 12;
    int length[64];
    void'($value$plusargs("MESSAGES=%d", per_session));
    env.wait_init();
    env.instrument_write(9, price("0.01"), quantity("1"), 1, 0, price("50"), quantity("1000000"),
                         quantity("100000000"));
    env.key_add(HT_SYMBOL, "LOAD", 9);
    env.key_add(HT_ACCOUNT, "LOADACC", 7);
    env.account_write(7, huge(), huge());
    env.open_sessions(sessions);
    for (int d = 0; d < 2; d++) begin
      env.segment_min[d] = 256;
      env.segment_max[d] = 256;
      env.paced[d] = 1;
    end
    env.exchange_out.check_quanta = 1;
    foreach (length[s]) length[s] = 100;
    for (int n = 0; n < per_session; n++) begin
      for (int s = 0; s < sessions; s++) begin
        alb_fix_msg order = new_order(
            s, $sformatf("L%0d_%0d", s, n), "LOADACC", "LOAD", "1", "1", "50.25"
        );
        alb_fix_msg report = header(DIR_EXCHANGE, s, "8");
        int target;
        if (length[s] < 100) length[s] = 100;
        if (length[s] > 400) length[s] = 400;
        target = length[s];
        order.add("58", "x");
        order.set("58", pad_to(order, target));
        
        report.add("37", "X");
        report.add("11", $sformatf("U%0d_%0d", s, n));
        report.add("17", "E");
        report.add("150", "0");
        report.add("39", "0");
        report.add("151", "1");
        report.add("58", "x");
        report.set("58", pad_to(report, target));
        env.send(DIR_EXCHANGE, s, report.build());
      end
    end
    @(negedge env.ctrl_vif.clk);
    env.driver[0].count_stalls = 1;
    env.driver[1].count_stalls = 1;
    env.emit(DIR_CLIENT);
    env.emit(DIR_EXCHANGE);
    env.drain();
    env.check_stalls();
    alb_log::check(
        env.decision_max[0] <= 24 && env.decision_max[1] <= 24, $sformatf(
        "decision latency %0d / %0d cycles exceeds 24", env.decision_max[0], env.decision_max[1]));
    alb_log::check(env.sb.first_byte_max <= 28, $sformatf(
                   "first-byte latency %0d cycles exceeds 28", env.sb.first_byte_max));
    alb_log::check(
         env.decisions[1] == sessions * per_session,
        "decision count under load");
  endtask
endclass

class alb_test_throughput_host extends alb_test;
  function new(alb_env env);
    super.new(env);
  endfunction

  virtual task run();
    int per_session = 12;
    int length[64];
    void'($value$plusargs("MESSAGES=%d", per_session));
    env.wait_init();
    env.instrument_write(9, price("0.01"), quantity("1"), 1, 0, price("50"), quantity("1000000"),
                         quantity("100000000"));
    env.key_add(HT_SYMBOL, "LOAD", 9);
    env.key_add(HT_ACCOUNT, "LOADACC", 7);
    env.account_write(7, huge(), huge());
    env.open_sessions(sessions);
    for (int d = 0; d < 2; d++) begin
      env.segment_min[d] = 256;
      env.segment_max[d] = 256;
      env.paced[d] = 1;
    end
    env.exchange_out.check_quanta = 1;
    foreach (length[s]) length[s] = $urandom_range(400, 100);
    for (int n = 0; n < per_session; n++) begin
      for (int s = 0; s < sessions; s++) begin
        alb_fix_msg order = new_order(
            s, $sformatf("L%0d_%0d", s, n), "LOADACC", "LOAD", "1", "1", "50.25"
        );
        alb_fix_msg report = header(DIR_EXCHANGE, s, "8");
        int target;
        // Neighbouring lengths stay within 48 bytes
        length[s] += $urandom_range(96) - 48;
        if (length[s] < 100) length[s] = 100;
        if (length[s] > 400) length[s] = 400;
        target = length[s];
        order.add("58", "x");
        order.set("58", pad_to(order, target));
        env.send(DIR_CLIENT, s, order.build());
        // From the ninth on, a report cancels the order eight back, so the table holds
        report.add("37", "X");
        report.add("11", n >= 8 ? $sformatf("L%0d_%0d", s, n - 8) : $sformatf("U%0d_%0d", s, n));
        report.add("17", "E");
        report.add("150", n >= 8 ? "4" : "0");
        report.add("39", n >= 8 ? "4" : "0");
        report.add("151", n >= 8 ? "0" : "1");
        report.add("58", "x");
        report.set("58", pad_to(report, target));
        env.send(DIR_EXCHANGE, s, report.build());
      end
    end
    @(negedge env.ctrl_vif.clk);
    env.driver[0].count_stalls = 1;
    env.driver[1].count_stalls = 1;
    env.emit(DIR_CLIENT);
    env.emit(DIR_EXCHANGE);
    begin
      int status; bit [31:0] data[16]; bit [31:0] answer[16];
      longint t0, worst; int n;
      worst = 0; n = 0;
      repeat (200) @(posedge env.ctrl_vif.clk);
      while (!(env.driver[0].idle() && env.driver[1].idle())) begin
        t0 = g_cycle;
        env.command(CMD_POSITION_READ, 9, data, 0, status, answer, 1);
        if (g_cycle - t0 > worst) worst = g_cycle - t0;
        n++;
      end
      $display("position reads during load: %0d, slowest %0d cycles", n, worst);
    end
    env.drain();
    env.check_stalls();
    alb_log::check(
        env.decision_max[0] <= 24 && env.decision_max[1] <= 24, $sformatf(
        "decision latency %0d / %0d cycles exceeds 24", env.decision_max[0], env.decision_max[1]));
    alb_log::check(env.sb.first_byte_max <= 28, $sformatf(
                   "first-byte latency %0d cycles exceeds 28", env.sb.first_byte_max));
    env.sb.check_ideal(3000);
    alb_log::check(
        env.decisions[0] == sessions * per_session && env.decisions[1] == sessions * per_session,
        "decision count under load");
  endtask
endclass
