// Decision pipeline: ClOrdID matches in flight, table occupancy, command order, gap fill

class alb_test_pipe_base extends alb_test;
  // ClOrdID hash rows of both ways, one per key bit
  bit [15:0] hash_row[2][168];
  int bucket_mask;

  // Background load
  bit load_on;
  bit load_done;
  bit load_orders = 1;
  bit load_recycle;
  int load_first_session;
  int load_order_limit = -1;
  int load_orders_sent;
  int load_id;
  string load_account = "LOADACC";
  string load_symbol = "LOAD";
  string load_keys[64][$];
  bit excluded[2][int];

  function new(alb_env env);
    super.new(env);
    // The hash is linear in the key, so row i is the hash of key bit i alone
    for (int way = 0; way < 2; way++)
      for (int i = 0; i < 168; i++)
        hash_row[way][i] = alb_ptr_pkg::h3_hash(alb_ptr_pkg::HT_ORDER, way, 168'(1) << i);
    bucket_mask = env.orders / 2 - 1;
  endfunction

  // Both buckets of a ClOrdID as one number, way 1 in the upper half
  function int text_buckets(string text, int first_position);
    bit [15:0] hash[2] = '{16'd0, 16'd0};
    for (int way = 0; way < 2; way++)
      for (int i = 0; i < text.len(); i++) begin
        byte character = text[i];
        for (int b = 0; b < 8; b++)
          if (character[b]) hash[way] ^= hash_row[way][8*(first_position+i)+b];
      end
    return ((hash[1] & bucket_mask) << 16) | (hash[0] & bucket_mask);
  endfunction

  function int session_buckets(int session);
    bit [15:0] hash[2] = '{16'd0, 16'd0};
    for (int way = 0; way < 2; way++)
      for (int b = 0; b < 6; b++) if (session[b]) hash[way] ^= hash_row[way][160+b];
    return ((hash[1] & bucket_mask) << 16) | (hash[0] & bucket_mask);
  endfunction

  function int key_buckets(int session, string id);
    return text_buckets(id, 0) ^ session_buckets(session);
  endfunction

  function bit key_excluded(int session, string id);
    int pair = key_buckets(session, id);
    return excluded[0].exists(pair & 16'hFFFF) || excluded[1].exists(pair >> 16);
  endfunction

  function string half_key(int index);
    string alphabet = "ABCDEFGHJKLMNPQRSTUVWXYZ23456789";
    string text = "";
    for (int i = 0; i < 4; i++) text = {text, string'(alphabet[(index>>(5*i))&31])};
    return text;
  endfunction

  // Groups of eight-character ClOrdIDs that share both buckets, per_session keys on each of the
  // sessions given, group by group and then session by session. Keys are a four-character
  // prefix and suffix, so a group is every prefix and suffix whose hashes XOR to one target (a
  // meet in the middle over the linear hash). The session bits move that target per session.
  function void shared_groups(int group_sessions[$], int groups, int per_session,
                              ref string keys[$]);
    int bits = 2 * $clog2(env.orders / 2);
    int halves = 1 << ((bits + 5) / 2);
    int per_group = per_session * group_sessions.size();
    int prefix_hash[];
    int suffix_index[int][$];
    int used[2][int];
    int tries = 0;
    keys.delete();
    prefix_hash = new[halves];
    for (int i = 0; i < halves; i++) begin
      prefix_hash[i] = text_buckets(half_key(i), 0);
      suffix_index[text_buckets(half_key(i), 4)].push_back(i);
    end
    while (keys.size() < groups * per_group && tries < 1000) begin
      int target = prefix_hash[0] ^ session_buckets(group_sessions[0]) ^
          text_buckets(half_key(tries * 7919 % halves), 4);
      string found[$];
      tries++;
      if (used[0].exists(target & 16'hFFFF) || used[1].exists(target >> 16)) continue;
      foreach (group_sessions[g]) begin
        int session_hash = session_buckets(group_sessions[g]);
        int count = 0;
        for (int p = 0; p < halves && count < per_session; p++) begin
          int want = target ^ prefix_hash[p] ^ session_hash;
          if (!suffix_index.exists(want)) continue;
          for (int k = 0; k < suffix_index[want].size() && count < per_session; k++) begin
            found.push_back({half_key(p), half_key(suffix_index[want][k])});
            count++;
          end
        end
        if (count < per_session) break;
      end
      if (found.size() < per_group) continue;
      used[0][target&16'hFFFF] = 1;
      used[1][target>>16] = 1;
      excluded[0][target&16'hFFFF] = 1;
      excluded[1][target>>16] = 1;
      foreach (found[k]) keys.push_back(found[k]);
    end
    alb_log::check(keys.size() == groups * per_group, $sformatf(
                   "found %0d colliding ClOrdIDs, wanted %0d", keys.size(), groups * per_group));

    // The model's own hash must agree that each group shares its buckets
    foreach (keys[k]) begin
      int first = k - k % per_group;
      int session = group_sessions[(k % per_group) / per_session];
      bit same = 1;
      for (int way = 0; way < 2; way++)
        same &= env.model.order_bucket(session, keys[k], way) ==
            env.model.order_bucket(group_sessions[0], keys[first], way);
      alb_log::check(same, $sformatf("%s and %s do not share their buckets", keys[k], keys[first]));
    end
  endfunction

  function void colliding_groups(int session, int groups, int per_group, ref string keys[$]);
    int one[$];
    one.push_back(session);
    shared_groups(one, groups, per_group, keys);
  endfunction

  // Short messages, so that ops follow each other as closely as a session allows
  function alb_fix_msg short_header(int dir, int session, string msg_type);
    alb_fix_msg m = new();
    m.add("35", msg_type);
    m.add("34", $sformatf("%0d", env.next_seq[dir][session]++));
    return m;
  endfunction

  function alb_fix_msg short_order(int session, string id, string side, string qty, string px);
    alb_fix_msg m = short_header(DIR_CLIENT, session, "D");
    m.add("11", id);
    m.add("1", "ACC3");
    m.add("55", "ESZ6");
    m.add("54", side);
    m.add("38", qty);
    m.add("40", "2");
    m.add("44", px);
    return m;
  endfunction

  function alb_fix_msg short_replace(int session, string id, string orig, string qty, string px);
    alb_fix_msg m = short_header(DIR_CLIENT, session, "G");
    m.add("11", id);
    m.add("41", orig);
    m.add("1", "ACC3");
    m.add("55", "ESZ6");
    m.add("54", "1");
    m.add("38", qty);
    m.add("40", "2");
    m.add("44", px);
    return m;
  endfunction

  function alb_fix_msg short_cancel(int session, string id, string orig);
    alb_fix_msg m = short_header(DIR_CLIENT, session, "F");
    m.add("11", id);
    m.add("41", orig);
    m.add("55", "ESZ6");
    m.add("54", "1");
    return m;
  endfunction

  function alb_fix_msg short_report(int session, string id, string orig, string exec_type,
                                    string leaves);
    alb_fix_msg m = short_header(DIR_EXCHANGE, session, "8");
    m.add("11", id);
    if (orig != "") m.add("41", orig);
    m.add("150", exec_type);
    m.add("39", exec_type == "F" ? "1" : exec_type);
    m.add("151", leaves);
    return m;
  endfunction

  // Instrument and account of the background load
  task setup_load();
    env.instrument_write(9, price("0.01"), quantity("1"), 1, 0, price("50"), quantity("1000000"),
                         quantity("100000000"));
    env.key_add(HT_SYMBOL, load_symbol, 9);
    env.key_add(HT_ACCOUNT, load_account, 7);
    env.account_write(7, huge(), huge());
  endtask

  function void pace_inputs();
    for (int d = 0; d < 2; d++) begin
      env.segment_min[d] = 256;
      env.segment_max[d] = 256;
      env.paced[d] = 1;
    end
  endfunction

  // The target load from load_first_session up: an order and an exchange report of 100 to 200
  // bytes per session in round robin, cut into 256-byte segments with link overhead. With
  // load_recycle, each report cancels the session's oldest load order, so occupancy holds.
  // Without load_orders, or past load_order_limit, heartbeats take the orders' place.
  task load();
    longint start = g_cycle;
    int reports = 0;
    load_on = 1;
    load_done = 0;
    while (load_on) begin
      for (int s = load_first_session; s < sessions && load_on; s++) begin
        alb_fix_msg order;
        alb_fix_msg report;
        while (load_on && (env.driver[0].beats.size() > 48 || env.driver[1].beats.size() > 48))
          @(posedge env.ctrl_vif.clk);
        if (load_orders && (load_order_limit < 0 || load_orders_sent < load_order_limit)) begin
          string id;
          do id = $sformatf("F%0d", load_id++); while (key_excluded(s, id));
          order = new_order(s, id, load_account, load_symbol, "1", "1", "50.25");
          order.add("58", "x");
          order.set("58", pad_to(order, $urandom_range(200, 100)));
          env.send(DIR_CLIENT, s, order.build());
          load_keys[s].push_back(id);
          load_orders_sent++;
        end else begin
          order = header(DIR_CLIENT, s, "0");
          order.add("58", "x");
          order.set("58", pad_to(order, $urandom_range(200, 100)));
          env.send(DIR_CLIENT, s, order.build());
        end
        if (load_recycle && load_keys[s].size() > 1) begin
          string oldest = load_keys[s].pop_front();
          report = env.execution(s, oldest, "", "4", "4", load_symbol, "1", 0);
        end else begin
          report = env.execution(s, $sformatf("U%0d", load_id++), "", "0", "0", load_symbol, "1", 1);
        end
        report.add("58", "x");
        report.set("58", pad_to(report, $urandom_range(200, 100)));
        env.send(DIR_EXCHANGE, s, report.build());
        reports++;
        env.emit(DIR_CLIENT, 1);
        env.emit(DIR_EXCHANGE, 1);
      end
    end
    env.emit(DIR_CLIENT);
    env.emit(DIR_EXCHANGE);
    $display("load: %0d orders and %0d reports in %0d cycles", load_orders_sent, reports,
             g_cycle - start);
    load_done = 1;
  endtask

  task stop_load();
    load_on = 0;
    wait (load_done);
  endtask

  // A message of the test's own session as one segment, so the load's partial segments wait
  function void send_own(int dir, int session, alb_fix_msg m);
    env.driver[dir].push_segment(session, m.build(), 10);
  endfunction

  // Every message of the session sent and decided
  task wait_decided(int dir, int session);
    int quiet = 0;
    while (quiet < 4) begin
      bit busy = env.stream[dir][session] != "" ||
          (env.driver[dir].current != null && env.driver[dir].current.user == session);
      foreach (env.driver[dir].beats[k]) if (env.driver[dir].beats[k].user == session) busy = 1;
      for (int k = 0; k < env.decision_pending[dir].size(); k++)
        if (env.decision_pending[dir][k].session == session) busy = 1;
      quiet = busy ? 0 : quiet + 1;
      @(posedge env.ctrl_vif.clk);
    end
  endtask

  // Like drain, but gives up after limit cycles, so that a design that loses messages costs one
  // long wait at the end of the test instead of one per step
  task settle(int limit = 5000);
    longint start = g_cycle;
    int quiet = 0;
    env.wait_inputs_idle();
    while (quiet < 50 && g_cycle - start < limit) begin
      @(posedge env.ctrl_vif.clk);
      if (env.sb.outstanding() == 0 && env.decision_pending[0].size() == 0 &&
          env.decision_pending[1].size() == 0 && !env.client_out_vif.tvalid &&
          !env.exchange_out_vif.tvalid && !env.admin_vif.tvalid)
        quiet++;
      else quiet = 0;
    end
  endtask

  task check_latency();
    alb_log::check(
        env.decision_max[0] <= 24 && env.decision_max[1] <= 24, $sformatf(
        "decision latency %0d / %0d cycles exceeds 24", env.decision_max[0], env.decision_max[1]));
  endtask

  task read_counter(int index, output longint value);
    bit [31:0] low;
    bit [31:0] high;
    env.reg_read(REG_COUNTER + 8 * index, low);
    env.reg_read(REG_COUNTER + 8 * index + 4, high);
    value = {high[15:0], low};
  endtask
endclass

// ClOrdID hash matches in flight on one session, ops as close as the streams allow
class alb_test_hash_match_flight extends alb_test_pipe_base;
  function new(alb_env env);
    super.new(env);
  endfunction

  function string pick(string pool[$]);
    return pool[$urandom_range(pool.size()-1)];
  endfunction

  virtual task run();
    int s = 5;
    int rounds = 60;
    int drain_every = 10;
    bit serial = $test$plusargs("SERIAL");
    string keys[$];
    string pool[$];
    void'($value$plusargs("MESSAGES=%d", rounds));
    void'($value$plusargs("DRAIN_EVERY=%d", drain_every));
    env.wait_init();
    setup_example(s, 1);
    env.key_add(HT_ACCOUNT, "ACC4", 4);
    env.account_write(4, huge(), huge());
    colliding_groups(s, 1, 8, keys);
    $display("ClOrdIDs sharing both buckets on session %0d: %p", s, keys);
    for (int d = 0; d < 2; d++) begin
      env.segment_min[d] = 1024;
      env.segment_max[d] = 1024;
    end

    // Directed: one ClOrdID twice, two keys of one bucket, rejected then valid, replace chain
    env.send(DIR_CLIENT, s, short_order(s, keys[0], "1", "2", "6010").build());
    env.send(DIR_CLIENT, s, short_order(s, keys[0], "1", "2", "6010").build());
    env.send(DIR_CLIENT, s, short_order(s, keys[1], "2", "3", "6010.25").build());
    env.send(DIR_CLIENT, s, short_order(s, keys[2], "1", "1", "6010.10").build());
    env.send(DIR_CLIENT, s, short_order(s, keys[2], "1", "1", "6010.50").build());
    env.send(DIR_CLIENT, s, short_replace(s, keys[3], keys[0], "4", "6010").build());
    env.send(DIR_CLIENT, s, short_order(s, keys[3], "1", "1", "6010").build());
    env.send(DIR_CLIENT, s, short_cancel(s, keys[4], keys[1]).build());
    env.send(DIR_CLIENT, s, short_order(s, keys[4], "2", "1", "6010").build());
    env.send(DIR_CLIENT, s, short_replace(s, keys[5], keys[3], "5", "6010").build());
    env.send(DIR_EXCHANGE, s, short_report(s, keys[0], "", "0", "2").build());
    env.send(DIR_EXCHANGE, s, short_report(s, keys[3], keys[0], "5", "4").build());
    env.send(DIR_EXCHANGE, s, short_report(s, keys[4], keys[1], "4", "0").build());
    env.emit(DIR_CLIENT);
    env.emit(DIR_EXCHANGE);
    env.drain();
    env.check_account(3);
    env.check_position(17);
    foreach (keys[k]) order_read(s, keys[k]);

    // A replace report whose 11 and 41 entries differ in side and account
    begin
      alb_fix_msg buy = short_order(s, "SIDEB", "1", "2", "6010");
      buy.set("1", "ACC4");
      env.send(DIR_CLIENT, s, buy.build());
      env.send(DIR_CLIENT, s, short_order(s, "SIDES", "2", "3", "6010").build());
      env.emit(DIR_CLIENT);
      env.drain();
      env.send(DIR_EXCHANGE, s, short_report(s, "SIDEB", "SIDES", "5", "2").build());
      env.emit(DIR_EXCHANGE);
      env.drain();
      env.check_account(3);
      env.check_account(4);
      env.check_position(17);
      order_read(s, "SIDEB");
      order_read(s, "SIDES");
    end

    // Rounds over the colliding keys and two ordinary ones, both inputs at once. A round is a
    // chain on free keys that mostly passes (D, D, a G and an F on them, and the exchange's
    // answers), then a few random messages. Rounds are drained, so that rejects stay within
    // what client out carries and the 24-cycle bound applies.
    pool = keys;
    pool.push_back("PLAIN1");
    pool.push_back("PLAIN2");
    for (int round = 0; round < rounds; round++) begin
      string free_keys[$];
      int count = $urandom_range(3);
      foreach (pool[k]) if (env.model.find_order(s, pool[k]) == null) free_keys.push_back(pool[k]);
      free_keys.shuffle();
      if (free_keys.size() < 4) begin
        foreach (pool[k])
        if (env.model.find_order(s, pool[k]) != null)
          env.send(DIR_EXCHANGE, s, short_report(s, pool[k], "", "4", "0").build());
        env.emit(DIR_EXCHANGE);
        env.drain(20);
        continue;
      end
      begin
        string first = free_keys[0];
        string second = free_keys[1];
        string third = free_keys[2];
        alb_fix_msg fill;
        env.send(DIR_CLIENT, s, short_order(s, first, "1", "2", "6010").build());
        env.send(DIR_CLIENT, s, short_order(s, second, "1", "1", "6010").build());
        env.send(DIR_CLIENT, s, short_replace(s, third, first, "3", "6010").build());
        env.send(DIR_CLIENT, s, short_cancel(s, free_keys[3], second).build());
        if ($urandom_range(3) == 0)
          env.send(DIR_CLIENT, s, short_order(s, first, "1", "1", "6010").build());
        env.send(DIR_EXCHANGE, s, short_report(s, first, "", "0", "2").build());
        fill = short_report(s, second, "", "F", "0");
        fill.add("31", "6010");
        fill.add("32", "1");
        env.send(DIR_EXCHANGE, s, fill.build());
        env.send(DIR_EXCHANGE, s, short_report(s, third, first, "5", "3").build());
      end
      for (int n = 0; n < count; n++) begin
        int kind = $urandom_range(99);
        string id = pick(pool);
        string orig = pick(pool);
        string px = $urandom_range(9) == 0 ? "6010.10" : "6010";
        if (kind < 40) env.send(DIR_CLIENT, s, short_order(s, id, "1", "1", px).build());
        else if (kind < 60)
          env.send(DIR_CLIENT, s, short_replace(s, id, orig, $sformatf(
                   "%0d", $urandom_range(3, 1)), px).build());
        else if (kind < 75) env.send(DIR_CLIENT, s, short_cancel(s, id, orig).build());
        else begin
          alb_fix_msg m;
          case ($urandom_range(5))
            0: begin
              m = short_report(s, id, "", "F", "0");
              m.add("31", "6010");
              m.add("32", "1");
            end
            1: m = short_report(s, id, orig, "4", "0");
            2: m = short_report(s, id, orig, "5", "1");
            3: m = short_report(s, id, orig, "E", "1");
            4: m = short_report(s, id, "", "0", "1");
            default: begin
              m = short_header(DIR_EXCHANGE, s, "9");
              m.add("11", id);
              m.add("41", orig);
              m.add("39", "0");
              m.add("434", $urandom_range(1) ? "2" : "1");
            end
          endcase
          env.send(DIR_EXCHANGE, s, m.build());
        end
        // One message at a time, to tell a fault of ops in flight from one of the sequence
        if (serial) begin
          env.emit(DIR_CLIENT);
          env.emit(DIR_EXCHANGE);
          env.drain(20);
        end
      end
      env.emit(DIR_CLIENT);
      env.emit(DIR_EXCHANGE);
      env.drain(20);
      if (round % drain_every == drain_every - 1) begin
        env.check_account(3);
        env.check_position(17);
      end
    end
    env.drain();
    env.check_account(3);
    env.check_position(17);
    foreach (pool[k]) order_read(s, pool[k]);
    if (!serial)
      alb_log::check(env.model.cover_count.exists("ClOrdID match in flight") &&
                   env.model.cover_count["ClOrdID match in flight"] >= rounds, $sformatf(
                   "only %0d ops met an undecided op with one of their ClOrdIDs",
                   env.model.cover_count.exists("ClOrdID match in flight") ?
                       env.model.cover_count["ClOrdID match in flight"] : 0));
    check_latency();
  endtask
endclass

// Order table at 90% occupancy under the target load, then the stash filled and drained
class alb_test_order_occupancy extends alb_test_pipe_base;
  localparam int GROUPS = 8;
  localparam int PER_GROUP = 7;

  function new(alb_env env);
    super.new(env);
  endfunction

  task end_by_report(int session, string id);
    send_own(DIR_EXCHANGE, session, env.execution(session, id, "", "4", "4", "ESZ6", "1", 0));
  endtask

  virtual task run();
    int s = 0;
    int fill;
    string keys[$];
    longint stash_inserts;
    longint relocations;
    env.wait_init();
    setup_example(s, 1);
    setup_load();
    for (int k = 1; k < sessions; k++) begin
      env.session_write(k, 3, 1, 1);
      env.release_session(k);
    end
    colliding_groups(s, GROUPS, PER_GROUP, keys);
    pace_inputs();

    // Fill to 90% with the load's own orders; the mover runs as it needs to
    fill = env.orders * 9 / 10 - GROUPS * 5;
    load_first_session = 1;
    load_order_limit = fill;
    fork
      load();
    join_none
    while (load_orders_sent < fill) @(posedge env.ctrl_vif.clk);
    load_order_limit = -1;
    load_recycle = 1;
    repeat (2000) @(posedge env.ctrl_vif.clk);
    $display("load orders %0d, model entries %0d of %0d at cycle %0d", load_orders_sent,
             env.model.order_table.num(), env.orders, g_cycle);

    // The load stops inserting while the test fills the stash. A load key that met a full
    // stash would be refused as the specification says, at a time that the model cannot know.
    load_orders = 0;
    load_recycle = 0;
    repeat (1000) @(posedge env.ctrl_vif.clk);

    // Five keys per bucket pair: four slots and one stash entry each, so the stash is full
    for (int g = 0; g < GROUPS; g++)
      for (int k = 0; k < 5; k++)
        send_own(DIR_CLIENT, s, new_order(s, keys[g*PER_GROUP+k], "ACC3", "ESZ6", "1", "1", "6010"));
    wait_decided(DIR_CLIENT, s);
    send_own(DIR_CLIENT, s, new_order(s, keys[5], "ACC3", "ESZ6", "1", "1", "6010"));
    wait_decided(DIR_CLIENT, s);

    // One slot per pair freed, then time for the stash to drain
    for (int g = 0; g < GROUPS; g++) end_by_report(s, keys[g*PER_GROUP]);
    wait_decided(DIR_EXCHANGE, s);
    repeat (3000) @(posedge env.ctrl_vif.clk);

    // A drained stash takes eight more, and refuses the ninth
    for (int g = 0; g < GROUPS; g++)
      send_own(DIR_CLIENT, s, new_order(s, keys[g*PER_GROUP+6], "ACC3", "ESZ6", "1", "1", "6010"));
    wait_decided(DIR_CLIENT, s);
    send_own(DIR_CLIENT, s, new_order(s, keys[PER_GROUP+5], "ACC3", "ESZ6", "1", "1", "6010"));
    wait_decided(DIR_CLIENT, s);
    repeat (500) @(posedge env.ctrl_vif.clk);
    stop_load();
    env.drain();

    alb_log::check(env.model.counters[CNT_REASON_BASE+RSN_TABLE_FULL] == 2, $sformatf(
                   "model refused %0d orders as table full, the test expects the two stash overflows",
                   env.model.counters[CNT_REASON_BASE+RSN_TABLE_FULL]));
    read_counter(CNT_STASH_INSERTS, stash_inserts);
    read_counter(CNT_STASH_MOVES, relocations);
    $display("stash inserts %0d, relocations %0d", stash_inserts, relocations);
    alb_log::check(stash_inserts >= 2 * GROUPS, $sformatf(
                   "stash inserts %0d, at least %0d keys had no free slot",
                   stash_inserts, 2 * GROUPS));
    env.check_account(3);
    env.check_account(7);
    check_latency();
  endtask
endclass

// A replay of ORDERS duplicates leaves every order index free
class alb_test_dup_replay extends alb_test_pipe_base;
  function new(alb_env env);
    super.new(env);
  endfunction

  virtual task run();
    int s = 2;
    int first = 8;
    env.wait_init();
    setup_example(s, 1);
    env.segment_min[DIR_CLIENT] = 1024;
    env.segment_max[DIR_CLIENT] = 1024;
    for (int n = 0; n < first; n++)
      env.send(DIR_CLIENT, s, short_order(s, $sformatf("A%0d", n), "1", "1", "6010").build());
    env.emit(DIR_CLIENT);
    env.drain();
    for (int n = first; n < env.orders - 1; n++)
      env.order_insert(s, $sformatf("H%0d", n), 3, 17, "1", price("6010"), quantity("1"));

    // The client replays its orders with PossDupFlag, all below the expected number
    for (int n = 0; n < env.orders; n++) begin
      alb_fix_msg m = new_order(s, $sformatf("A%0d", n % first), "ACC3", "ESZ6", "1", "1", "6010");
      m.set("34", $sformatf("%0d", 1 + n % first));
      m.add("43", "Y");
      env.next_seq[DIR_CLIENT][s]--;
      env.send(DIR_CLIENT, s, m.build());
      if (n % 64 == 63) env.emit(DIR_CLIENT);
    end
    env.emit(DIR_CLIENT);
    // With ORDERS-1 entries open, the next order takes the last one and the one after is refused
    send_client(s, new_order(s, "AFTER", "ACC3", "ESZ6", "1", "1", "6010"));
    send_client(s, new_order(s, "OVER", "ACC3", "ESZ6", "1", "1", "6010"));
    env.drain();
    alb_log::check(
        env.model.counters[CNT_POSS_DUP] == env.orders && env.model.find_order(s, "AFTER") != null &&
            env.model.counters[CNT_REASON_BASE+RSN_TABLE_FULL] == 1,
        "model disagrees with the test's own outcome of the replay");
    order_read(s, "AFTER");
    env.check_account(3);
  endtask
endclass

// Register writes take effect in order under full traffic
class alb_test_register_order extends alb_test_pipe_base;
  localparam int KILL_ACCOUNT = 20;

  function new(alb_env env);
    super.new(env);
  endfunction

  task poll_command();
    bit [31:0] result;
    int polls;
    env.command_poll(result, polls);
    alb_log::check(!result[0] && result[2:1] == CST_OK, $sformatf(
                   "command result %0d after %0d polls", result, polls));
  endtask

  virtual task run();
    int order_session = 1;
    int stopped_session = 2;
    int rounds = 8;
    void'($value$plusargs("MESSAGES=%d", rounds));
    env.wait_init();
    setup_example(order_session, 1);
    setup_load();
    env.key_add(HT_ACCOUNT, "KILLACC", KILL_ACCOUNT);
    env.account_write(KILL_ACCOUNT, huge(), huge());
    env.session_write(stopped_session, 3, 1, 1);
    for (int k = 3; k < sessions; k++) begin
      env.session_write(k, 3, 1, 1);
      env.release_session(k);
    end
    pace_inputs();
    load_first_session = 3;
    load_recycle = 1;
    fork
      load();
    join_none
    repeat (500) @(posedge env.ctrl_vif.clk);

    // Limit lowered, then the kill cleared at once: orders after the clear see the new limit
    for (int round = 0; round < rounds; round++) begin
      bit [31:0] kill_word;
      env.set_account_kill(KILL_ACCOUNT, 1);
      env.account_write(KILL_ACCOUNT, huge(), huge());
      send_own(DIR_CLIENT, order_session, new_order(
                  order_session, $sformatf("K%0d", round), "KILLACC", "ESZ6", "1", "1", "6010"));
      wait_decided(DIR_CLIENT, order_session);
      repeat ($urandom_range(40)) @(posedge env.ctrl_vif.clk);

      env.reg_write(REG_CMD_INDEX, KILL_ACCOUNT);
      for (int k = 0; k < 8; k++) env.reg_write(REG_CMD_DATA + 4 * k, k < 4 ? 0 : huge() >> (32 * (k - 4)));
      env.reg_write(REG_CMD, CMD_ACCOUNT_WRITE);
      env.model.account_kill[KILL_ACCOUNT] = 0;
      for (int a = 0; a < 32; a++) kill_word[a] = env.model.account_kill[32*(KILL_ACCOUNT/32)+a];
      env.reg_write(REG_ACCOUNT_KILL + 4 * (KILL_ACCOUNT / 32), kill_word);
      env.model.open_limit[KILL_ACCOUNT] = 0;
      for (int n = 0; n < 3; n++)
        send_own(DIR_CLIENT, order_session, new_order(order_session, $sformatf("L%0d_%0d", round, n),
                                             "KILLACC", "ESZ6", "1", "1", "6010"));
      poll_command();
      wait_decided(DIR_CLIENT, order_session);
    end

    // Expected number written, then the session released at once
    for (int round = 0; round < rounds; round++) begin
      longint expected = 100 * (round + 1) + $urandom_range(50);
      alb_fix_msg logout;
      repeat ($urandom_range(40)) @(posedge env.ctrl_vif.clk);
      env.reg_write(REG_CMD_INDEX, stopped_session);
      env.reg_write(REG_CMD_DATA, 1);
      env.reg_write(REG_CMD_DATA + 4, 32'(expected));
      env.reg_write(REG_CMD, CMD_SESSION_WRITE);
      env.reg_write(REG_SESSION_RELEASE, stopped_session);
      env.model.expected_in[DIR_CLIENT][stopped_session] = expected;
      env.model.stopped[stopped_session] = 0;
      env.next_seq[DIR_CLIENT][stopped_session] = expected;
      for (int n = 0; n < 2; n++)
        send_own(DIR_CLIENT, stopped_session, new_order(stopped_session, $sformatf("S%0d_%0d", round, n),
                                               "ACC3", "ESZ6", "2", "1", "6010"));
      logout = header(DIR_CLIENT, stopped_session, "5");
      send_own(DIR_CLIENT, stopped_session, logout);
      poll_command();
      wait_decided(DIR_CLIENT, stopped_session);
    end

    stop_load();
    env.drain();
    alb_log::check(
        env.model.counters[CNT_REASON_BASE+RSN_OPEN_NOTIONAL] == 3 * rounds &&
            env.model.counters[CNT_REASON_BASE+RSN_ACCOUNT_KILL] == rounds &&
            env.model.counters[CNT_SEQ_GAP] == 0,
        "model disagrees with the test's own outcome of the register order");
    env.check_account(KILL_ACCOUNT);
    env.check_account(3);
    check_latency();
  endtask
endclass

// SequenceReset in gap-fill mode is sequence-checked; reset mode sets the expected number
class alb_test_gap_fill extends alb_test_pipe_base;
  function new(alb_env env);
    super.new(env);
  endfunction

  task check_stopped();
    bit [31:0] low;
    bit [31:0] high;
    bit [63:0] want = 0;
    env.reg_read(REG_SESSION_STOPPED, low);
    env.reg_read(REG_SESSION_STOPPED + 4, high);
    for (int k = 0; k < sessions; k++) want[k] = env.model.stopped[k];
    alb_log::check({high, low} == want, $sformatf(
                   "SESSION_STOPPED %016x, model %016x", {high, low}, want));
  endtask

  function alb_fix_msg sequence_reset(int dir, int session, longint number, string new_number,
                                      string mode, bit poss_dup = 0);
    alb_fix_msg m = header(dir, session, "4");
    m.set("34", $sformatf("%0d", number));
    if (poss_dup) m.add("43", "Y");
    if (mode != "") m.add("123", mode);
    m.add("36", new_number);
    return m;
  endfunction

  // A message of the direction that must be accepted once the session runs
  function string probe_message(int dir, int session, string id);
    if (dir == DIR_CLIENT) return new_order(session, id, "ACC3", "ESZ6", "1", "1", "6010").build();
    return env.execution(session, id, "", "0", "0", "ESZ6", "1", 1).build();
  endfunction

  // One SequenceReset, then a release and a probe with the model's expected number
  task step(int dir, int session, alb_fix_msg m, string id, longint want_expected);
    env.send(dir, session, m.build());
    env.emit(dir);
    settle();
    alb_log::check(env.model.expected_in[dir][session] == want_expected, $sformatf(
                   "direction %0d: model expects 34=%0d, the test %0d", dir,
                   env.model.expected_in[dir][session], want_expected));
    check_stopped();
    env.release_session(session);
    env.next_seq[dir][session] = env.model.expected_in[dir][session];
    env.send(dir, session, probe_message(dir, session, id));
    env.emit(dir);
    settle();
  endtask

  virtual task run();
    int s = 3;
    env.wait_init();
    setup_example(s, 1);
    for (int dir = 0; dir < 2; dir++) begin
      string tag = dir == DIR_CLIENT ? "C" : "X";
      env.send(dir, s, probe_message(dir, s, {tag, "0"}));
      env.emit(dir);
      settle();

      // Lower without PossDupFlag: a gap, the number stays
      step(dir, s, sequence_reset(dir, s, 1, "10", "Y"), {tag, "1"}, 2);
      // Lower with PossDupFlag: dropped
      step(dir, s, sequence_reset(dir, s, 1, "10", "Y", 1), {tag, "2"}, 3);
      // Equal: consumed, copied to the admin queue, session stopped; 36 names the next number
      step(dir, s, sequence_reset(dir, s, 4, "5", "Y"), {tag, "3"}, 5);
      step(dir, s, sequence_reset(dir, s, 6, "2x", "Y"), {tag, "4"}, 7);
      // Higher: a gap, the number stays
      step(dir, s, sequence_reset(dir, s, 30, "35", "Y"), {tag, "5"}, 8);
      // Reset mode, explicit and by default: 36 becomes the expected number
      step(dir, s, sequence_reset(dir, s, 999, "40", "N"), {tag, "6"}, 40);
      step(dir, s, sequence_reset(dir, s, 1, "60", ""), {tag, "7"}, 60);
      // Reset mode lowering the number
      step(dir, s, sequence_reset(dir, s, 61, "12", "N"), {tag, "8"}, 12);
    end
    env.check_account(3);
    alb_log::check(
        env.model.counters[CNT_POSS_DUP] == 1 && env.model.counters[CNT_POSS_DUP+CNT_DIR_STEP] == 1 &&
            env.model.counters[CNT_SEQ_GAP] == 2 && env.model.counters[CNT_SEQ_GAP+CNT_DIR_STEP] == 2,
        "model disagrees with the test's own count of gaps and duplicates");
  endtask
endclass

// A D that is rejected while the stash has one entry left must leave it to the D behind it
class alb_test_rejected_claim extends alb_test_pipe_base;
  localparam int GROUPS = 8;
  localparam int PER_GROUP = 12;
  localparam int ROUNDS = 4;

  function new(alb_env env);
    super.new(env);
  endfunction

  virtual task run();
    int s = 1;
    string keys[$];
    string reasons[ROUNDS] = '{"open notional", "collar", "off-tick", "maximum quantity"};
    longint stash_inserts;
    env.wait_init();
    setup_example(s, 1);
    env.key_add(HT_ACCOUNT, "ACC4", 4);
    env.account_write(4, 0, huge());
    colliding_groups(s, GROUPS, PER_GROUP, keys);
    env.segment_min[DIR_CLIENT] = 1024;
    env.segment_max[DIR_CLIENT] = 1024;

    // Seven bucket pairs with five keys take seven stash entries, the eighth pair fills its slots
    for (int g = 0; g < GROUPS; g++)
      for (int k = 0; k < (g < GROUPS - 1 ? 5 : 4); k++)
        env.send(DIR_CLIENT, s, short_order(s, keys[g*PER_GROUP+k], "1", "1", "6010").build());
    env.emit(DIR_CLIENT);
    env.drain();
    read_counter(CNT_STASH_INSERTS, stash_inserts);
    alb_log::check(stash_inserts >= GROUPS - 1, $sformatf(
                   "stash inserts %0d, at least %0d keys had no free slot", stash_inserts,
                   GROUPS - 1));

    // Each round: a D of the eighth pair that a check rejects, a valid D of that pair right
    // behind it, which must take the last stash entry, and a key of a full pair, refused
    for (int round = 0; round < ROUNDS; round++) begin
      string rejected = keys[(GROUPS-1)*PER_GROUP+4+2*round];
      string accepted = keys[(GROUPS-1)*PER_GROUP+5+2*round];
      string refused = keys[round*PER_GROUP+5];
      alb_fix_msg first = short_order(s, rejected, "1", "1", "6010");
      longint full_before = env.model.counters[CNT_REASON_BASE+RSN_TABLE_FULL];
      case (round)
        0: first.set("1", "ACC4");
        1: first.set("44", "6200");
        2: first.set("44", "6010.10");
        default: first.set("38", "200000");
      endcase
      env.send(DIR_CLIENT, s, first.build());
      env.send(DIR_CLIENT, s, short_order(s, accepted, "1", "2", "6010").build());
      env.send(DIR_CLIENT, s, short_order(s, refused, "1", "1", "6010").build());
      env.emit(DIR_CLIENT);
      settle();
      alb_log::check(env.model.find_order(s, rejected) == null &&
                         env.model.find_order(s, accepted) != null &&
                         env.model.find_order(s, refused) == null &&
                         env.model.counters[CNT_REASON_BASE+RSN_TABLE_FULL] == full_before + 1,
                     $sformatf("model after the %s round: %s %s, %s %s, %s %s", reasons[round],
                               rejected, env.model.find_order(s, rejected) == null ? "out" : "in",
                               accepted, env.model.find_order(s, accepted) == null ? "out" : "in",
                               refused, env.model.find_order(s, refused) == null ? "out" : "in"));
      order_read(s, accepted);
      env.check_account(3);

      // Both of the last two keys end, so that the next round starts from one free stash entry
      // whichever of them the design took
      env.send(DIR_EXCHANGE, s, short_report(s, accepted, "", "4", "0").build());
      env.send(DIR_EXCHANGE, s, short_report(s, refused, "", "4", "0").build());
      env.emit(DIR_EXCHANGE);
      settle();
    end
    env.check_account(3);
    env.check_account(4);
    env.check_position(17);
    foreach (keys[k]) order_read(s, keys[k]);
  endtask
endclass

// Table full with inserts and ends in flight, while the stash stands one or two entries from
// full. Each group of keys shares both buckets, so a group of four fills its slots and every
// further key of it needs the stash. The model sees no op in flight, so its answer is the
// specified one.
class alb_test_table_full_race extends alb_test_pipe_base;
  localparam int STASH_GROUPS = 7;
  localparam int RACE_GROUPS = 4;
  localparam int VICTIM_GROUPS = 6;
  // One group keeps a free slot, so that inserts of it race for the slot and the stash
  localparam int SLOT_GROUP = STASH_GROUPS + RACE_GROUPS + VICTIM_GROUPS;
  localparam int GROUPS = SLOT_GROUP + 1;
  localparam int PER_GROUP = 8;
  int s = 1;
  string keys[$];
  int next_key[GROUPS];
  // Open keys that stay from one race to the next, per group
  string members[GROUPS][$];
  int victims_used;
  // Keys of another session, whose buckets no key of the test session uses
  int other = 2;
  string other_keys[$];
  string opened[$];

  function new(alb_env env);
    super.new(env);
  endfunction

  function string take_key(int group);
    alb_log::require(next_key[group] < PER_GROUP, $sformatf("group %0d has no unused key left",
                                                             group));
    return keys[group*PER_GROUP+next_key[group]++];
  endfunction

  function alb_fix_msg valid_order(string id);
    return short_order(s, id, "1", "1", "6010");
  endfunction

  // Rejected for open notional on account 4, after every check that comes ahead of table full
  function alb_fix_msg rejected_order(string id);
    alb_fix_msg m = short_order(s, id, "1", "1", "6010");
    m.set("1", "ACC4");
    return m;
  endfunction

  // Stash entries in use: one per group of five
  task set_stash_free(int free);
    for (int g = 0; g < STASH_GROUPS; g++) begin
      int want = g < 8 - free ? 5 : 4;
      while (members[g].size() < want) begin
        members[g].push_back(take_key(g));
        env.send(DIR_CLIENT, s, valid_order(members[g][$]).build());
      end
    end
    env.emit(DIR_CLIENT);
    settle();
    repeat (500) @(posedge env.ctrl_vif.clk);
  endtask

  // Ends every order that a race opened, then gives the mover time to settle. The host ends
  // them, so that an order that the design refused against the rule costs one failed command
  // here rather than an unknown-order report.
  task clean_up();
    foreach (opened[k])
      if (env.model.find_order(s, opened[k]) != null) begin
        bit [31:0] data[16];
        string_words(opened[k], 5, data, 0);
        env.command_expect(CMD_ORDER_END, s, data, 5, CST_OK, {"order end ", opened[k]});
        env.model.end_order(env.model.find_order(s, opened[k]));
      end
    opened.delete();
    repeat (500) @(posedge env.ctrl_vif.clk);
  endtask

  // The outcome that the rule gives, checked on the model before its outputs are compared
  function void expect_open(string id, bit open, string what);
    alb_log::check((env.model.find_order(s, id) != null) == open, $sformatf(
                   "model, %s: %s %s, the rule gives %s", what, id,
                   env.model.find_order(s, id) != null ? "accepted" : "not accepted",
                   open ? "accepted" : "not accepted"));
  endfunction

  function void check_round(string what, string ids[$]);
    $display("table_full_race: %s", what);
    foreach (ids[k]) opened.push_back(ids[k]);
  endfunction

  // Client orders back to back in one segment, each in flight when the next completes
  task burst(alb_fix_msg orders[$]);
    foreach (orders[k]) env.send(DIR_CLIENT, s, orders[k].build());
    env.emit(DIR_CLIENT);
    settle();
  endtask

  // Key of a race position. Positions cycle over the race groups, and a key is used again
  // once its order has ended.
  function string race_key(int position);
    return keys[(STASH_GROUPS+position%RACE_GROUPS)*PER_GROUP+4+position/RACE_GROUPS];
  endfunction

  // Inserts back to back that need the stash, V valid and R rejected, so that the later ones
  // find the free entries held by the earlier ones. By the rule the first valid ones take the
  // free entries, and every valid one after them is refused.
  task held_places(int free, string pattern);
    string tag = $sformatf("%0d free, %s", free, pattern);
    string ids[$];
    alb_fix_msg orders[$];
    int places = free;
    longint full_before = env.model.counters[CNT_REASON_BASE+RSN_TABLE_FULL];
    int refused = 0;
    for (int k = 0; k < pattern.len(); k++) begin
      ids.push_back(race_key(k));
      orders.push_back(pattern[k] == "V" ? valid_order(ids[k]) : rejected_order(ids[k]));
    end
    burst(orders);
    for (int k = 0; k < pattern.len(); k++) begin
      bit open = pattern[k] == "V" && places > 0;
      if (pattern[k] == "V" && places == 0) refused++;
      if (open) places--;
      expect_open(ids[k], open, $sformatf("%s, position %0d", tag, k));
    end
    alb_log::check(env.model.counters[CNT_REASON_BASE+RSN_TABLE_FULL] == full_before + refused,
                   $sformatf("model, %s: %0d orders refused as table full, the rule gives %0d",
                             tag, env.model.counters[CNT_REASON_BASE+RSN_TABLE_FULL] - full_before,
                             refused));
    check_round(tag, ids);
  endtask

  // A rejected insert of the other session ends gap cycles ahead of a valid one, while every
  // free entry but the one it holds is taken. The valid one's last beat is sent apart so that
  // the two can end this close on one input.
  task close_pair(int free, int gap);
    string tag = $sformatf("%0d free, rejected insert %0d cycles ahead", free, gap);
    string ids[$];
    string rejected = other_keys[4];
    string client_text = "";
    string late_text;
    alb_fix_msg rejected_msg = short_order(other, rejected, "1", "1", "6010");
    int head_bytes;
    for (int k = 0; k < free; k++) ids.push_back(race_key(k));
    rejected_msg.set("1", "ACC4");
    for (int k = 0; k < free - 1; k++) client_text = {client_text, valid_order(ids[k]).build()};
    late_text = valid_order(ids[free-1]).build();
    head_bytes = 8 * ((late_text.len() + 7) / 8 - 1);
    env.wait_inputs_idle();
    if (client_text != "") env.driver[0].push_segment(s, client_text, 10);
    env.driver[0].push_segment(s, late_text.substr(0, head_bytes - 1), client_text == "" ? 10 : 0);
    env.driver[0].push_segment(other, rejected_msg.build(), 0);
    env.driver[0].push_segment(s, late_text.substr(head_bytes, late_text.len() - 1), gap - 1);
    settle();
    alb_log::check(env.model.find_order(other, rejected) == null, $sformatf(
                   "model, %s: the rejected insert is open", tag));
    foreach (ids[k]) expect_open(ids[k], 1, tag);
    check_round(tag, ids);
  endtask

  // Inserts of the group with a free slot, so that the slot and the free stash entries are
  // held by the inserts ahead and freed again by the rejected ones
  task held_slot(int free, string pattern);
    string tag = $sformatf("%0d free and a slot, %s", free, pattern);
    string ids[$];
    alb_fix_msg orders[$];
    int places = free + 1;
    for (int k = 0; k < pattern.len(); k++) begin
      ids.push_back(keys[SLOT_GROUP*PER_GROUP+3+k]);
      orders.push_back(pattern[k] == "V" ? valid_order(ids[k]) : rejected_order(ids[k]));
    end
    burst(orders);
    for (int k = 0; k < pattern.len(); k++) begin
      bit open = pattern[k] == "V" && places > 0;
      if (open) places--;
      expect_open(ids[k], open, $sformatf("%s, position %0d", tag, k));
    end
    check_round(tag, ids);
  endtask

  // An end on exchange in frees a slot of a full group just ahead of an insert of that group,
  // while the free stash entries are taken by inserts right ahead of it. Each race has a group
  // of its own, so that a wrong answer does not carry into the next race.
  task deleted_slot(int free, int offset, bit by_fill);
    int victim = STASH_GROUPS + RACE_GROUPS + victims_used++;
    string tag = $sformatf("%0d free, insert %0d cycles behind the %s", free, offset,
                           by_fill ? "fill" : "cancel");
    string held[$];
    string ended = members[victim].pop_front();
    string inserted;
    string client_text = "";
    string report_text;
    alb_fix_msg report;
    int client_beats;
    int report_beats;
    int lead;
    for (int k = 0; k < free; k++) held.push_back(race_key(k));
    inserted = take_key(victim);
    foreach (held[k]) client_text = {client_text, valid_order(held[k]).build()};
    client_text = {client_text, valid_order(inserted).build()};
    if (by_fill) begin
      report = short_report(s, ended, "", "F", "0");
      report.add("31", "6010");
      report.add("32", "1");
    end else begin
      report = short_report(s, ended, "", "4", "0");
    end
    report_text = report.build();

    // Last beats offset cycles apart; every client order is in one segment
    client_beats = (client_text.len() + 7) / 8;
    report_beats = (report_text.len() + 7) / 8;
    lead = offset + report_beats - client_beats;
    env.wait_inputs_idle();
    env.driver[0].push_segment(s, client_text, 10 + (lead > 0 ? lead : 0));
    env.driver[1].push_segment(s, report_text, 10 + (lead < 0 ? -lead : 0));
    settle();

    foreach (held[k]) expect_open(held[k], 1, {tag, ", takes a free stash entry"});
    expect_open(ended, 0, {tag, ", ended"});
    expect_open(inserted, 1, {tag, ", takes the slot that the end frees"});
    held.push_back(inserted);
    check_round(tag, held);
    foreach (members[victim][k]) order_read(s, members[victim][k]);
  endtask

  // One group of the other session whose buckets differ from every bucket of the test
  // session's groups, filled to its four slots
  task other_group();
    string found[$];
    int taken[2][int];
    foreach (keys[k])
      for (int way = 0; way < 2; way++) taken[way][env.model.order_bucket(s, keys[k], way)] = 1;
    colliding_groups(other, 4, PER_GROUP, found);
    for (int g = 0; g < 4 && other_keys.size() == 0; g++) begin
      bit clear = 1;
      for (int way = 0; way < 2; way++)
        if (taken[way].exists(env.model.order_bucket(other, found[g*PER_GROUP], way))) clear = 0;
      if (clear) for (int k = 0; k < PER_GROUP; k++) other_keys.push_back(found[g*PER_GROUP+k]);
    end
    alb_log::require(other_keys.size() == PER_GROUP,
                     "no group of the other session keeps clear of the test session's buckets");
    for (int k = 0; k < 4; k++)
      env.send(DIR_CLIENT, other, short_order(other, other_keys[k], "1", "1", "6010").build());
    env.emit(DIR_CLIENT);
    settle();
  endtask

  task check_entries();
    foreach (opened[k]) order_read(s, opened[k]);
    env.check_account(3);
    env.check_account(4);
  endtask

  virtual task run();
    longint stash_inserts;
    alb_log::quiet_after = 1_000_000;
    env.wait_init();
    setup_example(s, 1);
    env.key_add(HT_ACCOUNT, "ACC4", 4);
    env.account_write(4, 0, huge());
    colliding_groups(s, GROUPS, PER_GROUP, keys);
    env.session_write(other, 3, 1, 1);
    env.release_session(other);
    other_group();
    env.segment_min[DIR_CLIENT] = 1024;
    env.segment_max[DIR_CLIENT] = 1024;
    env.segment_min[DIR_EXCHANGE] = 1024;
    env.segment_max[DIR_EXCHANGE] = 1024;

    // Every race and victim group fills its four slots
    for (int g = STASH_GROUPS; g < GROUPS; g++)
      for (int k = 0; k < (g == SLOT_GROUP ? 3 : 4); k++) begin
        members[g].push_back(take_key(g));
        env.send(DIR_CLIENT, s, valid_order(members[g][$]).build());
      end
    env.emit(DIR_CLIENT);
    settle();

    for (int free = 2; free >= 1; free--) begin
      set_stash_free(free);
      for (int bits = 1; bits < 16; bits++) begin
        string pattern = "";
        for (int k = 3; k >= 0; k--) pattern = {pattern, bits[k] ? "R" : "V"};
        held_places(free, pattern);
        check_entries();
        clean_up();
      end
      for (int bits = 1; bits < 16; bits++) begin
        string pattern = "";
        for (int k = 3; k >= 0; k--) pattern = {pattern, bits[k] ? "R" : "V"};
        held_slot(free, pattern);
        check_entries();
        clean_up();
      end
      for (int gap = 1; gap <= 3; gap++) begin
        close_pair(free, gap);
        check_entries();
        clean_up();
      end
      for (int offset = 1; offset <= 3; offset++) begin
        deleted_slot(free, offset, offset == 2);
        check_entries();
        clean_up();
      end
    end

    env.drain();
    read_counter(CNT_STASH_INSERTS, stash_inserts);
    $display("table_full_race: stash inserts %0d", stash_inserts);
    foreach (keys[k]) order_read(s, keys[k]);
    env.check_account(3);
    env.check_account(4);
    env.check_position(17);
  endtask
endclass

// INSTR_WRITE of a new tick and lot, which waits for its reciprocals, under the target load.
// Orders that complete while it is busy are on both grids, so the old and the new contents
// give one outcome and only a mix of them can reject one. Orders before the command and after
// its answer are on one grid only.
class alb_test_instr_recip extends alb_test_pipe_base;
  localparam int INSTRUMENT = 17;
  int order_session = 1;
  int rounds = 8;
  int order_id;
  int busy_polls;
  int window_orders;
  // Tick, lot, a price and a quantity on that grid alone
  string ticks[2] = '{"0.25", "0.1"};
  string lots[2] = '{"1", "2"};
  string grid_prices[2] = '{"6010.25", "6010.3"};
  string grid_quantities[2] = '{"3", "2"};

  function new(alb_env env);
    super.new(env);
  endfunction

  task start_load();
    setup_load();
    for (int k = 3; k < sessions; k++) begin
      env.session_write(k, 3, 1, 1);
      env.release_session(k);
    end
    pace_inputs();
    load_first_session = 3;
    load_recycle = 1;
    fork
      load();
    join_none
    repeat (500) @(posedge env.ctrl_vif.clk);
  endtask

  function alb_fix_msg next_order(string account, string qty, string px);
    return new_order(order_session, $sformatf("P%0d", order_id++), account, "ESZ6", "1", qty, px);
  endfunction

  // The command's registers and code, without waiting for its answer
  task instrument_write_start(int record);
    bit [31:0] data[16];
    alb_instrument entry = env.model.instrument(INSTRUMENT);
    env.put_wide(data, 0, 2, price(ticks[record]));
    env.put_wide(data, 2, 2, quantity(lots[record]));
    data[4] = {16'(entry.band), 16'(entry.multiplier)};
    env.put_wide(data, 5, 2, entry.reference_price);
    env.put_wide(data, 7, 2, entry.max_quantity);
    env.put_wide(data, 9, 2, entry.position_limit);
    env.reg_write(REG_CMD_INDEX, INSTRUMENT);
    for (int k = 0; k < 11; k++) env.reg_write(REG_CMD_DATA + 4 * k, data[k]);
    env.reg_write(REG_CMD, CMD_INSTR_WRITE);
  endtask

  function void model_record(int record);
    alb_instrument entry = env.model.instrument(INSTRUMENT);
    entry.tick = price(ticks[record]);
    entry.lot = quantity(lots[record]);
  endfunction

  task command_busy(output bit busy);
    bit [31:0] result;
    env.reg_read(REG_CMD_RESULT, result);
    busy = result[0];
    if (busy) busy_polls++;
  endtask

  task wait_answer();
    bit busy;
    int polls = 0;
    do begin
      command_busy(busy);
      polls++;
    end while (busy && polls < 5000);
    alb_log::check(!busy, "INSTR_WRITE never finished");
  endtask

  // Orders on both grids while the command is busy
  task both_grids(ref bit done);
    while (!done) begin
      send_own(DIR_CLIENT, order_session, next_order("ACC3", "4", "6010.5"));
      window_orders++;
      repeat (12) @(posedge env.ctrl_vif.clk);
    end
  endtask

  virtual task run();
    void'($value$plusargs("MESSAGES=%d", rounds));
    alb_log::quiet_after = 1_000_000;
    env.wait_init();
    setup_example(order_session, 1);
    start_load();

    for (int round = 0; round < rounds; round++) begin
      int record = (round + 1) % 2;
      bit done = 0;
      int polls_before = busy_polls;

      // On the old grid only: accepted before the command
      send_own(DIR_CLIENT, order_session, next_order("ACC3", grid_quantities[1-record],
                                                     grid_prices[1-record]));
      wait_decided(DIR_CLIENT, order_session);

      instrument_write_start(record);
      fork
        both_grids(done);
      join_none
      wait_answer();
      done = 1;
      model_record(record);
      wait_decided(DIR_CLIENT, order_session);
      $display("instr_recip: round %0d, tick %s lot %s, busy for %0d polls, %0d orders on both grids",
               round, ticks[record], lots[record], busy_polls - polls_before, window_orders);

      // On the new grid only: accepted after the answer, and rejected on the old one
      send_own(DIR_CLIENT, order_session, next_order("ACC3", grid_quantities[record],
                                                     grid_prices[record]));
      send_own(DIR_CLIENT, order_session, next_order("ACC3", grid_quantities[1-record],
                                                     grid_prices[1-record]));
      wait_decided(DIR_CLIENT, order_session);
    end

    stop_load();
    env.drain();
    alb_log::check(busy_polls >= rounds, $sformatf(
                   "INSTR_WRITE was seen busy %0d times in %0d rounds, so orders rarely met it busy",
                   busy_polls, rounds));
    alb_log::check(env.model.counters[CNT_REASON_BASE+RSN_OFF_TICK] +
                   env.model.counters[CNT_REASON_BASE+RSN_OFF_LOT] == rounds, $sformatf(
                   "model: %0d orders off the grid, the test sends one a round after the answer",
                   env.model.counters[CNT_REASON_BASE+RSN_OFF_TICK] +
                   env.model.counters[CNT_REASON_BASE+RSN_OFF_LOT]));
    env.check_account(3);
    env.check_account(7);
    env.check_position(INSTRUMENT);
    check_latency();
  endtask
endclass

// A kill-bit write sent while an INSTR_WRITE waits for its reciprocals is taken only after
// the command, and answered once it has taken effect. Orders after the answer must see the new
// tick and lot together with the new kill bit.
class alb_test_kill_busy extends alb_test_instr_recip;
  localparam int KILL_ACCOUNT = 20;

  function new(alb_env env);
    super.new(env);
  endfunction

  task kill_write(bit value);
    bit [31:0] word;
    env.model.account_kill[KILL_ACCOUNT] = value;
    for (int a = 0; a < 32; a++) word[a] = env.model.account_kill[32*(KILL_ACCOUNT/32)+a];
    env.reg_write(REG_ACCOUNT_KILL + 4 * (KILL_ACCOUNT / 32), word);
  endtask

  virtual task run();
    void'($value$plusargs("MESSAGES=%d", rounds));
    alb_log::quiet_after = 1_000_000;
    env.wait_init();
    setup_example(order_session, 1);
    env.key_add(HT_ACCOUNT, "KILLACC", KILL_ACCOUNT);
    env.account_write(KILL_ACCOUNT, huge(), huge());
    start_load();

    for (int round = 0; round < rounds; round++) begin
      int record = (round + 1) % 2;
      bit killed_first = round % 2 == 0;
      bit busy;
      longint sent;
      longint answered;
      env.set_account_kill(KILL_ACCOUNT, killed_first);

      // Before the command: the old grid and the old kill bit
      send_own(DIR_CLIENT, order_session, next_order("KILLACC", grid_quantities[1-record],
                                                     grid_prices[1-record]));
      wait_decided(DIR_CLIENT, order_session);

      instrument_write_start(record);
      command_busy(busy);
      alb_log::check(busy, $sformatf(
                     "round %0d: INSTR_WRITE already answered when the kill write was sent", round));
      sent = g_cycle;
      kill_write(!killed_first);
      answered = g_cycle;

      // The command must have taken effect before the kill write was answered
      command_busy(busy);
      alb_log::check(!busy, $sformatf(
                     "round %0d: kill write sent at %0d answered at %0d while the INSTR_WRITE was still busy",
                     round, sent, answered));
      model_record(record);
      wait_answer();
      $display("kill_busy: round %0d, kill %0d behind INSTR_WRITE, write answered after %0d cycles",
               round, !killed_first, answered - sent);

      // After the answer: the new grid with the new kill bit, and the old grid rejected
      send_own(DIR_CLIENT, order_session, next_order("KILLACC", grid_quantities[record],
                                                     grid_prices[record]));
      send_own(DIR_CLIENT, order_session, next_order("KILLACC", grid_quantities[1-record],
                                                     grid_prices[1-record]));
      wait_decided(DIR_CLIENT, order_session);
    end

    stop_load();
    env.drain();
    alb_log::check(env.model.counters[CNT_REASON_BASE+RSN_ACCOUNT_KILL] > 0 &&
                   env.model.find_order(order_session, "P1") != null, $sformatf(
                   "model: %0d orders rejected as killed, P1 %s",
                   env.model.counters[CNT_REASON_BASE+RSN_ACCOUNT_KILL],
                   env.model.find_order(order_session, "P1") != null ? "open" : "not open"));
    env.check_account(KILL_ACCOUNT);
    env.check_account(7);
    env.check_position(INSTRUMENT);
    check_latency();
  endtask
endclass
