// Digits beyond the scale, and other rules of the specification one case at a time

class alb_test_scale_rules extends alb_test;
  int s = 3;
  string ids[$];

  function new(alb_env env);
    super.new(env);
  endfunction

  // A number with its fraction filled with zeros up to the scale, then one more digit
  function string beyond(string value, int scale, string last);
    int point = find_text(value, ".");
    int digits = point < 0 ? 0 : value.len() - point - 1;
    if (point < 0) value = {value, "."};
    for (int i = digits; i < scale; i++) value = {value, "0"};
    return {value, last};
  endfunction

  // The model's outcome against the test's reading of the specification, then the report
  task order_expect(string id, string symbol, string side, string qty, string px, int reason);
    string text;
    int forwarded = env.model.counters[CNT_FORWARDED];
    send_client(s, new_order(s, id, "ACC3", symbol, side, qty, px));
    env.drain();
    alb_log::check(env.model.last_reason == reason, $sformatf(
                   "model outcome for %s (38=%s 44=%s): reason %0d, expected %0d",
                   id,
                   qty,
                   px,
                   env.model.last_reason,
                   reason
                   ));
    if (reason == 0) begin
      alb_log::check(env.model.counters[CNT_FORWARDED] == forwarded + 1, $sformatf(
                     "model did not forward %s", id));
      ids.push_back(id);
      return;
    end
    text = last_out(OUT_CLIENT, s);
    expect_field(text, "35", "8", id);
    expect_field(text, "11", id, id);
    expect_field(text, "103", $sformatf("%0d", default_reject_code(reason)), id);
    expect_field(text, "58", reason_text(reason), id);
  endtask

  // Counter c as the design reads it against the model and the test's own count
  task counter_expect(int c, longint want, string what);
    bit [31:0] low;
    env.reg_read(REG_COUNTER + 8 * c, low);
    alb_log::check(
        env.model.counters[c] == want, $sformatf(
        "%s: model counter %0d is %0d, expected %0d", what, c, env.model.counters[c], want));
    alb_log::check(low == want, $sformatf(
                   "%s: counter %0d reads %0d, expected %0d", what, c, low, want));
  endtask

  task check_state(string what);
    env.check_account(3);
    env.check_position(17);
    env.check_position(20);
    foreach (ids[k]) order_read(s, ids[k]);
  endtask

  // A report on R1; a malformed one must leave exposure as it was
  task report_expect(string what, string exec_type, string leaves, string last_qty, string last_px,
                     bit bad);
    alb_fix_msg m = env.execution(
        s, "R1", "", exec_type, exec_type == "F" ? "1" : "0", "ESZ6", "1", 0
    );
    s192_t open_before = env.model.open_notional[3];
    s192_t filled_before = env.model.filled_notional[3];
    s192_t net_before = env.model.net(17);
    s192_t buy_before = env.model.buy_open(17);
    longint malformed_before = env.model.counters[CNT_MALFORMED_REPORT];
    longint forwarded_before = env.model.counters[dir_counter(CNT_FORWARDED, DIR_EXCHANGE)];
    string text;
    m.set("151", leaves);
    if (last_px != "") m.add("31", last_px);
    if (last_qty != "") m.add("32", last_qty);
    env.send_exchange(s, m);
    env.drain();
    $display("scale_rules: %s", what);

    // The report reaches the client with its numbers as sent
    text = last_out(OUT_CLIENT, s);
    expect_field(text, "151", leaves, what);
    if (last_px != "") expect_field(text, "31", last_px, what);
    if (last_qty != "") expect_field(text, "32", last_qty, what);
    alb_log::check(env.model.counters[dir_counter(CNT_FORWARDED, DIR_EXCHANGE
                   )] == forwarded_before + 1, $sformatf(
                   "%s: model did not forward the report", what));
    counter_expect(CNT_MALFORMED_REPORT, malformed_before + bad, what);
    if (bad)
      alb_log::check(
          env.model.open_notional[3] == open_before &&
                     env.model.filled_notional[3] == filled_before && env.model.net(
          17) == net_before && env.model.buy_open(17) == buy_before, $sformatf(
          "%s: model exposure moved on a malformed report", what));
    else
      alb_log::check(env.model.net(17) != net_before || env.model.buy_open(17) != buy_before,
                     $sformatf("%s: model exposure did not move", what));
    check_state(what);
  endtask

  virtual task run();
    int qty_digits = 4;
    env.wait_init();
    setup_example(s, 1);
    // Tick and lot 0 turn the multiple test off; no collar, no limits in the way
    env.instrument_write(20, 0, 0, 1, 0, price("100"), quantity("1000000"), quantity("1000000"));
    env.key_add(HT_SYMBOL, "ZERO", 20);

    // Digits beyond the scale with a zero tick and lot
    order_expect("Z1", "ZERO", "1", "1", beyond("100", price_scale, "0"), 0);
    order_expect("Z2", "ZERO", "1", "1", beyond("100", price_scale, "7"), RSN_OFF_TICK);
    order_expect("Z3", "ZERO", "2", "1", beyond("-100", price_scale, "1"), RSN_OFF_TICK);
    order_expect("Z4", "ZERO", "1", beyond("2", qty_digits, "0"), "100", 0);
    order_expect("Z5", "ZERO", "2", beyond("2", qty_digits, "3"), "100", RSN_OFF_LOT);
    // Any price and quantity on the scale pass, whatever their last digit
    order_expect("Z6", "ZERO", "1", "3.0007", {"101.", price_scale == 4 ? "0003" : "000000003"}, 0);
    order_expect("Z7", "ZERO", "2", "0.0001", "0.0001", 0);
    // The same off-scale digits on ESZ6 (tick 0.25, lot 1)
    order_expect("Z8", "ESZ6", "1", "1", beyond("6012.25", price_scale, "1"), RSN_OFF_TICK);
    order_expect("Z9", "ESZ6", "1", beyond("1", qty_digits, "1"), "6012.25", RSN_OFF_LOT);
    counter_expect(CNT_REASON_BASE + RSN_OFF_TICK, 3, "off-tick orders");
    counter_expect(CNT_REASON_BASE + RSN_OFF_LOT, 2, "off-lot orders");
    counter_expect(CNT_FORWARDED, 4, "forwarded orders");
    check_state("orders on a zero tick and lot");

    // Reports of R1 with a nonzero digit beyond the scale in 31, 32 or 151 are malformed
    order_expect("R1", "ESZ6", "1", "20", "6010", 0);
    report_expect("31 beyond the scale", "F", "18", "2", beyond("6010", price_scale, "5"), 1);
    report_expect("32 beyond the scale", "F", "18", beyond("2", qty_digits, "5"), "6010", 1);
    report_expect("151 beyond the scale in a fill", "F", beyond("18", qty_digits, "5"), "2", "6010",
                  1);
    report_expect("151 beyond the scale in an ack", "0", beyond("20", qty_digits, "1"), "", "", 1);
    // Zeros there are ignored, so this fill counts
    report_expect("zeros beyond the scale", "F", beyond("18", qty_digits, "0"), beyond(
                  "2", qty_digits, "0"), beyond("6010", price_scale, "0"), 0);
    counter_expect(CNT_MALFORMED_REPORT, 4, "malformed reports");
  endtask
endclass

// Rules that the specification states and the model follows, each checked once
class alb_test_spec_rules extends alb_test;
  int s = 3;
  int admin_session = 5;

  function new(alb_env env);
    super.new(env);
  endfunction

  // One AXI4-Lite write with the given byte strobes
  task strobe_write(int address, bit [31:0] data, bit [3:0] strobe);
    virtual alb_axil_if vif = env.host.vif;
    bit address_done = 0;
    bit data_done = 0;
    int waited = 0;
    env.host.lock.get();
    @(negedge vif.clk);
    vif.awaddr  = 16'(address);
    vif.wdata   = data;
    vif.wstrb   = strobe;
    vif.awvalid = 1;
    vif.wvalid  = 1;
    vif.bready  = 1;
    while (!(address_done && data_done) && waited < 2000) begin
      waited++;
      @(posedge vif.clk);
      if (vif.awvalid && vif.awready) address_done = 1;
      if (vif.wvalid && vif.wready) data_done = 1;
      @(negedge vif.clk);
      vif.awvalid = !address_done;
      vif.wvalid  = !data_done;
    end
    while (waited < 4000) begin
      waited++;
      @(posedge vif.clk);
      if (vif.bvalid) break;
    end
    alb_log::check(vif.bvalid && vif.bresp == 0, $sformatf(
                   "write 0x%04x with strobes %04b: no OKAY answer", address, strobe));
    @(negedge vif.clk);
    vif.bready = 0;
    vif.wstrb  = 0;
    env.host.lock.put();
  endtask

  task read_expect(int address, bit [31:0] want, string what);
    bit [31:0] value;
    env.reg_read(address, value);
    alb_log::check(value == want, $sformatf(
                   "%s (0x%04x): %08x, expected %08x", what, address, value, want));
  endtask

  task registers();
    bit [31:0] data[16];
    bit [31:0] answer[16];
    bit [31:0] session_mask[2];
    int unused_codes[] = '{20, 21, 31};
    int status;

    // Only the enabled bytes are written
    env.reg_write(REG_CMD_DATA + 12, 32'h1122_3344);
    strobe_write(REG_CMD_DATA + 12, 32'hAABB_CCDD, 4'b0101);
    read_expect(REG_CMD_DATA + 12, 32'h11BB_33DD, "CMD_DATA[3] after strobes 0101");
    strobe_write(REG_CMD_DATA + 12, 32'hEEFF_0000, 4'b1000);
    read_expect(REG_CMD_DATA + 12, 32'hEEBB_33DD, "CMD_DATA[3] after strobes 1000");
    strobe_write(REG_CMD_DATA + 12, 32'h0000_0000, 4'b0000);
    read_expect(REG_CMD_DATA + 12, 32'hEEBB_33DD, "CMD_DATA[3] after no strobe");
    // Character 9 of the sending time, which reject reports carry from here on
    strobe_write(REG_SENDING_TIME + 8, 32'h3939_3139, 4'b0010);
    env.model.sending_time[9] = "1";
    read_expect(REG_SENDING_TIME + 8, 32'h3A30_312D, "SENDING_TIME[2] after one byte");

    // Session bits from SESSIONS up read 0 and ignore writes
    for (int w = 0; w < 2; w++)
      for (int b = 0; b < 32; b++) session_mask[w][b] = 32 * w + b < sessions;
    for (int w = 0; w < 2; w++) begin
      env.reg_write(REG_SESSION_KILL + 4 * w, 32'hFFFF_FFFF);
      read_expect(REG_SESSION_KILL + 4 * w, session_mask[w], "SESSION_KILL all written");
      env.reg_write(REG_SESSION_KILL + 4 * w, 0);
      read_expect(REG_SESSION_KILL + 4 * w, 0, "SESSION_KILL cleared");
    end

    // Code 0 does nothing and answers 0, codes outside the table are refused
    env.command(0, 0, data, 0, status, answer, 0);
    alb_log::check(status == CST_OK, $sformatf("command code 0: status %0d, expected 0", status));
    foreach (unused_codes[k]) begin
      int code = unused_codes[k];
      env.command(code, 0, data, 0, status, answer, 0);
      alb_log::check(status == CST_REFUSED, $sformatf(
                     "command code %0d: status %0d, expected refused", code, status));
    end
  endtask

  // A string over its limit is echoed cut to it; a 45 without leading zeros
  task reject_texts();
    alb_fix_msg m;
    string text;
    string long_id = "ABCDEFGHIJKLMNOPQRSTUVWXY";
    string long_symbol = "ESZ6ESZ6ESZ6ESZ6ESZ6";
    string seq_text;

    send_client(s, new_order(s, long_id, "ACC3", "ESZ6", "1", "40", "6012.25"));
    env.drain();
    text = last_out(OUT_CLIENT, s);
    expect_field(text, "11", long_id.substr(0, 19), "D with a 25-character 11");
    expect_field(text, "103", "0", "D with a 25-character 11");
    send_client(s, new_order(s, "L2", "ACC3", long_symbol, "1", "40", "6012.25"));
    env.drain();
    expect_field(last_out(OUT_CLIENT, s), "55", long_symbol.substr(0, 15),
                 "D with a 20-character 55");

    send_client(s, new_order(s, "L3", "ACC3", "ESZ6", "1", "40", "6012.25"));
    send_client(s, replace(s, "L4", {"L3", long_id}, "ACC3", "ESZ6", "1", "30", "6012.25"));
    env.drain();
    expect_field(last_out(OUT_CLIENT, s), "41", {"L3", long_id.substr(0, 17)},
                 "G with a 27-character 41");
    send_client(s, cancel(s, {"L5", long_id}, "L3", "ESZ6", "1"));
    env.drain();
    expect_field(last_out(OUT_CLIENT, s), "11", {"L5", long_id.substr(0, 17)},
                 "F with a 27-character 11");

    // An unsupported MsgType whose 34 has leading zeros
    m = header(DIR_CLIENT, s, "B");
    seq_text = m.get("34");
    m.set("34", {"000", seq_text});
    m.add("148", "news");
    send_client(s, m);
    env.drain();
    text = last_out(OUT_CLIENT, s);
    expect_field(text, "35", "j", "35=B with leading zeros in 34");
    expect_field(text, "45", seq_text, "35=B with leading zeros in 34");
  endtask

  // The editor writes 9 without the leading zero that the order came with
  task leading_zero_length();
    alb_fix_msg m = new_order(s, "N1", "ACC3", "ESZ6", "1", "40", "6012.25");
    string length = field_value(m.build(), "9");
    string text;
    string length_out;
    m.body_length_text = {"0", length};
    send_client(s, m);
    env.drain();
    text = last_out(OUT_EXCHANGE, s);
    alb_log::check(env.model.last_forwarded, "model did not forward the order with 9=0nnn");
    expect_field(text, "11", "N1", "order with 9=0nnn");
    length_out = field_value(text, "9");
    alb_log::check(length_out.len() > 0 && length_out[0] != "0", $sformatf(
                   "order with 9=0%s left with 9=%s", length, length_out));
  endtask

  // A tag-8 field that is not FIX.4.4 still ends the message, and starts none
  task inner_tag8();
    alb_fix_msg m = new_order(s, "G1", "ACC3", "ESZ6", "1", "40", "6012.25");
    longint garbled = env.model.counters[CNT_GARBLED];
    longint discarded = env.model.counters[CNT_DISCARD_BYTES];
    m.tags.insert(6, "8");
    m.values.insert(6, "FIX.4.2");
    env.next_seq[DIR_CLIENT][s]--;
    send_client(s, m);
    send_client(s, new_order(s, "G2", "ACC3", "ESZ6", "1", "40", "6012.25"));
    env.drain();
    alb_log::check(env.model.counters[CNT_GARBLED] == garbled + 1, "model did not garble G1");
    alb_log::check(env.model.counters[CNT_DISCARD_BYTES] > discarded,
                   "model discarded nothing after the 8=FIX.4.2 field");
    alb_log::check(env.model.find_order(s, "G2") != null, "model rejected G2");
  endtask

  // 150=5 whose 11 is unknown acts on 41's entry; 35=9 with a 434 other than 2 changes nothing
  task report_rules();
    alb_fix_msg m;
    send_client(s, new_order(s, "E1", "ACC3", "ESZ6", "1", "10", "6010"));
    env.drain();
    env.send_exchange(s, env.execution(s, "E9", "E1", "5", "5", "ESZ6", "1", 6));
    env.drain();
    alb_log::check(env.model.find_order(s, "E1") != null && env.model.find_order(s, "E1"
                   ).quantity == quantity("6"),
                   "model: 150=5 with an unknown 11 did not leave E1 open with LeavesQty 6");
    order_read(s, "E1");
    order_read(s, "E9");

    send_client(s, replace(s, "E2", "E1", "ACC3", "ESZ6", "1", "8", "6010"));
    env.drain();
    m = header(DIR_EXCHANGE, s, "9");
    m.add("37", "X");
    m.add("11", "E2");
    m.add("41", "E1");
    m.add("39", "0");
    m.add("434", "3");
    env.send_exchange(s, m);
    env.drain();
    alb_log::check(env.model.find_order(s, "E1") != null && env.model.find_order(s, "E2") != null,
                   "model: 35=9 with 434=3 changed an entry");
    order_read(s, "E1");
    order_read(s, "E2");
    env.check_account(3);
    env.check_position(17);
  endtask

  // Stalled at the host, the queue holds 512 beats with three more at the output
  task admin_capacity();
    int lengths[] = '{496, 496, 496, 496, 496, 496, 496, 496, 80, 80};
    longint copies = env.model.counters[CNT_ADMIN_COPIES];
    bit [31:0] value;
    string pad = "";
    for (int i = 0; i < 512; i++) pad = {pad, "p"};
    env.session_write(admin_session, 1, 1, 1);
    env.next_seq[DIR_CLIENT][admin_session] = 1;
    env.admin.ready_percent = 0;
    foreach (lengths[k]) begin
      alb_fix_msg m = header(DIR_CLIENT, admin_session, "A");
      m.add("98", "0");
      m.add("108", "30");
      m.add("58", "x");
      for (int i = 0; i < 3; i++)
      m.set("58", pad.substr(0, m.get("58").len() + lengths[k] - m.build().len() - 1));
      alb_log::require(m.build().len() == lengths[k], $sformatf(
                       "logon built with %0d bytes, wanted %0d", m.build().len(), lengths[k]));
      send_client(admin_session, m);
      env.wait_inputs_idle();
      repeat (600) @(posedge env.ctrl_vif.clk);
    end
    alb_log::check(
        env.model.counters[CNT_ADMIN_COPIES] == copies + lengths.size() &&
                   env.model.counters[CNT_ADMIN_DROPPED] == 1,
        $sformatf(
        "model: %0d admin copies, %0d dropped, expected %0d and 1",
        env.model.counters[CNT_ADMIN_COPIES] - copies,
        env.model.counters[CNT_ADMIN_DROPPED],
        lengths.size()
        ));
    env.reg_read(REG_COUNTER + 8 * CNT_ADMIN_DROPPED, value);
    alb_log::check(value == 1, $sformatf(
                   "admin queue of 515 beats stalled: counter 20 reads %0d, expected 1", value));
    env.admin.ready_percent = 100;
    env.drain();
  endtask

  virtual task run();
    env.wait_init();
    setup_example(s, 1);
    registers();
    admin_capacity();
    reject_texts();
    leading_zero_length();
    inner_tag8();
    report_rules();
  endtask
endclass
