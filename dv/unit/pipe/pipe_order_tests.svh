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

// Ops at R2 whose 11 is committed and claimed by an op still in flight, and
// those of them whose owner's tag still holds the chain record of an older
// claim at another index
int unsigned owner_in_flight_r2;
int unsigned stale_chain_r2;

always @(posedge clk) begin
  if (rst_n && u_risk.stage_r[1].valid && u_risk.stage_r[1].ord.found &&
      u_risk.stage_r[1].ord.tentative) begin
    bit live;
    order_probe_t probe;
    probe = u_risk.stage_r[1].ord;
    live  = 0;
    for (int stage = 2; stage < 10; stage++) begin
      if (u_risk.stage_r[stage].valid && u_risk.stage_r[stage].claim &&
          u_risk.stage_r[stage].tag == probe.owner_tag) begin
        live = 1;
      end
    end
    if (live) begin
      owner_in_flight_r2++;
      if (u_risk.u_forward.chain_present_r[probe.owner_tag] &&
          u_risk.u_forward.chain_index_r[probe.owner_tag] != probe.attr.order_index) begin
        stale_chain_r2++;
      end
    end
  end
end

// A fill right behind a D that repeats the 11 of a live order. The D takes
// the tag whose last claim inserted another order of the account, and a
// partial fill of that order writes its entry a few cycles ahead of the fill,
// so the fill must keep the entry of its own 11.
task automatic test_reused_tag();
  localparam int SESSION = 6;
  localparam int ACCOUNT = 2;
  localparam int INSTRUMENT = 2;
  gap[DIR_CLIENT] = 1;
  gap[DIR_EXCHANGE] = 1;
  for (int behind = 2; behind <= 8; behind++) begin
    for (int ahead = 9; ahead <= 13; ahead++) begin
      string other;
      string id;
      logic [PIPE_TAG_W-1:0] other_tag;
      int heartbeats;
      other = next_id("TO");
      id = next_id("TD");
      wait_idle();
      other_tag = u_lookup.u_issue.tag_r;
      send(order(SESSION, other, "ACC2", "FREE", 1, 3 * LOT, 100 * PRICE_ONE));
      send(order(SESSION, id, "ACC2", "FREE", 0, 8 * LOT, 100 * PRICE_ONE));
      wait_idle();

      // Heartbeats up to the tag ahead of the other order's, so the repeated
      // D issues with that order's tag
      heartbeats = int'(PIPE_TAG_W'(other_tag - 1'b1 - u_lookup.u_issue.tag_r));
      repeat (heartbeats) send(message(DIR_EXCHANGE, SESSION, MT_HEARTBEAT));
      wait_idle();
      check(u_lookup.u_issue.tag_r == other_tag - 1'b1, "tags out of step before the race");

      fork
        begin
          send(report(SESSION, other, "", "F", 2 * LOT, LOT, 100 * PRICE_ONE));
          repeat (ahead) @(negedge clk);
          send(report(SESSION, id, "", "F", 0, 2 * LOT, 100 * PRICE_ONE));
        end
        begin
          repeat (ahead - behind) @(negedge clk);
          send(order(SESSION, id, "ACC2", "FREE", 1, 7 * LOT, 100 * PRICE_ONE));
        end
      join
      wait_idle();
      check(!open_in_model(SESSION, id), $sformatf("%s still open", id));
      read_checks(ACCOUNT, INSTRUMENT);
      send(report(SESSION, other, "", "4", 0, 0, 0));
      wait_idle();
      read_checks(ACCOUNT, INSTRUMENT);
    end
  end
  gap[DIR_CLIENT] = OP_GAP;
  gap[DIR_EXCHANGE] = OP_GAP;
  check(stale_chain_r2 != 0, "no fill met a stale chain record at R2");
  $display("fills at R2 with the owner in flight: %0d, of them on a stale chain record: %0d",
           owner_in_flight_r2, stale_chain_r2);
  check_counters("reused tag");
endtask

// A G whose 41 names a live order K that a D in flight claims again, while
// an op ahead of the D may end K. The ender is a fill of K with 151=0 or a
// 150=4 whose own 11 is new and whose 41 is K, taken or dropped as a
// PossDup resend. It issues a cycle ahead of the D and the G four cycles
// behind it. K is a sell on ESZ6 for ACC1, the D a buy on AAPL for ACC2, so
// the G targets the D's order when the ender ends K and K otherwise. One
// price is on tick for AAPL only and the other on lot for ESZ6 only, so a G
// checked against the other instrument is decided otherwise.
task automatic test_replace_behind_claim();
  localparam int SESSION = 6;
  gap[DIR_CLIENT] = 1;
  gap[DIR_EXCHANGE] = 1;
  for (int by_orig = 0; by_orig < 2; by_orig++) begin
    for (int dropped = 0; dropped < 2; dropped++) begin
      for (int on_aapl = 0; on_aapl < 2; on_aapl++) begin
        string old_id;
        string new_id;
        message_t ender;
        old_id = next_id("CK");
        new_id = next_id("CG");
        case_name = $sformatf("G behind a claim (%s, %s, %s price): ",
                              by_orig ? "150=4 on 41" : "fill", dropped ? "dropped" : "taken",
                              on_aapl ? "AAPL" : "ESZ6");
        send(order(SESSION, old_id, "ACC1", "ESZ6", 0, LOT, ES_PRICE));
        wait_idle();
        check(open_in_model(SESSION, old_id), "K was not accepted");
        if (by_orig) ender = report(SESSION, next_id("CX"), old_id, "4", 0, 0, 0);
        else ender = report(SESSION, old_id, "", "F", 0, LOT, ES_PRICE);
        if (dropped) begin
          ender.num.seq = 1;
          ender.op.poss_dup = 1'b1;
          next_seq[DIR_EXCHANGE][SESSION]--;
        end
        fork
          begin
            @(negedge clk);
            send(ender);
          end
          begin
            repeat (2) @(negedge clk);
            send(order(SESSION, old_id, "ACC2", "AAPL", 1, 10 * LOT, 100 * PRICE_ONE));
            repeat (4) @(negedge clk);
            if (on_aapl) send(replace(SESSION, new_id, old_id, 1, 10 * LOT, ES_PRICE + 100));
            else send(replace(SESSION, new_id, old_id, 1, LOT, ES_PRICE));
          end
        join
        wait_idle();
        check(open_in_model(SESSION, old_id) && model.book[order_key(SESSION, old_id)].buy == !dropped,
              "the ender did not decide which order K is");
        check(open_in_model(SESSION, new_id) == (on_aapl != dropped),
              "the G was not decided on the instrument of its target");
        read_checks(1, 0);
        read_checks(2, 1);
        cancel_all();
      end
    end
  end
  case_name = "";
  gap[DIR_CLIENT] = OP_GAP;
  gap[DIR_EXCHANGE] = OP_GAP;
  check_counters("replace behind a claim");
endtask

// An abandoned gap fill with the expected 34 and a 36 above it has no effect
// but an admin record: the expected number stays and the session stops, on
// either direction. A message that repeats the gap fill's 34 is then in
// sequence, so a D is rejected as stopped and a heartbeat is forwarded.
task automatic test_abandoned_gap_fill();
  localparam int SESSION = 5;
  message_t m;
  for (int dir = 0; dir < 2; dir++) begin
    case_name = $sformatf("abandoned gap fill, direction %0d: ", dir);
    m = message(dir_e'(dir), SESSION, MT_SEQ_RESET);
    m.op.gap_fill = 1'b1;
    m.num.new_seq = m.num.seq + 10;
    m.num.status[NUM_NEW_SEQ] = good();
    m.overflow = 1'b1;
    send(m);
    next_seq[dir][SESSION]--;
    if (dir == DIR_CLIENT) send(order(SESSION, next_id("AG"), "ACC1", "FREE", 1, LOT, PRICE_ONE));
    else send(message(DIR_EXCHANGE, SESSION, MT_HEARTBEAT));
    wait_idle();
    check(model.stopped[SESSION], "the session runs after the abandoned gap fill");
    command(CMD_SESSION_READ, SESSION, '0, rsp);
    write_session(SESSION, 3, next_seq[DIR_CLIENT][SESSION], next_seq[DIR_EXCHANGE][SESSION], 0,
                  0);
    release_all();
  end
  case_name = "";
  send(order(SESSION, next_id("AG"), "ACC1", "FREE", 1, LOT, PRICE_ONE));
  wait_idle();
  check_counters("abandoned gap fill");
endtask

// Reports and host ends at R2 whose 11 or 41 the probe found both live and
// claimed by an insert in flight
int unsigned reports_live_and_claimed;
int unsigned host_ends_live_and_claimed;

always @(posedge clk) begin
  if (rst_n && u_risk.stage_r[1].valid &&
      ((u_risk.stage_r[1].ord.found && u_risk.stage_r[1].ord.tentative) ||
       (u_risk.stage_r[1].orig.found && u_risk.stage_r[1].orig.tentative))) begin
    if (!u_risk.stage_r[1].host && u_risk.stage_r[1].dir == DIR_EXCHANGE &&
        u_risk.stage_r[1].msg_type == MT_EXEC_REPORT) begin
      reports_live_and_claimed++;
    end
    if (u_risk.stage_r[1].host && u_risk.stage_r[1].cmd == CMD_ORDER_END) begin
      host_ends_live_and_claimed++;
    end
  end
end

// A D takes the 11 of a live order K again one to three cycles behind a fill
// with 151=0 that ends K. Behind the D, from its earliest issue onwards, a
// partial fill names the key by 11, or by 41 behind an unknown 11, or the
// host ends the key. K is on ESZ6 (multiplier 50) for ACC1 and the D on FREE
// (multiplier 10) for ACC2, so a fill priced at the ended entry's multiplier
// moves the account five times too far, and an end on the ended entry's
// account moves the wrong one. In every other round the D is sent a second
// time right behind the first, to be refused. K alternates buy and sell so
// that the ESZ6 position stays within its limit.
task automatic test_reinsert_in_flight();
  localparam int SESSION = 7;
  localparam int OLD_ACCOUNT = 1;
  localparam int OLD_INSTRUMENT = 0;
  localparam int ACCOUNT = 2;
  localparam int INSTRUMENT = 2;
  localparam string MODES[3] = '{"fill by 11", "fill by 41", "host end"};
  int unsigned reports_before;
  int unsigned host_ends_before;
  int taken;
  int round;
  bit [CMD_DATA_W-1:0] data;
  gap[DIR_CLIENT] = 1;
  gap[DIR_EXCHANGE] = 1;
  reports_before = reports_live_and_claimed;
  host_ends_before = host_ends_live_and_claimed;
  taken = 0;
  round = 0;
  for (int mode = 0; mode < 3; mode++) begin
    for (int ahead = 1; ahead <= 3; ahead++) begin
      for (int behind = 6; behind <= 12; behind++) begin
        string id;
        id = next_id("RM");
        case_name = $sformatf("reinsert, %s, D %0d behind the end, next op %0d behind the D: ",
                              MODES[mode], ahead, behind);
        round++;
        send(order(SESSION, id, "ACC1", "ESZ6", round % 2, 10 * LOT, ES_PRICE));
        wait_idle();
        check(open_in_model(SESSION, id), "K was not accepted");
        data = '0;
        data[0+:160] = text20(id);
        fork
          send(report(SESSION, id, "", "F", 0, 10 * LOT, ES_PRICE));
          begin
            repeat (ahead) @(negedge clk);
            send(order(SESSION, id, "ACC2", "FREE", 0, 20 * LOT, 100 * PRICE_ONE));
            if (behind % 2 == 1) send(order(SESSION, id, "ACC2", "FREE", 1, LOT, PRICE_ONE));
          end
          begin
            repeat (ahead + behind) @(negedge clk);
            case (mode)
              0: send(report(SESSION, id, "", "F", 15 * LOT, 5 * LOT, 101 * PRICE_ONE));
              1: send(report(SESSION, next_id("RX"), id, "F", 15 * LOT, 5 * LOT, 101 * PRICE_ONE));
              default: command(CMD_ORDER_END, SESSION, data, rsp);
            endcase
          end
        join
        wait_idle();
        if (mode == 2 ? rsp.status == CST_OK && !open_in_model(SESSION, id) :
            open_in_model(SESSION, id) && model.book[order_key(SESSION, id)].instrument == INSTRUMENT) begin
          taken++;
        end
        read_checks(OLD_ACCOUNT, OLD_INSTRUMENT);
        read_checks(ACCOUNT, INSTRUMENT);
        send(report(SESSION, id, "", "4", 0, 0, 0));
        wait_idle();
        read_checks(OLD_ACCOUNT, OLD_INSTRUMENT);
        read_checks(ACCOUNT, INSTRUMENT);
      end
    end
  end
  case_name = "";
  gap[DIR_CLIENT] = OP_GAP;
  gap[DIR_EXCHANGE] = OP_GAP;
  check(taken != 0, "no D took K again in flight");
  check(reports_live_and_claimed != reports_before, "no fill found K both live and claimed");
  check(host_ends_live_and_claimed != host_ends_before, "no host end found K both live and claimed");
  $display("reinserted in flight: %0d rounds of %0d, key live and claimed at %0d reports and %0d host ends",
           taken, round, reports_live_and_claimed - reports_before,
           host_ends_live_and_claimed - host_ends_before);
  check_counters("reinsert in flight");
endtask

// Issue and decision cycles of the D, the multiplier write and the fill of
// one round below
longint race_d_issue;
longint race_d_decision;
longint race_write_issue;
longint race_fill_issue;

always @(negedge clk) begin
  if (rst_n) begin
    if (u_lookup.u_issue.queue_pop[DIR_CLIENT]) race_d_issue = cycle;
    if (u_lookup.u_issue.queue_pop[DIR_EXCHANGE]) race_fill_issue = cycle;
    if (u_lookup.u_issue.host_issue && u_lookup.u_issue.cmd_r.op == CMD_INSTR_WRITE) begin
      race_write_issue = cycle;
    end
    if (dec_valid[DIR_CLIENT]) race_d_decision = cycle;
  end
end

// The host writes the multiplier of FREE while a D that takes the 11 of a
// live order K again is in flight, and a partial fill of the D's entry is
// sent as soon as the write is answered. K is on ESZ6 and the D on FREE, so
// the fill's probe finds K live and claimed. The multiplier goes between 10
// and 20 each round, and the fill must move ACC2 at the new one. The D is
// sent at a range of cycles around the write's issue, which waits for its
// reciprocals.
task automatic test_multiplier_write_race();
  localparam int SESSION = 5;
  localparam int OLD_ACCOUNT = 1;
  localparam int OLD_INSTRUMENT = 0;
  localparam int ACCOUNT = 2;
  localparam int INSTRUMENT = 2;
  int races;
  int late_fills;
  int multiplier;
  gap[DIR_CLIENT] = 1;
  gap[DIR_EXCHANGE] = 1;
  races = 0;
  late_fills = 0;
  multiplier = 10;
  for (int lead = 120; lead <= 136; lead++) begin
    string id;
    id = next_id("MW");
    multiplier = (multiplier == 10) ? 20 : 10;
    case_name = $sformatf("multiplier write, D sent %0d cycles after the write: ", lead);
    race_d_issue = -1;
    race_d_decision = -1;
    race_write_issue = -1;
    race_fill_issue = -1;
    send(order(SESSION, id, "ACC1", "ESZ6", lead % 2, 10 * LOT, ES_PRICE));
    wait_idle();
    check(open_in_model(SESSION, id), "K was not accepted");
    fork
      begin
        write_instrument(INSTRUMENT, 0, 0, multiplier, 0, 0, 1000 * LOT, 1_000_000 * LOT);
        send(report(SESSION, id, "", "F", 15 * LOT, 5 * LOT, 101 * PRICE_ONE));
      end
      begin
        repeat (lead) @(negedge clk);
        send(report(SESSION, id, "", "F", 0, 10 * LOT, ES_PRICE));
        @(negedge clk);
        send(order(SESSION, id, "ACC2", "FREE", 1, 20 * LOT, 100 * PRICE_ONE));
      end
    join
    wait_idle();
    if (race_d_issue < race_write_issue && race_write_issue < race_d_decision) begin
      races++;
      if (race_fill_issue < race_d_decision) late_fills++;
    end
    read_checks(OLD_ACCOUNT, OLD_INSTRUMENT);
    read_checks(ACCOUNT, INSTRUMENT);
    send(report(SESSION, id, "", "4", 0, 0, 0));
    wait_idle();
    read_checks(ACCOUNT, INSTRUMENT);
  end
  case_name = "";
  write_instrument(INSTRUMENT, 0, 0, 10, 0, 0, 1000 * LOT, 1_000_000 * LOT);
  gap[DIR_CLIENT] = OP_GAP;
  gap[DIR_EXCHANGE] = OP_GAP;
  check(races != 0, "no multiplier write issued while the D was in flight");
  $display("multiplier written with the D in flight: %0d rounds, fill issued before the D decided in %0d",
           races, late_fills);
  check_counters("multiplier write race");
endtask

// Inserts at W into an index that an end returned within the last eight
// cycles, while a report whose probe found the insert's claim is at R6.
// Sampled at the falling edge, where the registers read hold this cycle's
// values in every simulator
int unsigned reused_index_at_r6;
longint pushed_at[int];

always @(negedge clk) begin
  if (rst_n) begin
    if (u_risk.free_pop && u_risk.u_forward.own_w_r != '0 && u_risk.stage_r[5].valid &&
        pushed_at.exists(int'(u_risk.free_head)) &&
        cycle - pushed_at[int'(u_risk.free_head)] <= 8) begin
      reused_index_at_r6++;
    end
    for (int del = 0; del < 2; del++) begin
      if (u_risk.free_push[del]) pushed_at[int'(u_risk.free_push_index[del])] = cycle;
    end
  end
end

// A fill with 151=0 ends order Y, a D of a new key K right behind it takes
// Y's index from the prefetch buffer, and a fill of K issues five to seven
// cycles behind the D. The fill must find K present at Y's old index. Short
// orders ahead of the pair drain the buffer so the returned index goes to
// its head. The end of Y is swept from three cycles before the first client
// op to the last pad, since the order in which the two directions' ops
// issue decides whether Y's index is free before K takes one.
task automatic test_insert_into_freed_index();
  localparam int SESSION = 3;
  localparam int ACCOUNT = 2;
  localparam int INSTRUMENT = 2;
  int unsigned hits_before;
  gap[DIR_CLIENT] = 1;
  gap[DIR_EXCHANGE] = 1;
  hits_before = reused_index_at_r6;
  for (int lead = 0; lead <= 4; lead++) begin
    for (int fill_at = -3; fill_at <= lead; fill_at++) begin
      for (int behind = 5; behind <= 7; behind++) begin
        string y;
        string k;
        string pads[$];
        y = next_id("FY");
        k = next_id("FK");
        case_name = $sformatf("insert into freed index, %0d ahead, end at %0d, fill %0d behind: ",
                              lead, fill_at, behind);
        send(order(SESSION, y, "ACC2", "FREE", 1, 10 * LOT, 100 * PRICE_ONE));
        wait_idle();
        check(open_in_model(SESSION, y), "Y was not accepted");
        fork
          begin
            if (fill_at < 0) repeat (-fill_at) @(negedge clk);
            for (int pad = 0; pad < lead; pad++) begin
              pads.push_back(next_id("FP"));
              send(order(SESSION, pads[$], "ACC2", "FREE", 1, LOT, PRICE_ONE));
            end
            send(order(SESSION, k, "ACC2", "FREE", 0, 10 * LOT, 100 * PRICE_ONE));
          end
          begin
            if (fill_at > 0) repeat (fill_at) @(negedge clk);
            send(report(SESSION, y, "", "F", 0, 10 * LOT, 100 * PRICE_ONE));
            repeat (lead - fill_at + behind) @(negedge clk);
            send(report(SESSION, k, "", "F", 6 * LOT, 4 * LOT, 100 * PRICE_ONE));
          end
        join
        wait_idle();
        check(open_in_model(SESSION, k), "K was not accepted or its fill ended it");
        read_checks(ACCOUNT, INSTRUMENT);
        send(report(SESSION, k, "", "4", 0, 0, 0));
        foreach (pads[pad]) send(report(SESSION, pads[pad], "", "4", 0, 0, 0));
        wait_idle();
        read_checks(ACCOUNT, INSTRUMENT);
      end
    end
  end
  case_name = "";
  gap[DIR_CLIENT] = OP_GAP;
  gap[DIR_EXCHANGE] = OP_GAP;
  check(reused_index_at_r6 != hits_before, "no insert at W took an index ended in the window");
  $display("inserts into an index ended in the window, with the report at R6: %0d",
           reused_index_at_r6 - hits_before);
  check_counters("insert into freed index");
endtask
