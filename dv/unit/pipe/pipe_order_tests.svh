// Completion order across the two directions

// An op that completes after an op of the other direction issues after it.
// The one exception is an exchange op passing a client op that waits for a
// reject credit. Sampled at the falling edge, when the issue choice of the
// next rising edge is settled and the driver has not yet sent a new op.
int order_checks;

function automatic bit waits_for_credit(message_t m);
  return m.op.dir == DIR_CLIENT && u_lookup.u_issue.credits_r == '0 &&
      !(m.op.msg_type inside {MT_HEARTBEAT, MT_TEST_REQUEST, MT_SESSION_REJ, MT_LOGON,
                              MT_RESEND, MT_SEQ_RESET, MT_LOGOUT});
endfunction

always @(negedge clk) begin
  if (rst_n) begin
    for (int dir = 0; dir < 2; dir++) begin
      if (u_lookup.u_issue.queue_pop[dir] && sent[dir].size() != 0 &&
          sent[1-dir].size() != 0 && sent[1-dir][0].sent_cycle < cycle) begin
        message_t issued;
        message_t older;
        issued = sent[dir][0];
        older = sent[1-dir][0];
        order_checks++;
        check(older.sent_cycle >= issued.sent_cycle || waits_for_credit(older), $sformatf(
              "op 35=%s of direction %0d sent at %0d issued ahead of 35=%s of direction %0d sent at %0d",
              issued.op.msg_type_str, dir, issued.sent_cycle, older.op.msg_type_str, 1 - dir,
              older.sent_cycle));
      end
    end
  end
end

// A refusal races an insert of the key it names: a D that repeats the
// refused order's 11 completes one cycle ahead of it, behind none, one or two
// partial fills of that order. Two fills hold the refusal at issue for the
// report spacing. A D on the same account completes one to three cycles
// behind the refusal, and the account's open limit leaves room for it only
// once the refusal has released the refused order.
task automatic test_refusal_order();
  localparam int SESSION = 3;
  localparam int ACCOUNT = 2;
  gap[DIR_CLIENT] = 1;
  gap[DIR_EXCHANGE] = 1;
  for (int fills = 0; fills < 3; fills++) begin
    for (int behind = 1; behind <= 3; behind++) begin
      string name;
      string late_name;
      int unsigned seq;
      int ends_before;
      message_t first;
      message_t repeated;
      message_t late;
      name = next_id("RO");
      late_name = next_id("RL");
      first = order(SESSION, name, "ACC2", "ESZ6", 1, 4 * LOT, ES_PRICE);
      seq = first.num.seq;
      send(first);
      wait_idle();
      check(open_in_model(SESSION, name), $sformatf("%s was not accepted", name));

      // Room for this order and nothing more
      write_account(ACCOUNT, 128'(model.open_notional[ACCOUNT]), 128'(1) << 101);
      repeated = order(SESSION, name, "ACC2", "ESZ6", 1, LOT, ES_PRICE);
      late = order(SESSION, late_name, "ACC2", "ESZ6", 1, 2 * LOT, ES_PRICE);
      ends_before = model.refusal_ends;

      // Both directions wait for the same edge, so the driver sends the ops
      // exactly the cycles apart that the waits give
      fork
        begin
          repeat (fills + 1) @(negedge clk);
          send(repeated);
          repeat (behind + 1) @(negedge clk);
          send(late);
        end
        begin
          for (int fill = 0; fill < fills; fill++) begin
            @(negedge clk);
            send(report(SESSION, name, "", "F", (3 - fill) * LOT, LOT, ES_PRICE));
          end
          repeat (2) @(negedge clk);
          send(refusal(SESSION, MT_SESSION_REJ, name, seq));
        end
      join
      wait_idle();
      check(model.refusal_ends == ends_before + 1, $sformatf(
            "refusal of %s did not end it (fills %0d, behind %0d)", name, fills, behind));
      check(open_in_model(SESSION, late_name), $sformatf(
            "D %0d cycles behind the refusal of %s did not see the release (fills %0d)", behind,
            name, fills));
      read_checks(ACCOUNT, 0);

      send(report(SESSION, late_name, "", "4", 0, 0, 0));
      wait_idle();
      check(!open_in_model(SESSION, late_name), $sformatf("%s still open", late_name));
    end
  end
  write_account(ACCOUNT, 128'(1) << 100, 128'(1) << 101);
  gap[DIR_CLIENT] = OP_GAP;
  gap[DIR_EXCHANGE] = OP_GAP;
  check(order_checks != 0, "no op was checked for completion order");
  check_counters("refusal order");
endtask
