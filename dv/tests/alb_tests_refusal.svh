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
