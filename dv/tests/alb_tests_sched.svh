// Exchange-out scheduler under stalls, runs and host messages

class alb_test_sched_base extends alb_test_hold_base;
  localparam int SHORT = 0;
  localparam int PAIR = 1;

  int kind[64];
  int orders;
  int long_max = 408;
  bit traffic_done;

  // Segment monitor
  string tail[64];
  int open_bytes[64];
  int held_session = -1;
  int held_bytes;
  int segment_beats;
  bit segment_first;
  bit stalled_before;
  bit previous_stalled;
  bit trace;
  int cut_ins;
  int stalled_cut_ins;
  int stall_cycles;
  int segments_going_on;

  // Port cycle and session of every exchange-out beat, and the host messages among them, for
  // the account of a late order
  longint beat_cycle[$];
  int beat_session[$];
  string text[64];
  longint start[64];
  int message_beats[64];
  longint order_end[64][$];
  int long_started[$];
  int host_session[$];
  longint host_first[$];
  longint host_last[$];

  function new(alb_env env);
    super.new(env);
    trace = $test$plusargs("SCHED_TRACE");
  endfunction

  // A segment may end inside a message only where the output switches session, except for a
  // new message's lone first beat, which the rest of its first quantum may follow at once
  task watch_segments();
    forever begin
      @(posedge env.exchange_out_vif.clk);
      if (env.in_reset) continue;
      if (env.exchange_out_vif.tvalid && !env.exchange_out_vif.tready) begin
        stall_cycles++;
        stalled_before = 1;
      end else if (env.exchange_out_vif.tvalid) begin
        take_beat();
        previous_stalled = stalled_before;
        stalled_before = 0;
      end
    end
  endtask

  function void take_beat();
    int s = env.exchange_out_vif.tuser;
    int n = 0;
    string end_mark;
    while (n < 8 && env.exchange_out_vif.tkeep[n]) n++;
    if (s >= 64) return;
    beat_cycle.push_back(g_cycle);
    beat_session.push_back(s);
    if (trace)
      $display("exchange out beat: cycle %0d session %0d bytes %0d last %0d after stall %0d",
               g_cycle, s, n, env.exchange_out_vif.tlast, stalled_before);

    if (held_session >= 0 && s == held_session) begin
      segments_going_on++;
      alb_log::check(0, $sformatf(
                     "exchange out session %0d: segment ends inside a message after %0d bytes and the session goes on at cycle %0d",
                     s, held_bytes, g_cycle));
    end
    held_session = -1;

    if (segment_beats == 0) segment_first = open_bytes[s] == 0;
    segment_beats++;
    if (open_bytes[s] == 0) begin
      start[s] = g_cycle;
      text[s] = "";
      message_beats[s] = 0;
    end
    message_beats[s]++;
    if (message_beats[s] == 20 && kind[s] == PAIR) long_started.push_back(s);
    for (int b = 0; b < n; b++) tail[s] = {tail[s], string'(env.exchange_out_vif.tdata[8*b+:8])};
    if (tail[s].len() > 16) tail[s] = tail[s].substr(tail[s].len() - 16, tail[s].len() - 1);
    if (text[s].len() < 32)
      for (int b = 0; b < n; b++) text[s] = {text[s], string'(env.exchange_out_vif.tdata[8*b+:8])};
    open_bytes[s] += n;
    end_mark = tail[s].len() >= 8 ? tail[s].substr(tail[s].len() - 8, tail[s].len() - 5) : "";
    if (end_mark == {string'(SOH), "10="} && tail[s][tail[s].len()-1] == SOH) begin
      open_bytes[s] = 0;
      if (trace) $display("message end: session %0d from %0d to %0d: %s", s, start[s], g_cycle, show(text[s]));
      if (find_text(text[s], {string'(SOH), "35=B", string'(SOH)}) > 0) begin
        host_session.push_back(s);
        host_first.push_back(start[s]);
        host_last.push_back(g_cycle);
      end else begin
        order_end[s].push_back(g_cycle);
      end
    end

    if (env.exchange_out_vif.tlast) begin
      if (segment_beats == 1 && segment_first && open_bytes[s] > 0) begin
        foreach (open_bytes[other])
        if (other != s && open_bytes[other] > 0) begin
          cut_ins++;
          if (previous_stalled) stalled_cut_ins++;
          break;
        end
      end else if (open_bytes[s] > 0) begin
        held_session = s;
        held_bytes = open_bytes[s];
      end
      segment_beats = 0;
    end
  endfunction

  // Exchange out stalled for 1 to 8 cycles at a time, between runs of 1 to 12 ready cycles
  task stall_exchange();
    while (!traffic_done) begin
      env.exchange_out.ready_percent = 100;
      repeat ($urandom_range(12, 1)) @(posedge env.exchange_out_vif.clk);
      env.exchange_out.ready_percent = 0;
      repeat ($urandom_range(8, 1)) @(posedge env.exchange_out_vif.clk);
    end
    env.exchange_out.ready_percent = 100;
  endtask

  function string client_order(int s, int n, int length);
    alb_fix_msg entry = new_order(s, $sformatf("%0d_%0d", s, n), "ACC3", "ESZ6", "1", "1", "6012");
    // Short orders are padded in their ClOrdID, which leaves room for no 58
    return sized(entry, length, length < 110 ? "11" : "58");
  endfunction

  function string exchange_report(int s, int n, int length);
    alb_fix_msg report = header(DIR_EXCHANGE, s, "8");
    report.add("37", "X");
    report.add("11", $sformatf("U%0d_%0d", s, n));
    report.add("17", "E");
    report.add("150", "0");
    report.add("39", "0");
    report.add("151", "1");
    return sized(report, length, "37");
  endfunction

  // In every block of four sessions that has pairs, the first two or three send the same lengths:
  // a long order and its 100-byte follower, then up to two short orders. The other sessions send
  // short orders. Every stream starts at the same offset, so the pair sessions of a block end
  // their long orders one slot of the round apart.
  function void queue_load(int volume, int pair_percent);
    for (int block = 0; block < sessions; block += 4) begin
      int lengths[$];
      int sent = 0;
      bit pairs = block == 0 || $urandom_range(99) < pair_percent;
      int pair_sessions = $urandom_range(3, 2);
      while (sent < volume) begin
        int shorts = $urandom_range(2);
        lengths.push_back($urandom_range(long_max, 384));
        lengths.push_back(100);
        sent += lengths[lengths.size()-2] + 100;
        repeat (shorts) begin
          lengths.push_back($urandom_range(140, 100));
          sent += lengths[lengths.size()-1];
        end
      end
      for (int s = block; s < block + 4 && s < sessions; s++) begin
        kind[s] = pairs && s < block + pair_sessions ? PAIR : SHORT;
        sent = 0;
        for (int n = 0; sent < volume; n++) begin
          int length = kind[s] == PAIR ? lengths[n % lengths.size()] : $urandom_range(140, 100);
          env.send(DIR_CLIENT, s, client_order(s, n, length));
          env.send(DIR_EXCHANGE, s, exchange_report(s, n, length));
          sent += length;
          orders++;
        end
      end
    end
  endfunction

  task target_load();
    for (int d = 0; d < 2; d++) begin
      env.segment_min[d] = 256;
      env.segment_max[d] = 256;
      env.paced[d] = 1;
    end
    @(negedge env.ctrl_vif.clk);
    env.driver[0].count_stalls = 1;
    env.driver[1].count_stalls = 1;
    env.emit(DIR_CLIENT);
    env.emit(DIR_EXCHANGE);
  endtask

  // Every order past max(T + 28, F_ideal + 24), with the sessions that held exchange out from its
  // ideal first byte at the port to its own first byte. An order that waited for a host message
  // of its session is counted by whether the host message started before or after the order's
  // decision reached the scheduler.
  int late_host_before;
  int late_host_after;
  int late_other;

  function void explain_late(int limit);
    int shown = 0;
    alb_ideal ideal = env.sb.ideal;
    int taken[64];
    longint last_out[$];

    // Last port beat of every forwarded order, by session order
    foreach (env.sb.ideal_seen[i]) begin
      int s = ideal.session[i];
      last_out.push_back(-1);
      if (!ideal.forwarded[i] || env.sb.ideal_seen[i] < 0) continue;
      if (taken[s] < order_end[s].size()) last_out[i] = order_end[s][taken[s]++];
    end

    foreach (env.sb.ideal_seen[i]) begin
      int waiting = 0;
      longint bound;
      longint from;
      string held = "";
      string host = "";
      int cursor = 0;
      int run_session = -1;
      int run_beats = 0;
      int kind_of_wait = 0;
      if (!ideal.forwarded[i] || env.sb.ideal_seen[i] < 0) continue;
      bound = ideal.first[i] + ideal.allowance;
      if (ideal.due(i) > bound) bound = ideal.due(i);
      if (env.sb.ideal_seen[i] <= bound) continue;

      foreach (host_session[h])
      if (host_session[h] == ideal.session[i] && host_last[h] >= ideal.decided[i] &&
          host_first[h] <= env.sb.ideal_seen[i]) begin
        bit after = host_first[h] >= ideal.decided[i] + 4;
        kind_of_wait = after ? 2 : 1;
        host = {host, $sformatf(", host message of the session at %0d to %0d, started %s the decision",
                                host_first[h], host_last[h], after ? "after" : "before")};
      end
      case (kind_of_wait)
        1: late_host_before++;
        2: late_host_after++;
        default: late_other++;
      endcase
      if (shown >= limit) continue;
      shown++;

      // Forwarded orders decided by its decision whose last beat had not reached the port
      foreach (last_out[k])
      if (k != i && ideal.forwarded[k] && ideal.decided[k] <= ideal.decided[i] &&
          last_out[k] > ideal.decided[i] + 4)
        waiting++;
      host = {host, $sformatf(", %0d other orders decided and not sent at its decision", waiting)};

      from = ideal.first[i] + 4;
      while (cursor < beat_cycle.size() && beat_cycle[cursor] < from) cursor++;
      for (int k = cursor; k < beat_cycle.size() && beat_cycle[k] < env.sb.ideal_seen[i]; k++) begin
        if (beat_session[k] != run_session && run_beats > 0) begin
          held = {held, $sformatf(" s%0d:%0d", run_session, run_beats)};
          run_beats = 0;
        end
        run_session = beat_session[k];
        run_beats++;
      end
      if (run_beats > 0) held = {held, $sformatf(" s%0d:%0d", run_session, run_beats)};
      for (int k = i - 1; k >= 0; k--)
      if (ideal.session[k] == ideal.session[i]) begin
        if (ideal.forwarded[k])
          held = {held, $sformatf(", previous order T %0d, D %0d, %0d beats, first byte %0d, ideal %0d",
                                  ideal.last_beat[k], ideal.decided[k], ideal.beats[k],
                                  env.sb.ideal_seen[k], ideal.first[k])};
        break;
      end
      $display(
          "late order: session %0d, T %0d, D %0d, %0d beats, first byte %0d, ideal %0d, bound %0d, exchange out from %0d (session:beats):%s%s",
          ideal.session[i], ideal.last_beat[i], ideal.decided[i], ideal.beats[i],
          env.sb.ideal_seen[i], ideal.first[i], bound, from, held, host);
    end
    $display("late orders: %0d behind a host message of their session started before their decision, %0d started after it, %0d others",
             late_host_before, late_host_after, late_other);
  endfunction

  function void report_load(string name);
    int pairs = 0;
    for (int s = 0; s < sessions; s++) if (kind[s] == PAIR) pairs++;
    $display("%s: %0d orders, %0d sessions with long orders, input stall cycles %0d and %0d",
             name, orders, pairs, env.driver[0].stalled, env.driver[1].stalled);
    $display("%s: %0d cut-ins, %0d of them behind a stalled beat, %0d stall cycles, %0d segments going on",
             name, cut_ins, stalled_cut_ins, stall_cycles, segments_going_on);
  endfunction
endclass

// Short orders on every session and long ones on a few, offered in waves while exchange out
// stalls often, so that messages end and cut in across stalls
class alb_test_sched_stall extends alb_test_sched_base;
  function new(alb_env env);
    super.new(env);
  endfunction

  virtual task run();
    int waves = 300;
    int long_sessions = sessions < 16 ? 2 : sessions / 8;
    int next_order[64];
    void'($value$plusargs("WAVES=%d", waves));
    env.wait_init();
    setup_load(sessions);
    env.segment_min[DIR_CLIENT] = 16;
    env.segment_max[DIR_CLIENT] = 256;
    env.exchange_out.check_quanta = 1;
    for (int s = 0; s < long_sessions; s++) kind[s] = PAIR;
    fork
      watch_segments();
      stall_exchange();
    join_none

    // Orders stay in the table, so the waves end before half of it is used
    for (int w = 0; w < waves && orders < env.orders / 2; w++) begin
      int count = $urandom_range(sessions < 6 ? sessions : 6, 1);
      for (int k = 0; k < count; k++) begin
        int s = $urandom_range(sessions - 1);
        int length = s < long_sessions && $urandom_range(1) ? $urandom_range(400, 300) :
            $urandom_range(140, 100);
        env.send(DIR_CLIENT, s, client_order(s, next_order[s]++, length));
        orders++;
      end
      env.emit(DIR_CLIENT);
      while (!env.driver[0].idle()) @(posedge env.ctrl_vif.clk);
      repeat ($urandom_range(200, 10)) @(posedge env.ctrl_vif.clk);
    end
    env.drain();
    traffic_done = 1;
    report_load("sched stall");
    alb_log::check(env.sb.first_byte_count == orders && stalled_cut_ins > 0 && stall_cycles > 0,
                   $sformatf("cover: %0d of %0d orders forwarded, %0d cut-ins behind a stalled beat, %0d stall cycles",
                             env.sb.first_byte_count, orders, stalled_cut_ins, stall_cycles));
  endtask
endclass

// Target load where some sessions send a long order and its follower, so that followers fall
// past due while another session's long order is sent
class alb_test_sched_runs extends alb_test_sched_base;
  string label = "sched runs";
  bit every_block;

  function new(alb_env env);
    super.new(env);
  endfunction

  virtual task run();
    int volume = sessions < 16 ? 12000 : 4000;
    void'($value$plusargs("VOLUME=%d", volume));
    env.wait_init();
    setup_load(sessions);
    env.exchange_out.check_quanta = 1;
    fork
      watch_segments();
    join_none
    queue_load(volume, every_block ? 100 : $urandom_range(75, 50));
    target_load();
    env.drain();
    report_load(label);
    env.sb.check_ideal(orders);
    explain_late(20);
    alb_log::check(cut_ins > 0, "cover: no cut-in on exchange out");
  endtask
endclass

// Long orders in every block, so that a short order that cut in with its first beat can wait
// for its rest behind new runs of other sessions while its follower is due
class alb_test_sched_cutin extends alb_test_sched_runs;
  function new(alb_env env);
    super.new(env);
    label = "sched cutin";
    every_block = 1;
    long_max = 400;
  endfunction
endclass

// Target load with host messages of up to 1,024 bytes on exchange out, on sessions that carry
// orders at the same time
class alb_test_sched_host extends alb_test_sched_base;
  int host_messages;

  function new(alb_env env);
    super.new(env);
  endfunction

  function alb_fix_msg host_news(int s);
    alb_fix_msg m = new();
    m.add("35", "B");
    m.add("34", "1");
    m.add("49", "GATE");
    m.add("56", "XCHG");
    m.add("148", "load");
    m.add("33", "1");
    return m;
  endfunction

  // Host messages of 160 to 320 bytes on a session whose long order has sent 20 beats, so that
  // they are stored before the order ends and its follower is due, and 1,024-byte ones on any
  // session now and then
  task send_host_messages();
    int host_percent = 50;
    longint next_long = g_cycle + $urandom_range(5000, 2000);
    void'($value$plusargs("HOST_PERCENT=%d", host_percent));
    while (!traffic_done) begin
      @(posedge env.ctrl_vif.clk);
      while (long_started.size() > 0) begin
        int s = long_started.pop_front();
        if ($urandom_range(99) >= host_percent || host_due(s)) continue;
        env.send_host(1, s, 1, sized(host_news(s), $urandom_range(320, 160)));
        host_messages++;
      end
      if (g_cycle >= next_long) begin
        env.send_host(1, $urandom_range(sessions - 1), 1, sized(host_news(0), 1024));
        host_messages++;
        next_long = g_cycle + $urandom_range(5000, 2000);
      end
    end
  endtask

  function bit host_due(int s);
    return env.sb.pending[env.sb.slot(OUT_EXCHANGE, s, SRC_HOST)].size() > 0;
  endfunction

  virtual task run();
    int volume = sessions < 16 ? 12000 : 4000;
    void'($value$plusargs("VOLUME=%d", volume));
    env.wait_init();
    setup_load(sessions);
    env.exchange_out.check_quanta = 1;
    fork
      watch_segments();
      send_host_messages();
    join_none
    queue_load(volume, 50);
    target_load();
    env.wait_inputs_idle();
    traffic_done = 1;
    env.drain();
    report_load("sched host");
    $display("sched host: %0d host messages", host_messages);
    env.sb.check_ideal(orders);
    explain_late(20);
    alb_log::check(late_host_after == 0, $sformatf(
                   "%0d orders past their first-byte bound behind a host message of their session that started after their decision",
                   late_host_after));
    alb_log::check(host_messages > 0, "cover: no host message sent");
  endtask
endclass

// Target load in blocks of eight sessions, each block in alternate rounds. The first three
// sessions of a block end a long order and its follower in their slots, each long order's run
// holding back the next. The fourth ends a short order A and its follower B, and A cuts in while
// the last run is sent. The fifth ends a long order W early in its slot and its follower, so that
// W is decided while that run still goes on, with B due before W. The rest send short orders.
// Lengths vary by period, and W's end drifts through the first 14 beats of its slot.
class alb_test_sched_started_ahead extends alb_test_sched_base;
  localparam int PERIOD = 512;
  localparam int RUNS = 3;

  int next_order[64];

  // Order numbers of every A and W
  int pair_orders[64][$];
  int new_orders[64][$];

  function new(alb_env env);
    super.new(env);
  endfunction

  function void send_order(int s, int length);
    env.send(DIR_CLIENT, s, client_order(s, next_order[s], length));
    env.send(DIR_EXCHANGE, s, exchange_report(s, next_order[s], length));
    next_order[s]++;
    orders++;
  endfunction

  // Orders of 100 to 400 bytes that fill this many bytes of the stream, none of 122 bytes,
  // which sized() would make 123
  function void fill(int s, int bytes);
    int count;
    if (bytes == 0) return;
    if (bytes < 100) bytes += PERIOD;
    count = (bytes + 399) / 400;
    for (int k = 0; k < count; k++) begin
      int length = k == count - 1 ? bytes : bytes / count;
      if (length == 122) length = k == count - 1 ? 121 : 123;
      send_order(s, length);
      bytes -= length;
    end
  endfunction

  function int draw(int low, int high);
    int length;
    do length = $urandom_range(high, low); while (length == 122);
    return length;
  endfunction

  // Every session sends 512 bytes in two rounds, and base is the stream offset of its block's
  // segment in the block's round
  task queue_roles(int volume);
    for (int s = 0; s < sessions; s++) begin
      int place = s % 8;
      int base = (s / 8) % 2 * 256;
      int sent = 0;
      if (place > RUNS + 1) begin
        kind[s] = SHORT;
        while (sent < volume) begin
          int length = draw(100, 140);
          send_order(s, length);
          sent += length;
        end
        continue;
      end

      kind[s] = place == RUNS ? SHORT : PAIR;

      // W ends 32 to 112 bytes into the segment
      if (place == RUNS + 1) begin
        int position = (base + 168) % PERIOD;
        fill(s, position);
        for (int start = base + PERIOD; position < volume; start += PERIOD) begin
          int low = start + 32 - position;
          int high = start + 112 - position;
          int length = draw(low > 384 ? low : 384, high < 412 ? high : 412);
          int follower = draw(100, 112);
          new_orders[s].push_back(next_order[s]);
          send_order(s, length);
          send_order(s, follower);
          position += length + follower;
        end
        continue;
      end

      fill(s, place < RUNS ? (base + 256) % PERIOD : base);
      for (; sent < volume; sent += PERIOD) begin
        if (place == RUNS) begin
          int first = draw(100, 112);
          int second = draw(124, 140);
          pair_orders[s].push_back(next_order[s]);
          send_order(s, first);
          send_order(s, second);
          send_order(s, PERIOD - first - second);
        end else begin
          int second = draw(100, 127);
          send_order(s, PERIOD - second);
          send_order(s, second);
        end
      end
    end
  endtask

  // W meets the case when, at its decision, A has started and not ended, and B ended up to 40
  // cycles before W. With A's first beat sent, A's effective deadline and B's due cycle are both
  // before W's due cycle.
  function int count_setups();
    alb_ideal ideal = env.sb.ideal;
    int index[64][$];
    int setups = 0;
    foreach (ideal.session[i]) if (ideal.forwarded[i]) index[ideal.session[i]].push_back(i);
    for (int s = 1; s < sessions; s++)
    for (int k = 0; k < new_orders[s].size(); k++) begin
      int w;
      if (new_orders[s][k] >= index[s].size()) continue;
      w = index[s][new_orders[s][k]];
      for (int j = 0; j < pair_orders[s-1].size(); j++) begin
        int a;
        int b;
        if (pair_orders[s-1][j] + 1 >= index[s-1].size()) continue;
        a = index[s-1][pair_orders[s-1][j]];
        b = index[s-1][pair_orders[s-1][j] + 1];
        if (ideal.last_beat[b] < ideal.last_beat[w] &&
            ideal.last_beat[b] >= ideal.last_beat[w] - 40 &&
            env.sb.ideal_seen[a] >= 0 && env.sb.ideal_seen[a] < ideal.decided[w] &&
            env.sb.ideal_done[a] > ideal.decided[w] &&
            ideal.due(b) - (ideal.beats[a] - 1) < ideal.due(w) && ideal.due(b) < ideal.due(w))
          setups++;
      end
    end
    return setups;
  endfunction

  virtual task run();
    int setups;
    int volume = sessions < 16 ? 12000 : 4000;
    void'($value$plusargs("VOLUME=%d", volume));
    env.wait_init();
    setup_load(sessions);
    env.exchange_out.check_quanta = 1;
    fork
      watch_segments();
    join_none
    queue_roles(volume);
    target_load();
    env.drain();
    report_load("sched started ahead");
    env.sb.check_ideal(orders);
    explain_late(20);
    setups = count_setups();
    $display("sched started ahead: %0d long orders decided while a started short order with an earlier follower waited",
             setups);
    alb_log::check(setups > 0, $sformatf(
                   "cover: %0d long orders decided while a started short order with an earlier follower waited",
                   setups));
  endtask
endclass

// One session sends short orders back to back at line rate on client in, so that exchange out
// always holds one of its orders waiting, and two host messages on exchange out queue on that
// session. Neither can wait for the session to drain, so each must leave through the wait limit.
class alb_test_host_wait_cap extends alb_test_sched_host;
  localparam int BUSY = 2;
  localparam int WAIT_LIMIT = 511;

  // Neither the specification nor the testbench gives the path from the host port to the
  // scheduler, so the bound allows 32 cycles for it
  localparam int HOST_PIPELINE = 32;

  // The specification lets an order whose last beat arrived about 4 cycles before the host
  // message's start go unseen; we count an order as waiting only from 8 cycles after its last beat
  localparam int UNSEEN_MARGIN = 8;

  longint host_in[$];
  longint stream_start = -1;

  function new(alb_env env);
    super.new(env);
  endfunction

  // Last s_host beat of every host message, and the first client-in beat
  task watch_inputs();
    forever begin
      @(posedge env.host_vif.clk);
      if (env.in_reset) continue;
      if (env.host_vif.tvalid && env.host_vif.tready && env.host_vif.tlast) host_in.push_back(g_cycle);
      if (stream_start < 0 && env.client_in_vif.tvalid && env.client_in_vif.tready)
        stream_start = g_cycle;
    end
  endtask

  // The first message renumbered 200 cycles into the stream, the second unchanged 100 cycles
  // after the first has left
  task send_pair();
    while (stream_start < 0) @(posedge env.ctrl_vif.clk);
    repeat (200) @(posedge env.ctrl_vif.clk);
    env.send_host(1, BUSY, 1, sized(host_news(BUSY), $urandom_range(320, 160)));
    host_messages++;
    while (host_session.size() == 0 && g_cycle < stream_start + 1500) @(posedge env.ctrl_vif.clk);
    repeat (100) @(posedge env.ctrl_vif.clk);
    env.send_host(1, BUSY, 0, sized(host_news(BUSY), $urandom_range(320, 160)));
    host_messages++;
  endtask

  // Orders of the session waiting for exchange out in this cycle: complete, not rejected and
  // not started
  function int waiting_at(longint cycle, int margin);
    alb_ideal ideal = env.sb.ideal;
    int count = 0;
    foreach (ideal.session[i]) begin
      longint last_beat = ideal.last_beat[i];
      longint decided = ideal.decided[i];
      longint seen = env.sb.ideal_seen[i];
      if (ideal.session[i] != BUSY || last_beat + margin > cycle) continue;
      if (decided <= cycle && !ideal.forwarded[i]) continue;
      if (seen >= 0 && seen <= cycle) continue;
      count++;
    end
    return count;
  endfunction

  // Beats left after this cycle of the session's order on exchange out, 0 when none is open
  function longint open_beats_after(longint cycle);
    foreach (env.sb.ideal_seen[i]) begin
      longint seen = env.sb.ideal_seen[i];
      longint done = env.sb.ideal_done[i];
      if (env.sb.ideal.session[i] == BUSY && seen >= 0 && seen <= cycle && done > cycle)
        return done - cycle;
    end
    return 0;
  endfunction

  function void check_host(int h, longint host_end, longint first, longint last);
    alb_ideal ideal = env.sb.ideal;
    longint wait_cycles = first - host_end;
    longint expiry = host_end + WAIT_LIMIT + HOST_PIPELINE;
    longint open_beats = open_beats_after(expiry);
    longint bound = expiry + open_beats;
    int waiting = waiting_at(first, UNSEEN_MARGIN);
    int idle_cycles = 0;
    int passed = 0;
    int passed_late = 0;

    for (longint cycle = host_end + 1; cycle < first; cycle++)
      if (waiting_at(cycle, 1) == 0) idle_cycles++;

    // Orders that had completed when the host message started and left after it
    foreach (ideal.session[i]) begin
      longint limit = ideal.first[i] + ideal.allowance;
      if (ideal.session[i] != BUSY || !ideal.forwarded[i] || env.sb.ideal_seen[i] < 0) continue;
      if (ideal.last_beat[i] >= first || env.sb.ideal_seen[i] <= first) continue;
      passed++;
      if (ideal.due(i) > limit) limit = ideal.due(i);
      if (env.sb.ideal_seen[i] > limit) passed_late++;
    end

    $display("host wait cap: host message %0d, last s_host beat %0d, first beat %0d, last beat %0d, waited %0d cycles, bound %0d (%0d beats of the open order after %0d), %0d orders waiting at its start, %0d cycles with none waiting, %0d orders passed, %0d of them past their first-byte bound",
             h, host_end, first, last, wait_cycles, bound, open_beats, expiry, waiting,
             idle_cycles, passed, passed_late);

    alb_log::check(first <= bound, $sformatf(
                   "host message %0d on session %0d: first beat at %0d, bound %0d (last s_host beat %0d + %0d + %0d + %0d beats of the open order)",
                   h, BUSY, first, bound, host_end, WAIT_LIMIT, HOST_PIPELINE, open_beats));
    alb_log::check(wait_cycles >= WAIT_LIMIT || waiting == 0, $sformatf(
                   "host message %0d on session %0d: first beat at %0d, %0d cycles after its last s_host beat %0d, with %0d orders of the session waiting",
                   h, BUSY, first, wait_cycles, host_end, waiting));
    alb_log::check(wait_cycles >= WAIT_LIMIT, $sformatf(
                   "cover: host message %0d waited %0d cycles, %0d of them with no order of the session waiting",
                   h, wait_cycles, idle_cycles));
  endfunction

  virtual task run();
    int volume = 19200;
    int sent = 0;
    int segment = 256;
    int gap = 0;
    int counter = 0;
    int shortest = 100;
    int longest = 140;
    string stream = "";
    alb_ideal ideal = env.sb.ideal;
    void'($value$plusargs("SEGMENT=%d", segment));
    void'($value$plusargs("GAP=%d", gap));
    void'($value$plusargs("COUNTER=%d", counter));
    void'($value$plusargs("SHORTEST=%d", shortest));
    void'($value$plusargs("LONGEST=%d", longest));
    void'($value$plusargs("VOLUME=%d", volume));
    env.wait_init();
    setup_load(sessions);
    env.exchange_out.check_quanta = 1;
    fork
      watch_segments();
      watch_inputs();
      send_pair();
    join_none

    // A long exchange-out counter adds a beat to every order, so +GAP can still keep orders waiting
    if (counter > 0) begin
      bit [31:0] data[16];
      data[0] = 0;
      data[1] = 32'(counter);
      env.sb.counter_write(OUT_EXCHANGE, BUSY, counter, g_cycle);
      env.command_expect(CMD_OUT_SEQ_WRITE, BUSY, data, 2, CST_OK, "exchange-out counter");
      env.sb.counter_write_until[OUT_EXCHANGE][BUSY] = g_cycle;
    end

    // Segments back to back on client in unless +GAP is given
    while (sent < volume) begin
      int length;
      do length = $urandom_range(longest, shortest); while (length == 122);
      stream = {stream, client_order(BUSY, orders, length)};
      sent += length;
      orders++;
    end
    for (int k = 0; k < stream.len(); k += segment)
      env.driver[DIR_CLIENT].push_segment(BUSY, stream.substr(k, (k + segment < stream.len() ?
                                          k + segment : stream.len()) - 1), gap);

    env.wait_inputs_idle();
    while (host_messages < 2) @(posedge env.ctrl_vif.clk);
    env.drain();
    traffic_done = 1;
    report_load("host wait cap");
    env.sb.check_ideal(orders);
    explain_late(20);

    alb_log::check(host_in.size() == 2, $sformatf("%0d host messages taken on s_host, 2 sent",
                                                  host_in.size()));
    for (int h = 0; h < host_in.size(); h++) begin
      if (h >= ideal.host_first.size()) begin
        alb_log::check(0, $sformatf(
                       "host message %0d on session %0d, last s_host beat %0d, never left exchange out",
                       h, BUSY, host_in[h]));
        continue;
      end
      check_host(h, host_in[h], ideal.host_first[h], ideal.host_last[h]);
    end
  endtask
endclass
