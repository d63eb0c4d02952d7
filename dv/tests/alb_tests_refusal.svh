// Ends of refused order entries

// Every refusal in the op log decided within 24 cycles of its last beat
function automatic void check_refusal_latency(alb_env env, string test);
  int count = 0;
  foreach (env.op_log[k]) begin
    alb_rx_msg m = env.op_log[k];
    if (m.dir != DIR_EXCHANGE || !(m.value(35) == "3" || m.value(35) == "j")) continue;
    count++;
    alb_log::check(m.decided >= 0 && m.decided - m.cycle <= 24, $sformatf(
                   "refusal of session %0d, 34=%s: last beat at %0d, decision at %0d, over 24 cycles",
                   m.session, m.value(34), m.cycle, m.decided));
  end
  $display("%s: %0d refusals checked for decision latency", test, count);
  alb_log::check(count > 0, "no refusal in the op log");
endfunction

// A refusal ends the entry that the named D or G inserted, in its own place in completion order.
// Each case checks exposure and order reads against the model, and the model against the rule.
class alb_test_refusal_end extends alb_test_refseq_translation;
  string name = "refusal_end";

  function new(alb_env env);
    super.new(env);
    s = 5;
  endfunction

  function alb_fix_msg refusal(string msg_type, longint unsigned number);
    alb_fix_msg m = header(DIR_EXCHANGE, s, msg_type);
    m.add("45", number_text(number));
    if (msg_type == "3") begin
      m.add("373", "5");
    end else begin
      m.add("372", "D");
      m.add("380", "3");
    end
    return m;
  endfunction

  function alb_fix_msg order(string id, string qty, string px = "6012.25");
    return new_order(s, id, "ACC3", "ESZ6", "1", qty, px);
  endfunction

  task exchange(alb_fix_msg m);
    env.send_exchange(s, m);
    env.drain();
  endtask

  // Newest op of the session from one direction with the given 34
  function alb_rx_msg find_op(int dir, string seq);
    for (int k = env.op_log.size() - 1; k >= 0; k--)
      if (env.op_log[k].dir == dir && env.op_log[k].session == s &&
          env.op_log[k].value(34) == seq)
        return env.op_log[k];
    return null;
  endfunction

  // The model's entry of id against the rule: open or ended, and the client 34 that inserted it
  function void expect_entry(string id, bit open, string origin, string what);
    alb_order entry = env.model.find_order(s, id);
    string seen = entry == null ? "ended" : (entry.origin_valid ? $sformatf(
        "open, inserted by 34=%0d", entry.origin_seq) : "open, inserted by the host");
    string wanted = !open ? "ended" : (origin == "" ? "open, inserted by the host" :
        {"open, inserted by 34=", origin});
    alb_log::check(seen == wanted, $sformatf("model after %s: %s %s, expected %s", what, id,
                                             seen, wanted));
  endfunction

  task check_case(string what);
    $display("%s: %s", name, what);
    check_exposure();
  endtask

  // Sends a refusal and a client D at once, the D's last beat offset cycles after the refusal's
  // (before it when negative), and checks their decisions keep that order
  task race(alb_fix_msg refused, alb_fix_msg again, int offset);
    string refused_text = refused.build();
    string again_text = again.build();
    int refused_beats = (refused_text.len() + 7) / 8;
    int again_beats = (again_text.len() + 7) / 8;
    int lead = offset + refused_beats - again_beats;
    int refused_idle = 10 + (lead < 0 ? -lead : 0);
    alb_rx_msg refused_op;
    alb_rx_msg again_op;
    env.wait_inputs_idle();
    env.driver[1].push_segment(s, refused_text, refused_idle);
    env.driver[0].push_segment(s, again_text, refused_idle + lead);
    env.drain();
    refused_op = find_op(DIR_EXCHANGE, refused.get("34"));
    again_op = find_op(DIR_CLIENT, again.get("34"));
    if (refused_op == null || again_op == null) begin
      alb_log::check(0, $sformatf("race at offset %0d: an op is missing from the log", offset));
      return;
    end
    $display("%s: race at offset %0d, refusal last beat %0d decision %0d, D last beat %0d decision %0d",
             name, offset, refused_op.cycle, refused_op.decided, again_op.cycle, again_op.decided);
    alb_log::check(again_op.cycle - refused_op.cycle == offset, $sformatf(
                   "race at offset %0d: the D ended %0d cycles after the refusal", offset,
                   again_op.cycle - refused_op.cycle));
    alb_log::check(refused_op.decided >= 0 && again_op.decided >= 0 &&
                       (offset > 0) == (refused_op.decided < again_op.decided), $sformatf(
                   "race at offset %0d: refusal decided at %0d, D at %0d, not in completion order",
                   offset, refused_op.decided, again_op.decided));
  endtask

  virtual task run();
    longint unsigned number;
    longint unsigned target_number;
    longint unsigned other_number;
    longint duplicates;
    int offsets[] = '{1, 2, 3, 4, 8, -2};
    alb_fix_msg m;
    alb_fix_msg refused;
    alb_fix_msg again;
    // Every failure gets its own line, for the known-issues list
    alb_log::quiet_after = 1_000_000;
    env.keep_ops = 1;
    env.wait_init();
    setup_example(s, 300);

    // A D with the refused ClOrdID, ending just after the refusal, is checked on its own. One
    // that ends before the refusal is a duplicate, and the refusal then ends the first order.
    foreach (offsets[k]) begin
      string id = $sformatf("R%0d", k);
      ids.push_back(id);
      forward_client(order(id, "10"), number);
      refused = refusal(k % 2 ? "3" : "j", number);
      again = order(id, "5", "6012.50");
      duplicates = env.model.counters[CNT_REASON_BASE+RSN_DUPLICATE];
      race(refused, again, offsets[k]);
      if (offsets[k] > 0) begin
        expect_entry(id, 1, again.get("34"), $sformatf("a D %0d cycles after the refusal",
                                                       offsets[k]));
        alb_log::check(env.model.counters[CNT_REASON_BASE+RSN_DUPLICATE] == duplicates,
                       $sformatf("model: the D %0d cycles after the refusal is a duplicate",
                                 offsets[k]));
      end else begin
        expect_entry(id, 0, "", $sformatf("a D %0d cycles before the refusal", -offsets[k]));
        alb_log::check(env.model.counters[CNT_REASON_BASE+RSN_DUPLICATE] == duplicates + 1,
                       $sformatf("model: the D %0d cycles before the refusal is no duplicate",
                                 -offsets[k]));
      end
      check_case($sformatf("D resubmitted %0d cycles after the refusal", offsets[k]));
    end

    // The same one cycle apart, with the last beats of both messages filled to every length
    for (int fill = 0; fill < 16; fill++) begin
      string id = $sformatf("A%0d", fill);
      string text = "";
      ids.push_back(id);
      forward_client(order(id, "10"), number);
      refused = refusal(fill % 2 ? "3" : "j", number);
      for (int k = 0; k < fill / 2; k++) text = {text, "r"};
      refused.add("58", {"x", text});
      again = order(id, "5", "6012.50");
      text = "";
      for (int k = 0; k < fill % 8; k++) text = {text, "d"};
      again.add("58", {"x", text});
      duplicates = env.model.counters[CNT_REASON_BASE+RSN_DUPLICATE];
      race(refused, again, 1);
      expect_entry(id, 1, again.get("34"), "a D one cycle after the refusal");
      alb_log::check(env.model.counters[CNT_REASON_BASE+RSN_DUPLICATE] == duplicates,
                     "model: the D one cycle after the refusal is a duplicate");
      check_case($sformatf("D one cycle after the refusal, fill %0d", fill));
    end

    // An unrelated D one cycle behind a refusal is decided after it
    for (int fill = 0; fill < 8; fill++) begin
      string id = $sformatf("M%0d", fill);
      string text = "";
      ids.push_back(id);
      forward_client(order($sformatf("K%0d", fill), "1"), number);
      ids.push_back($sformatf("K%0d", fill));
      for (int k = 0; k < fill; k++) text = {text, "d"};
      again = order(id, "2");
      again.add("58", {"x", text});
      race(refusal(fill % 2 ? "3" : "j", number), again, 1);
      check_case($sformatf("unrelated D one cycle after a refusal, fill %0d", fill));
    end

    // A G on the refused order one cycle behind the refusal finds no target. One cycle ahead of
    // it the G is accepted, and the refusal then ends only the D's entry.
    ids.push_back("U1");
    ids.push_back("U2");
    forward_client(order("U1", "10"), number);
    again = replace(s, "U2", "U1", "ACC3", "ESZ6", "1", "8", "6012.25");
    duplicates = env.model.counters[CNT_REASON_BASE+RSN_UNKNOWN_TARGET];
    race(refusal("3", number), again, 1);
    expect_entry("U2", 0, "", "a G one cycle after the refusal of its target");
    alb_log::check(env.model.counters[CNT_REASON_BASE+RSN_UNKNOWN_TARGET] == duplicates + 1,
                   "model: the G one cycle after the refusal of its target found it");
    check_case("G one cycle after the refusal of its target");
    ids.push_back("U3");
    ids.push_back("U4");
    forward_client(order("U3", "10"), number);
    again = replace(s, "U4", "U3", "ACC3", "ESZ6", "1", "8", "6012.25");
    race(refusal("j", number), again, -1);
    expect_entry("U3", 0, "", "a G one cycle ahead of the refusal of its target");
    expect_entry("U4", 1, again.get("34"), "a G one cycle ahead of the refusal of its target");
    check_case("G one cycle ahead of the refusal of its target");

    // A refusal that is a sequence gap stops the session and ends nothing. Its replay with the
    // expected 34 ends the entry, although the session is stopped.
    ids.push_back("S1");
    forward_client(order("S1", "10"), number);
    refused = refusal("3", number);
    refused.set("34", number_text(env.next_seq[DIR_EXCHANGE][s]));
    exchange(refused);
    expect_entry("S1", 1, number_text(env.next_seq[DIR_CLIENT][s] - 1), "a refusal that is a gap");
    check_case("refusal with a sequence gap");
    env.next_seq[DIR_EXCHANGE][s]--;
    exchange(refusal("3", number));
    expect_entry("S1", 0, "", "the gap refusal's replay");
    check_case("replay of the gap refusal");
    env.release_session(s);

    // A PossDup refusal below the expected 34 is dropped
    ids.push_back("S2");
    forward_client(order("S2", "10"), number);
    refused = refusal("j", number);
    refused.set("34", number_text(env.next_seq[DIR_EXCHANGE][s] - 2));
    refused.add("43", "Y");
    env.next_seq[DIR_EXCHANGE][s]--;
    exchange(refused);
    expect_entry("S2", 1, number_text(env.next_seq[DIR_CLIENT][s] - 1), "a PossDup refusal");
    check_case("PossDup refusal");

    // A G refused while its replace is pending ends its own entry, and its target keeps the
    // LeavesQty of the 150=E
    ids.push_back("G1");
    ids.push_back("G2");
    forward_client(order("G1", "10"), target_number);
    forward_client(replace(s, "G2", "G1", "ACC3", "ESZ6", "1", "20", "6012.25"), number);
    exchange(env.execution(s, "G2", "G1", "E", "E", "ESZ6", "1", 8));
    check_case("G pending after 150=E");
    exchange(refusal("j", number));
    expect_entry("G2", 0, "", "a refusal of a pending G");
    expect_entry("G1", 1, number_text(env.next_seq[DIR_CLIENT][s] - 2),
                 "a refusal of a pending G");
    check_case("refusal of a pending G");

    // A G refused after 150=5 made it live ends it
    ids.push_back("H1");
    ids.push_back("H2");
    forward_client(order("H1", "10"), target_number);
    forward_client(replace(s, "H2", "H1", "ACC3", "ESZ6", "1", "6", "6012.25"), number);
    exchange(env.execution(s, "H2", "H1", "5", "0", "ESZ6", "1", 6));
    expect_entry("H1", 0, "", "150=5");
    check_case("G live after 150=5");
    exchange(refusal("3", number));
    expect_entry("H2", 0, "", "a refusal of a live G");
    check_case("refusal of a live G");

    // A D refused while a G on it is pending ends alone, and the G keeps its reservation
    ids.push_back("J1");
    ids.push_back("J2");
    forward_client(order("J1", "10"), number);
    forward_client(replace(s, "J2", "J1", "ACC3", "ESZ6", "1", "12", "6012.25"), other_number);
    exchange(refusal("3", number));
    expect_entry("J1", 0, "", "a refusal of a D with a G pending");
    expect_entry("J2", 1, number_text(env.next_seq[DIR_CLIENT][s] - 1),
                 "a refusal of a D with a G pending");
    check_case("refusal of a D with a G pending on it");
    exchange(env.execution(s, "J2", "J1", "5", "0", "ESZ6", "1", 12));
    check_case("150=5 of the G after its target was refused");

    // A 150=4 just ahead of the refusal on exchange in ends the order, and the refusal finds
    // nothing. The other way round the refusal ends it and the 150=4 finds no order.
    ids.push_back("K1");
    ids.push_back("K2");
    forward_client(order("K1", "10"), number);
    env.send(DIR_EXCHANGE, s, env.execution(s, "K1", "", "4", "4", "ESZ6", "1", 0).build());
    env.send(DIR_EXCHANGE, s, refusal("3", number).build());
    env.emit(DIR_EXCHANGE);
    env.drain();
    expect_entry("K1", 0, "", "150=4 and a refusal");
    check_case("150=4 just ahead of a refusal");
    forward_client(order("K2", "10"), number);
    env.send(DIR_EXCHANGE, s, refusal("j", number).build());
    env.send(DIR_EXCHANGE, s, env.execution(s, "K2", "", "4", "4", "ESZ6", "1", 0).build());
    env.emit(DIR_EXCHANGE);
    env.drain();
    expect_entry("K2", 0, "", "a refusal and 150=4");
    check_case("refusal just ahead of a 150=4");

    // After a partial fill the refusal releases what is left, and the fill stays
    ids.push_back("P1");
    forward_client(order("P1", "10"), number);
    m = env.execution(s, "P1", "", "F", "1", "ESZ6", "1", 6);
    m.add("31", "6012.25");
    m.add("32", "4");
    exchange(m);
    check_case("partial fill");
    exchange(refusal("j", number));
    expect_entry("P1", 0, "", "a refusal after a partial fill");
    check_case("refusal after a partial fill");

    // A host ORDER_INSERT of a refused or canceled ClOrdID is never ended by a refusal
    ids.push_back("Z1");
    ids.push_back("Z2");
    forward_client(order("Z1", "10"), number);
    exchange(env.execution(s, "Z1", "", "4", "4", "ESZ6", "1", 0));
    env.order_insert(s, "Z1", 3, 17, "1", price("6012.25"), quantity("3"));
    exchange(refusal("3", number));
    expect_entry("Z1", 1, "", "a refusal of a D whose ClOrdID the host entered again");
    check_case("refusal naming a canceled D, host entry with its ClOrdID");
    forward_client(order("Z2", "10"), number);
    exchange(refusal("3", number));
    env.order_insert(s, "Z2", 3, 17, "1", price("6012.25"), quantity("2"));
    exchange(refusal("j", number));
    expect_entry("Z2", 1, "", "a second refusal of a D whose ClOrdID the host entered again");
    check_case("second refusal of a refused D, host entry with its ClOrdID");

    // A report with a 45 is no refusal: the fill applies to its own 11 and 45 stays
    ids.push_back("Y1");
    ids.push_back("Y2");
    forward_client(order("Y1", "10"), number);
    forward_client(order("Y2", "10"), other_number);
    m = env.execution(s, "Y2", "", "F", "1", "ESZ6", "1", 7);
    m.add("31", "6012.25");
    m.add("32", "3");
    m.add("45", number_text(number));
    exchange(m);
    expect_entry("Y1", 1, number_text(env.next_seq[DIR_CLIENT][s] - 2), "a fill carrying 45");
    expect_entry("Y2", 1, number_text(env.next_seq[DIR_CLIENT][s] - 1), "a fill carrying 45");
    check_case("fill with a 45 naming another D");

    // Two refusals of one D back to back: the first ends it, the second finds it gone
    ids.push_back("B1");
    forward_client(order("B1", "10"), number);
    env.send(DIR_EXCHANGE, s, refusal("3", number).build());
    env.send(DIR_EXCHANGE, s, refusal("j", number).build());
    env.emit(DIR_EXCHANGE);
    env.drain();
    expect_entry("B1", 0, "", "two refusals of one D");
    check_case("two refusals of one D back to back");

    // Two orders with one ClOrdID, the first canceled, refused back to back: only the refusal
    // of the second ends it
    ids.push_back("C1");
    forward_client(order("C1", "3"), number);
    exchange(env.execution(s, "C1", "", "4", "4", "ESZ6", "1", 0));
    forward_client(order("C1", "7"), other_number);
    env.send(DIR_EXCHANGE, s, refusal("j", number).build());
    env.send(DIR_EXCHANGE, s, refusal("3", other_number).build());
    env.emit(DIR_EXCHANGE);
    env.drain();
    expect_entry("C1", 0, "", "refusals of two orders with one ClOrdID");
    check_case("refusals of a canceled order and its successor back to back");

    // A refusal of the target of a live G finds it ended, and the G stays
    ids.push_back("E1");
    ids.push_back("E2");
    forward_client(order("E1", "10"), number);
    forward_client(replace(s, "E2", "E1", "ACC3", "ESZ6", "1", "9", "6012.25"), other_number);
    exchange(env.execution(s, "E2", "E1", "5", "0", "ESZ6", "1", 9));
    exchange(refusal("3", number));
    expect_entry("E2", 1, number_text(env.next_seq[DIR_CLIENT][s] - 1),
                 "a refusal of a replaced D");
    check_case("refusal of the target of a live G");

    // A killed session still takes the refusal's end
    ids.push_back("V1");
    forward_client(order("V1", "10"), number);
    env.set_session_kill(s, 1);
    exchange(refusal("j", number));
    env.set_session_kill(s, 0);
    expect_entry("V1", 0, "", "a refusal on a killed session");
    check_case("refusal on a killed session");

    // After a SequenceReset lowered the client's numbers, a D that repeats the ClOrdID and 34 of
    // a canceled D is left open by a refusal of the first one
    ids.push_back("T1");
    forward_client(order("T1", "4"), number);
    exchange(env.execution(s, "T1", "", "4", "4", "ESZ6", "1", 0));
    m = header(DIR_CLIENT, s, "4");
    m.add("36", number_text(env.next_seq[DIR_CLIENT][s] - 2));
    m.add("123", "N");
    send_client(s, m);
    env.drain();
    env.release_session(s);
    env.next_seq[DIR_CLIENT][s] -= 2;
    again = order("T1", "6");
    forward_client(again, other_number);
    check_case("D repeating ClOrdID and 34 after a SequenceReset");
    exchange(refusal("3", number));
    expect_entry("T1", 1, again.get("34"), "a refusal naming an order with the same ClOrdID and 34");
    check_case("refusal naming an earlier order with the same ClOrdID and 34");

    // The same after a 150=8, with the D one cycle behind the refusal: the refusal is decided
    // first and finds nothing, so the D's order stays open
    ids.push_back("T2");
    forward_client(order("T2", "4"), number);
    exchange(env.execution(s, "T2", "", "8", "8", "ESZ6", "1", 0));
    m = header(DIR_CLIENT, s, "4");
    m.add("36", number_text(env.next_seq[DIR_CLIENT][s] - 2));
    m.add("123", "N");
    send_client(s, m);
    env.drain();
    env.release_session(s);
    env.next_seq[DIR_CLIENT][s] -= 2;
    again = order("T2", "6");
    race(refusal("j", number), again, 1);
    expect_entry("T2", 1, again.get("34"), "a D repeating ClOrdID and 34 just behind a refusal");
    check_case("D repeating ClOrdID and 34 one cycle behind a refusal of the first");

    // A SESSION_WRITE that lowers the client's expected 34 has the same effect
    ids.push_back("W1");
    forward_client(order("W1", "4"), number);
    exchange(env.execution(s, "W1", "", "4", "4", "ESZ6", "1", 0));
    env.next_seq[DIR_CLIENT][s]--;
    env.session_write(s, 1, env.next_seq[DIR_CLIENT][s], 0);
    again = order("W1", "5");
    forward_client(again, other_number);
    exchange(refusal("3", number));
    expect_entry("W1", 1, again.get("34"), "a refusal naming an order with the same ClOrdID and 34");
    check_case("refusal after a SESSION_WRITE lowered the client's 34");

    // The refusal's own 11, 41, 150, 39 and 151 are ignored, also when 11 appears twice
    ids.push_back("F1");
    ids.push_back("F2");
    forward_client(order("F1", "10"), number);
    forward_client(order("F2", "10"), other_number);
    m = refusal("j", number);
    m.add("11", "F2");
    m.add("41", "F2");
    m.add("150", "4");
    m.add("39", "4");
    m.add("151", "0");
    m.add("11", "F2");
    exchange(m);
    expect_entry("F1", 0, "", "a refusal carrying 11, 41 and 150 of another order");
    expect_entry("F2", 1, number_text(env.next_seq[DIR_CLIENT][s] - 1),
                 "a refusal carrying 11, 41 and 150 of another order");
    check_case("refusal carrying the fields of a cancel of another order");

    alb_log::check(env.model.counters[CNT_REFSEQ_MISSES] == 0, $sformatf(
                   "model: counter 28 is %0d, every refusal named a forwarded message",
                   env.model.counters[CNT_REFSEQ_MISSES]));
    check_refusal_latency(env, name);

    // Reset clears the map, so a number sent before it is not found
    forward_client(order("N1", "10"), number);
    env.reset_dut(20);
    env.wait_init();
    setup_example(s, 300);
    exchange(refusal("3", number));
    alb_log::check(env.model.counters[CNT_REFSEQ_MISSES] == 1, $sformatf(
                   "model: counter 28 is %0d after a refusal of a number sent before reset",
                   env.model.counters[CNT_REFSEQ_MISSES]));
    ids = '{"N1"};
    check_case("refusal of a number sent before reset");
  endtask
endclass

// A D reuses the only free order entry while the refusal of the entry's previous order, with the
// same ClOrdID, is decided just behind it. The new order must stay open.
class alb_test_refusal_reuse extends alb_test_refusal_end;
  function new(alb_env env);
    super.new(env);
    name = "refusal_reuse";
  endfunction

  virtual task run();
    longint unsigned number;
    alb_fix_msg again;
    int offsets[] = '{-1, -2, -3, -4, 1};
    // Every failure gets its own line, for the known-issues list
    alb_log::quiet_after = 1_000_000;
    env.keep_ops = 1;
    env.wait_init();
    setup_example(s, 500);
    ids.push_back("Q1");
    for (int n = 0; n < env.orders - 1; n++)
      env.order_insert(s, $sformatf("H%0d", n), 3, 17, "1", price("6012.25"), quantity("1"));
    check_case("table one entry short of full");
    foreach (offsets[k]) begin
      forward_client(order("Q1", "4"), number);
      alb_log::check(env.model.order_table.num() == env.orders,
                     "model: the D did not take the last free entry");
      exchange(env.execution(s, "Q1", "", "8", "8", "ESZ6", "1", 0));
      expect_entry("Q1", 0, "", "150=8");
      again = order("Q1", "6", "6012.50");
      race(refusal(k % 2 ? "3" : "j", number), again, offsets[k]);
      expect_entry("Q1", 1, again.get("34"), $sformatf(
                   "a D taking the freed entry %0d cycles after the refusal of its ClOrdID",
                   offsets[k]));
      check_case($sformatf("D in the freed entry, its last beat %0d cycles after the refusal's",
                           offsets[k]));
      exchange(env.execution(s, "Q1", "", "4", "4", "ESZ6", "1", 0));
    end
    check_refusal_latency(env, name);
  endtask
endclass

// The target load with a share of the cancels replaced by refusals of the same orders. Decision
// latency is checked, and first-byte latency is left to the throughput tests.
class alb_test_refusal_load extends alb_test_throughput;
  function new(alb_env env);
    super.new(env);
    refusal_percent = 30;
    check_first_byte = 0;
  endfunction

  virtual task run();
    int refusals = 0;
    alb_log::quiet_after = 1_000_000;
    env.keep_ops = 1;
    super.run();
    foreach (env.op_log[k])
      if (env.op_log[k].dir == DIR_EXCHANGE && (env.op_log[k].value(35) == "3" || env.op_log[k].value(35) == "j"))
        refusals++;
    $display("refusal_load: %0d refusals, %0d entries ended by them", refusals,
             env.model.cover_count.exists("refusal ends an open entry") ?
             env.model.cover_count["refusal ends an open entry"] : 0);
    alb_log::check(refusals > 0 && env.model.cover_count.exists("refusal ends an open entry") &&
                   env.model.cover_count["refusal ends an open entry"] == refusals,
                   "model: not every refusal ended the order it named");
    check_refusal_latency(env, "refusal_load");
    env.check_account(7);
    env.check_position(9);
    for (int s = 0; s < 2; s++)
      for (int n = 0; n < per_session; n++) order_read(s, $sformatf("L%0d_%0d", s, n));
  endtask
endclass

// A refusal that the hold buffer abandons ends nothing, and its replay after the release does
class alb_test_refusal_abandoned extends alb_test_pool_exhaustion;
  function new(alb_env env);
    super.new(env);
  endfunction

  virtual task run();
    int s = VICTIM_REPORT;
    int victims[$];
    longint unsigned number;
    alb_fix_msg refused;
    env.wait_init();
    if (sessions < 64) begin
      alb_log::check(0, "refusal_abandoned needs 64 sessions to fill the pool");
      return;
    end
    setup_load(sessions);
    send_client(s, new_order(s, "A63", "ACC3", "ESZ6", "1", "10", "6012.25"));
    env.drain();
    number = env.sb.next_seq[OUT_EXCHANGE][s] - 1;
    env.check_account(3);

    victims = '{s};
    fill_pool(DIR_EXCHANGE, victims);
    env.wait_inputs_idle();
    repeat (200) @(posedge env.ctrl_vif.clk);
    refused = header(DIR_EXCHANGE, s, "3");
    refused.add("45", $sformatf("%0d", number));
    refused.add("373", "5");
    send_victim(DIR_EXCHANGE, s, refused.copy());
    env.drain();
    alb_log::check(env.parser[1].abandoned_count == 1 && env.model.stopped[s] &&
                       env.model.find_order(s, "A63") != null,
                   "model: the refusal was not abandoned, or it ended the order");
    check_stopped();
    env.check_account(3);
    env.check_position(17);
    order_read(s, "A63");

    // The fillers complete; the exchange replays the refusal with its number
    finish_fillers(DIR_EXCHANGE);
    env.drain();
    env.release_session(s);
    env.send_exchange(s, refused);
    env.drain();
    alb_log::check(env.model.find_order(s, "A63") == null,
                   "model: the replayed refusal did not end the order");
    env.check_account(3);
    env.check_position(17);
    order_read(s, "A63");
  endtask
endclass

// A refusal held at issue behind a duplicate D of its ClOrdID, with an order of the refused
// order's account completing just behind the refusal on another session. The open limit lets
// that order pass only once the refusal has released the refused order.
class alb_test_refusal_order extends alb_test_refusal_end;
  int other = 6;

  function new(alb_env env);
    super.new(env);
    name = "refusal_order";
  endfunction

  function alb_rx_msg find_session_op(int dir, int session, string seq);
    for (int k = env.op_log.size() - 1; k >= 0; k--)
      if (env.op_log[k].dir == dir && env.op_log[k].session == session &&
          env.op_log[k].value(34) == seq)
        return env.op_log[k];
    return null;
  endfunction

  // The duplicate ends lead cycles before the refusal and the late order lag cycles after it.
  // The late order's last beat is sent apart, so that both client messages can end this close.
  task race3(alb_fix_msg refused, alb_fix_msg duplicate, alb_fix_msg late, int lead, int lag);
    string refused_text = refused.build();
    string duplicate_text = duplicate.build();
    string late_text = late.build();
    int refused_beats = (refused_text.len() + 7) / 8;
    int duplicate_beats = (duplicate_text.len() + 7) / 8;
    int late_beats = (late_text.len() + 7) / 8;
    int head_bytes = 8 * (late_beats - 1);
    int shift = late_beats - 1 + duplicate_beats + lead - refused_beats;
    int client_idle = 10 + (shift < 0 ? -shift : 0);
    int exchange_idle = 10 + (shift > 0 ? shift : 0);
    alb_rx_msg refused_op;
    alb_rx_msg duplicate_op;
    alb_rx_msg late_op;

    env.wait_inputs_idle();
    env.driver[1].push_segment(s, refused_text, exchange_idle);
    env.driver[0].push_segment(other, late_text.substr(0, head_bytes - 1), client_idle);
    env.driver[0].push_segment(s, duplicate_text, 0);
    env.driver[0].push_segment(other, late_text.substr(head_bytes, late_text.len() - 1),
                               lead + lag - 1);
    env.drain();

    refused_op = find_session_op(DIR_EXCHANGE, s, refused.get("34"));
    duplicate_op = find_session_op(DIR_CLIENT, s, duplicate.get("34"));
    late_op = find_session_op(DIR_CLIENT, other, late.get("34"));
    if (refused_op == null || duplicate_op == null || late_op == null) begin
      alb_log::check(0, $sformatf("%s: an op of the race %0d/%0d is missing from the log", name,
                                  lead, lag));
      return;
    end
    $display("%s: duplicate last beat %0d decision %0d, refusal %0d decision %0d, order %0d decision %0d",
             name, duplicate_op.cycle, duplicate_op.decided, refused_op.cycle, refused_op.decided,
             late_op.cycle, late_op.decided);
    alb_log::check(refused_op.cycle - duplicate_op.cycle == lead &&
                       late_op.cycle - refused_op.cycle == lag, $sformatf(
                   "%s: last beats %0d, %0d and %0d, not %0d and %0d cycles apart", name,
                   duplicate_op.cycle, refused_op.cycle, late_op.cycle, lead, lag));
    alb_log::check(duplicate_op.decided < refused_op.decided &&
                       refused_op.decided < late_op.decided, $sformatf(
                   "%s: duplicate decided at %0d, refusal at %0d, order %0d cycles behind it at %0d, not in completion order",
                   name, duplicate_op.decided, refused_op.decided, lag, late_op.decided));
  endtask

  virtual task run();
    longint unsigned number;
    int leads[] = '{1, 2, 1, 2, 1, 2};
    int lags[] = '{1, 1, 2, 2, 3, 3};
    s192_t refused_notional = env.model.notional(price("6012.25"), quantity("10"), 50);
    s192_t late_notional = env.model.notional(price("6012.25"), quantity("4"), 50);
    alb_log::quiet_after = 1_000_000;
    env.keep_ops = 1;
    env.wait_init();
    setup_example(s, 300);
    env.session_write(other, 3, 1, 1);
    env.release_session(other);

    foreach (leads[k]) begin
      string id = $sformatf("R%0d", k);
      string late_id = $sformatf("L%0d", k);
      alb_fix_msg late;
      ids = '{id};
      forward_client(order(id, "10"), number);

      // One unit short of both orders, so the late order passes only after the release
      env.account_write(3, env.model.open_notional[3] + late_notional - 1, huge());
      late = new_order(other, late_id, "ACC3", "ESZ6", "1", "4", "6012.25");
      race3(refusal(k % 2 ? "3" : "j", number), order(id, "3", "6012.50"), late, leads[k],
            lags[k]);
      expect_entry(id, 0, "", "a refusal behind a duplicate");
      alb_log::check(env.model.find_order(other, late_id) != null, $sformatf(
                     "%s: the order %0d cycles behind the refusal was rejected, its check missed the release of %0d",
                     name, lags[k], refused_notional));
      check_case($sformatf("duplicate %0d cycles ahead of a refusal, order %0d cycles behind",
                           leads[k], lags[k]));
      order_read(other, late_id);

      // The late order ends, so every round starts from an empty account
      env.account_write(3, huge(), huge());
      if (env.model.find_order(other, late_id) != null) begin
        env.send_exchange(other, env.execution(other, late_id, "", "4", "4", "ESZ6", "1", 0));
        env.drain();
      end
      env.check_account(3);
    end
    check_refusal_latency(env, name);
  endtask
endclass

// The exchange pairs the 11 of an order that is refused or rejected in flight with the 41 of an
// open order of another instrument and account. The report falls back to the 41's entry, so
// its leaves and fill notional take that entry's multiplier.
class alb_test_fill_fallback extends alb_test_refusal_end;
  string symbols[3] = '{"ESZ6", "NQH7", "CLF7"};
  int instrument_of[3] = '{17, 21, 33};
  string accounts[3] = '{"ACC3", "ACC4", "ACC5"};
  int account_of[3] = '{3, 4, 5};
  string prices[3] = '{"6012.25", "18000.50", "75.01"};

  function new(alb_env env);
    super.new(env);
    name = "fill_fallback";
  endfunction

  task setup_book();
    setup_example(s, 300);
    env.instrument_write(21, price("0.25"), quantity("1"), 20, 0, price("18000"), quantity(
                         "100000"), quantity("1000000"));
    env.instrument_write(33, price("0.01"), quantity("1"), 1000, 0, price("75"), quantity(
                         "100000"), quantity("1000000"));
    env.key_add(HT_SYMBOL, "NQH7", 21);
    env.key_add(HT_SYMBOL, "CLF7", 33);
    env.key_add(HT_ACCOUNT, "ACC4", 4);
    env.key_add(HT_ACCOUNT, "ACC5", 5);
    env.account_write(4, huge(), huge());
    env.account_write(5, huge(), huge());
  endtask

  // Client D and exchange report, the report's last beat offset cycles after the D's
  task race_report(alb_fix_msg client, alb_fix_msg report, int offset);
    string client_text = client.build();
    string report_text = report.build();
    int lead = offset + (client_text.len() + 7) / 8 - (report_text.len() + 7) / 8;
    env.wait_inputs_idle();
    env.driver[0].push_segment(s, client_text, 10 + (lead < 0 ? -lead : 0));
    env.driver[1].push_segment(s, report_text, 10 + (lead > 0 ? lead : 0));
    env.drain();
  endtask

  // Exchange numbers are taken as a message is built, so build each report when it is sent
  function alb_fix_msg fill(string named_id, string open_id, string symbol, string side,
                            string px, int open_quantity, int last_quantity);
    alb_fix_msg m = env.execution(s, named_id, open_id, "F",
                                  open_quantity == last_quantity ? "2" : "1", symbol, side,
                                  open_quantity - last_quantity);
    m.add("31", px);
    m.add("32", $sformatf("%0d", last_quantity));
    return m;
  endfunction

  // The fewest fields that a refusal and a fill need, so that the fill ends as close behind the
  // refusal as one session's stream allows
  function alb_fix_msg short_refusal(longint unsigned number);
    alb_fix_msg m = new();
    m.add("35", "j");
    m.add("34", $sformatf("%0d", env.next_seq[DIR_EXCHANGE][s]++));
    m.add("45", number_text(number));
    return m;
  endfunction

  function alb_fix_msg short_fill(string named_id, string open_id, string px, int open_quantity,
                                  int last_quantity);
    alb_fix_msg m = new();
    m.add("35", "8");
    m.add("34", $sformatf("%0d", env.next_seq[DIR_EXCHANGE][s]++));
    m.add("11", named_id);
    m.add("41", open_id);
    m.add("150", "F");
    m.add("39", "1");
    m.add("151", $sformatf("%0d", open_quantity - last_quantity));
    m.add("31", px);
    m.add("32", $sformatf("%0d", last_quantity));
    return m;
  endfunction

  task check_all();
    for (int k = 0; k < 3; k++) begin
      env.check_account(account_of[k]);
      env.check_position(instrument_of[k]);
    end
    foreach (ids[k]) order_read(s, ids[k]);
  endtask

  virtual task run();
    int rounds = 24;
    int kinds[3];
    string kind_names[3] = '{"refused in flight", "rejected in flight", "ended before"};
    void'($value$plusargs("MESSAGES=%d", rounds));
    alb_log::quiet_after = 1_000_000;
    env.keep_ops = 1;
    env.wait_init();
    setup_book();

    for (int round = 0; round < rounds; round++) begin
      int kind = round % 3;
      int named = $urandom_range(2);
      int open = (named + 1 + $urandom_range(1)) % 3;
      string named_id = $sformatf("A%0d", round);
      string open_id = $sformatf("B%0d", round);
      string side = $urandom_range(1) ? "1" : "2";
      int open_quantity = $urandom_range(40, 2);
      int last_quantity = $urandom_range(open_quantity, 1);
      longint unsigned number;
      alb_fix_msg named_order;
      ids = '{named_id, open_id};

      forward_client(new_order(s, open_id, accounts[open], symbols[open], side,
                               $sformatf("%0d", open_quantity), prices[open]), number);
      named_order = new_order(s, named_id, accounts[named], symbols[named], "1", "7",
                              prices[named]);

      case (kind)
        // A refusal ends the named order just ahead of the fill
        0: begin
          forward_client(named_order, number);
          if (round % 2) begin
            env.send(DIR_EXCHANGE, s, refusal("3", number).build());
            env.send(DIR_EXCHANGE, s, fill(named_id, open_id, symbols[open], side, prices[open],
                                           open_quantity, last_quantity).build());
          end else begin
            env.send(DIR_EXCHANGE, s, short_refusal(number).build());
            env.send(DIR_EXCHANGE, s, short_fill(named_id, open_id, prices[open], open_quantity,
                                                 last_quantity).build());
          end
          env.emit(DIR_EXCHANGE);
          env.drain();
        end
        // The named D is still in flight when the fill completes, and fails its quantity check
        1: begin
          named_order.set("38", "200000");
          race_report(named_order, fill(named_id, open_id, symbols[open], side, prices[open],
                                        open_quantity, last_quantity), 1 + round % 4);
        end
        default: begin
          forward_client(named_order, number);
          env.send_exchange(s, env.execution(s, named_id, "", "4", "4", symbols[named], "1", 0));
          env.drain();
          env.send_exchange(s, fill(named_id, open_id, symbols[open], side, prices[open],
                                    open_quantity, last_quantity));
          env.drain();
        end
      endcase
      kinds[kind]++;
      alb_log::check(env.model.find_order(s, named_id) == null &&
                         (env.model.find_order(s, open_id) != null) ==
                         (open_quantity != last_quantity), $sformatf(
                     "model after the fill of round %0d (%s): %s %s, %s %s", round,
                     kind_names[kind], named_id, env.model.find_order(s, named_id) == null ?
                     "ended" : "open", open_id, env.model.find_order(s, open_id) == null ?
                     "ended" : "open"));
      $display("%s: round %0d, %s, %s on %s then %0d of %0d filled on %s", name, round,
               kind_names[kind], named_id, symbols[named], last_quantity, open_quantity,
               symbols[open]);
      check_all();

      // The filled order ends and filled notional is cleared, so that each round starts from
      // zero and a fault shows in its own round only
      if (env.model.find_order(s, open_id) != null) begin
        env.send_exchange(s, env.execution(s, open_id, "", "4", "4", symbols[open], side, 0));
        env.drain();
      end
      for (int k = 0; k < 3; k++) begin
        bit [31:0] data[16];
        env.command_expect(CMD_GROSS_CLEAR, account_of[k], data, 0, CST_OK, "gross clear");
        env.model.filled_notional[account_of[k]] = 0;
      end
    end
    check_all();
    alb_log::check(env.model.cover_count.exists("report 150=F by 41") &&
                   env.model.cover_count["report 150=F by 41"] == rounds, $sformatf(
                   "model: %0d of %0d fills fell back to their 41",
                   env.model.cover_count.exists("report 150=F by 41") ?
                   env.model.cover_count["report 150=F by 41"] : 0, rounds));
  endtask
endclass

// A refusal ends only the entry that its own forwarded order inserted, also after the client's
// expected 34 was lowered and a later order repeated session, ClOrdID and 34
class alb_test_refusal_epoch extends alb_test_refusal_end;
  function new(alb_env env);
    super.new(env);
    name = "refusal_epoch";
  endfunction

  // Sets the client's expected 34 back to target, by a SequenceReset or by SESSION_WRITE
  task lower(longint unsigned target, bit by_reset);
    if (by_reset) begin
      alb_fix_msg m = header(DIR_CLIENT, s, "4");
      m.add("36", number_text(target));
      m.add("123", "N");
      send_client(s, m);
      env.drain();
      env.release_session(s);
    end else begin
      env.session_write(s, 1, target, 0);
    end
    env.next_seq[DIR_CLIENT][s] = target;
  endtask

  // First order, its end on exchange in, the expected 34 lowered, a second order repeating
  // the first's ClOrdID and 34, then the exchange's refusal of the first
  task epoch_case(string id, string first_end, bit by_reset, bit replace_first, string what);
    longint unsigned first_number;
    longint unsigned second_number;
    string first_seq;
    string second_seq;
    ids.push_back(id);
    if (replace_first) begin
      string target = {id, "T"};
      ids.push_back(target);
      forward_client(order(target, "10"), first_number);
      first_seq = number_text(env.next_seq[DIR_CLIENT][s]);
      forward_client(replace(s, id, target, "ACC3", "ESZ6", "1", "8", "6012.25"), first_number);
      exchange(env.execution(s, id, target, "5", "0", "ESZ6", "1", 8));
    end else begin
      first_seq = number_text(env.next_seq[DIR_CLIENT][s]);
      forward_client(order(id, "4"), first_number);
    end
    exchange(env.execution(s, id, "", first_end, first_end, "ESZ6", "1", 0));
    expect_entry(id, 0, "", {"150=", first_end, " of the first order"});
    lower(first_seq.atoi(), by_reset);
    second_seq = number_text(env.next_seq[DIR_CLIENT][s]);
    alb_log::check(second_seq == first_seq, $sformatf(
                   "%s: the second order takes 34=%s, the first had %s", name, second_seq,
                   first_seq));
    forward_client(order(id, "6"), second_number);
    check_case({what, ": second order open"});

    exchange(refusal(by_reset ? "3" : "j", first_number));
    expect_entry(id, 1, second_seq, {what, ", refusal of the first order"});
    check_case({what, ": refusal of the first order"});

    // The second order's own refusal ends it
    exchange(refusal(by_reset ? "j" : "3", second_number));
    expect_entry(id, 0, "", {what, ", refusal of the second order"});
    check_case({what, ": refusal of the second order"});
  endtask

  virtual task run();
    alb_log::quiet_after = 1_000_000;
    env.keep_ops = 1;
    env.wait_init();
    setup_example(s, 300);
    epoch_case("E1", "4", 1, 0, "D canceled, SequenceReset");
    epoch_case("E2", "8", 0, 0, "D rejected by the exchange, SESSION_WRITE");
    epoch_case("E3", "C", 1, 0, "D expired, SequenceReset");
    epoch_case("E4", "4", 0, 1, "live G canceled, SESSION_WRITE");
    alb_log::check(env.model.cover_count.exists("refusal of a later order with the same ClOrdID and 34") &&
                   env.model.cover_count["refusal of a later order with the same ClOrdID and 34"] == 4,
                   "model: a refusal of a first order did not find the second in its place");
    check_refusal_latency(env, name);
  endtask
endclass
