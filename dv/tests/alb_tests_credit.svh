// Flow control while client ops wait for reject credits

// Client out is held not ready for long stretches while half the client orders are rejected,
// so the 16 reject credits run out and client ops queue behind the one that waits. Meanwhile
// short messages of many sessions arrive in one-beat segments at full rate, so their last
// beats fall in consecutive cycles, and exchange in carries heartbeats and answers.
class alb_test_credit_starve extends alb_test;
  int lanes;
  int rounds = 300;
  bit stimulus_on;
  bit client_out_held;
  // An op that waited this long for its decision can only be held by the credits
  int starve_wait = 48;

  // Stimulus counts
  longint ready_low_cycles;
  longint starved_cycles;
  longint starved_ends;
  longint starved_pairs;
  int pair_minimum = 20;

  // Client-in message ends, read from the environment's log of complete ops
  int ops_seen;
  bit starved_at[4];
  longint last_end_cycle = -10;
  int last_end_session = -1;

  function new(alb_env env);
    super.new(env);
  endfunction

  // Pads a message with field 58 to the given length, or one byte over it where 9 would
  // gain a digit on the way
  function string padded(alb_fix_msg m, int length);
    string value = "x";
    int body = 0;
    int target;
    m.add("58", value);
    foreach (m.tags[i]) body += m.tags[i].len() + m.values[i].len() + 2;
    target = body;
    while (framed_length(target) < length) target++;
    repeat (target - body) value = {value, "p"};
    m.set("58", value);
    return m.build();
  endfunction

  // A whole message around a body of this many bytes
  function int framed_length(int body);
    string digits;
    digits = $sformatf("%0d", body);
    return body + digits.len() + 20;
  endfunction

  function bit credits_starved();
    return client_out_held && env.decision_pending[DIR_CLIENT].size() > 0 &&
        g_cycle - env.decision_pending[DIR_CLIENT][0].cycle >= starve_wait;
  endfunction

  task monitor();
    virtual alb_stream_if vif = env.client_in_vif;
    forever begin
      @(posedge vif.clk);
      // The input monitor may log this cycle's ends before or after this point, so an end
      // looks up the state of its own cycle
      starved_at[g_cycle%4] = stimulus_on && credits_starved();
      if (starved_at[g_cycle%4]) starved_cycles++;
      if (stimulus_on && vif.tvalid && !vif.tready) ready_low_cycles++;
      for (; ops_seen < env.op_log.size(); ops_seen++) begin
        alb_rx_msg m = env.op_log[ops_seen];
        if (m.dir != DIR_CLIENT) continue;
        if (starved_at[m.cycle%4]) begin
          starved_ends++;
          if (last_end_cycle == m.cycle - 1 && last_end_session != m.session) starved_pairs++;
        end
        last_end_cycle = m.cycle;
        last_end_session = m.session;
      end
    end
  endtask

  // Client out alternates between long holds and short releases
  task client_out_pacer();
    while (stimulus_on) begin
      client_out_held = 1;
      env.client_out.ready_percent = 0;
      repeat ($urandom_range(5000, 2000)) @(posedge env.client_in_vif.clk);
      client_out_held = 0;
      env.client_out.ready_percent = 100;
      repeat ($urandom_range(1500, 300)) @(posedge env.client_in_vif.clk);
    end
    client_out_held = 0;
    env.client_out.ready_percent = 100;
  endtask

  function string client_message(int s, int round, int length);
    int pick = $urandom_range(99);
    alb_fix_msg m;
    string id = $sformatf("C%0d_%0d", s, round);
    if (pick < 50) m = new_order(s, id, "ACC3", "NOSUCH", "1", "1", "6010");
    else if (pick < 65) m = new_order(s, id, "ACC3", "ESZ6", pick % 2 ? "1" : "2", "1", "6010");
    else if (pick < 85) m = header(DIR_CLIENT, s, "0");
    else begin
      m = header(DIR_CLIENT, s, "1");
      m.add("112", $sformatf("T%0d", round));
    end
    m.remove("49");
    m.remove("56");
    return padded(m, length);
  endfunction

  // Reports of this ExecType that the model applied to a known order
  function int report_count(string exec_type);
    string point = {"report 150=", exec_type, " by 11"};
    return env.model.cover_count.exists(point) ? env.model.cover_count[point] : 0;
  endfunction

  virtual task run();
    longint lost;
    int acked;
    int expired;
    void'($value$plusargs("MESSAGES=%d", rounds));
    lanes = sessions < 16 ? sessions : 16;
    env.wait_init();
    setup_example(0, 1);
    env.open_sessions(lanes);

    // One-beat segments, so the sessions take turns beat by beat
    for (int d = 0; d < 2; d++) begin
      env.segment_min[d] = 8;
      env.segment_max[d] = 8;
    end
    env.keep_ops = 1;
    env.sb.watch_exchange = 1;
    env.exchange_auto = 1;
    env.fill_percent = 0;
    env.expire_percent = 100;
    env.exchange_delay_max = 300;
    env.driver[0].count_stalls = 1;
    env.driver[1].count_stalls = 1;

    stimulus_on = 1;
    fork
      monitor();
      client_out_pacer();
    join_none

    for (int round = 0; round < rounds; round++) begin
      int beats = $urandom_range(14, 11);
      int short_bytes = $urandom_range(7);
      int first = $urandom_range(lanes - 1);
      int shift = $urandom_range(3);

      // Keep the client queue full so the input never idles
      while (env.driver[0].beats.size() > 4 * lanes * 14) @(posedge env.client_in_vif.clk);

      // Every lane ends in the same turn, or every shift-th lane a turn later
      for (int k = 0; k < lanes; k++) begin
        int s = (first + k) % lanes;
        int extra = shift > 0 && k % (shift + 1) == shift ? 1 : 0;
        env.send(DIR_CLIENT, s, client_message(s, round, 8 * (beats + extra) - short_bytes));
        // Heartbeats on about a quarter of the lanes, as acks and expiries load exchange in too
        if ($urandom_range(3) == 0) begin
          alb_fix_msg x = header(DIR_EXCHANGE, s, "0");
          env.send(DIR_EXCHANGE, s, padded(x, 8 * $urandom_range(12, 5)));
        end
      end
      env.next_session[DIR_CLIENT] = first;
      env.emit(DIR_CLIENT);
      env.emit(DIR_EXCHANGE);
    end

    env.wait_inputs_idle();
    stimulus_on = 0;
    env.client_out.ready_percent = 100;
    env.drain(400);

    $display("credit_starve: %0d rounds on %0d sessions, client-in tready low for %0d cycles, exchange-in for %0d",
             rounds, lanes, ready_low_cycles, env.driver[1].stalled);
    $display("credit_starve: %0d cycles with client ops held by the credits, %0d message ends then, %0d of them one cycle after another session's end",
             starved_cycles, starved_ends, starved_pairs);
    alb_log::check(starved_pairs >= pair_minimum, $sformatf(
                   "credit_starve: message ends of different sessions in consecutive cycles while credits were exhausted: %0d, fewer than %0d",
                   starved_pairs, pair_minimum));
    alb_log::check(ready_low_cycles > 0, "credit_starve: client in never dropped tready");

    // Every message that completed has been decided and every output matched
    lost = env.decision_pending[DIR_CLIENT].size() + env.decision_pending[DIR_EXCHANGE].size();
    alb_log::check(lost == 0, $sformatf("credit_starve: %0d messages without a decision", lost));
    alb_log::check(env.sb.outstanding() == 0, $sformatf(
                   "credit_starve: %0d expected messages never left the gate", env.sb.outstanding()));
    // The exchange acks and then expires every order, so none stays open
    acked = report_count("0");
    expired = report_count("C");
    alb_log::check(expired > 0 && expired == acked && env.book_leaves.size() == 0, $sformatf(
                   "credit_starve: %0d orders acked and %0d expired, %0d still open at the exchange",
                   acked, expired, env.book_leaves.size()));
    alb_log::check(env.model.open_notional[3] == 0, $sformatf(
                   "credit_starve: open notional of account 3 in the model is %0d after every order ended",
                   env.model.open_notional[3]));
    env.check_account(3);
    env.check_position(17);
    env.finish();
  endtask
endclass
