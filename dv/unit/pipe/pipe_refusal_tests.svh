// Refusals that end the entry of the order they name (run with -GREFUSAL_TESTS=1)

function automatic logic [SEQ_TEXT_W-1:0] bcd_text(longint unsigned value);
  logic [SEQ_TEXT_W-1:0] text;
  text = '0;
  for (int digit = 0; digit < SEQ_TEXT_DIGITS; digit++) begin
    text[4*digit+:4] = 4'(value % 10);
    value = value / 10;
  end
  return text;
endfunction

// An exchange 3 or j whose 45 the map looked up. An empty name gives a record
// that found no D or G. The record carries the session's epoch of now.
function automatic message_t refusal(int session, msg_type_e kind, string named,
                                     longint unsigned named_seq);
  message_t m;
  m = message(DIR_EXCHANGE, session, kind);
  m.op.ref_wait = 1'b1;
  if (named != "") begin
    m.ref_record.found_order = 1'b1;
    m.ref_record.cl_ord_id = text20(named);
    for (int way = 0; way < 2; way++) begin
      m.ref_record.cl_ord_id_hash[way] =
          h3_hash(HT_ORDER, 1'(way), KEY_W'({SESSION_W'(session), text20(named)}));
    end
    m.ref_record.seq_text = bcd_text(named_seq);
    m.ref_record.epoch = model.epoch[session];
  end
  return m;
endfunction

function automatic order_key_t order_key(int session, string name);
  return {SESSION_W'(session), text20(name)};
endfunction

function automatic bit open_in_model(int session, string name);
  return model.book.exists(order_key(session, name));
endfunction

// 150=4 on every order of the model's book
task automatic cancel_all();
  foreach (model.book[key]) begin
    message_t m;
    m = report(int'(key[ORDER_KEY_W-1-:SESSION_W]), "", "", "4", 0, 0, 0);
    m.op.cl_ord_id = key[CLORDID_CHARS*8-1:0];
    for (int way = 0; way < 2; way++) begin
      m.op.cl_ord_id_hash[way] = h3_hash(HT_ORDER, 1'(way), KEY_W'(key));
    end
    send(m);
  end
  wait_idle();
endtask

task automatic read_order(int session, string name);
  bit [CMD_DATA_W-1:0] data;
  data = '0;
  data[0+:160] = text20(name);
  command(CMD_ORDER_READ, session, data, rsp);
endtask

task automatic host_insert(int session, string name, int account, int instrument,
                           longint qty, longint price);
  bit [CMD_DATA_W-1:0] data;
  data = '0;
  data[0+:160] = text20(name);
  data[160+:32] = account;
  data[192+:32] = instrument;
  data[224+:8] = "1";
  data[256+:64] = price;
  data[320+:48] = qty;
  command(CMD_ORDER_INSERT, session, data, rsp);
endtask

// Client D on ESZ6 for ACC1; returns its 34
task automatic send_order(int session, string name, longint lots, output int unsigned seq);
  message_t m;
  m = order(session, name, "ACC1", "ESZ6", 1, lots * LOT, ES_PRICE);
  seq = m.num.seq;
  send(m);
endtask

// The refused D ends, and a D with the same 11 that completes after the
// refusal is checked on its own. With both in the same cycle either can go
// first.
task automatic test_refusal_ends_order();
  for (int behind = 0; behind < 4; behind++) begin
    int unsigned seq;
    int unsigned second_seq;
    int unsigned dup_before;
    int unsigned ends_before;
    string name;
    message_t m;
    name = $sformatf("RQ1%0d", behind);
    send_order(0, name, 3, seq);
    wait_idle();
    read_checks(1, 0);
    dup_before = model.counters[CNT_REASON_BASE+RSN_DUP_CL_ORD_ID];
    ends_before = model.refusal_ends;
    m = order(0, name, "ACC1", "ESZ6", 0, 2 * LOT, ES_PRICE);
    second_seq = m.num.seq;
    // An exchange op last leaves round robin to the client direction
    send(message(DIR_EXCHANGE, 0, MT_HEARTBEAT));
    wait_idle();
    // Both wait for the same edge first, so the driver takes them exactly
    // behind cycles apart
    fork
      begin
        @(negedge clk);
        send(refusal(0, MT_SESSION_REJ, name, seq));
      end
      begin
        repeat (behind + 1) @(negedge clk);
        send(m);
      end
    join
    wait_idle();
    if (behind > 0) begin
      check(model.refusal_ends == ends_before + 1, $sformatf("refused D %s was not ended", name));
      check(model.counters[CNT_REASON_BASE+RSN_DUP_CL_ORD_ID] == dup_before, $sformatf(
            "the D %0d cycles behind the refusal of %s was taken for a duplicate", behind, name));
    end
    read_checks(1, 0);
    read_order(0, name);
    // A 35=j ends the second order as well
    send(refusal(0, MT_BUSINESS_REJ, name, second_seq));
    wait_idle();
    check(!open_in_model(0, name), $sformatf("second %s still open", name));
    read_checks(1, 0);
    read_order(0, name);
  end
endtask

// A later order with the same 11 has another 34, so it stays
task automatic test_refusal_other_origin();
  int unsigned first_seq;
  int unsigned second_seq;
  send_order(1, "RQ7", 3, first_seq);
  send(report(1, "RQ7", "", "4", 0, 0, 0));
  wait_idle();
  send_order(1, "RQ7", 7, second_seq);
  wait_idle();
  send(refusal(1, MT_BUSINESS_REJ, "RQ7", first_seq));
  wait_idle();
  check(open_in_model(1, "RQ7"), "RQ7 of 34 other than the refused one ended");
  read_checks(1, 0);
  read_order(1, "RQ7");
  send(refusal(1, MT_SESSION_REJ, "RQ7", second_seq));
  wait_idle();
  check(!open_in_model(1, "RQ7"), "RQ7 not ended by the refusal of its own D");
  read_checks(1, 0);
endtask

// A refusal that fails the sequence check or was abandoned changes nothing;
// its replay in sequence ends the order
task automatic test_refusal_not_applied();
  message_t m;
  int unsigned seq;
  int unsigned expected_seq;
  send_order(2, "RQ10", 4, seq);
  send(message(DIR_EXCHANGE, 2, MT_HEARTBEAT));
  send(message(DIR_EXCHANGE, 2, MT_HEARTBEAT));
  wait_idle();
  // PossDup below the expected number
  m = refusal(2, MT_SESSION_REJ, "RQ10", seq);
  m.num.seq = 1;
  m.op.poss_dup = 1'b1;
  next_seq[DIR_EXCHANGE][2]--;
  send(m);
  // Abandoned with the expected number, which it does not consume
  m = refusal(2, MT_BUSINESS_REJ, "RQ10", seq);
  m.overflow = 1'b1;
  send(m);
  next_seq[DIR_EXCHANGE][2]--;
  // A gap
  expected_seq = next_seq[DIR_EXCHANGE][2];
  next_seq[DIR_EXCHANGE][2] += 3;
  send(refusal(2, MT_SESSION_REJ, "RQ10", seq));
  wait_idle();
  check(open_in_model(2, "RQ10"), "RQ10 ended by a refusal out of sequence");
  read_checks(1, 0);
  read_order(2, "RQ10");
  // Replay with the expected number, on the session that the gap stopped
  next_seq[DIR_EXCHANGE][2] = expected_seq;
  send(refusal(2, MT_SESSION_REJ, "RQ10", seq));
  wait_idle();
  check(!open_in_model(2, "RQ10"), "RQ10 not ended by the replayed refusal");
  read_checks(1, 0);
  write_session(2, 3, next_seq[DIR_CLIENT][2], next_seq[DIR_EXCHANGE][2], 0, 0);
  release_all();
endtask

// A refused G ends its own pending entry and not the one of its 41
task automatic test_refusal_of_replace();
  message_t m;
  int unsigned order_seq;
  int unsigned replace_seq;
  send_order(3, "RQ20", 5, order_seq);
  m = replace(3, "RQ21", "RQ20", 1, 2 * LOT, ES_PRICE);
  replace_seq = m.num.seq;
  send(m);
  wait_idle();
  check(open_in_model(3, "RQ21"), "replace RQ21 was not accepted");
  // The refusal's own 11 and 41 name RQ20 and are ignored
  m = refusal(3, MT_BUSINESS_REJ, "RQ21", replace_seq);
  m = with_ids(m, "RQ20", "RQ20");
  m.op.ref_wait = 1'b1;
  send(m);
  wait_idle();
  check(!open_in_model(3, "RQ21"), "pending RQ21 not ended");
  check(open_in_model(3, "RQ20"), "RQ20, the target of the refused G, ended");
  read_checks(1, 0);
  read_order(3, "RQ20");
  read_order(3, "RQ21");
  // A D refused while a G on it is pending
  m = replace(3, "RQ22", "RQ20", 1, 2 * LOT, ES_PRICE);
  send(m);
  wait_idle();
  send(refusal(3, MT_SESSION_REJ, "RQ20", order_seq));
  wait_idle();
  check(!open_in_model(3, "RQ20") && open_in_model(3, "RQ22"),
        "refusal of RQ20 with RQ22 pending on it");
  read_checks(1, 0);
  read_order(3, "RQ22");
  send(report(3, "RQ22", "", "4", 0, 0, 0));
  wait_idle();
endtask

// Refusals next to other ops on the same order
task automatic test_refusal_races();
  int unsigned seq;
  int unsigned later_seq;
  message_t m;
  // A 150=4 issued just ahead ends the order first
  send_order(4, "RQ30", 2, seq);
  wait_idle();
  send(report(4, "RQ30", "", "4", 0, 0, 0));
  send(refusal(4, MT_SESSION_REJ, "RQ30", seq));
  wait_idle();
  check(!open_in_model(4, "RQ30"), "RQ30 still open");
  read_checks(1, 0);
  // A fill just ahead leaves 7 lots, which the refusal releases
  send_order(4, "RQ31", 10, seq);
  wait_idle();
  send(report(4, "RQ31", "", "F", 7 * LOT, 3 * LOT, ES_PRICE));
  send(refusal(4, MT_BUSINESS_REJ, "RQ31", seq));
  wait_idle();
  check(!open_in_model(4, "RQ31"), "RQ31 still open after its fill and refusal");
  read_checks(1, 0);
  // A report just behind the refusal finds the order gone
  send_order(4, "RQ32", 2, seq);
  wait_idle();
  send(refusal(4, MT_SESSION_REJ, "RQ32", seq));
  send(report(4, "RQ32", "", "F", LOT, LOT, ES_PRICE));
  wait_idle();
  read_checks(1, 0);
  // A later D with the same 11 still in flight: the refusal sees only the
  // committed key and leaves the new entry. Once that D has decided, a
  // refusal with its 34 ends it.
  send_order(4, "RQ33", 2, seq);
  send(report(4, "RQ33", "", "4", 0, 0, 0));
  wait_idle();
  m = order(4, "RQ33", "ACC1", "ESZ6", 1, 4 * LOT, ES_PRICE);
  later_seq = m.num.seq;
  send(m);
  send(refusal(4, MT_SESSION_REJ, "RQ33", seq));
  wait_idle();
  check(open_in_model(4, "RQ33"), "later RQ33 ended by the refusal of the first");
  read_checks(1, 0);
  send(report(4, "RQ33", "", "4", 0, 0, 0));
  wait_idle();
  m = order(4, "RQ33", "ACC1", "ESZ6", 1, 5 * LOT, ES_PRICE);
  later_seq = m.num.seq;
  send(m);
  wait_idle();
  send(refusal(4, MT_BUSINESS_REJ, "RQ33", later_seq));
  wait_idle();
  read_checks(1, 0);
  if (open_in_model(4, "RQ33")) begin
    send(report(4, "RQ33", "", "4", 0, 0, 0));
    wait_idle();
  end
  // Two refusals of one message: the second finds nothing
  send_order(4, "RQ34", 2, seq);
  wait_idle();
  send(refusal(4, MT_SESSION_REJ, "RQ34", seq));
  send(refusal(4, MT_BUSINESS_REJ, "RQ34", seq));
  wait_idle();
  read_checks(1, 0);
endtask

// Refusals faster than exchange in can send them, so that ops and their
// records queue up behind the report interlocks
task automatic test_refusal_burst();
  int unsigned seqs[8];
  for (int n = 0; n < 8; n++) begin
    send_order(7, $sformatf("RQ6%0d", n), 1, seqs[n]);
  end
  wait_idle();
  gap[DIR_EXCHANGE] = 0;

  // Four orders in turn
  for (int n = 0; n < 12; n++) begin
    send(refusal(7, (n % 2) ? MT_BUSINESS_REJ : MT_SESSION_REJ, $sformatf("RQ6%0d", n % 4),
                 seqs[n%4]));
  end
  wait_idle();

  // Three refusals of each order in a row. The third waits out the report
  // spacing behind the second, which took a variant slot, and holds the
  // exchange head for four cycles. The driver sends only while space is
  // reported, so the exchange queue holds four ops at most here, and three
  // records wait behind the head register only when the head stays in the
  // cycle after the fourth op arrives.
  for (int n = 0; n < 12; n++) begin
    send(refusal(7, (n % 2) ? MT_BUSINESS_REJ : MT_SESSION_REJ, $sformatf("RQ6%0d", 4 + n / 3),
                 seqs[4+n/3]));
  end
  wait_idle();
  gap[DIR_EXCHANGE] = OP_GAP;
  for (int n = 0; n < 8; n++) begin
    check(!open_in_model(7, $sformatf("RQ6%0d", n)), $sformatf("RQ6%0d still open", n));
  end
  read_checks(1, 0);
endtask

// Entries that no refusal ends: host inserts, and records that found no order
task automatic test_refusal_no_origin();
  int unsigned seq;
  message_t m;
  host_insert(5, "RQH", 1, 0, 3 * LOT, ES_PRICE);
  read_checks(1, 0);
  send(refusal(5, MT_SESSION_REJ, "RQH", 0));
  send(refusal(5, MT_BUSINESS_REJ, "RQH", 1));
  wait_idle();
  check(open_in_model(5, "RQH"), "host order RQH ended by a refusal");
  read_checks(1, 0);
  read_order(5, "RQH");
  // Not found, and a 3 without a looked-up 45, whose own 11 names a live order
  send_order(5, "RQ40", 2, seq);
  wait_idle();
  send(refusal(5, MT_SESSION_REJ, "", 0));
  m = message(DIR_EXCHANGE, 5, MT_SESSION_REJ);
  m = with_ids(m, "RQ40", "");
  send(m);
  send(refusal(5, MT_BUSINESS_REJ, "", 0));
  wait_idle();
  check(open_in_model(5, "RQ40"), "RQ40 ended by a refusal that named no order");
  read_checks(1, 0);
  command(CMD_ORDER_END, 5, {352'd0, text20("RQH")}, rsp);
  send(report(5, "RQ40", "", "4", 0, 0, 0));
  wait_idle();
  read_checks(1, 0);
endtask

// The index that an ended order returned is the only free one; a later D with
// the same 11 takes it while the refusal of the first D is right behind
task automatic test_refusal_reused_index();
  int unsigned first_seq;
  int unsigned second_seq;
  int tries;
  message_t m;
  gap[DIR_CLIENT] = 2;
  tries = 0;
  while (model.book.size() < ORDERS - 1 && tries < 4) begin
    int missing;
    missing = ORDERS - 1 - model.book.size();
    for (int n = 0; n < missing; n++) begin
      send(order(n % SESSIONS, next_id("RF"), "ACC4", "FREE", 1, LOT, PRICE_ONE));
    end
    wait_idle();
    tries++;
  end
  gap[DIR_CLIENT] = OP_GAP;
  check(model.book.size() == ORDERS - 1, $sformatf(
        "table holds %0d orders, not %0d", model.book.size(), ORDERS - 1));
  send_order(6, "RQ50", 3, first_seq);
  wait_idle();
  check(model.book.size() == ORDERS, "RQ50 did not take the last entry");
  send(report(6, "RQ50", "", "8", 0, 0, 0));
  wait_idle();
  m = order(6, "RQ50", "ACC1", "ESZ6", 1, 6 * LOT, ES_PRICE);
  second_seq = m.num.seq;
  fork
    send(m);
    begin
      repeat (2) @(negedge clk);
      send(refusal(6, MT_SESSION_REJ, "RQ50", first_seq));
    end
  join
  wait_idle();
  check(open_in_model(6, "RQ50"), "RQ50 in the reused entry ended by the first D's refusal");
  read_checks(1, 0);
  read_order(6, "RQ50");
  // Its own refusal ends it, and the table takes one more order
  send(refusal(6, MT_BUSINESS_REJ, "RQ50", second_seq));
  wait_idle();
  send(order(6, "RQ51", "ACC1", "ESZ6", 1, LOT, ES_PRICE));
  send(order(6, "RQ52", "ACC1", "ESZ6", 1, LOT, ES_PRICE));
  wait_idle();
  check(open_in_model(6, "RQ51") && !open_in_model(6, "RQ52"),
        "index of RQ50 not returned by its refusal");
  read_checks(1, 0);
  read_checks(4, 2);
  cancel_all();
  read_checks(4, 2);
  read_checks(1, 0);
endtask

// After the expected client 34 went down (SequenceReset, SESSION_WRITE, a
// wrap), a D repeats the ClOrdID and the 34 of an earlier D that has ended.
// The refusal of the earlier D leaves it, and its own refusal ends it.
task automatic test_refusal_after_lowering();
  for (int round = 0; round < 3; round++) begin
    message_t m;
    string name;
    int unsigned first_seq;
    bit [EPOCH_W-1:0] first_epoch;
    bit [EPOCH_W-1:0] second_epoch;
    name = $sformatf("RQ7%0d", round);
    if (round == 2) begin
      write_session(1, 1, 32'hFFFF_FFFF, 0, 0, 0);
      next_seq[DIR_CLIENT][1] = 32'hFFFF_FFFF;
    end
    first_epoch = model.epoch[1];
    send_order(1, name, 3, first_seq);
    wait_idle();
    send(report(1, name, "", "4", 0, 0, 0));
    wait_idle();

    // Lower the expected number back to the first D's 34
    case (round)
      0: begin
        m = message(DIR_CLIENT, 1, MT_SEQ_RESET);
        m.num.new_seq = first_seq;
        m.num.status[NUM_NEW_SEQ] = good();
        send(m);
        wait_idle();
        release_all();
      end
      1: write_session(1, 1, first_seq, 0, 0, 0);
      default: write_session(1, 1, first_seq, 0, 0, 0);
    endcase
    next_seq[DIR_CLIENT][1] = first_seq;

    // The later D with the same 11 and 34
    second_epoch = model.epoch[1];
    check(second_epoch != first_epoch, $sformatf(
          "round %0d: epoch of session 1 still %0d after the lowering", round, first_epoch));
    m = order(1, name, "ACC1", "ESZ6", 1, 5 * LOT, ES_PRICE);
    check(m.num.seq == first_seq, $sformatf("%s repeats 34 %0d, not %0d", name, m.num.seq,
                                            first_seq));
    send(m);
    wait_idle();
    check(open_in_model(1, name), $sformatf("later %s was not accepted", name));

    // Refusal of the first D, then of the second
    m = refusal(1, MT_SESSION_REJ, name, first_seq);
    m.ref_record.epoch = first_epoch;
    send(m);
    wait_idle();
    check(open_in_model(1, name), $sformatf("later %s ended by the refusal of the first D", name));
    read_checks(1, 0);
    read_order(1, name);
    m = refusal(1, MT_BUSINESS_REJ, name, first_seq);
    m.ref_record.epoch = second_epoch;
    send(m);
    wait_idle();
    check(!open_in_model(1, name), $sformatf("later %s not ended by its own refusal", name));
    read_checks(1, 0);
    read_order(1, name);
  end

  // Back to an ordinary number, which is no lowering
  write_session(1, 1, 1000, 0, 0, 0);
  next_seq[DIR_CLIENT][1] = 1000;
endtask

// Orders, reports and refusals at random, on both directions at the highest
// op rate
task automatic test_refusal_random(int count);
  string ids[$];
  int sessions_of[$];
  int unsigned seqs[$];
  jitter_on = 1'b1;
  for (int n = 0; n < count; n++) begin
    int kind;
    int session;
    kind = $urandom % 16;
    session = $urandom % SESSIONS;
    if (kind < 6 || ids.size() == 0) begin
      message_t m;
      string id;
      // Reused names make later orders with the same 11
      id = (ids.size() != 0 && $urandom % 4 == 0) ? ids[$urandom % ids.size()] : next_id("RR");
      m = order(session, id, ($urandom % 2) ? "ACC1" : "ACC2", "FREE", $urandom % 2,
                (1 + $urandom % 20) * LOT, PRICE_ONE + ($urandom % 40));
      ids.push_back(id);
      sessions_of.push_back(session);
      seqs.push_back(m.num.seq);
      send(m);
    end else begin
      int pick;
      string id;
      pick = $urandom % ids.size();
      id = ids[pick];
      session = sessions_of[pick];
      case (kind)
        6, 7: send(refusal(session, MT_SESSION_REJ, id, seqs[pick]));
        8: send(refusal(session, MT_BUSINESS_REJ, id, seqs[pick] + (($urandom % 2) ? 1 : 0)));
        9: send(refusal(session, MT_SESSION_REJ, "", 0));
        10: send(report(session, id, "", "F", $urandom % 3 * LOT, LOT, PRICE_ONE));
        11: send(report(session, id, "", "4", 0, 0, 0));
        12: begin
          message_t m;
          string new_id;
          new_id = next_id("RR");
          m = replace(session, new_id, id, 1, (1 + $urandom % 5) * LOT, PRICE_ONE);
          ids.push_back(new_id);
          sessions_of.push_back(session);
          seqs.push_back(m.num.seq);
          send(m);
        end
        13: send(report(session, id, "", "5", 2 * LOT, 0, 0));
        14: send(cancel_reject(session, id, "", "2"));
        default: send(message(DIR_EXCHANGE, session, MT_HEARTBEAT));
      endcase
    end
    if (n % 101 == 100) begin
      wait_idle();
      read_checks(1, 2);
      read_checks(2, 2);
    end
  end
  wait_idle();
  read_checks(1, 2);
  read_checks(2, 2);
  cancel_all();
  read_checks(1, 2);
  read_checks(2, 2);
  jitter_on = 1'b0;
endtask

task automatic run_refusal_tests();
  order_number = 0;
  $display("%0d: test_init", cycle);
  test_init();
  setup_tables();
  release_all();
  $display("%0d: test_refusal_ends_order", cycle);
  test_refusal_ends_order();
  $display("%0d: test_refusal_other_origin", cycle);
  test_refusal_other_origin();
  $display("%0d: test_refusal_not_applied", cycle);
  test_refusal_not_applied();
  $display("%0d: test_refusal_of_replace", cycle);
  test_refusal_of_replace();
  $display("%0d: test_refusal_races", cycle);
  test_refusal_races();
  $display("%0d: test_refusal_burst", cycle);
  test_refusal_burst();
  $display("%0d: test_refusal_no_origin", cycle);
  test_refusal_no_origin();
  $display("%0d: test_refusal_reused_index", cycle);
  test_refusal_reused_index();
  $display("%0d: test_refusal_after_lowering", cycle);
  test_refusal_after_lowering();
  $display("%0d: test_refusal_random", cycle);
  test_refusal_random(1500);
  check_counters("refusals");
  check(model.refusal_ends >= 20 && model.refusal_misses >= 20, $sformatf(
        "refusals ended %0d orders and missed %0d, too few of either", model.refusal_ends,
        model.refusal_misses));
  check(ref_wait_max == 1, $sformatf(
        "a refusal waited %0d cycles at the head of its queue for its record, expected 1",
        ref_wait_max));
  $display("refusals issued %0d, ended %0d orders, named one and changed nothing %0d",
           refusals_issued, model.refusal_ends, model.refusal_misses);
  check(ref_queue_max >= 3, $sformatf(
        "at most %0d map records waited behind the head register", ref_queue_max));
  $display("refusal wait for its record at the head of the queue: max %0d cycles", ref_wait_max);
  $display("map records behind the head register: max %0d", ref_queue_max);
  $display("refusal issue after its op left the decoder: max %0d cycles", ref_issue_max);
endtask
