// Session layer, host streams, kills, resets and registers

class alb_test_session_admin extends alb_test;
  function new(alb_env env);
    super.new(env);
  endfunction

  function alb_fix_msg session_message(int dir, int session, string msg_type);
    alb_fix_msg m = header(dir, session, msg_type);
    if (msg_type == "A") begin
      m.add("98", "0");
      m.add("108", "30");
    end
    return m;
  endfunction

  task check_stopped();
    bit [31:0] low;
    bit [31:0] high;
    bit [63:0] want = 0;
    env.reg_read(REG_SESSION_STOPPED, low);
    env.reg_read(REG_SESSION_STOPPED + 4, high);
    for (int s = 0; s < sessions; s++) want[s] = env.model.stopped[s];
    alb_log::check({high, low} == want, $sformatf(
                   "SESSION_STOPPED %016x, model %016x", {high, low}, want));
  endtask

  task check_out_seq(int session, int out);
    int status;
    bit [31:0] data[16];
    bit [31:0] answer[16];
    data[0] = out == OUT_CLIENT;
    env.command(CMD_OUT_SEQ_READ, session, data, 1, status, answer, 2);
    alb_log::check(status == CST_OK && answer[1] == env.sb.next_seq[out][session], $sformatf(
                   "outbound number of session %0d output %0d: %0d, expected %0d",
                   session,
                   out,
                   answer[1],
                   env.sb.next_seq[out][session]
                   ));
  endtask

  virtual task run();
    int s = 2;
    alb_fix_msg m;
    string resend;
    env.wait_init();
    env.instrument_write(17, price("0.25"), quantity("1"), 50, 150, price("6010.00"), quantity(
                         "100000"), quantity("1000000"));
    env.key_add(HT_SYMBOL, "ESZ6", 17);
    env.key_add(HT_ACCOUNT, "ACC3", 3);
    env.account_write(3, huge(), huge());
    check_stopped();

    // Logon both ways through the host
    send_client(s, session_message(DIR_CLIENT, s, "A"));
    env.drain();
    m = new();
    m.add("35", "A");
    m.add("34", "1");
    m.add("49", "GATE");
    m.add("56", "DESK7");
    m.add("98", "0");
    m.add("108", "30");
    env.send_host(0, s, 1, m.build());
    m.set("56", "XCHG");
    env.send_host(1, s, 1, m.build());
    env.send_exchange(s, session_message(DIR_EXCHANGE, s, "A"));
    env.drain();
    check_stopped();
    env.release_session(s);
    check_stopped();

    // An order passes, a heartbeat is forwarded
    send_client(s, new_order(s, "N1", "ACC3", "ESZ6", "1", "5", "6010"));
    send_client(s, header(DIR_CLIENT, s, "0"));
    env.drain();

    // Sequence gap: copied to admin, the session stops, the next order is rejected as stopped
    env.next_seq[DIR_CLIENT][s] += 5;
    send_client(s, new_order(s, "N2", "ACC3", "ESZ6", "1", "5", "6010"));
    env.next_seq[DIR_CLIENT][s] -= 6;
    send_client(s, new_order(s, "N3", "ACC3", "ESZ6", "1", "5", "6010"));
    send_client(s, cancel(s, "N4", "N1", "ESZ6", "1"));
    send_client(s, header(DIR_CLIENT, s, "0"));
    env.drain();
    check_stopped();

    // PossDup below the expected number is dropped
    m = new_order(s, "N5", "ACC3", "ESZ6", "1", "5", "6010");
    m.set("34", "2");
    m.add("43", "Y");
    env.next_seq[DIR_CLIENT][s]--;
    send_client(s, m);
    env.drain();

    // Sequence reset sets the expected number and stops the session
    m = header(DIR_CLIENT, s, "4");
    m.add("36", "50");
    m.add("123", "N");
    send_client(s, m);
    env.drain();
    env.release_session(s);
    env.next_seq[DIR_CLIENT][s] = 50;
    send_client(s, new_order(s, "N6", "ACC3", "ESZ6", "2", "5", "6010"));
    env.drain();

    // Resend request from the exchange; the host resends an old message unchanged
    m = session_message(DIR_EXCHANGE, s, "2");
    m.add("7", "1");
    m.add("16", "0");
    env.send_exchange(s, m);
    env.drain();
    resend = last_out(OUT_EXCHANGE, s);
    env.send_host(1, s, 0, resend);
    env.drain();
    check_out_seq(s, OUT_EXCHANGE);
    check_out_seq(s, OUT_CLIENT);
    env.release_session(s);

    // A new client-out number applies to the next report
    begin
      bit [31:0] data[16];
      data[0] = 1;
      data[1] = 99999;
      env.command_expect(CMD_OUT_SEQ_WRITE, s, data, 2, CST_OK, "client-out number");
      env.sb.next_seq[OUT_CLIENT][s] = 99999;
      check_out_seq(s, OUT_CLIENT);
    end

    // Exchange session reject and business reject reach the host, the session keeps running.
    // Their 45 names no number that the gate sent, so it passes unchanged.
    m = header(DIR_EXCHANGE, s, "3");
    m.add("45", "9999");
    m.add("58", "bad field");
    env.send_exchange(s, m);
    m = header(DIR_EXCHANGE, s, "j");
    m.add("45", "9999");
    m.add("380", "3");
    env.send_exchange(s, m);
    send_client(s, new_order(s, "N7", "ACC3", "ESZ6", "1", "5", "6010"));
    env.drain();
    check_stopped();

    // Host messages that are dropped
    m = new();
    m.add("35", "0");
    m.add("49", "GATE");
    env.send_host(0, s, 1, m.build());
    if (sessions < 64) env.send_host(0, sessions, 0, m.build());
    m.add("58", "x");
    m.add("34", "1");
    begin
      string pad = "";
      for (int i = 0; i < 1100; i++) pad = {pad, "y"};
      m.set("58", pad);
    end
    env.send_host(1, s, 1, m.build());
    env.drain();

    // The admin queue holds four messages of about 1,000 bytes; the next two are dropped
    env.admin.ready_percent = 0;
    for (int n = 0; n < 6; n++) begin
      string pad = "";
      m = header(DIR_EXCHANGE, s, "j");
      m.add("45", "9999");
      m.add("380", "3");
      m.add("58", "x");
      for (int i = 0; i < 1000 - m.build().len(); i++) pad = {pad, "z"};
      m.set("58", {"x", pad});
      env.send_exchange(s, m);
    end
    repeat (3000) @(posedge env.ctrl_vif.clk);
    alb_log::check(env.model.counters[CNT_ADMIN_DROPPED] == 2,
                   "model: admin messages dropped for lack of space");
    env.admin.ready_percent = 100;
    env.drain();

    // Logout from the exchange stops the session
    env.send_exchange(s, session_message(DIR_EXCHANGE, s, "5"));
    send_client(s, new_order(s, "N8", "ACC3", "ESZ6", "1", "5", "6010"));
    env.drain();
    check_stopped();

    // Exchange side: a PossDup below the expected number is dropped, a gap stops the session
    m = header(DIR_EXCHANGE, s, "0");
    m.set("34", "1");
    m.add("43", "Y");
    env.next_seq[DIR_EXCHANGE][s]--;
    env.send_exchange(s, m);
    env.release_session(s);
    env.next_seq[DIR_EXCHANGE][s] += 3;
    env.send_exchange(s, header(DIR_EXCHANGE, s, "0"));
    env.drain();
    check_stopped();

    // Flush drops a partial message
    env.release_session(s);
    m = new_order(s, "N9", "ACC3", "ESZ6", "1", "5", "6010");
    begin
      string text = m.build();
      env.driver[0].push_segment(s, text.substr(0, 40), 0);
      env.wait_inputs_idle();
      repeat (20) @(posedge env.ctrl_vif.clk);
      env.reg_write(REG_SESSION_FLUSH, s);
      env.parser[0].flush(s);
      env.parser[1].flush(s);
      env.next_seq[DIR_CLIENT][s]--;
      send_client(s, new_order(s, "N9", "ACC3", "ESZ6", "1", "5", "6010"));
    end
    env.drain();
    check_out_seq(s, OUT_CLIENT);
    env.check_account(3);
    env.check_position(17);
  endtask
endclass

// Reject reports under client-out backpressure with exchange traffic, then kills mid-message
class alb_test_reject_flood extends alb_test;
  function new(alb_env env);
    super.new(env);
  endfunction

  // Streams the first part, sets the kill, then sends the rest
  task kill_mid_message(int s, alb_fix_msg m, bit session_kill, int account, bit value);
    string text = m.build();
    // Four whole beats without tlast, then the rest of the segment
    env.driver[0].push_segment(s, text.substr(0, 31), 0, 0);
    env.wait_inputs_idle();
    if (session_kill) env.set_session_kill(s, value);
    else env.set_account_kill(account, value);
    env.driver[0].push_segment(s, text.substr(32, text.len() - 1), 0);
    env.drain();
  endtask

  virtual task run();
    int count = sessions < 8 ? sessions : 8;
    int rejects = 300;
    void'($value$plusargs("MESSAGES=%d", rejects));
    env.wait_init();
    setup_example(0, 1);
    env.open_sessions(count);
    env.client_out.ready_percent = 25;
    env.driver[0].count_stalls   = 1;
    env.driver[1].count_stalls   = 1;
    env.segment_min[DIR_CLIENT]  = 64;
    env.segment_max[DIR_CLIENT]  = 256;
    for (int n = 0; n < rejects; n++) begin
      int s = n % count;
      env.send(DIR_CLIENT, s, new_order(s, $sformatf("F%0d", n), "ACC3", "NOSUCH", "1", "1", "1"
               ).build());
      if (n % 4 == 0) begin
        alb_fix_msg beat = header(DIR_EXCHANGE, s, "0");
        env.send(DIR_EXCHANGE, s, beat.build());
      end
      if (n % 16 == 15) begin
        env.emit(DIR_CLIENT);
        env.emit(DIR_EXCHANGE);
      end
    end
    env.emit(DIR_CLIENT);
    env.emit(DIR_EXCHANGE);
    env.drain();
    $display("input stall cycles: client %0d, exchange %0d", env.driver[0].stalled,
             env.driver[1].stalled);
    alb_log::check(env.driver[0].stalled > 0,
                   "cover: client in was never held back while the reject queue was full");
    env.client_out.ready_percent = 100;

    // Kill bits set while a message streams in
    kill_mid_message(1, new_order(1, "K1", "ACC3", "ESZ6", "1", "1", "6010"), 1, 0, 1);
    send_client(1, cancel(1, "K2", "K1", "ESZ6", "1"));
    env.drain();
    kill_mid_message(1, new_order(1, "K3", "ACC3", "ESZ6", "1", "1", "6010"), 1, 0, 0);
    kill_mid_message(1, new_order(1, "K4", "ACC3", "ESZ6", "1", "1", "6010"), 0, 3, 1);
    kill_mid_message(1, new_order(1, "K5", "ACC3", "ESZ6", "1", "1", "6010"), 0, 3, 0);
    env.check_account(3);
  endtask
endclass

// Client message ends of many sessions in back-to-back beats while every reject credit is held
class alb_test_op_burst extends alb_test;
  function new(alb_env env);
    super.new(env);
  endfunction

  virtual task run();
    int count = sessions < 12 ? sessions : 12;
    int queued = 18;
    string tails[$];
    env.wait_init();
    setup_example(0, 1);
    env.open_sessions(count);
    env.driver[0].count_stalls = 1;

    // Hold all 16 credits with reports that client out does not take, and
    // leave two more rejected orders waiting at issue
    env.client_out.ready_percent = 0;
    for (int n = 0; n < queued; n++) begin
      env.send(DIR_CLIENT, 0, new_order(0, $sformatf("Q%0d", n), "ACC3", "NOSUCH", "1", "1", "1"
               ).build());
      env.emit(DIR_CLIENT);
    end
    env.wait_inputs_idle();
    repeat (100) @(posedge env.ctrl_vif.clk);

    // Every session but 0 sends its order up to the last beat, then the last
    // beats follow one another with no idle cycle
    for (int s = 1; s < count; s++) begin
      string text = new_order(s, $sformatf("B%0d", s), "ACC3", "NOSUCH", "1", "1", "1").build();
      int head = 8 * ((text.len() - 1) / 8);
      env.driver[0].push_segment(s, text.substr(0, head - 1), 0);
      tails.push_back(text.substr(head, text.len() - 1));
    end
    env.wait_inputs_idle();
    repeat (20) @(posedge env.ctrl_vif.clk);
    env.driver[0].stalled = 0;
    for (int s = 1; s < count; s++) env.driver[0].push_segment(s, tails[s-1], 0);
    repeat (200) @(posedge env.ctrl_vif.clk);
    alb_log::check(env.driver[0].stalled > 0,
                   "cover: client in was never held back during the burst of message ends");

    env.client_out.ready_percent = 100;
    env.drain();
  endtask
endclass

// Reset in mid-traffic with beats offered on both inputs, and an access on every port in the
// first cycle after it
class alb_test_reset_traffic extends alb_test_random_base;
  function new(alb_env env);
    super.new(env);
  endfunction

  task first_cycle_access();
    bit [31:0] id_value;
    bit read_done = 0;
    bit write_done = 0;
    int waited = 0;
    alb_fix_msg m;
    alb_fix_msg x;
    env.host.lock.get();
    env.reset_assert(1);
    env.reset_hold(6);
    m = header(DIR_CLIENT, 0, "D");
    x = header(DIR_EXCHANGE, 0, "0");
    m.add("11", "Z1");
    m.add("1", "ACCT0");
    m.add("55", "SYM0");
    m.add("54", "1");
    m.add("38", "1");
    m.add("40", "2");
    m.add("44", "1");
    // Beats wait at the inputs through reset and the init sweep
    env.driver[0].push_segment(0, m.build(), 0);
    env.driver[1].push_segment(0, x.build(), 0);
    env.send_host(0, 0, 1, x.build());
    @(negedge env.ctrl_vif.clk);
    env.reset_release();
    env.axil_vif.araddr = REG_ID;
    env.axil_vif.arvalid = 1;
    env.axil_vif.rready = 1;
    env.axil_vif.awaddr = REG_CONTROL;
    env.axil_vif.awvalid = 1;
    env.axil_vif.wdata = 1;
    env.axil_vif.wstrb = 4'hf;
    env.axil_vif.wvalid = 1;
    env.axil_vif.bready = 1;
    while (!(read_done && write_done) &&
    waited++
    < 200) begin
      @(posedge env.ctrl_vif.clk);
      if (env.axil_vif.arvalid && env.axil_vif.arready) env.axil_vif.arvalid <= 0;
      if (env.axil_vif.rvalid && env.axil_vif.rready) begin
        id_value  = env.axil_vif.rdata;
        read_done = 1;
        env.axil_vif.rready <= 0;
      end
      if (env.axil_vif.awvalid && env.axil_vif.awready) env.axil_vif.awvalid <= 0;
      if (env.axil_vif.wvalid && env.axil_vif.wready) env.axil_vif.wvalid <= 0;
      if (env.axil_vif.bvalid && env.axil_vif.bready) begin
        write_done = 1;
        env.axil_vif.bready <= 0;
      end
      alb_log::check(
          !(env.client_in_vif.tvalid && env.client_in_vif.tready) &&
                     !(env.exchange_in_vif.tvalid && env.exchange_in_vif.tready) &&
                     !(env.host_vif.tvalid && env.host_vif.tready),
          "an input accepted a beat right after reset");
    end
    @(negedge env.ctrl_vif.clk);
    env.host.idle();
    env.host.lock.put();
    alb_log::check(
        read_done && id_value == 32'h414C4231, $sformatf(
        "ID read in the first cycle after reset: done %0d value %08x", read_done, id_value));
    alb_log::check(write_done, "CONTROL write in the first cycle after reset never answered");

    // Nothing is taken while the init sweep runs
    begin
      bit [31:0] status;
      longint taken = env.driver[0].accepted + env.driver[1].accepted + env.host_driver.accepted;
      int polls = 0;
      // A beat taken while the read is in flight may already follow the end of the sweep
      do begin
        longint taken_before = env.driver[0].accepted + env.driver[1].accepted +
            env.host_driver.accepted;
        env.reg_read(REG_STATUS, status);
        if (!status[0])
          alb_log::check(taken_before == taken, "an input accepted a beat during the init sweep");
      end while (!status[0] &&
      polls++
      < 20000);
    end
  endtask

  virtual task run();
    env.wait_init();
    setup_universe(sessions < 8 ? sessions : 8, 3, 3);
    env.exchange_out.ready_percent = 70;
    env.sb.watch_exchange = 1;
    env.exchange_auto = 1;
    traffic(120);
    repeat (300) @(posedge env.ctrl_vif.clk);
    env.exchange_auto = 0;
    first_cycle_access();
    env.wait_init();
    env.reg_write(REG_CONTROL, 0);
    env.drain();

    // Everything was cleared: set up again and run traffic
    account_names.delete();
    symbol_names.delete();
    instrument_index.delete();
    account_index.delete();
    foreach (sent_ids[s]) sent_ids[s].delete();
    env.exchange_auto = 1;
    setup_universe(sessions < 8 ? sessions : 8, 3, 3);
    for (int d = 0; d < 2; d++)
      for (int s = 0; s < 64; s++) env.next_seq[d][s] = env.model.expected_in[d][s];
    traffic(200);
    env.drain();
    check_all_exposure();
  endtask
endclass

// Register map, reset values, mailbox answers and the interrupt
class alb_test_registers extends alb_test;
  function new(alb_env env);
    super.new(env);
  endfunction

  task read_expect(int address, bit [31:0] want, string what);
    bit [31:0] value;
    env.reg_read(address, value);
    alb_log::check(value == want, $sformatf(
                   "%s (0x%04x): %08x, expected %08x", what, address, value, want));
  endtask

  virtual task run();
    bit [31:0] data[16];
    bit [31:0] answer[16];
    bit [31:0] value;
    int status;
    string time_text = "20261220-07:35:01.250";
    read_expect(REG_ID, 32'h414C4231, "ID");
    read_expect(REG_BUILD, {
                4'd0,
                4'($clog2(env.instruments)),
                4'd0,
                4'($clog2(env.orders)),
                4'd0,
                4'(price_scale),
                8'(sessions)
                }, "BUILD");
    env.wait_init();
    read_expect(REG_STATUS, 32'h1, "STATUS after init");
    read_expect('h0030, 0, "unmapped");
    env.reg_write('h0030, 32'h1234);
    read_expect('h0030, 0, "unmapped after a write");
    env.reg_write(REG_ID, 32'h1234);
    read_expect(REG_ID, 32'h414C4231, "ID after a write");
    env.reg_write(REG_CONTROL, 1);
    read_expect(REG_CONTROL, 1, "CONTROL");
    env.reg_write(REG_CMD_INDEX, 32'hffff_abcd);
    read_expect(REG_CMD_INDEX, 32'h0000_abcd, "CMD_INDEX");
    for (int r = 1; r < REASONS; r++)
      read_expect(REG_REJECT_CODE + 4 * r, default_reject_code(r), $sformatf("REJECT_CODE[%0d]", r
                  ));
    for (int k = 0; k < 6; k++) begin
      string reset_text = "19700101-00:00:00.000";
      bit [31:0] word = 0;
      for (int b = 0; b < 4; b++) if (4 * k + b < 21) word[8*b+:8] = reset_text[4*k+b];
      read_expect(REG_SENDING_TIME + 4 * k, word, $sformatf("SENDING_TIME[%0d]", k));
    end
    read_expect(REG_SESSION_STOPPED, sessions >= 32 ? 32'hffff_ffff : (32'h1 << sessions) - 1,
                "SESSION_STOPPED low");
    read_expect(
        REG_SESSION_STOPPED + 4,
        sessions == 64 ? 32'hffff_ffff : (sessions > 32 ? (32'h1 << (sessions - 32)) - 1 : 0),
        "SESSION_STOPPED high");

    // Hash probe against the specified generator
    for (int t = 0; t < 3; t++) begin
      for (int n = 0; n < 4; n++) begin
        string key = $sformatf("K%0dX%0d", t, $urandom);
        bit [167:0] wide_key = string_key(key);
        if (t == HT_ORDER) wide_key[165:160] = 6'($urandom_range(sessions - 1));
        data[0] = t;
        for (int k = 0; k < 6; k++) data[1+k] = wide_key[32*k+:32];
        env.command(CMD_HASH_PROBE, 0, data, 7, status, answer, 2);
        alb_log::check(status == CST_OK && answer[0][15:0] == h3_hash(t, 0, wide_key
                       ) && answer[1][15:0] == h3_hash(t, 1, wide_key), $sformatf(
                       "hash probe table %0d key %s: %04x %04x, expected %04x %04x",
                       t,
                       key,
                       answer[0][15:0],
                       answer[1][15:0],
                       h3_hash(
                           t, 0, wide_key
                       ),
                       h3_hash(
                           t, 1, wide_key
                       )
                       ));
      end
    end

    // Instrument and slot read back
    env.instrument_write(5, price("0.05"), quantity("10"), 25, 300, -price("12.5"), quantity("500"),
                         quantity("900"));
    env.command(CMD_INSTR_READ, 5, data, 0, status, answer, 11);
    alb_log::check(status == CST_OK && {answer[1], answer[0]} == price("0.05"
                   ) && answer[2] == quantity("10") && answer[4] == {16'd300, 16'd25} && $signed(
                   {answer[6], answer[5]}) == -price("12.5") && answer[7] == quantity("500"
                   ) && answer[9] == quantity("900"), "instrument read back");
    env.key_add(HT_SYMBOL, "NEG", 5);
    begin
      int bucket = env.model.bucket_of(HT_SYMBOL, 0, "NEG");
      data[0] = 0;
      env.command(CMD_SYMBOL_SLOT_RD, bucket, data, 1, status, answer, 6);
      alb_log::check(
          status == CST_OK && answer[0][2] && answer[1] == 5 && answer[2] == {8'd0, "GEN"},
          $sformatf(
          "symbol slot read: valid %0d index %0d key %08x", answer[0][2], answer[1], answer[2]));
    end
    env.command(CMD_INSTR_READ, env.instruments, data, 0, status, answer, 0);
    alb_log::check(status == CST_REFUSED, "instrument index out of range not refused");

    // CompIDs and sending time in a reject report
    string_words("RISKGATE", 4, data, 0);
    string_words("DESK9", 4, data, 4);
    env.command_expect(CMD_COMP_ID_WRITE, 4, data, 8, CST_OK, "comp id write");
    env.model.sender_comp[4] = "RISKGATE";
    env.model.target_comp[4] = "DESK9";
    for (int k = 0; k < 6; k++) begin
      bit [31:0] word = 0;
      for (int b = 0; b < 4; b++) if (4 * k + b < 21) word[8*b+:8] = time_text[4*k+b];
      env.reg_write(REG_SENDING_TIME + 4 * k, word);
    end
    env.model.sending_time = time_text;
    env.session_write(4, 3, 1, 1);
    env.release_session(4);
    env.next_seq[DIR_CLIENT][4] = 1;
    send_client(4, new_order(4, "Q1", "ACC3", "NEG", "1", "1", "1"));
    send_client(4, header(DIR_CLIENT, 4, "B"));
    env.drain();

    // Throttle: depth 2, no refill
    env.key_add(HT_ACCOUNT, "ACC3", 3);
    env.account_write(3, huge(), huge());
    env.session_write(4, 4, 0, 0, 0, 2);
    env.command(CMD_SESSION_READ, 4, data, 0, status, answer, 6);
    alb_log::check(status == CST_OK && answer[4][15:0] == 2 && answer[5] == 2, $sformatf(
                   "session read: depth %0d tokens %0d", answer[4][15:0], answer[5]));
    for (int n = 0; n < 4; n++)
      send_client(4, new_order(4, $sformatf("T%0d", n), "ACC3", "NEG", "1", "10", "-12.5"));
    env.drain();
    alb_log::check(env.model.counters[CNT_REASON_BASE+RSN_THROTTLE] == 2, "throttle in the model");

    // Refill of one token per 1,008 cycles into a bucket of one: orders far apart pass, the
    // second of a close pair is throttled
    env.session_write(4, 4, 0, 0, 65, 1);
    send_client(4, new_order(4, "U0", "ACC3", "NEG", "1", "10", "-12.5"));
    env.drain();
    repeat (1500) @(posedge env.ctrl_vif.clk);
    send_client(4, new_order(4, "U1", "ACC3", "NEG", "1", "10", "-12.5"));
    send_client(4, new_order(4, "U2", "ACC3", "NEG", "1", "10", "-12.5"));
    env.drain();
    repeat (1500) @(posedge env.ctrl_vif.clk);
    send_client(4, new_order(4, "U3", "ACC3", "NEG", "1", "10", "-12.5"));
    env.drain();
    alb_log::check(env.model.counters[CNT_REASON_BASE+RSN_THROTTLE] == 3,
                   "model disagrees with the test's own count of throttled orders");

    // Interrupt follows the admin queue
    env.admin.ready_percent = 0;
    send_client(4, header(DIR_CLIENT, 4, "5"));
    repeat (400) @(posedge env.ctrl_vif.clk);
    alb_log::check(env.ctrl_vif.irq === 1'b1, "o_irq low with a message waiting");
    env.reg_read(REG_STATUS, value);
    alb_log::check(value[2], "STATUS[2] clear with a message waiting");
    env.admin.ready_percent = 100;
    env.drain();
    alb_log::check(env.ctrl_vif.irq === 1'b0, "o_irq high with the queue empty");
    env.reg_write(REG_CONTROL, 0);
  endtask
endclass

// Exchange refusals name the gate's outbound 34; the client sees its own number and the
// refused order ends
class alb_test_refseq_translation extends alb_test;
  int s = 3;
  string ids[$];

  function new(alb_env env);
    super.new(env);
  endfunction

  // A client message that must leave on exchange out, and the number it left with
  task forward_client(alb_fix_msg m, output longint unsigned number);
    longint unsigned previous = env.sb.next_seq[OUT_EXCHANGE][s];
    send_client(s, m);
    env.drain();
    number = env.sb.next_seq[OUT_EXCHANGE][s] - 1;
    alb_log::check(env.sb.next_seq[OUT_EXCHANGE][s] == previous + 1, $sformatf(
                   "35=%s 11=%s did not leave on exchange out", m.get("35"), m.get("11")));
  endtask

  // 35=3 or 35=j naming a number, or without 45 when it is empty
  task refuse(string msg_type, string ref_seq);
    alb_fix_msg m = header(DIR_EXCHANGE, s, msg_type);
    if (ref_seq != "") m.add("45", ref_seq);
    if (msg_type == "3") begin
      m.add("373", "5");
    end else begin
      m.add("372", "D");
      m.add("380", "3");
    end
    env.send_exchange(s, m);
    env.drain();
  endtask

  function string number_text(longint unsigned number);
    return $sformatf("%0d", number);
  endfunction

  task check_exposure();
    env.check_account(3);
    env.check_position(17);
    foreach (ids[k]) order_read(s, ids[k]);
  endtask

  // The model's own outcome against the rule, so that a model fault is not taken for the design's
  function void expect_model(string id, bit open, longint misses, string what);
    alb_log::check((env.model.find_order(s, id) != null) == open &&
                       env.model.counters[CNT_REFSEQ_MISSES] == misses, $sformatf(
                   "model after %s: %s %s, counter 28 %0d, expected %0d", what, id,
                   env.model.find_order(s, id) != null ? "open" : "ended",
                   env.model.counters[CNT_REFSEQ_MISSES], misses));
  endfunction

  function string gate_heartbeat(longint unsigned number);
    alb_fix_msg m = new();
    m.add("35", "0");
    m.add("34", number_text(number));
    m.add("49", "GATE");
    m.add("56", "XCHG");
    return m.build();
  endfunction

  virtual task run();
    bit [31:0] data[16];
    longint unsigned sent_d;
    longint unsigned sent_target;
    longint unsigned sent_g;
    longint unsigned sent_f;
    longint unsigned sent_heartbeat;
    longint unsigned sent_host;
    longint unsigned kept;
    longint unsigned sent_ended;
    longint unsigned sent_other;
    longint unsigned sent_first;
    longint unsigned sent_again;
    longint unsigned number;
    env.wait_init();
    setup_example(s, 500);
    data[0] = 0;
    data[1] = 7000;
    env.command_expect(CMD_OUT_SEQ_WRITE, s, data, 2, CST_OK, "exchange-out number");
    env.sb.next_seq[OUT_EXCHANGE][s] = 7000;
    ids = '{"Q1", "Q2", "Q3", "Q5", "Q6", "Q7"};

    // Refused D and G: their entries end, the G's target stays
    forward_client(new_order(s, "Q1", "ACC3", "ESZ6", "1", "10", "6012.25"), sent_d);
    forward_client(new_order(s, "Q2", "ACC3", "ESZ6", "2", "10", "6012.25"), sent_target);
    forward_client(replace(s, "Q3", "Q2", "ACC3", "ESZ6", "2", "20", "6012.25"), sent_g);
    check_exposure();
    refuse("3", number_text(sent_d));
    expect_model("Q1", 0, 0, "35=3 of the D");
    refuse("j", number_text(sent_g));
    expect_model("Q3", 0, 0, "35=j of the G");
    expect_model("Q2", 1, 0, "35=j of the G");
    check_exposure();

    // Refused F and heartbeat: 45 translated, exposure unchanged
    forward_client(cancel(s, "Q4", "Q2", "ESZ6", "2"), sent_f);
    forward_client(header(DIR_CLIENT, s, "0"), sent_heartbeat);
    refuse("3", number_text(sent_f));
    refuse("j", number_text(sent_heartbeat));
    expect_model("Q2", 1, 0, "refusals of an F and a heartbeat");
    check_exposure();

    // Sixteen sends later the D of Q2 is out of the map: 45 unchanged, Q2 stays open
    for (int k = 0; k < 16; k++) send_client(s, header(DIR_CLIENT, s, "0"));
    env.drain();
    refuse("3", number_text(sent_target));
    expect_model("Q2", 1, 1, "a 35=3 older than 16 sends");
    refuse("j", number_text(env.sb.next_seq[OUT_EXCHANGE][s] + 3));
    expect_model("Q2", 1, 2, "a 35=j of a number never sent");
    check_exposure();

    // A host message with the renumber bit is in the map but never found. One without it writes
    // nothing, so the oldest client number stays in the slot that its 34 would take.
    env.send_host(1, s, 1, gate_heartbeat(1));
    env.drain();
    sent_host = env.sb.next_seq[OUT_EXCHANGE][s] - 1;
    refuse("j", number_text(sent_host));
    expect_model("Q2", 1, 3, "a 35=j of a renumbered host message");
    kept = env.sb.next_seq[OUT_EXCHANGE][s] - 16;
    env.send_host(1, s, 0, gate_heartbeat(env.sb.next_seq[OUT_EXCHANGE][s]));
    env.drain();
    refuse("3", number_text(kept));
    expect_model("Q2", 1, 3, "a 35=3 after a host message without the renumber bit");

    // 45 missing, not a number, past 32 bits; leading zeros do not count
    refuse("3", "");
    refuse("j", "7O01");
    number = (longint'(1) << 32) + kept + 1;
    refuse("3", number_text(number));
    expect_model("Q2", 1, 6, "refusals without a valid 45");
    refuse("j", {"00", number_text(kept + 2)});
    expect_model("Q2", 1, 6, "a 35=j with leading zeros in 45");
    check_exposure();

    // An order that a 150=4 has ended, with a new order behind it that may take its entry
    forward_client(new_order(s, "Q5", "ACC3", "ESZ6", "1", "4", "6012.25"), sent_ended);
    env.send_exchange(s, env.execution(s, "Q5", "", "4", "4", "ESZ6", "1", 0));
    env.drain();
    forward_client(new_order(s, "Q6", "ACC3", "ESZ6", "1", "6", "6012.25"), sent_other);
    refuse("3", number_text(sent_ended));
    expect_model("Q6", 1, 6, "a 35=3 of an order already canceled");
    check_exposure();

    // The same ClOrdID entered again by a later D: only the later D's own refusal ends it
    forward_client(new_order(s, "Q7", "ACC3", "ESZ6", "1", "3", "6012.25"), sent_first);
    env.send_exchange(s, env.execution(s, "Q7", "", "4", "4", "ESZ6", "1", 0));
    env.drain();
    forward_client(new_order(s, "Q7", "ACC3", "ESZ6", "1", "7", "6012.25"), sent_again);
    refuse("j", number_text(sent_first));
    expect_model("Q7", 1, 6, "a 35=j of the first Q7");
    check_exposure();
    refuse("3", number_text(sent_again));
    expect_model("Q7", 0, 6, "a 35=3 of the second Q7");
    check_exposure();
  endtask
endclass

// Outcomes and exposure rules one report at a time: a G on its target's account, instrument and
// side, pending replace, replace and cancel rejects, done for day, LeavesQty 0, a report found by
// 41 alone, fills on a stopped session, and the MsgTypes that are forwarded as they are
class alb_test_report_rules extends alb_test;
  int s = 6;
  string ids[$];

  function new(alb_env env);
    super.new(env);
  endfunction

  task check_state(string what);
    $display("report_rules: %s", what);
    env.drain();
    env.check_account(3);
    env.check_position(17);
    env.check_position(18);
    foreach (ids[k]) order_read(s, ids[k]);
  endtask

  task report(string id, string orig, string exec_type, string symbol, string side, longint leaves);
    env.send_exchange(s, env.execution(s, id, orig, exec_type, exec_type, symbol, side, leaves));
  endtask

  task fill(string id, string orig, string symbol, string side, longint leaves, string last_qty,
            string last_px);
    alb_fix_msg m = env.execution(s, id, orig, "F", "1", symbol, side, leaves);
    m.add("31", last_px);
    m.add("32", last_qty);
    env.send_exchange(s, m);
  endtask

  task replace_reject(string id, string orig, string response_to);
    alb_fix_msg m = header(DIR_EXCHANGE, s, "9");
    m.add("37", "X");
    m.add("11", id);
    m.add("41", orig);
    m.add("39", "0");
    m.add("434", response_to);
    env.send_exchange(s, m);
  endtask

  // The model's outcome against the rule, so that a model fault is not taken for the design's
  function void expect_entry(string id, bit open, string what);
    alb_log::check((env.model.find_order(s, id) != null) == open, $sformatf(
                   "model after %s: %s is %s", what, id, open ? "missing" : "still open"));
  endfunction

  virtual task run();
    alb_fix_msg m;
    env.wait_init();
    setup_example(s, 1);
    env.instrument_write(18, price("0.25"), quantity("1"), 20, 0, price("21000"), quantity("1000"),
                         quantity("20"));
    env.key_add(HT_SYMBOL, "NQZ6", 18);
    ids = '{"A1", "A2", "A3", "P1", "P2", "P3", "B1", "C1", "D1", "D2", "E1", "S1"};

    // A G keeps its target's account, instrument and side, whatever its own 1, 55 and 54 say
    send_client(s, new_order(s, "A1", "ACC3", "ESZ6", "1", "10", "6010"));
    send_client(s, replace(s, "A2", "A1", "NOACC", "NOSYM", "2", "12", "6010.25"));
    check_state("G with unknown 1 and 55 and the other side");
    expect_entry("A2", 1, "a G with unknown 1 and 55");

    // On NQZ6 (position limit 20) a buy of 10 is open; a G of 15 that says sell is checked as a
    // buy (10 + 15 > 20) and rejected, one of 10 passes
    send_client(s, new_order(s, "P1", "ACC3", "NQZ6", "1", "10", "21000"));
    send_client(s, replace(s, "P2", "P1", "ACC3", "NQZ6", "2", "15", "21000"));
    send_client(s, replace(s, "P3", "P1", "ACC3", "NQZ6", "2", "10", "21000"));
    check_state("G checked on its target's side");
    expect_entry("P2", 0, "a G over the position limit on its target's side");
    expect_entry("P3", 1, "a G within the position limit on its target's side");

    // Pending replace: LeavesQty moves the target only, the new entry keeps its reservation
    report("A2", "A1", "E", "ESZ6", "1", 7);
    check_state("150=E");
    // A cancel reject (434=1) changes nothing
    replace_reject("A2", "A1", "1");
    check_state("35=9 with 434=1");
    expect_entry("A2", 1, "35=9 with 434=1");
    // Replace confirmed: the new entry lives with its LeavesQty and the target ends
    report("A2", "A1", "5", "ESZ6", "1", 11);
    check_state("150=5");
    expect_entry("A1", 0, "150=5");

    // A replace reject (434=2) ends the pending entry of 11 and leaves its target
    send_client(s, replace(s, "A3", "A2", "ACC3", "ESZ6", "1", "4", "6010"));
    check_state("G A3");
    replace_reject("A3", "A2", "2");
    check_state("35=9 with 434=2");
    expect_entry("A3", 0, "35=9 with 434=2");
    expect_entry("A2", 1, "35=9 with 434=2");
    report("P3", "P1", "5", "NQZ6", "1", 10);
    check_state("150=5 on NQZ6");

    // Done for day ends the entry even with LeavesQty left, and LeavesQty 0 ends it on an ack
    send_client(s, new_order(s, "B1", "ACC3", "ESZ6", "2", "8", "6010.50"));
    send_client(s, new_order(s, "C1", "ACC3", "ESZ6", "1", "5", "6009.75"));
    check_state("B1 and C1");
    report("B1", "", "3", "ESZ6", "2", 8);
    report("C1", "", "0", "ESZ6", "1", 0);
    check_state("150=3 with LeavesQty, 150=0 with LeavesQty 0");
    expect_entry("B1", 0, "150=3");
    expect_entry("C1", 0, "150=0 with LeavesQty 0");

    // A cancel's own ClOrdID is never in the table, so its report acts on the entry of 41
    send_client(s, new_order(s, "D1", "ACC3", "ESZ6", "2", "6", "6010"));
    send_client(s, cancel(s, "D2", "D1", "ESZ6", "2"));
    send_client(s, new_order(s, "E1", "ACC3", "ESZ6", "1", "9", "6010"));
    check_state("D1, a cancel of it, E1");
    fill("X9", "E1", "ESZ6", "1", 5, "4", "6010");
    report("D2", "D1", "4", "ESZ6", "2", 0);
    check_state("a fill and a cancel found by 41");
    expect_entry("D1", 0, "a cancel found by 41");
    expect_entry("E1", 1, "a fill found by 41");

    // A stopped session still takes its fills; its orders are rejected as stopped
    send_client(s, new_order(s, "S1", "ACC3", "ESZ6", "1", "3", "6010"));
    check_state("S1");
    send_client(s, header(DIR_CLIENT, s, "5"));
    env.drain();
    fill("S1", "", "ESZ6", "1", 1, "2", "6010.25");
    send_client(s, new_order(s, "S2", "ACC3", "ESZ6", "1", "1", "6010"));
    check_state("a fill and an order on a stopped session");
    env.release_session(s);

    // Client 1, 3 and H and exchange MsgTypes other than 8, 9, 3, j and the session messages
    // are forwarded; client 8 and j are unsupported
    m = header(DIR_CLIENT, s, "1");
    m.add("112", "T1");
    send_client(s, m);
    m = header(DIR_CLIENT, s, "3");
    m.add("45", "4");
    send_client(s, m);
    m = header(DIR_CLIENT, s, "H");
    m.add("11", "E1");
    m.add("55", "ESZ6");
    m.add("54", "1");
    send_client(s, m);
    m = header(DIR_CLIENT, s, "8");
    m.add("11", "E1");
    send_client(s, m);
    m = header(DIR_CLIENT, s, "j");
    m.add("45", "2");
    send_client(s, m);
    m = header(DIR_EXCHANGE, s, "h");
    m.add("340", "2");
    env.send_exchange(s, m);
    m = header(DIR_EXCHANGE, s, "1");
    m.add("112", "T2");
    env.send_exchange(s, m);
    check_state("forwarded and unsupported MsgTypes");
  endtask
endclass
