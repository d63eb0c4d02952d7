// Top-level tests, chosen with +TEST=<name>

class alb_test;
  alb_env env;
  int sessions;
  int price_scale;

  function new(alb_env env);
    this.env = env;
    sessions = env.sessions;
    price_scale = env.price_scale;
  endfunction

  virtual task run();
  endtask

  // Values at the gate's scales
  function s192_t price(string text);
    num_t n = convert_number(text, NUM_PRICE, price_scale);
    return n.value;
  endfunction

  function s192_t quantity(string text);
    num_t n = convert_number(text, NUM_QTY, price_scale);
    return n.value;
  endfunction

  function s192_t huge();
    return s192_t'(1) << 120;
  endfunction

  // Value of a padding field that brings a message to the target length
  function string pad_to(alb_fix_msg m, int target);
    string pad = "";
    int length = m.build().len();
    for (int i = 1; i < target - length + 1; i++) pad = {pad, "p"};
    return {"x", pad};
  endfunction

  // Message builders; 34 comes from the session's next inbound number
  function alb_fix_msg header(int dir, int session, string msg_type);
    alb_fix_msg m = new();
    m.add("35", msg_type);
    m.add("34", $sformatf("%0d", env.next_seq[dir][session]++));
    m.add("49", dir == DIR_CLIENT ? "DESK7" : "XCHG");
    m.add("56", dir == DIR_CLIENT ? "XCHG" : "GATE");
    return m;
  endfunction

  function alb_fix_msg new_order(int session, string id, string account, string symbol, string side,
                                 string qty, string px);
    alb_fix_msg m = header(DIR_CLIENT, session, "D");
    m.add("11", id);
    m.add("1", account);
    m.add("55", symbol);
    m.add("54", side);
    m.add("38", qty);
    m.add("40", "2");
    m.add("44", px);
    return m;
  endfunction

  function alb_fix_msg replace(int session, string id, string orig, string account, string symbol,
                               string side, string qty, string px);
    alb_fix_msg m = header(DIR_CLIENT, session, "G");
    m.add("11", id);
    m.add("41", orig);
    m.add("1", account);
    m.add("55", symbol);
    m.add("54", side);
    m.add("38", qty);
    m.add("40", "2");
    m.add("44", px);
    return m;
  endfunction

  function alb_fix_msg cancel(int session, string id, string orig, string symbol, string side);
    alb_fix_msg m = header(DIR_CLIENT, session, "F");
    m.add("11", id);
    m.add("41", orig);
    m.add("55", symbol);
    m.add("54", side);
    return m;
  endfunction

  task send_client(int session, alb_fix_msg m);
    env.send(DIR_CLIENT, session, m.build());
    env.emit(DIR_CLIENT);
  endtask

  // ESZ6 and ACC3 from the worked example, on instrument 17 and account 3
  task setup_example(int session = 3, longint first_seq = 812);
    env.instrument_write(17, price("0.25"), quantity("1"), 50, 150, price("6010.00"), quantity(
                         "100000"), quantity("1000000"));
    env.key_add(HT_SYMBOL, "ESZ6", 17);
    env.key_add(HT_ACCOUNT, "ACC3", 3);
    env.account_write(3, huge(), huge());
    env.session_write(session, 3, first_seq, 1);
    env.release_session(session);
    env.next_seq[DIR_CLIENT][session] = first_seq;
  endtask

  task order_read(int session, string id);
    int status;
    bit [31:0] data[16];
    bit [31:0] answer[16];
    alb_order order = env.model.find_order(session, id);
    s192_t read_price;
    s192_t read_quantity;
    string_words(id, 5, data, 0);
    env.command(CMD_ORDER_READ, session, data, 5, status, answer, 13);
    if (order == null) begin
      alb_log::check(status == CST_NOT_FOUND, $sformatf(
                     "order read %s: status %0d, not expected", id, status));
      return;
    end
    read_price = s192_t'($signed({answer[9], answer[8]}));
    read_quantity = {answer[11], answer[10]};
    alb_log::check(
        status == CST_OK && answer[5][7:0] == order.account &&
                   answer[6] == order.instrument && answer[7][7:0] == order.side &&
                   answer[7][8] == order.pending && read_price == order.price &&
                   read_quantity == order.quantity,
        $sformatf(
        "order read %s: status %0d account %0d instrument %0d side %0d pending %0d price %0d qty %0d, model %0d %0d %0d %0d %0d %0d",
        id,
        status,
        answer[5][7:0],
        answer[6],
        answer[7][7:0],
        answer[7][8],
        read_price,
        read_quantity,
        order.account,
        order.instrument,
        order.side,
        order.pending,
        order.price,
        order.quantity
        ));
  endtask

  // Last whole message seen on an output session
  function string last_out(int out, int session);
    return env.sb.last_text[out][session];
  endfunction

  function void expect_field(string text, string tag, string value, string what);
    alb_log::check(env.field_of(text, tag) == value, $sformatf(
                   "%s: field %s is '%s', expected '%s' in %s",
                   what,
                   tag,
                   env.field_of(
                       text, tag
                   ),
                   value,
                   show(
                       text
                   )
                   ));
  endfunction
endclass

// The requirements' example order passes with 34, 9 and 10 rewritten
class alb_test_example_order extends alb_test;
  function new(alb_env env);
    super.new(env);
  endfunction

  virtual task run();
    alb_fix_msg m;
    alb_fix_msg expected;
    bit [31:0] data[16];
    env.wait_init();
    setup_example();
    m = new();
    m.add("35", "D");
    m.add("34", "812");
    m.add("49", "DESK7");
    m.add("56", "XCHG");
    m.add("11", "A91");
    m.add("1", "ACC3");
    m.add("55", "ESZ6");
    m.add("54", "1");
    m.add("38", "40");
    m.add("40", "2");
    m.add("44", "6012.25");
    env.next_seq[DIR_CLIENT][3] = 813;
    send_client(3, m);
    env.drain();

    // Independent of the model: same fields, 34 from the outbound counter (1 after reset)
    expected = m.copy();
    expected.set("34", "1");
    alb_log::check(last_out(OUT_EXCHANGE, 3) == expected.build(), $sformatf(
                   "example order: exchange out %s, expected %s",
                   show(
                       last_out(OUT_EXCHANGE, 3)
                   ),
                   show(
                       expected.build()
                   )
                   ));

    // A longer outbound number changes 9
    data[0] = 0;
    data[1] = 123456;
    env.command_expect(CMD_OUT_SEQ_WRITE, 3, data, 2, CST_OK, "outbound number");
    env.sb.next_seq[OUT_EXCHANGE][3] = 123456;
    m.set("34", "813");
    m.set("11", "A92");
    env.next_seq[DIR_CLIENT][3] = 814;
    send_client(3, m);
    env.drain();
    expected = m.copy();
    expected.set("34", "123456");
    alb_log::check(last_out(OUT_EXCHANGE, 3) == expected.build(), $sformatf(
                   "renumbered order: exchange out %s, expected %s",
                   show(
                       last_out(OUT_EXCHANGE, 3)
                   ),
                   show(
                       expected.build()
                   )
                   ));
    env.check_account(3);
    env.check_position(17);
  endtask
endclass

// Off-tick first, then a collar reject on tick, with the reject report's fields
class alb_test_collar_reject extends alb_test;
  function new(alb_env env);
    super.new(env);
  endfunction

  task order_expect(string id, string px, int reason);
    string text;
    send_client(3, new_order(3, id, "ACC3", "ESZ6", "1", "40", px));
    env.drain();
    alb_log::check(env.model.last_reason == reason, $sformatf(
                   "model outcome for %s at %s: reason %0d, test expects %0d",
                   id,
                   px,
                   env.model.last_reason,
                   reason
                   ));
    if (reason == 0) return;
    text = last_out(OUT_CLIENT, 3);
    expect_field(text, "35", "8", id);
    expect_field(text, "39", "8", id);
    expect_field(text, "150", "8", id);
    expect_field(text, "11", id, id);
    expect_field(text, "103", $sformatf("%0d", env.model.reject_code[reason]), id);
    expect_field(text, "58", reason_text(reason), id);
  endtask

  virtual task run();
    bit [31:0] value;
    env.wait_init();
    setup_example();
    order_expect("A91", "6012.30", RSN_OFF_TICK);
    order_expect("A92", "6110.00", RSN_COLLAR);
    order_expect("A93", "6100.00", 0);
    order_expect("A94", "6100.25", RSN_COLLAR);
    order_expect("A95", "5919.75", RSN_COLLAR);
    order_expect("A96", "5920.00", 0);

    // A rewritten per-check code goes into 103
    env.reg_write(REG_REJECT_CODE + 4 * RSN_COLLAR, 42);
    env.model.reject_code[RSN_COLLAR] = 42;
    env.reg_read(REG_REJECT_CODE + 4 * RSN_COLLAR, value);
    alb_log::check(value[7:0] == 42, $sformatf("REJECT_CODE read back %0d", value));
    order_expect("A97", "6200.00", RSN_COLLAR);
    env.check_account(3);
  endtask
endclass

// Zeros beyond the scale are ignored, one nonzero digit is off-tick
class alb_test_trailing_zeros extends alb_test;
  function new(alb_env env);
    super.new(env);
  endfunction

  virtual task run();
    string zeros = "";
    env.wait_init();
    setup_example();
    // PRICE_SCALE + 1 fraction digits: 6012.2500000000 and 6012.2500000001 at scale 9
    for (int i = 0; i < price_scale - 2; i++) zeros = {zeros, "0"};
    send_client(3, new_order(3, "T1", "ACC3", "ESZ6", "1", "40", {"6012.25", zeros, "0"}));
    send_client(3, new_order(3, "T2", "ACC3", "ESZ6", "1", "40", {"6012.25", zeros, "1"}));
    send_client(3, new_order(3, "T3", "ACC3", "ESZ6", "2", "40.00000", "6012.2500"));
    send_client(3, new_order(3, "T4", "ACC3", "ESZ6", "2", "40.00001", "6012.25"));
    send_client(3, new_order(3, "T5", "ACC3", "ESZ6", "2", "40.5", "6012.25"));
    send_client(3, new_order(3, "T6", "ACC3", "ESZ6", "2", "0040", "006012.25"));
    env.drain();
    alb_log::check(
        env.model.counters[CNT_REASON_BASE+RSN_OFF_TICK] == 1 &&
                   env.model.counters[CNT_REASON_BASE+RSN_OFF_LOT] == 2 &&
                   env.model.counters[CNT_FORWARDED] == 3,
        "model disagrees with the test's own outcome of the trailing-zero orders");
    env.check_account(3);
    env.check_position(17);
  endtask
endclass

// Every split offset of one order, with 1 to 4 beats of another session between the parts
class alb_test_split_fields extends alb_test;
  function new(alb_env env);
    super.new(env);
  endfunction

  virtual task run();
    string other = "";
    int other_at = 0;
    int count = 0;
    env.wait_init();
    setup_example(3, 1);
    env.session_write(5, 3, 1, 1);
    env.release_session(5);
    env.driver[0].gap_percent = 10;
    env.exchange_out.ready_percent = 80;
    for (int i = 0; i < 400; i++)
      other = {
        other, new_order(5, $sformatf("B%0d", i), "ACC3", "ESZ6", "2", "1", "6011.50").build()
      };
    begin
      alb_fix_msg probe = new_order(3, "S0", "ACC3", "ESZ6", "1", "1", "6012.25");
      string text = probe.build();
      env.next_seq[DIR_CLIENT][3]--;
      for (int k = 1; k < text.len(); k++) begin
        alb_fix_msg m = new_order(3, $sformatf("S%0d", k), "ACC3", "ESZ6", "1", "1", "6012.25");
        string order = m.build();
        int beats = $urandom_range(4, 1);
        int cut = k < order.len() ? k : order.len() - 1;
        string filler;
        env.driver[0].push_segment(3, order.substr(0, cut - 1), 0);
        if (other_at + 8 * beats > other.len()) other_at = other.len() - 8 * beats;
        filler = other.substr(other_at, other_at + 8 * beats - 1);
        other_at += 8 * beats;
        env.driver[0].push_segment(5, filler, 0);
        env.driver[0].push_segment(3, order.substr(cut, order.len() - 1), 0);
        count++;
        if (count % 32 == 0) env.wait_inputs_idle();
      end
      env.driver[0].push_segment(5, other.substr(other_at, other.len() - 1), 0);
    end
    env.drain();
    env.check_account(3);
    env.check_position(17);
  endtask
endclass

// Framing errors, garbage and bad beats
class alb_test_bad_checksum extends alb_test;
  function new(alb_env env);
    super.new(env);
  endfunction

  task send_raw(string text);
    env.send(DIR_CLIENT, 3, text);
    env.emit(DIR_CLIENT);
  endtask

  // A garbled copy of the next order, then the order itself on the same 34
  task garbled_then_good(string id, alb_fix_msg bad);
    alb_fix_msg good;
    send_raw(bad.build());
    good = new_order(3, id, "ACC3", "ESZ6", "1", "1", "6012.25");
    send_client(3, good);
  endtask

  // 35 ahead of 9, with 9 and 10 still matching the bytes
  function string type_before_length(alb_fix_msg m);
    alb_fix_msg rest = m.copy();
    string body = "";
    string head;
    rest.remove("35");
    foreach (rest.tags[i]) body = {body, rest.tags[i], "=", rest.values[i], string'(SOH)};
    head = {
      "8=FIX.4.4", string'(SOH), "35=", m.get("35"), string'(SOH),
      $sformatf("9=%0d", body.len()), string'(SOH), body
    };
    return {head, $sformatf("10=%03d", checksum(head, head.len())), string'(SOH)};
  endfunction

  // +CASE=<name> runs one case alone
  function bit chosen(string name);
    string only;
    if (!$value$plusargs("CASE=%s", only)) return 1;
    return only == name;
  endfunction

  virtual task run();
    alb_fix_msg m;
    string pad = "";
    env.wait_init();
    setup_example(3, 1);
    env.segment_min[DIR_CLIENT] = 8;
    env.segment_max[DIR_CLIENT] = 96;

    // Bad checksum, then a good order on the same 34
    if (chosen("checksum")) begin
      m = new_order(3, "C1", "ACC3", "ESZ6", "1", "1", "6012.25");
      m.checksum_delta = 1;
      env.next_seq[DIR_CLIENT][3]--;
      garbled_then_good("C1", m);
      env.drain();
      order_read(3, "C1");
    end

    // Body length
    if (chosen("body_length")) begin
      m = new_order(3, "C2", "ACC3", "ESZ6", "1", "1", "6012.25");
      m.body_length_delta = -1;
      env.next_seq[DIR_CLIENT][3]--;
      garbled_then_good("C2", m);
      m = new_order(3, "C3", "ACC3", "ESZ6", "1", "1", "6012.25");
      m.body_length_text = "00000";
      env.next_seq[DIR_CLIENT][3]--;
      garbled_then_good("C3", m);
    end

    // Checksum of two digits
    if (chosen("checksum_digits")) begin
      m = new_order(3, "C4", "ACC3", "ESZ6", "1", "1", "6012.25");
      m.checksum_text = "07";
      env.next_seq[DIR_CLIENT][3]--;
      garbled_then_good("C4", m);
    end

    // Missing and repeated 34, 35 out of place
    if (chosen("header")) begin
      m = new_order(3, "C5", "ACC3", "ESZ6", "1", "1", "6012.25");
      m.remove("34");
      env.next_seq[DIR_CLIENT][3]--;
      garbled_then_good("C5", m);
      m = new_order(3, "C6", "ACC3", "ESZ6", "1", "1", "6012.25");
      m.add("34", "99");
      env.next_seq[DIR_CLIENT][3]--;
      garbled_then_good("C6", m);
      m = new_order(3, "C7", "ACC3", "ESZ6", "1", "1", "6012.25");
      m.tags[0] = "49";
      m.values[0] = "DESK7";
      m.tags[2] = "35";
      m.values[2] = "D";
      env.next_seq[DIR_CLIENT][3]--;
      garbled_then_good("C7", m);
    end

    // 35 ahead of 9, and a second 35 in the body
    if (chosen("header_order")) begin
      m = new_order(3, "C17", "ACC3", "ESZ6", "1", "1", "6012.25");
      env.next_seq[DIR_CLIENT][3]--;
      send_raw(type_before_length(m));
      send_client(3, new_order(3, "C17", "ACC3", "ESZ6", "1", "1", "6012.25"));
      m = new_order(3, "C18", "ACC3", "ESZ6", "1", "1", "6012.25");
      m.add("35", "D");
      env.next_seq[DIR_CLIENT][3]--;
      garbled_then_good("C18", m);
    end

    // Bad tags and an empty value
    if (chosen("bad_tag")) begin
      m = new_order(3, "C8", "ACC3", "ESZ6", "1", "1", "6012.25");
      m.add("58x", "text");
      env.next_seq[DIR_CLIENT][3]--;
      garbled_then_good("C8", m);
      m = new_order(3, "C9", "ACC3", "ESZ6", "1", "1", "6012.25");
      m.add("123456", "text");
      env.next_seq[DIR_CLIENT][3]--;
      garbled_then_good("C9", m);
      m = new_order(3, "C10", "ACC3", "ESZ6", "1", "1", "6012.25");
      m.add("58", "");
      env.next_seq[DIR_CLIENT][3]--;
      garbled_then_good("C10", m);
    end

    // Garbage between messages, each piece ending a field
    if (chosen("garbage")) begin
      send_raw({"garbage", string'(SOH), "58=loose", string'(SOH), "=x", string'(SOH)});
      send_client(3, new_order(3, "C11", "ACC3", "ESZ6", "1", "1", "6012.25"));
      send_raw({"8=FIX.4.2", string'(SOH), "9=5", string'(SOH)});
      send_client(3, new_order(3, "C12", "ACC3", "ESZ6", "1", "1", "6012.25"));
    end

    // A message cut short by a new tag-8 field
    if (chosen("inner_tag8")) begin
      m = new_order(3, "C13", "ACC3", "ESZ6", "1", "1", "6012.25");
      env.next_seq[DIR_CLIENT][3]--;
      m.omit_checksum = 1;
      send_raw(m.build());
      send_client(3, new_order(3, "C13", "ACC3", "ESZ6", "1", "1", "6012.25"));
    end

    // Over-long message, then the rest is discarded up to the next order
    for (int i = 0; i < 1100; i++) pad = {pad, string'(8'(65 + i % 26))};
    if (chosen("overlong")) begin
      m = new_order(3, "C14", "ACC3", "ESZ6", "1", "1", "6012.25");
      m.add("58", pad);
      env.next_seq[DIR_CLIENT][3]--;
      garbled_then_good("C14", m);
    end

    // Exactly 1,024 bytes passes
    if (chosen("exact_1024")) begin
      m = new_order(3, "C15", "ACC3", "ESZ6", "1", "1", "6012.25");
      m.add("58", "x");
      for (int i = 0; i < 3; i++) begin
        int length = m.build().len();
        int want = m.get("58").len() + 1024 - length;
        m.set("58", pad.substr(0, want - 1));
      end
      alb_log::check(m.build().len() == 1024, $sformatf(
                     "1,024-byte case built %0d bytes", m.build().len()));
      send_client(3, m);
      env.drain();
    end

    // Bad beats between messages
    if (chosen("bad_beats")) begin
      env.driver[0].push_beat(64'h0101010101010101, 8'h00, 1, 3);
      env.driver[0].push_beat(64'h0101010101010101, 8'h05, 1, 3);
      env.driver[0].push_beat(64'h0101010101010101, 8'h0f, 0, 3);
      if (sessions < 64) env.driver[0].push_beat(64'h0101010101010101, 8'hff, 1, sessions);
      send_client(3, new_order(3, "C16", "ACC3", "ESZ6", "1", "1", "6012.25"));
    end
    // Exchange in: a report with a bad checksum, garbage and a bad beat, then a good report
    if (chosen("exchange_side")) begin
      alb_fix_msg report = env.execution(3, "C1", "", "0", "0", "ESZ6", "1", 1);
      report.checksum_delta = 3;
      env.next_seq[DIR_EXCHANGE][3]--;
      env.send(DIR_EXCHANGE, 3, report.build());
      env.send(DIR_EXCHANGE, 3, {"junk=1", string'(SOH)});
      env.emit(DIR_EXCHANGE);
      env.driver[1].push_beat(64'h0101010101010101, 8'h03, 0, 3);
      env.send_exchange(3, env.execution(3, "C1", "", "0", "0", "ESZ6", "1", 1));
    end

    // Exchange in: 35 ahead of 9 and a second 35, each followed by a good report
    if (chosen("exchange_header_order")) begin
      alb_fix_msg report = env.execution(3, "C1", "", "0", "0", "ESZ6", "1", 1);
      env.next_seq[DIR_EXCHANGE][3]--;
      env.send(DIR_EXCHANGE, 3, type_before_length(report));
      env.emit(DIR_EXCHANGE);
      env.send_exchange(3, env.execution(3, "C1", "", "0", "0", "ESZ6", "1", 1));
      report = env.execution(3, "C1", "", "0", "0", "ESZ6", "1", 1);
      report.add("35", "8");
      env.next_seq[DIR_EXCHANGE][3]--;
      env.send_exchange(3, report);
      env.send_exchange(3, env.execution(3, "C1", "", "0", "0", "ESZ6", "1", 1));
    end
    env.drain();
    env.check_account(3);
    env.check_position(17);
  endtask
endclass

// Checks of the testbench's own converter, framing and editing against the specification's examples
class alb_test_tb_selftest extends alb_test;
  function new(alb_env env);
    super.new(env);
  endfunction

  function void number_case(string text, bit bad, bit off_scale, s192_t value);
    num_t n = convert_number(text, NUM_PRICE, 9);
    alb_log::check(n.bad == bad && n.off_scale == off_scale && (bad || n.value == value), $sformatf(
                   "convert %s: bad %0d off %0d value %0d", text, n.bad, n.off_scale, n.value));
  endfunction

  function alb_rx_msg parse_one(string text);
    alb_parser p = new(DIR_CLIENT, 64);
    foreach (text[i]) p.push_byte(1, text[i], 0);
    return p.done.size() == 1 ? p.done[0] : null;
  endfunction

  // Adds a client message to the ideal schedule, forwarded with its beats or, with none, rejected
  function void ideal_message(alb_ideal ideal, int session, longint last_beat, longint decided,
                              int beats);
    int index = ideal.add(session, last_beat, decided);
    ideal.forwarded[index] = beats > 0;
    ideal.beats[index] = beats;
  endfunction

  function void ideal_host(alb_ideal ideal, int session, longint port_beats[$]);
    foreach (port_beats[k]) ideal.host_beat(port_beats[k]);
    ideal.host_message(session, port_beats[0], port_beats[port_beats.size()-1]);
  endfunction

  // A message framed around the fields given, with a padding field of the length given last
  function string framed(string fields[$], int padding);
    string body = "";
    string pad = "";
    for (int i = 0; i < padding; i++) pad = {pad, "x"};
    fields.push_back({"58=", pad});
    foreach (fields[i]) body = {body, fields[i], string'(SOH)};
    return frame_message({"8=FIX.4.4", string'(SOH), "9=0", string'(SOH), body, "10=000",
                          string'(SOH)});
  endfunction

  function void beats_case(string name, string stored, longint unsigned number, int want);
    alb_ideal ideal = new(IDEAL_ALLOWANCE);
    int beats = ideal.edited_beats(stored, renumber_message(stored, number));
    alb_log::check(beats == want, $sformatf(
                   "ideal schedule, %s: %0d bytes stored, %0d beats, expected %0d", name,
                   stored.len(), beats, want));
  endfunction

  function void ideal_case(string name, alb_ideal ideal, longint want[$]);
    string seen = "";
    int k = 0;
    bit same = 1;
    ideal.run();
    foreach (ideal.first[i]) begin
      if (!ideal.forwarded[i]) continue;
      seen = {seen, $sformatf(" %0d", ideal.first[i])};
      if (k >= want.size() || ideal.first[i] != want[k]) same = 0;
      k++;
    end
    alb_log::check(same && k == want.size(), $sformatf(
                   "ideal schedule, %s: first beats%s, expected %p", name, seen, want));
  endfunction

  function void waiting_case(string name, alb_ideal ideal, int index, longint done[$], int want);
    int most = ideal.most_waiting(index, done);
    alb_log::check(most == want, $sformatf(
                   "ideal schedule, %s: %0d messages waiting at most, expected %0d", name, most,
                   want));
  endfunction

  virtual task run();
    alb_fix_msg m;
    alb_fix_msg renumbered;
    alb_rx_msg rx;
    alb_ideal ideal;
    num_t q;
    number_case("6012.25", 0, 0, 64'd6012250000000);
    number_case("6012.2500000000", 0, 0, 64'd6012250000000);
    number_case("6012.2500000001", 0, 1, 64'd6012250000000);
    number_case("-0.5", 0, 0, -64'sd500000000);
    number_case("-0", 0, 0, 0);
    number_case("1.2.3", 1, 0, 0);
    number_case("12-", 1, 0, 0);
    number_case("1e3", 1, 0, 0);
    number_case("999999999.999999999", 0, 0, 64'd999999999999999999);
    number_case("1000000000", 1, 0, 0);
    number_case("", 1, 0, 0);
    number_case("-", 1, 0, 0);
    q = convert_number("28147497671.0656", NUM_QTY, 9);
    alb_log::check(q.bad, "quantity of 2^48 units is bad");
    q = convert_number("28147497671.0655", NUM_QTY, 9);
    alb_log::check(!q.bad && q.value == (s192_t'(1) << 48) - 1, "largest quantity");
    q = convert_number("4294967296", NUM_INT, 9);
    alb_log::check(q.bad, "integer of 2^32 is bad");

    // Framing
    m  = new_order(3, "A91", "ACC3", "ESZ6", "1", "40", "6012.25");
    rx = parse_one(m.build());
    alb_log::check(rx != null && !rx.garbled && rx.value(44) == "6012.25", "good message parsed");
    m.checksum_delta = 1;
    rx = parse_one(m.build());
    alb_log::check(rx != null && rx.garbled, "bad checksum garbles");
    m.checksum_delta = 0;
    m.body_length_delta = 1;
    rx = parse_one(m.build());
    alb_log::check(rx != null && rx.garbled, "bad body length garbles");

    // Editing: the example with 34=812 renumbered to 1
    m = new_order(3, "A91", "ACC3", "ESZ6", "1", "40", "6012.25");
    m.set("34", "812");
    renumbered = m.copy();
    renumbered.set("34", "1");
    alb_log::check(renumber_message(m.build(), 1) == renumbered.build(), $sformatf(
                   "renumber: %s", show(renumber_message(m.build(), 1))));
    // BodyLength counted by hand: 78 bytes from 35=D to the SOH after 44=6012.25
    alb_log::check(find_text(m.build(), {string'(SOH), "9=78", string'(SOH)}) > 0, $sformatf(
                   "example BodyLength: %s", show(m.build())));

    // Ideal schedule: the specification's 400-byte order and its follower
    ideal = new(IDEAL_ALLOWANCE);
    ideal_message(ideal, 1, 17, 41, 51);
    ideal_message(ideal, 1, 30, 54, 13);
    ideal_case("a follower behind a long order", ideal, '{41, 92});

    // X cuts in once the long order's key passes its due cycle, then waits while the long
    // order keeps room for its follower, and on a tie the message that sent last goes on
    ideal = new(IDEAL_ALLOWANCE);
    ideal_message(ideal, 1, 50, 80, 40);
    ideal_message(ideal, 2, 60, 90, 0);
    ideal_message(ideal, 2, 70, 97, 13);
    ideal_message(ideal, 1, 95, 118, 13);
    ideal_case("a cut-in against a follower's due cycle", ideal, '{80, 97, 133});

    // A rejected follower counts until its decision, and a new head of the same session starts
    // ahead of a started message of another session
    ideal = new(IDEAL_ALLOWANCE);
    ideal_message(ideal, 3, 200, 224, 40);
    ideal_message(ideal, 3, 205, 229, 0);
    ideal_message(ideal, 4, 230, 250, 13);
    ideal_message(ideal, 3, 240, 264, 13);
    ideal_case("a rejected follower", ideal, '{224, 255, 265});

    // A host beat on exchange out takes the ideal's cycle four before it
    ideal = new(IDEAL_ALLOWANCE);
    ideal_message(ideal, 5, 300, 320, 4);
    for (longint cycle = 325; cycle < 328; cycle++) ideal.host_beat(cycle);
    ideal_message(ideal, 6, 301, 322, 2);
    ideal_case("cycles taken by a host message", ideal, '{320, 324});

    // An order waits for the last beat of a host message of its session that started on the
    // port by its T + 4, and not for one that started a cycle later
    ideal = new(IDEAL_ALLOWANCE);
    ideal_message(ideal, 5, 326, 328, 2);
    ideal_message(ideal, 7, 328, 329, 2);
    ideal_host(ideal, 5, '{330, 331, 340, 341});
    ideal_host(ideal, 7, '{333, 345});
    ideal_case("an order behind a host message of its session", ideal, '{338, 330});

    // Messages waiting for exchange out. A message joins at T + 1 and stays through its last
    // beat at the port, a rejected one leaves in its decision cycle, and one never seen stays.
    ideal = new(IDEAL_ALLOWANCE);
    ideal_message(ideal, 1, 180, 200, 10);
    ideal_message(ideal, 2, 190, 201, 0);
    ideal_message(ideal, 3, 199, 215, 2);
    ideal_message(ideal, 5, 200, 220, 13);
    ideal_message(ideal, 6, 201, 221, 13);
    ideal_message(ideal, 4, 290, 300, 2);
    ideal_message(ideal, 7, 300, 320, 13);
    waiting_case("around a rejected message", ideal, 3, '{260, -1, 201, 240, -1, 301, 330}, 3);
    waiting_case("around a message never seen", ideal, 6, '{260, -1, 201, 240, -1, 301, 330}, 3);

    // Edited beats: the 9 and a ten-digit 34 of a 117-byte order gain 1 and 9 bytes, a 34
    // whose 3 digits start at byte 30 becomes 5 digits, and a 130-byte order whose 10 starts at
    // byte 126 costs its stored beats alone
    beats_case("ten-digit 34", framed('{"35=D", "34=5", "49=DESK7", "56=XCHG", "11=A1"}, 58),
               1000000000, 18);
    beats_case("34 across a line", framed('{"35=D", "49=DS7", "34=123", "56=XCHG", "11=B2"}, 43),
               10000, 14);
    beats_case("10 at the end of a line",
               framed('{"35=D", "34=7", "49=DESK7", "56=XCHG", "11=C3"}, 70), 8, 17);
  endtask
endclass

// Notional of single orders over a range of magnitudes, read back after each one
class alb_test_notional_values extends alb_test;
  function new(alb_env env);
    super.new(env);
  endfunction

  virtual task run();
    string quantities[] = '{"1", "2", "40", "0.0001", "12345.6789", "999999", "3", "65536"};
    string prices[] = '{"6012.25", "0.0001", "99999999.75", "1", "-12.5", "4294967.2961"};
    bit [31:0] data[16];
    int n = 0;
    env.wait_init();
    env.instrument_write(2, price("0.0001"), quantity("0.0001"), 50, 0, price("100"), quantity(
                         "10000000"), quantity("100000000"));
    env.key_add(HT_SYMBOL, "WIDE", 2);
    env.key_add(HT_ACCOUNT, "ACC9", 9);
    env.account_write(9, huge(), huge());
    env.session_write(1, 3, 1, 1);
    env.release_session(1);
    foreach (quantities[q]) begin
      foreach (prices[p]) begin
        string id = $sformatf("V%0d", n++);
        send_client(1, new_order(1, id, "ACC9", "WIDE", q % 2 ? "2" : "1", quantities[q], prices[p]
                    ));
        env.drain(20);
        env.check_account(9);
        env.check_position(2);
        string_words(id, 5, data, 0);
        env.command_expect(CMD_ORDER_END, 1, data, 5, CST_OK, {"order end ", id});
        env.model.end_order(env.model.find_order(1, id));
        env.check_account(9);
      end
    end
  endtask
endclass

// ClOrdIDs of ops that follow each other closely
class alb_test_duplicate_in_flight extends alb_test;
  function new(alb_env env);
    super.new(env);
  endfunction

  virtual task run();
    env.wait_init();
    setup_example(3, 1);
    env.segment_min[DIR_CLIENT] = 512;
    env.segment_max[DIR_CLIENT] = 512;

    // A rejected D inserts nothing, so the same ClOrdID right behind it passes
    env.send(DIR_CLIENT, 3, new_order(3, "D1", "ACC3", "ESZ6", "1", "1", "6012.30").build());
    env.send(DIR_CLIENT, 3, new_order(3, "D1", "ACC3", "ESZ6", "1", "1", "6012.25").build());
    // An accepted D in flight makes the next one a duplicate
    env.send(DIR_CLIENT, 3, new_order(3, "D2", "ACC3", "ESZ6", "1", "1", "6012.25").build());
    env.send(DIR_CLIENT, 3, new_order(3, "D2", "ACC3", "ESZ6", "2", "1", "6012.25").build());
    // A G whose own ClOrdID was just rejected is judged on its target
    env.send(DIR_CLIENT, 3, new_order(3, "D3", "ACC3", "ESZ6", "1", "1", "6012.30").build());
    env.send(DIR_CLIENT, 3, replace(3, "D3", "D1", "ACC3", "ESZ6", "1", "2", "6012.25").build());
    env.send(DIR_CLIENT, 3, new_order(3, "D4", "ACC3", "ESZ6", "1", "1", "6012.30").build());
    env.send(DIR_CLIENT, 3, replace(3, "D4", "NONE", "ACC3", "ESZ6", "1", "2", "6012.25").build());
    env.emit(DIR_CLIENT);
    env.drain();
    alb_log::check(
        env.model.counters[CNT_FORWARDED] == 3 &&
                   env.model.counters[CNT_REASON_BASE+RSN_DUPLICATE] == 1 &&
                   env.model.counters[CNT_REASON_BASE+RSN_UNKNOWN_TARGET] == 1,
        "model disagrees with the test's own outcome of the in-flight ClOrdIDs");
    env.check_account(3);
    env.check_position(17);
  endtask
endclass

// Every way a message can be malformed, on both inputs
class alb_test_malformed extends alb_test;
  function new(alb_env env);
    super.new(env);
  endfunction

  function alb_fix_msg order(string id);
    return new_order(3, id, "ACC3", "ESZ6", "1", "1", "6012.25");
  endfunction

  virtual task run();
    alb_fix_msg m;
    env.wait_init();
    setup_example(3, 1);
    env.session_write(3, 2, 0, 1);

    m = order("M1");
    m.remove("54");
    send_client(3, m);
    m = order("M2");
    m.set("54", "12");
    send_client(3, m);
    m = order("M3");
    m.set("1", "ACCOUNT-NAME-17CH");
    send_client(3, m);
    m = order("M4");
    m.add("38", "2");
    send_client(3, m);
    m = order("M5");
    m.set("44", "12-");
    send_client(3, m);
    m = order("M6");
    m.remove("44");
    send_client(3, m);
    m = order("M7");
    m.remove("44");
    m.set("40", "1");
    send_client(3, m);
    m = order("M8");
    m.set("40", "1");
    m.remove("54");
    send_client(3, m);
    // A bad number that a D does not need leaves it well formed
    m = order("M9");
    m.add("31", "1..5");
    send_client(3, m);
    m = order("M10");
    m.add("43", "YY");
    send_client(3, m);
    send_client(3, order("M11"));
    m = replace(3, "M12", "M11", "ACC3", "ESZ6", "1", "2", "6012.25");
    m.remove("41");
    send_client(3, m);
    m = replace(3, "M13", "M11", "ACC3", "ESZ6", "1", "2", "6012.25");
    m.remove("38");
    send_client(3, m);
    m = cancel(3, "M14", "M11", "ESZ6", "1");
    m.remove("55");
    send_client(3, m);
    m = cancel(3, "M15", "M11", "ESZ6", "1");
    m.add("11", "M15");
    send_client(3, m);
    env.drain();

    // Malformed reports are forwarded and counted without touching exposure
    m = env.execution(3, "M11", "", "F", "1", "ESZ6", "1", 0);
    m.add("31", "6012.25");
    send_report(m, "39");
    m = env.execution(3, "M11", "", "F", "1", "ESZ6", "1", 0);
    m.add("32", "1");
    env.send_exchange(3, m);
    m = env.execution(3, "M11", "", "4", "4", "ESZ6", "1", 0);
    m.set("151", "-1");
    env.send_exchange(3, m);
    m = env.report_header(3);
    m.set("35", "9");
    m.add("11", "M16");
    m.add("41", "M11");
    m.add("39", "0");
    env.send_exchange(3, m);
    env.drain();
    env.check_account(3);
    env.check_position(17);
    alb_log::check(env.model.counters[CNT_MALFORMED_REPORT] == 4, $sformatf(
                   "model counted %0d malformed reports, the test sent 4",
                   env.model.counters[CNT_MALFORMED_REPORT]
                   ));

    // A SequenceReset with a bad 36 stops the session and leaves the expected number
    m = header(DIR_CLIENT, 3, "4");
    m.add("36", "5x");
    send_client(3, m);
    env.drain();
    env.release_session(3);
    send_client(3, order("M17"));
    env.drain();
    env.check_account(3);
  endtask

  // The report without one field
  task send_report(alb_fix_msg m, string tag);
    m.remove(tag);
    env.send_exchange(3, m);
  endtask
endclass

// The open-order table filled by host inserts, then by one order
class alb_test_table_full extends alb_test;
  function new(alb_env env);
    super.new(env);
  endfunction

  virtual task run();
    bit [31:0] data[16];
    env.wait_init();
    setup_example(3, 1);
    for (int n = 0; n < env.orders - 1; n++)
      env.order_insert(3, $sformatf("H%0d", n), 3, 17, "1", price("6012.25"), quantity("1"));
    env.check_account(3);
    // An off-tick order just ahead of the last free entry takes nothing from it
    send_client(3, new_order(3, "TICK", "ACC3", "ESZ6", "1", "1", "6012.30"));
    send_client(3, new_order(3, "LAST", "ACC3", "ESZ6", "1", "1", "6012.25"));
    send_client(3, new_order(3, "OVER", "ACC3", "ESZ6", "1", "1", "6012.25"));
    env.drain();
    env.order_insert(3, "EXTRA", 3, 17, "1", price("6012.25"), quantity("1"));
    string_words("H0", 5, data, 0);
    env.command_expect(CMD_ORDER_END, 3, data, 5, CST_OK, "order end H0");
    env.model.end_order(env.model.find_order(3, "H0"));
    send_client(3, new_order(3, "AGAIN", "ACC3", "ESZ6", "1", "1", "6012.25"));
    env.drain();
    alb_log::check(
        env.model.counters[CNT_TABLE_FULL] == 2 && env.model.order_table.num() == env.orders,
        "model disagrees with the test's own count of table entries");
    env.check_account(3);
    env.check_position(17);
  endtask
endclass
