// Exchange out: new messages picked ahead of an urgent message's rest

// Every round one session sends a long order U and, some cycles later, its 100-byte follower,
// while six other sessions each end one short order without a follower around the follower's
// end. Six is the most that keeps the follower within 8 waiting messages. The short orders go
// out early but for their last beat, so that their ends fall a cycle or two apart and each is
// offered at the next quantum boundary while U's line is urgent. In the second half of the run
// every session's exchange-out counter jumps to 1,000,000, so that the first quantum of every
// order gains a beat.
class alb_test_sched_ahead_quanta extends alb_test_sched_base;
  localparam int ROLE_LONG = 0;
  localparam int ROLE_FOLLOWER = 1;
  localparam int ROLE_SHORT = 2;
  localparam int SHORTS = 6;
  localparam longint LONG_COUNTER = 1_000_000;

  int rounds = 48;

  // Every order sent, by ClOrdID before its padding
  string order_id[$];
  int order_round[$];
  int order_role[$];

  // Sweep of each round
  int round_lead[$];
  int round_place[$];
  int round_spacing[$];
  bit round_grown[$];

  int setups;

  function new(alb_env env);
    super.new(env);
  endfunction

  function string build_order(int s, int round, int role, int number, int length);
    string id = role == ROLE_LONG ? $sformatf("Q%0dU", round) :
        role == ROLE_FOLLOWER ? $sformatf("Q%0dF", round) : $sformatf("Q%0dX%0d", round, number);
    alb_fix_msg entry = new_order(s, id, "ACC3", "ESZ6", "1", "1", "6012");
    order_id.push_back(id);
    order_round.push_back(round);
    order_role.push_back(role);
    orders++;
    return sized(entry, length, length < 110 ? "11" : "58");
  endfunction

  // Padding appends lower-case letters to the ClOrdID
  function string base_id(string id);
    int n = id.len();
    while (n > 0 && id[n-1] >= "a" && id[n-1] <= "z") n--;
    return n == 0 ? "" : id.substr(0, n - 1);
  endfunction

  function string head_of(string text);
    return text.substr(0, text.len() - 9);
  endfunction

  function string tail_of(string text);
    return text.substr(text.len() - 8, text.len() - 1);
  endfunction

  // With no traffic, so the next message of every session takes the new value
  task jump_counters();
    bit [31:0] data[16];
    data[0] = 0;
    data[1] = 32'(LONG_COUNTER);
    for (int s = 0; s < sessions; s++) begin
      env.sb.counter_write(OUT_EXCHANGE, s, LONG_COUNTER, g_cycle);
      env.command_expect(CMD_OUT_SEQ_WRITE, s, data, 2, CST_OK, "exchange-out counter");
      env.sb.counter_write_until[OUT_EXCHANGE][s] = g_cycle;
    end
  endtask

  // Client in carries the short orders but for their last beat, U, and the follower but for its
  // last beat. After an idle gap the seven last beats follow, two or three of the short orders
  // ending after the follower. U's last beat and the first of these are lead cycles apart.
  task send_round(int round, bit grown);
    int lead = $urandom_range(36, 14);
    int place = $urandom_range(SHORTS - 2, SHORTS - 3);
    int spacing = $urandom_range(3) == 0;
    int u = $urandom_range(sessions - 1);
    int others[$];
    int short_session[$];
    string short_text[$];
    string long_text;
    string follower_text;
    int gap;

    for (int s = 0; s < sessions; s++) if (s != u) others.push_back(s);
    others.shuffle();
    for (int j = 0; j < SHORTS; j++) begin
      short_session.push_back(others[j]);
      short_text.push_back(build_order(others[j], round, ROLE_SHORT, j, $urandom_range(120, 100)));
    end
    long_text = build_order(u, round, ROLE_LONG, 0, $urandom_range(400, 360));
    follower_text = build_order(u, round, ROLE_FOLLOWER, 0, 100);
    round_lead.push_back(lead);
    round_place.push_back(place);
    round_spacing.push_back(spacing);
    round_grown.push_back(grown);

    foreach (short_text[j])
    env.driver[DIR_CLIENT].push_segment(short_session[j], head_of(short_text[j]), 0);
    env.driver[DIR_CLIENT].push_segment(u, long_text, 0);
    env.driver[DIR_CLIENT].push_segment(u, head_of(follower_text), 0);

    gap = lead - 1 - (follower_text.len() - 8 + 7) / 8;
    if (gap < 0) gap = 0;
    for (int j = 0, k = 0; k <= SHORTS; k++) begin
      int idle = k == 0 ? gap : spacing;
      if (k == place) begin
        env.driver[DIR_CLIENT].push_segment(u, tail_of(follower_text), idle);
      end else begin
        env.driver[DIR_CLIENT].push_segment(short_session[j], tail_of(short_text[j]), idle);
        j++;
      end
    end
    while (!env.driver[DIR_CLIENT].idle()) @(posedge env.ctrl_vif.clk);
    env.drain(50);
  endtask

  // Beats of a message's first segment on exchange out, from the segment monitor's record
  function int first_segment(longint cycle, int session);
    int count = 0;
    int low = 0;
    int high = beat_cycle.size();
    while (low < high) begin
      int middle = (low + high) / 2;
      if (beat_cycle[middle] < cycle) low = middle + 1;
      else high = middle;
    end
    for (int k = low; k < beat_cycle.size() && beat_session[k] == session; k++) count++;
    return count;
  endfunction

  // A short order counts as picked ahead of U's rest when its first segment of at least two
  // beats started on exchange out while U was open and at least 15 cycles after the
  // follower's last input beat. The follower's key reaches the scheduler at T + 9, the
  // comparison tree takes 2 cycles and a pick reaches the port 4 cycles later. A lone cut-in
  // beat does not count, because it takes no quantum. A round sets the case up with at least
  // two such orders.
  function void count_setups();
    alb_ideal ideal = env.sb.ideal;
    int index[string];
    longint worst_excess;
    int worst_round = -1;
    int late_rounds = 0;

    foreach (env.sb.ideal_seen[i])
    if (ideal.forwarded[i] && env.sb.ideal_seen[i] >= 0) index[base_id(env.sb.ideal_name[i])] = i;
    foreach (order_id[k])
    alb_log::check(index.exists(order_id[k]), $sformatf(
                   "order %s never seen on exchange out", order_id[k]));

    for (int r = 0; r < round_lead.size(); r++) begin
      int long_index = -1;
      int follower_index = -1;
      int ahead = 0;
      int waiting;
      longint from;
      longint bound;
      longint excess;
      foreach (order_id[k])
      if (order_round[k] == r && index.exists(order_id[k])) begin
        if (order_role[k] == ROLE_LONG) long_index = index[order_id[k]];
        if (order_role[k] == ROLE_FOLLOWER) follower_index = index[order_id[k]];
      end
      if (long_index < 0 || follower_index < 0) continue;

      from = ideal.last_beat[follower_index] + 15;
      foreach (order_id[k])
      if (order_round[k] == r && order_role[k] == ROLE_SHORT && index.exists(order_id[k])) begin
        int i = index[order_id[k]];
        if (env.sb.ideal_seen[i] >= from && env.sb.ideal_seen[i] > env.sb.ideal_seen[long_index] &&
            env.sb.ideal_seen[i] < env.sb.ideal_done[long_index] &&
            first_segment(env.sb.ideal_seen[i], ideal.session[i]) >= 2)
          ahead++;
      end

      bound = ideal.first[follower_index] + ideal.allowance;
      if (ideal.due(follower_index) > bound) bound = ideal.due(follower_index);
      excess = env.sb.ideal_seen[follower_index] - bound;
      waiting = ideal.most_waiting(follower_index, env.sb.ideal_done);
      if (ahead >= 2) setups++;
      if (excess > 0) late_rounds++;
      if (ahead >= 2 && (worst_round < 0 || excess > worst_excess)) begin
        worst_round = r;
        worst_excess = excess;
      end
      $display(
          "round %0d: lead %0d, follower's end %0d of %0d, spacing %0d, counter %s; U on session %0d, T %0d, first byte %0d, last %0d; follower T %0d, due %0d, ideal %0d, bound %0d, first byte %0d (%0d past the bound); %0d short orders picked ahead of U's rest, %0d messages waiting",
          r, round_lead[r], round_place[r] + 1, SHORTS + 1,
          round_spacing[r], round_grown[r] ? "1,000,000" : "low", ideal.session[long_index],
          ideal.last_beat[long_index], env.sb.ideal_seen[long_index],
          env.sb.ideal_done[long_index], ideal.last_beat[follower_index],
          ideal.due(follower_index), ideal.first[follower_index], bound,
          env.sb.ideal_seen[follower_index], excess, ahead, waiting);
    end
    $display("sched ahead quanta: %0d of %0d rounds with at least 2 short orders picked ahead of U's rest, %0d followers past their bound, worst of those rounds %0d cycles (round %0d)",
             setups, round_lead.size(), late_rounds, worst_excess, worst_round);
  endfunction

  virtual task run();
    void'($value$plusargs("ROUNDS=%d", rounds));
    env.wait_init();
    setup_load(sessions);
    env.exchange_out.check_quanta = 1;
    fork
      watch_segments();
    join_none
    for (int r = 0; r < rounds; r++) begin
      if (r == rounds / 2) jump_counters();
      send_round(r, r >= rounds / 2);
    end
    env.drain();
    report_load("sched ahead quanta");
    env.sb.check_ideal(orders);
    explain_late(20);
    count_setups();
    alb_log::check(setups > 0, $sformatf(
                   "cover: %0d rounds with at least 2 short orders picked ahead of an urgent order's rest",
                   setups));
  endtask
endclass
