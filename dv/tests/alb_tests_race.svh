// Host writes that meet ops and messages in flight

// A multiplier write that meets a D taking a ClOrdID again and a report on that ClOrdID. Each
// round ends a live order K on I1 from the exchange, reuses K one or two cycles behind it in a D
// on I2, writes I2's multiplier with INSTR_WRITE and holds the last beat of a report on K
// (150=0, or a partial fill) until the poll sees the answer. The report therefore issues after
// the answer and must take the new multiplier for its reservation and its fill.
//
// INSTR_WRITE stays busy for about 140 cycles, so in the first rounds, where the command follows
// the D's issue, the D is decided long before the report. In the rest the command is written
// first and the D's last beat is placed 1 to 16 cycles ahead of the expected answer. Such a D
// issues between the command and its answer and may read either multiplier, but the report's
// LeavesQty replaces its reservation, so no value read back depends on it. The model takes the
// new multiplier at the answer, ahead of the report's decision.
class alb_test_host_write_race extends alb_test_pipe_base;
  localparam int FIRST = 17;
  localparam int SECOND = 18;
  int s = 3;
  int multipliers[2] = '{20, 1000};
  int rounds_done;
  int close_rounds;
  // Cycles from the start of the CMD write to the poll that sees busy clear, last measured,
  // and the start of the CMD write in progress
  longint busy_cycles;
  longint command_start = -1;

  function new(alb_env env);
    super.new(env);
  endfunction

  function alb_fix_msg order(string id, string symbol, string qty, string px);
    alb_fix_msg m = short_header(DIR_CLIENT, s, "D");
    m.add("11", id);
    m.add("1", "ACC3");
    m.add("55", symbol);
    m.add("54", "1");
    m.add("38", qty);
    m.add("40", "2");
    m.add("44", px);
    return m;
  endfunction

  function int beats_of(string text);
    return (text.len() + 7) / 8;
  endfunction

  // Mailbox of an INSTR_WRITE of I2 with a new multiplier, all but the command code
  task prefill(int multiplier);
    bit [31:0] data[16];
    alb_instrument entry = env.model.instrument(SECOND);
    env.put_wide(data, 0, 2, entry.tick);
    env.put_wide(data, 2, 2, entry.lot);
    data[4] = {16'(entry.band), 16'(multiplier)};
    env.put_wide(data, 5, 2, entry.reference_price);
    env.put_wide(data, 7, 2, entry.max_quantity);
    env.put_wide(data, 9, 2, entry.position_limit);
    env.reg_write(REG_CMD_INDEX, SECOND);
    for (int k = 0; k < 11; k++) env.reg_write(REG_CMD_DATA + 4 * k, data[k]);
  endtask

  // CMD write and polls; the answer is the cycle at which the poll that sees busy clear returns
  task run_command(string what, output longint command_cycle, output longint answer_cycle);
    bit [31:0] result;
    int polls;
    command_cycle = g_cycle;
    command_start = command_cycle;
    env.reg_write(REG_CMD, CMD_INSTR_WRITE);
    env.command_poll(result, polls);
    answer_cycle = g_cycle;
    busy_cycles = answer_cycle - command_cycle;
    alb_log::check(!result[0] && result[2:1] == CST_OK, $sformatf(
                   "%s: INSTR_WRITE result %0d after %0d polls", what, result, polls));
  endtask

  function alb_rx_msg last_op(int dir, string msg_type, string id);
    for (int k = env.op_log.size() - 1; k >= 0; k--)
      if (env.op_log[k].dir == dir && env.op_log[k].session == s &&
          env.op_log[k].value(35) == msg_type && env.op_log[k].value(11) == id)
        return env.op_log[k];
    return null;
  endfunction

  task check_state(string id);
    settle();
    env.check_account(3);
    env.check_position(FIRST);
    env.check_position(SECOND);
    order_read(s, id);
  endtask

  // With busy set, lead is the distance from the D's last beat to the expected answer, and
  // otherwise the distance from the D's last beat to the command
  task round(int index, bit busy, int lead, int report_delay, int gap, bit fill);
    string id = $sformatf("K%0d", index);
    int old_multiplier = env.model.instrument(SECOND).multiplier;
    int new_multiplier = old_multiplier == multipliers[0] ? multipliers[1] : multipliers[0];
    alb_fix_msg ending;
    alb_fix_msg reuse;
    alb_fix_msg report;
    alb_instrument entry;
    string report_text;
    int head_bytes;
    int exchange_idle;
    int client_idle;
    int span;
    longint end_cycle = -1;
    longint order_cycle = -1;
    longint command_cycle = -1;
    longint answer_cycle = -1;
    longint report_cycle = -1;
    alb_rx_msg order_op;
    alb_rx_msg report_op;
    bit [31:0] none[16];
    command_start = -1;

    // Live order K on I1
    send_own(DIR_CLIENT, s, order(id, "ESZ6", "10", "6010.25"));
    settle();
    alb_log::check(env.model.find_order(s, id) != null, $sformatf("model: %s is not open", id));
    prefill(new_multiplier);

    // End of K, the D that reuses it and the report, its last beat held back
    ending = short_report(s, id, "", "4", "0");
    reuse  = order(id, "NQZ6", "10", "21000.25");
    if (fill) begin
      report = short_report(s, id, "", "F", "7");
      report.add("31", "21000.5");
      report.add("32", "3");
    end else begin
      report = short_report(s, id, "", "0", "8");
    end
    report_text = report.build();
    head_bytes = 8 * (beats_of(report_text) - 1);

    // Both drivers start in the same cycle, so the idle beats place the D's last beat gap
    // cycles behind the end's
    exchange_idle = beats_of(reuse.build()) - gap - beats_of(ending.build());
    client_idle = -exchange_idle;
    if (exchange_idle < 0) exchange_idle = 0;
    if (client_idle < 0) client_idle = 0;
    span = client_idle + beats_of(reuse.build());

    fork
      begin
        if (busy) begin
          wait (command_start >= 0);
          while (g_cycle + span + 1 < command_start + busy_cycles - lead)
            @(posedge env.ctrl_vif.clk);
        end
        env.driver[DIR_EXCHANGE].push_segment(s, ending.build(), exchange_idle);
        env.driver[DIR_EXCHANGE].push_segment(s, report_text.substr(0, head_bytes - 1), 0, 0);
        env.driver[DIR_CLIENT].push_segment(s, reuse.build(), client_idle);
        while (order_cycle < 0) begin
          @(posedge env.ctrl_vif.clk);
          if (env.exchange_in_vif.tvalid && env.exchange_in_vif.tready &&
              env.exchange_in_vif.tlast && end_cycle < 0)
            end_cycle = g_cycle;
          if (env.client_in_vif.tvalid && env.client_in_vif.tready && env.client_in_vif.tlast)
            order_cycle = g_cycle;
        end
      end
      begin
        // After the D, from its last beat plus lead, which is past its issue at plus 5
        if (!busy) begin
          wait (order_cycle >= 0);
          repeat (lead) @(posedge env.ctrl_vif.clk);
        end
        run_command($sformatf("round %0d", index), command_cycle, answer_cycle);
        entry = env.model.instrument(SECOND);
        entry.multiplier = new_multiplier;
      end
    join

    // The report's last beat only now, report_delay cycles after the answer at the earliest
    env.driver[DIR_EXCHANGE].push_segment(s, report_text.substr(head_bytes, report_text.len() - 1
                                          ), report_delay);
    while (report_cycle < 0) begin
      @(posedge env.ctrl_vif.clk);
      if (env.exchange_in_vif.tvalid && env.exchange_in_vif.tready && env.exchange_in_vif.tlast)
        report_cycle = g_cycle;
    end

    check_state(id);
    order_op  = last_op(DIR_CLIENT, "D", id);
    report_op = last_op(DIR_EXCHANGE, "8", id);
    if (order_op != null && report_op != null) begin
      $display(
          "host_write_race: round %0d (%s, multiplier %0d to %0d): end %0d, D %0d decided %0d, command %0d, answer %0d, report %0d decided %0d, report %0d cycles behind the D",
          index, fill ? "partial fill" : "150=0", old_multiplier, new_multiplier, end_cycle,
          order_cycle, order_op.decided, command_cycle, answer_cycle, report_cycle,
          report_op.decided, report_cycle - order_cycle);
      if (order_cycle + 5 < answer_cycle && report_cycle - order_cycle <= 12) close_rounds++;
    end else begin
      alb_log::check(0, $sformatf("round %0d: the D or the report on %s never decided", index, id));
    end
    alb_log::check(env.model.find_order(s, id) != null && env.model.find_order(s, id).instrument
                   == SECOND, $sformatf("model: %s is not open on instrument %0d", id, SECOND));
    if (!busy)
      alb_log::check(command_cycle > order_cycle + 5, $sformatf(
                     "round %0d: command at %0d, not after the D's issue at %0d", index,
                     command_cycle, order_cycle + 5));
    alb_log::check(report_cycle > answer_cycle, $sformatf(
                   "round %0d: report's last beat at %0d, not after the answer at %0d", index,
                   report_cycle, answer_cycle));

    // K ends and the filled notional is cleared, so that every round starts from the same state
    env.send_exchange(s, short_report(s, id, "", "4", "0"));
    settle();
    env.command_expect(CMD_GROSS_CLEAR, 3, none, 0, CST_OK, "gross clear");
    env.model.filled_notional[3] = 0;
    env.check_account(3);
    env.check_position(SECOND);
    rounds_done++;
  endtask

  virtual task run();
    int index = 0;
    longint command_cycle;
    longint answer_cycle;
    alb_instrument entry;
    env.keep_ops = 1;
    env.wait_init();
    setup_example(s, 1);

    // I2 written by hand once, which also measures how long the command stays busy
    entry = env.model.instrument(SECOND);
    entry.tick = price("0.25");
    entry.lot = quantity("1");
    entry.band = 0;
    entry.reference_price = price("21000");
    entry.max_quantity = quantity("1000");
    entry.position_limit = quantity("1000000");
    prefill(multipliers[0]);
    run_command("setup", command_cycle, answer_cycle);
    entry.multiplier = multipliers[0];
    env.key_add(HT_SYMBOL, "NQZ6", SECOND);

    // Command after the D's issue, its write started 6 to 9 cycles after the D's last beat
    for (int lead = 6; lead <= 9; lead++) begin
      round(index, 0, lead, index % 3, 1 + index % 2, index % 2);
      index++;
    end

    // D issued while the command is busy, its last beat 1 to 16 cycles ahead of the answer,
    // then 7 to 12 ahead three more times with the report's last beat as early as it can be.
    // Where the D reads the new multiplier and where the old depends on the phase of the polls.
    for (int lead = 1; lead <= 16; lead++)
      for (int fill = 0; fill < 2; fill++) begin
        round(index, 1, lead, index % 3, 1 + index % 2, fill);
        index++;
      end
    for (int pass = 0; pass < 3; pass++)
      for (int lead = 7; lead <= 12; lead++)
        for (int fill = 0; fill < 2; fill++) begin
          round(index, 1, lead, 0, 1 + index % 2, fill);
          index++;
        end

    alb_log::check(rounds_done == 72, $sformatf("%0d of 72 rounds ran", rounds_done));
    alb_log::check(close_rounds >= 8, $sformatf(
                   "only %0d rounds had the D issue before the answer and the report's last beat within 12 cycles of the D's",
                   close_rounds));
    $display("host_write_race: %0d rounds, %0d with the D issued before the answer and the report's last beat within 12 cycles of the D's",
             rounds_done, close_rounds);
  endtask
endclass

// An exchange-out counter write under traffic of its session. Each round sends a few messages of
// the session and writes its outbound counter at a swept offset from the first one's last
// input beat, so that the write meets messages starting at the editor, then sends one more
// message after the answer. The scoreboard takes the old counter for a message that left before
// the command was written and the new one for a message whose first beat left more than 8
// cycles after the answer, which exchange out, always ready here, cannot hold back. A message
// in between can carry either, and the messages behind it must follow on from the one it
// carries.
class alb_test_out_seq_race extends alb_test_pipe_base;
  int s = 3;
  // New counters alternate in length, so that 34 grows and shrinks by several digits
  longint unsigned values[4] = '{64'd100000, 64'd7, 64'd4000000000, 64'd95};
  int order_id;
  int window_rounds;

  function new(alb_env env);
    super.new(env);
  endfunction

  function alb_fix_msg message(int kind);
    alb_fix_msg m;
    if (kind == 0) m = new_order(s, $sformatf("W%0d", order_id++), "ACC3", "ESZ6", "1", "1", "6010");
    else m = header(DIR_CLIENT, s, "0");
    m.add("58", "x");
    m.set("58", pad_to(m, $urandom_range(300, 90)));
    return m;
  endfunction

  task check_counter();
    int status;
    bit [31:0] data[16];
    bit [31:0] answer[16];
    data[0] = 0;
    env.command(CMD_OUT_SEQ_READ, s, data, 1, status, answer, 2);
    alb_log::check(status == CST_OK && answer[1] == 32'(env.sb.next_seq[OUT_EXCHANGE][s]),
                   $sformatf("exchange-out counter of session %0d reads %0d, scoreboard %0d", s,
                             answer[1], env.sb.next_seq[OUT_EXCHANGE][s]));
  endtask

  task round(int index, int write_delay);
    bit [31:0] data[16];
    longint unsigned value = values[index%4];
    longint first_cycle = -1;
    longint command_cycle;
    longint answer_cycle;
    int count = $urandom_range(4, 2);
    int seen_before = env.sb.counter_write_between;
    bit [31:0] result;
    int polls;

    data[0] = 0;
    data[1] = 32'(value);
    env.reg_write(REG_CMD_INDEX, s);
    for (int k = 0; k < 2; k++) env.reg_write(REG_CMD_DATA + 4 * k, data[k]);

    // Messages as segments of their own, back to back
    for (int k = 0; k < count; k++)
      env.driver[DIR_CLIENT].push_segment(s, message(k % 2).build(), 0);
    while (first_cycle < 0) begin
      @(posedge env.ctrl_vif.clk);
      if (env.client_in_vif.tvalid && env.client_in_vif.tready && env.client_in_vif.tlast)
        first_cycle = g_cycle;
    end

    repeat (write_delay) @(posedge env.ctrl_vif.clk);
    command_cycle = g_cycle;
    env.sb.counter_write(OUT_EXCHANGE, s, value, command_cycle);
    env.reg_write(REG_CMD, CMD_OUT_SEQ_WRITE);
    env.command_poll(result, polls);
    answer_cycle = g_cycle;
    alb_log::check(!result[0] && result[2:1] == CST_OK, $sformatf(
                   "round %0d: OUT_SEQ_WRITE result %0d after %0d polls", index, result, polls));
    env.sb.counter_write_until[OUT_EXCHANGE][s] = answer_cycle + 8;

    // One message clearly after the answer
    env.driver[DIR_CLIENT].push_segment(s, message(index % 2).build(), 0);
    settle();
    alb_log::check(!env.sb.counter_write_open[OUT_EXCHANGE][s], $sformatf(
                   "round %0d: no message took the counter written at %0d", index, command_cycle));
    check_counter();
    if (env.sb.counter_write_between > seen_before) window_rounds++;
    $display("out_seq_race: round %0d, %0d messages, first last beat %0d, command %0d, answer %0d, counter %0d, %0d messages between",
             index, count, first_cycle, command_cycle, answer_cycle, value,
             env.sb.counter_write_between - seen_before);
  endtask

  virtual task run();
    int index = 0;
    env.wait_init();
    setup_example(s, 1);
    for (int pass = 0; pass < 2; pass++)
      for (int write_delay = 0; write_delay <= 40; write_delay += 2) begin
        round(index, write_delay);
        index++;
      end
    env.drain();
    env.check_account(3);
    env.check_position(17);
    alb_log::check(window_rounds >= 4, $sformatf(
                   "only %0d rounds had a message leave between the command and its answer",
                   window_rounds));
    alb_log::check(env.sb.counter_write_new > 0 && env.sb.counter_write_new <
                   env.sb.counter_write_between, $sformatf(
                   "%0d of %0d messages between a command and its answer took the new counter, so the writes never fell among them",
                   env.sb.counter_write_new, env.sb.counter_write_between));
    $display("out_seq_race: %0d rounds, %0d with messages between the command and the answer, %0d of those messages took the new counter",
             index, window_rounds, env.sb.counter_write_new);
  endtask
endclass

// A report on a new order K that follows the D inserting K by 1 to 12 cycles, while a report
// ending another order Y completes 0 to 3 cycles ahead of the D. Each lane is a pair of
// sessions whose keys share both buckets, with three orders that stay open and Y filling the
// fourth slot, so K can only take the slot that Y's end frees (or the stash, where the D goes
// first). Y and K sit on the two sessions of the lane, so that the report on K can be sent
// ahead of Y's end on exchange in with only its last beat held back.
class alb_test_insert_end_race extends alb_test_pipe_base;
  localparam int LANES = 4;
  localparam int FILLERS = 3;
  localparam int KEYS = 6;
  localparam int EARLY_MAX = 3;
  localparam int LATE_MAX = 12;
  int lane_session[LANES][2];
  string lane_keys[LANES][2][$];
  string live_key[LANES];
  int live_side[LANES];
  int next_key[LANES][2];
  int report_id;
  int rounds_done;
  int measured[EARLY_MAX+1][LATE_MAX+1];
  string kind_names[4] = '{"fill", "partial fill", "cancel", "replace"};

  function new(alb_env env);
    super.new(env);
  endfunction

  function int beats_of(string text);
    return (text.len() + 7) / 8;
  endfunction

  function string random_price();
    return $sformatf("%0d.%0d", $urandom_range(6030, 5990), 25 * $urandom_range(3));
  endfunction

  // A pool key of the lane's session that no open order holds, in turn
  function string free_key(int lane, int side);
    for (int n = 0; n < KEYS; n++) begin
      int k = next_key[lane][side]++ % KEYS;
      string id = lane_keys[lane][side][k];
      if (side == 0 && k < FILLERS) continue;
      if (env.model.find_order(lane_session[lane][side], id) == null && id != live_key[lane])
        return id;
    end
    alb_log::require(0, $sformatf("lane %0d has no free key on side %0d", lane, side));
    return "";
  endfunction

  task open_live(int lane, int side);
    int s = lane_session[lane][side];
    string id = free_key(lane, side);
    send_own(DIR_CLIENT, s, short_order(s, id, $urandom_range(1) ? "2" : "1", $sformatf(
                                        "%0d", $urandom_range(9, 1)), random_price()));
    settle();
    alb_log::check(env.model.find_order(s, id) != null, $sformatf(
                   "model: lane %0d order %s on session %0d is not open", lane, id, s));
    live_key[lane] = id;
    live_side[lane] = side;
  endtask

  function alb_fix_msg fill(int s, string id, string px, int quantity, int leaves);
    alb_fix_msg m = short_report(s, id, "", "F", $sformatf("%0d", leaves));
    m.add("31", px);
    m.add("32", $sformatf("%0d", quantity));
    return m;
  endfunction

  function alb_rx_msg last_op(int dir, int session, string msg_type);
    for (int k = env.op_log.size() - 1; k >= 0; k--)
      if (env.op_log[k].dir == dir && env.op_log[k].session == session &&
          env.op_log[k].value(35) == msg_type)
        return env.op_log[k];
    return null;
  endfunction

  // Y ends early cycles ahead of the D's last beat, the report on K ends late cycles after it
  task round(int lane, int early, int late, int kind);
    int y_side = live_side[lane];
    int k_side = 1 - y_side;
    int y_session = lane_session[lane][y_side];
    int k_session = lane_session[lane][k_side];
    string y_id = live_key[lane];
    string k_id = free_key(lane, k_side);
    string px = random_price();
    int quantity = $urandom_range(12, 2);
    int part = $urandom_range(quantity - 1, 1);
    int lead = $urandom_range(8);
    bit end_by_fill = $urandom_range(1);
    alb_fix_msg ending;
    alb_fix_msg order;
    alb_fix_msg report;
    string ending_text;
    string order_text;
    string report_text;
    int head_bytes;
    int exchange_idle;
    int client_idle;
    alb_rx_msg ending_op;
    alb_rx_msg order_op;
    alb_rx_msg report_op;
    bit k_open;

    // Messages of each session built in sending order, so that 34 follows
    if (end_by_fill) ending = fill(y_session, y_id, px, 1, 0);
    else ending = short_report(y_session, $sformatf("C%0d", report_id++), y_id, "4", "0");
    order = short_order(k_session, k_id, $urandom_range(1) ? "2" : "1", $sformatf("%0d", quantity),
                        px);
    case (kind)
      0: report = fill(k_session, k_id, px, quantity, 0);
      1: report = fill(k_session, k_id, px, part, quantity - part);
      2: report = short_report(k_session, $sformatf("X%0d", report_id++), k_id, "4", "0");
      default:
      report = short_report(k_session, $sformatf("R%0d", report_id++), k_id, "5", $sformatf(
                            "%0d", quantity - part));
    endcase
    ending_text = ending.build();
    order_text = order.build();
    report_text = report.build();
    head_bytes = 8 * (beats_of(report_text) - 1);

    // Exchange in carries the report's head, Y's end and, late + early - 1 idle cycles later,
    // the report's last beat. The idle beats ahead of the first segments line the D's last
    // beat up early cycles after Y's.
    exchange_idle = beats_of(order_text) - head_bytes / 8 - beats_of(ending_text) - early;
    client_idle = -exchange_idle;
    if (exchange_idle < 0) exchange_idle = 0;
    if (client_idle < 0) client_idle = 0;
    env.wait_inputs_idle();
    env.client_out.ready_percent = $urandom_range(100, 60);
    env.exchange_out.ready_percent = $urandom_range(100, 60);
    env.driver[DIR_EXCHANGE].push_segment(k_session, report_text.substr(0, head_bytes - 1),
                                          lead + exchange_idle);
    env.driver[DIR_EXCHANGE].push_segment(y_session, ending_text, 0);
    env.driver[DIR_EXCHANGE].push_segment(k_session, report_text.substr(
                                          head_bytes, report_text.len() - 1), early + late - 1);
    env.driver[DIR_CLIENT].push_segment(k_session, order_text, lead + client_idle);
    settle();

    // Outcome by the rules, on the model
    k_open = kind == 1 || kind == 3;
    alb_log::check(env.model.find_order(y_session, y_id) == null, $sformatf(
                   "model: %s on session %0d still open after its end", y_id, y_session));
    alb_log::check((env.model.find_order(k_session, k_id) != null) == k_open, $sformatf(
                   "model: %s on session %0d %s after a %s", k_id, k_session, k_open ?
                   "not open" : "still open", kind_names[kind]));

    // Exposure and both entries at the drained point
    env.check_account(3);
    env.check_position(17);
    order_read(k_session, k_id);
    order_read(y_session, y_id);

    ending_op = last_op(DIR_EXCHANGE, y_session, "8");
    order_op = last_op(DIR_CLIENT, k_session, "D");
    report_op = last_op(DIR_EXCHANGE, k_session, "8");
    if (ending_op == null || order_op == null || report_op == null) begin
      alb_log::check(0, $sformatf("round %0d: a message of the round never completed", rounds_done
                     ));
    end else begin
      longint ahead = order_op.cycle - ending_op.cycle;
      longint behind = report_op.cycle - order_op.cycle;
      $display(
          "insert_end_race: round %0d lane %0d, %s of %s on session %0d at %0d decided %0d, D %s on session %0d at %0d decided %0d, %s at %0d decided %0d (%0d ahead, %0d behind)",
          rounds_done, lane, end_by_fill ? "fill" : "cancel", y_id, y_session, ending_op.cycle,
          ending_op.decided, k_id, k_session, order_op.cycle, order_op.decided, kind_names[kind],
          report_op.cycle, report_op.decided, ahead, behind);
      if (ahead >= 0 && ahead <= EARLY_MAX && behind >= 1 && behind <= LATE_MAX)
        measured[ahead][behind]++;
    end

    // K holds the fourth slot from now on, or a new order takes it
    live_key[lane] = "";
    if (k_open) begin
      live_key[lane] = k_id;
      live_side[lane] = k_side;
    end else begin
      open_live(lane, $urandom_range(1));
    end
    rounds_done++;
  endtask

  // Reports on a D's key that end within LATE_MAX cycles after the D, with the end of another
  // order within EARLY_MAX cycles before the D, all taken from the inputs' last beats. The log
  // is in completion order, so each search stays within a few entries.
  function bit ends_order(alb_rx_msg m);
    return m.dir == DIR_EXCHANGE && m.value(35) == "8" &&
        (m.value(150) == "4" || m.value(151) == "0");
  endfunction

  function int close_reports();
    int count = 0;
    int size = env.op_log.size();
    for (int r = 0; r < size; r++) begin
      alb_rx_msg report = env.op_log[r];
      bit found = 0;
      if (report.dir != DIR_EXCHANGE || report.value(35) != "8") continue;
      for (int d = r - 1; d >= 0 && report.cycle - env.op_log[d].cycle <= LATE_MAX && !found; d--)
      begin
        alb_rx_msg order = env.op_log[d];
        if (order.dir != DIR_CLIENT || order.value(35) != "D" || order.session != report.session ||
            order.cycle == report.cycle || (order.value(11) != report.value(11) &&
                                            order.value(11) != report.value(41)))
          continue;
        for (int e = d + 1; e < size && env.op_log[e].cycle == order.cycle && !found; e++)
          found = e != r && ends_order(env.op_log[e]);
        for (int e = d - 1; e >= 0 && order.cycle - env.op_log[e].cycle <= EARLY_MAX && !found; e--)
          found = ends_order(env.op_log[e]);
      end
      if (found) count++;
    end
    return count;
  endfunction

  virtual task run();
    int close_count;
    int missing = 0;
    env.keep_ops = 1;
    env.wait_init();
    setup_example(3, 1);
    for (int lane = 0; lane < LANES; lane++) begin
      int pair[$];
      string keys[$];
      pair.delete();
      for (int side = 0; side < 2; side++) begin
        lane_session[lane][side] = 2 * lane + side;
        pair.push_back(2 * lane + side);
        if (2 * lane + side != 3) begin
          env.session_write(2 * lane + side, 3, 1, 1);
          env.release_session(2 * lane + side);
        end
      end
      shared_groups(pair, 1, KEYS, keys);
      foreach (keys[k]) lane_keys[lane][k/KEYS].push_back(keys[k]);
      $display("insert_end_race: lane %0d, sessions %0d and %0d, ClOrdIDs %p", lane, pair[0],
               pair[1], keys);

      // Three orders that stay open and the first Y fill the lane's four slots
      for (int k = 0; k < FILLERS; k++)
        send_own(DIR_CLIENT, pair[0], short_order(pair[0], lane_keys[lane][0][k], "1", "1", "6010"
                 ));
      settle();
      for (int k = 0; k < FILLERS; k++)
        alb_log::check(env.model.find_order(pair[0], lane_keys[lane][0][k]) != null, $sformatf(
                       "model: lane %0d order %s is not open", lane, lane_keys[lane][0][k]));
      next_key[lane][0] = FILLERS;
      open_live(lane, 0);
    end

    // No lane may reach the buckets of another
    for (int lane = 1; lane < LANES; lane++)
      for (int other = 0; other < lane; other++)
        for (int way = 0; way < 2; way++)
          alb_log::require(env.model.order_bucket(lane_session[lane][0], lane_keys[lane][0][0], way)
                           != env.model.order_bucket(lane_session[other][0],
                                                     lane_keys[other][0][0], way), $sformatf(
                           "lanes %0d and %0d share a bucket of way %0d", lane, other, way));

    // Every offset with every kind of report on K, lanes at random
    for (int early = 0; early <= EARLY_MAX; early++)
      for (int late = 1; late <= LATE_MAX; late++) begin
        int kinds[$] = '{0, 1, 2, 3};
        kinds.shuffle();
        foreach (kinds[k]) round($urandom_range(LANES - 1), early, late, kinds[k]);
      end

    env.drain();
    env.check_account(3);
    env.check_position(17);
    for (int lane = 0; lane < LANES; lane++)
      for (int side = 0; side < 2; side++)
        foreach (lane_keys[lane][side][k])
          order_read(lane_session[lane][side], lane_keys[lane][side][k]);

    // The case must have happened, at every offset
    close_count = close_reports();
    for (int early = 0; early <= EARLY_MAX; early++)
      for (int late = 1; late <= LATE_MAX; late++)
        if (measured[early][late] == 0) missing++;
    $display("insert_end_race: %0d rounds, %0d reports on K within %0d cycles after its D with another order ended up to %0d cycles before the D, %0d offsets never measured",
             rounds_done, close_count, LATE_MAX, EARLY_MAX, missing);
    alb_log::check(close_count >= rounds_done * 3 / 4, $sformatf(
                   "only %0d of %0d reports on K came within %0d cycles after its D with another order ended up to %0d cycles before it",
                   close_count, rounds_done, LATE_MAX, EARLY_MAX));
    alb_log::check(missing == 0, $sformatf(
                   "%0d of %0d offsets of Y's end and the report on K were never measured", missing,
                   (EARLY_MAX + 1) * LATE_MAX));
  endtask
endclass
