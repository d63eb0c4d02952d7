// Stash places held by claims in flight (run with -GSTASH_TESTS=1)

// Keys of one session with chosen buckets. The hash is linear, so flipping
// bits 0 and 1 of the first 16 characters of base moves its buckets by the
// XOR of those bits' rows: the flips whose rows XOR to the difference give
// one key, and flips whose rows cancel give the others.
function automatic void keys_in_buckets(int session, string base, int bucket0, int bucket1,
                                        int count, ref string keys[$]);
  localparam int FLIPS = 32;
  logic [31:0] pivot_vec[32];
  logic [31:0] pivot_comb[32];
  bit pivot_valid[32];
  logic [31:0] null_comb[$];
  logic [31:0] target;
  logic [31:0] first_comb;
  for (int b = 0; b < 32; b++) pivot_valid[b] = 0;
  for (int flip = 0; flip < FLIPS; flip++) begin
    logic [KEY_W-1:0] key;
    logic [31:0] vec;
    logic [31:0] comb;
    key = '0;
    key[8*(flip/2)+flip%2] = 1'b1;
    vec = {16'(h3_hash(HT_ORDER, 1'b1, key) % (ORDERS / 2)),
           16'(h3_hash(HT_ORDER, 1'b0, key) % (ORDERS / 2))};
    comb = 32'(1) << flip;
    for (int b = 31; b >= 0; b--) begin
      if (vec[b]) begin
        if (pivot_valid[b]) begin
          vec  = vec ^ pivot_vec[b];
          comb = comb ^ pivot_comb[b];
        end else begin
          pivot_valid[b] = 1;
          pivot_vec[b] = vec;
          pivot_comb[b] = comb;
          break;
        end
      end
    end
    if (vec == 0) null_comb.push_back(comb);
  end

  // Flips for the difference
  target = {16'(bucket1 ^ bucket_of(session, 1, base)), 16'(bucket0 ^ bucket_of(session, 0, base))};
  first_comb = 0;
  for (int b = 31; b >= 0; b--) begin
    if (target[b] && pivot_valid[b]) begin
      target = target ^ pivot_vec[b];
      first_comb = first_comb ^ pivot_comb[b];
    end
  end
  check(target == 0, $sformatf("no key from %s reaches buckets %0d and %0d", base, bucket0,
                               bucket1));

  keys.delete();
  for (int n = 0; n < (1 << null_comb.size()) && keys.size() < count; n++) begin
    logic [31:0] comb;
    string key;
    comb = first_comb;
    for (int j = 0; j < null_comb.size(); j++) if (n[j]) comb ^= null_comb[j];
    key = base;
    for (int flip = 0; flip < FLIPS; flip++) begin
      if (comb[flip]) key[flip/2] = byte'(key[flip/2] ^ (8'(1) << (flip % 2)));
    end
    keys.push_back(key);
  end
  check(keys.size() == count, $sformatf("only %0d keys from %s in buckets %0d and %0d",
                                        keys.size(), base, bucket0, bucket1));
  foreach (keys[k]) begin
    check(bucket_of(session, 0, keys[k]) == bucket0 && bucket_of(session, 1, keys[k]) == bucket1,
          $sformatf("key %s is not in buckets %0d and %0d", keys[k], bucket0, bucket1));
  end
endfunction

function automatic void pair_keys(int session, string base, int count, ref string keys[$]);
  keys_in_buckets(session, base, bucket_of(session, 0, base), bucket_of(session, 1, base), count,
                  keys);
endfunction

function automatic string key_at(int session, string role, int bucket0, int bucket1);
  string found[$];
  keys_in_buckets(session, {"EEEEEEEEEEEEEEEE", role}, bucket0, bucket1, 1, found);
  return found[0];
endfunction

// A stash key whose occupants' other buckets are full, and one of whose far
// keys gets room by a delete. Way-0 bucket A holds O00 and O01, way-1 bucket B
// holds O10 and O11, whose way-0 bucket is A. The other buckets of O00 and O01
// (X and Y) are full of keys P and Q, and the way-0 bucket C of the P keys is
// full of blockers. Ending one blocker lets a P key move to C, and then O00
// to X and the stash key to A.
task automatic test_far_move();
  localparam int SESSION = 5;
  localparam int BUCKET_A = 10;
  localparam int BUCKET_B = 20;
  localparam int BUCKET_X = 30;
  localparam int BUCKET_Y = 40;
  localparam int BUCKET_C = 50;
  string keys[$];
  string stash_key;
  longint relocations;
  order_key_t stash_order;
  gap[DIR_CLIENT] = 4;
  keys.push_back(key_at(SESSION, "B1", BUCKET_C, 60));
  keys.push_back(key_at(SESSION, "B2", BUCKET_C, 70));
  keys.push_back(key_at(SESSION, "P1", BUCKET_C, BUCKET_X));
  keys.push_back(key_at(SESSION, "P2", BUCKET_C, BUCKET_X));
  keys.push_back(key_at(SESSION, "O00", BUCKET_A, BUCKET_X));
  keys.push_back(key_at(SESSION, "O01", BUCKET_A, BUCKET_Y));
  keys.push_back(key_at(SESSION, "Q1", BUCKET_A, BUCKET_Y));
  keys.push_back(key_at(SESSION, "Q2", BUCKET_A, BUCKET_Y));
  keys.push_back(key_at(SESSION, "O10", BUCKET_A, BUCKET_B));
  keys.push_back(key_at(SESSION, "O11", BUCKET_A, BUCKET_B));
  stash_key = key_at(SESSION, "K", BUCKET_A, BUCKET_B);
  stash_order = {SESSION_W'(SESSION), text20(stash_key)};
  foreach (keys[k]) begin
    send(order(SESSION, keys[k], "ACC4", "FREE", 1, LOT, PRICE_ONE));
    wait_idle();
  end
  send(order(SESSION, stash_key, "ACC4", "FREE", 1, LOT, PRICE_ONE));
  wait_idle();
  repeat (200) @(negedge clk);
  check(model.book.exists(stash_order) && model.book[stash_order].in_stash,
        "far move: the stash key left the stash with no room within three levels");
  relocations = dut_counters[CNT_RELOCATIONS];

  // One blocker ends: a P key moves to C, O00 to X, the stash key to A
  send(report(SESSION, keys[0], "", "4", 0, 0, 0));
  wait_idle();
  repeat (200) @(negedge clk);
  check(model.book.exists(stash_order) && !model.book[stash_order].in_stash &&
            model.book[stash_order].way == 0 && model.book[stash_order].bucket == BUCKET_A,
        "far move: the stash key was not relocated once a far key had room");
  check(dut_counters[CNT_RELOCATIONS] == relocations + 1, $sformatf(
        "far move: %0d relocations, expected one", dut_counters[CNT_RELOCATIONS] - relocations));

  // Every key is found where it went
  begin
    bit [CMD_DATA_W-1:0] data;
    data = '0;
    data[0+:160] = text20(stash_key);
    command(CMD_ORDER_READ, SESSION, data, rsp);
  end
  for (int k = 1; k < keys.size(); k++) send(report(SESSION, keys[k], "", "4", 0, 0, 0));
  send(report(SESSION, stash_key, "", "4", 0, 0, 0));
  wait_idle();
  check(model.book.size() == 0, "far move: orders left open");
  check_counters("far move");
endtask

// Eight pairs of buckets: groups 0 to 6 fill their four slots and one stash
// entry each, group 7 its four slots, so one stash entry is left. Each round
// then sends three or four D back to back, and the outcome follows from the
// decided state: a rejected claim leaves its place to the D behind it.
task automatic test_held_claim();
  localparam int GROUPS = 8;
  localparam int SESSION = 6;
  string keys[GROUPS][$];
  longint full_before;
  longint stash_before;
  gap[DIR_CLIENT] = 1;
  for (int g = 0; g < GROUPS; g++) begin
    string found[$];
    pair_keys(SESSION, $sformatf("DDDDDDDDDDDDDDDDG%0d", g), 8, found);
    keys[g] = found;
  end
  for (int g = 0; g < GROUPS; g++) begin
    for (int g2 = 0; g2 < g; g2++) begin
      check(bucket_of(SESSION, 0, keys[g][0]) != bucket_of(SESSION, 0, keys[g2][0]) &&
                bucket_of(SESSION, 1, keys[g][0]) != bucket_of(SESSION, 1, keys[g2][0]),
            $sformatf("groups %0d and %0d share a bucket", g, g2));
    end
  end

  // Seven stash entries taken, none of them movable
  stash_before = model.counters[CNT_STASH_INSERTS];
  for (int g = 0; g < GROUPS; g++) begin
    for (int k = 0; k < ((g < GROUPS - 1) ? 5 : 4); k++) begin
      send(order(SESSION, keys[g][k], "ACC4", "FREE", 1, LOT, PRICE_ONE));
    end
  end
  wait_idle();
  check(model.counters[CNT_STASH_INSERTS] == stash_before + GROUPS - 1, $sformatf(
        "stash inserts %0d, expected %0d", model.counters[CNT_STASH_INSERTS] - stash_before,
        GROUPS - 1));
  check_counters("stash filled");

  // A rejected D (open notional on ACC3) ahead of a valid one that needs the
  // last entry: the valid one takes it, and the next key of a full pair is refused
  full_before = model.counters[CNT_TABLE_FULL];
  send(order(SESSION, keys[7][4], "ACC3", "FREE", 1, LOT, PRICE_ONE));
  send(order(SESSION, keys[7][5], "ACC4", "FREE", 1, LOT, PRICE_ONE));
  send(order(SESSION, keys[0][5], "ACC4", "FREE", 1, LOT, PRICE_ONE));
  wait_idle();
  check(model.book.exists({SESSION_W'(SESSION), text20(keys[7][5])}) &&
            model.counters[CNT_TABLE_FULL] == full_before + 1,
        "rejected claim: the D behind it did not take the last entry");
  send(report(SESSION, keys[7][5], "", "4", 0, 0, 0));
  wait_idle();

  // Two rejected claims in a row, then two valid D
  full_before = model.counters[CNT_TABLE_FULL];
  send(order(SESSION, keys[7][4], "ACC3", "FREE", 1, LOT, PRICE_ONE));
  send(order(SESSION, keys[7][5], "ACC3", "FREE", 1, LOT, PRICE_ONE));
  send(order(SESSION, keys[1][5], "ACC4", "FREE", 1, LOT, PRICE_ONE));
  send(order(SESSION, keys[2][5], "ACC4", "FREE", 1, LOT, PRICE_ONE));
  wait_idle();
  check(model.book.exists({SESSION_W'(SESSION), text20(keys[1][5])}) &&
            model.counters[CNT_TABLE_FULL] == full_before + 1,
        "two rejected claims: the first valid D did not take the last entry");
  send(report(SESSION, keys[1][5], "", "4", 0, 0, 0));
  wait_idle();

  // An accepted claim keeps the entry, so both D behind it are refused
  full_before = model.counters[CNT_TABLE_FULL];
  send(order(SESSION, keys[7][4], "ACC4", "FREE", 1, LOT, PRICE_ONE));
  send(order(SESSION, keys[7][5], "ACC4", "FREE", 1, LOT, PRICE_ONE));
  send(order(SESSION, keys[3][5], "ACC4", "FREE", 1, LOT, PRICE_ONE));
  wait_idle();
  check(model.book.exists({SESSION_W'(SESSION), text20(keys[7][4])}) &&
            model.counters[CNT_TABLE_FULL] == full_before + 2,
        "accepted claim: a D behind it took its entry");

  // A host insert behind a rejected claim takes the entry as well
  send(report(SESSION, keys[7][4], "", "4", 0, 0, 0));
  wait_idle();
  full_before = model.counters[CNT_TABLE_FULL];
  begin
    bit [CMD_DATA_W-1:0] data;
    send(order(SESSION, keys[7][4], "ACC3", "FREE", 1, LOT, PRICE_ONE));
    data = '0;
    data[0+:160] = text20(keys[7][6]);
    data[160+:32] = 4;
    data[192+:32] = 2;
    data[224+:8] = "1";
    data[320+:48] = LOT;
    command(CMD_ORDER_INSERT, SESSION, data, rsp);
  end
  wait_idle();
  check(model.book.exists({SESSION_W'(SESSION), text20(keys[7][6])}) &&
            model.counters[CNT_TABLE_FULL] == full_before,
        "rejected claim: the host insert behind it did not take the last entry");

  // A G behind a rejected claim takes the entry too
  send(report(SESSION, keys[7][6], "", "4", 0, 0, 0));
  wait_idle();
  full_before = model.counters[CNT_TABLE_FULL];
  send(order(SESSION, keys[7][4], "ACC3", "FREE", 1, LOT, PRICE_ONE));
  send(replace(SESSION, keys[7][5], keys[1][0], 1, 2 * LOT, PRICE_ONE));
  wait_idle();
  check(model.book.exists({SESSION_W'(SESSION), text20(keys[7][5])}) &&
            model.counters[CNT_TABLE_FULL] == full_before,
        "rejected claim: the G behind it did not take the last entry");
  check_counters("held claims");
endtask

// Table full while the last places are held or freed by ops in flight. Eight
// groups of keys share both buckets within a group, so a group's ninth key
// goes to the stash and no stash key can move. Each case fills the groups so
// that the stash stands one or two entries from full, then sends three or
// four ops back to back. Counting every op issued before the last D, a place
// is free for it in every case, so it must not be refused as table full. The
// model counts exactly those ops, and the cases also check the design's
// table-full counter directly.
localparam int RACE_GROUPS = 8;

task automatic fill_groups(int session, string keys[RACE_GROUPS][$], int counts[RACE_GROUPS],
                           int stash_free);
  longint stash_before;
  stash_before = model.counters[CNT_STASH_INSERTS];
  for (int g = 0; g < RACE_GROUPS; g++) begin
    for (int k = 0; k < counts[g]; k++) begin
      send(order(session, keys[g][k], "ACC4", "FREE", 1, LOT, PRICE_ONE));
    end
  end
  wait_idle();
  repeat (100) @(negedge clk);
  check(model.counters[CNT_STASH_INSERTS] == stash_before + STASH_ENTRIES - stash_free,
        $sformatf("%0d stash inserts while filling, expected %0d",
                  model.counters[CNT_STASH_INSERTS] - stash_before, STASH_ENTRIES - stash_free));
endtask

task automatic race_outcome(string what, longint full_before);
  wait_idle();
  check(dut_counters[CNT_TABLE_FULL] == full_before, $sformatf(
        "%s: the last D was refused as table full with a place free", what));
  cancel_all();
  repeat (100) @(negedge clk);
endtask

task automatic test_table_full_races();
  localparam int SESSION = 2;
  string keys[RACE_GROUPS][$];
  int counts[RACE_GROUPS];
  longint full_before;
  cancel_all();
  repeat (100) @(negedge clk);
  check(model.book.size() == 0, "orders left before the table-full races");
  for (int g = 0; g < RACE_GROUPS; g++) begin
    string found[$];
    pair_keys(SESSION, $sformatf("TTTTTTTTTTTTTTTTR%0d", g), 9, found);
    keys[g] = found;
    for (int g2 = 0; g2 < g; g2++) begin
      check(bucket_of(SESSION, 0, keys[g][0]) != bucket_of(SESSION, 0, keys[g2][0]) &&
                bucket_of(SESSION, 1, keys[g][0]) != bucket_of(SESSION, 1, keys[g2][0]),
            $sformatf("race groups %0d and %0d share a bucket", g, g2));
    end
  end
  case_name = "table full race: ";
  gap[DIR_CLIENT] = 1;
  gap[DIR_EXCHANGE] = 1;

  // Two entries from full, both claimed: a valid D, a D rejected for open
  // notional, then a valid D of a full group, which takes the rejected one's
  // entry
  counts = '{5, 5, 5, 5, 5, 5, 4, 4};
  fill_groups(SESSION, keys, counts, 2);
  full_before = dut_counters[CNT_TABLE_FULL];
  send(order(SESSION, keys[6][4], "ACC4", "FREE", 1, LOT, PRICE_ONE));
  send(order(SESSION, keys[7][4], "ACC3", "FREE", 1, LOT, PRICE_ONE));
  send(order(SESSION, keys[0][5], "ACC4", "FREE", 1, LOT, PRICE_ONE));
  race_outcome("two held stash entries", full_before);

  // One entry from full: the free slot of group 7 is claimed by a valid D,
  // the last stash entry by a rejected one, and a valid D of group 7 takes
  // the stash entry
  counts = '{5, 5, 5, 5, 5, 5, 5, 3};
  fill_groups(SESSION, keys, counts, 1);
  full_before = dut_counters[CNT_TABLE_FULL];
  send(order(SESSION, keys[7][3], "ACC4", "FREE", 1, LOT, PRICE_ONE));
  send(order(SESSION, keys[0][5], "ACC3", "FREE", 1, LOT, PRICE_ONE));
  send(order(SESSION, keys[7][4], "ACC4", "FREE", 1, LOT, PRICE_ONE));
  race_outcome("held slot and held stash entry", full_before);

  // One entry from full, taken by a valid D, while a cancel ahead of the
  // last D ends an order in a slot of that D's group
  counts = '{5, 5, 5, 5, 5, 5, 5, 4};
  fill_groups(SESSION, keys, counts, 1);
  full_before = dut_counters[CNT_TABLE_FULL];
  fork
    begin
      @(negedge clk);
      send(order(SESSION, keys[7][4], "ACC4", "FREE", 1, LOT, PRICE_ONE));
      repeat (2) @(negedge clk);
      send(order(SESSION, keys[0][5], "ACC4", "FREE", 1, LOT, PRICE_ONE));
    end
    begin
      repeat (2) @(negedge clk);
      send(report(SESSION, keys[0][0], "", "4", 0, 0, 0));
    end
  join
  race_outcome("slot ended in flight", full_before);

  // Two entries from full, both taken by valid D, while a cancel ahead of
  // the last D ends a stash order
  counts = '{5, 5, 5, 5, 5, 5, 4, 4};
  fill_groups(SESSION, keys, counts, 2);
  full_before = dut_counters[CNT_TABLE_FULL];
  fork
    begin
      @(negedge clk);
      send(order(SESSION, keys[6][4], "ACC4", "FREE", 1, LOT, PRICE_ONE));
      @(negedge clk);
      send(order(SESSION, keys[7][4], "ACC4", "FREE", 1, LOT, PRICE_ONE));
      @(negedge clk);
      send(order(SESSION, keys[0][5], "ACC4", "FREE", 1, LOT, PRICE_ONE));
    end
    begin
      repeat (2) @(negedge clk);
      send(report(SESSION, keys[1][4], "", "4", 0, 0, 0));
    end
  join
  race_outcome("stash entry ended in flight", full_before);

  gap[DIR_CLIENT] = OP_GAP;
  gap[DIR_EXCHANGE] = OP_GAP;
  check_counters("after the races");
  case_name = "";
endtask

// A cancel whose probe found its key only as the claim of a D in flight takes
// the key's place from that D's record at its decision. Way-0 bucket A and
// way-1 bucket B hold O1 to O4. In the first case S waits in the stash, a
// cancel ends O1 a cycle ahead of D K (buckets A and C), so K takes O1's
// slot, and a cancel of K follows while K is still a claim. The mover could
// then move K to C and S into K's old slot. In the second case K goes to the
// stash, the cancel of O1 comes a cycle after it, and the mover could move K
// into O1's slot. Either way the cancel of K must end K where it is and
// leave every other key alone, which the reads and the cancels of every open
// order check against the model.
string moved_key;
longint moved_insert_issue;
longint moved_cancel_issue;
int moved_mover_goes;

// Issue of the first D and the end (cancel or host ORDER_END) of the moved
// key, and the mover's reads between the D's decision and the end's. Sampled at the falling edge,
// when the issue choice of the next rising edge is settled. It runs only
// during the case, as a process of its own, so that the other runs keep
// their processes and random streams.
task automatic watch_moved_key();
  moved_insert_issue = 0;
  moved_cancel_issue = 0;
  moved_mover_goes = 0;
  while (moved_key != "") begin
    @(negedge clk);
    for (int dir = 0; dir < 2; dir++) begin
      if (u_lookup.u_issue.queue_pop[dir] && sent[dir].size() != 0 &&
          sent[dir][0].op.cl_ord_id == text20(moved_key)) begin
        if (dir != DIR_CLIENT) moved_cancel_issue = cycle;
        else if (moved_insert_issue == 0) moved_insert_issue = cycle;
      end
    end
    if (u_lookup.u_issue.host_issue && cmd_sent.op == CMD_ORDER_END) moved_cancel_issue = cycle;
    if (u_lookup.u_order_index.i_mover_go && cycle > moved_insert_issue + 14 &&
        cycle < moved_cancel_issue + 14) begin
      moved_mover_goes++;
    end
  end
endtask

// The cancel must find the key only as a claim, and the mover must get a
// read before the cancel decides, for the case to mean anything
task automatic check_claim_window();
  check(moved_cancel_issue > moved_insert_issue + 4 && moved_cancel_issue < moved_insert_issue + 14,
        $sformatf("cancel issued %0d cycles after the D, outside the claim window",
                  moved_cancel_issue - moved_insert_issue));
  check(moved_mover_goes > 0, "the mover got no read while the cancel was in flight");
endtask

task automatic test_move_behind_delete();
  localparam int SESSION = 4;
  localparam int BUCKET_A = 300;
  localparam int BUCKET_B = 310;
  localparam int BUCKET_C = 320;
  localparam int CANCEL_AFTER = 9;
  string group[$];
  string stash_key;
  gap[DIR_CLIENT] = 1;
  gap[DIR_EXCHANGE] = 1;
  for (int k = 1; k <= 5; k++) begin
    group.push_back(key_at(SESSION, $sformatf("O%0d", k), BUCKET_A, BUCKET_B));
  end
  stash_key = group.pop_back();

  // Level 2 behind the cancel of a key inserted in flight
  case_name = "move behind a delete, level 2: ";
  foreach (group[k]) begin
    send(order(SESSION, group[k], "ACC4", "FREE", 1, LOT, PRICE_ONE));
    wait_idle();
  end
  send(order(SESSION, stash_key, "ACC4", "FREE", 1, LOT, PRICE_ONE));
  wait_idle();
  repeat (200) @(negedge clk);
  check(open_in_model(SESSION, stash_key) && model.book[order_key(SESSION, stash_key)].in_stash,
        "the stash key left the stash with no room");
  moved_key = key_at(SESSION, "K", BUCKET_A, BUCKET_C);
  fork
    watch_moved_key();
  join_none
  fork
    send(report(SESSION, group[0], "", "4", 0, 0, 0));
    begin
      repeat (2) @(negedge clk);
      send(order(SESSION, moved_key, "ACC4", "FREE", 1, LOT, PRICE_ONE));
      repeat (CANCEL_AFTER) @(negedge clk);
      send(report(SESSION, moved_key, "", "4", 0, 0, 0));
    end
  join
  wait_idle();
  repeat (100) @(negedge clk);
  check_claim_window();
  read_order(SESSION, stash_key);
  read_order(SESSION, moved_key);
  moved_key = "";
  cancel_all();
  repeat (100) @(negedge clk);
  check(model.book.size() == 0, "orders left open");
  check_counters("level 2");

  // Level 1 out of the stash behind the cancel of a key inserted in flight
  case_name = "move behind a delete, level 1: ";
  foreach (group[k]) begin
    send(order(SESSION, group[k], "ACC4", "FREE", 1, LOT, PRICE_ONE));
    wait_idle();
  end
  repeat (100) @(negedge clk);
  moved_key = stash_key;
  fork
    watch_moved_key();
  join_none
  fork
    send(order(SESSION, moved_key, "ACC4", "FREE", 1, LOT, PRICE_ONE));
    begin
      @(negedge clk);
      send(report(SESSION, group[0], "", "4", 0, 0, 0));
      repeat (CANCEL_AFTER - 1) @(negedge clk);
      send(report(SESSION, moved_key, "", "4", 0, 0, 0));
    end
  join
  wait_idle();
  repeat (100) @(negedge clk);
  check_claim_window();
  read_order(SESSION, moved_key);
  send(order(SESSION, moved_key, "ACC4", "FREE", 1, LOT, PRICE_ONE));
  moved_key = "";
  wait_idle();
  cancel_all();
  repeat (100) @(negedge clk);
  check(model.book.size() == 0, "orders left open");
  check_counters("level 1");
  case_name = "";
  gap[DIR_CLIENT] = OP_GAP;
  gap[DIR_EXCHANGE] = OP_GAP;
endtask

// The key of a D that a duplicate D follows a cycle later, ended by a
// cancel or a host ORDER_END whose probe finds the key only as the
// duplicate's claim. The first D commits and the duplicate is refused, so the
// end takes the key's place from the duplicate's record, and the mover must
// keep off that place until the end decides. Level 2 lays the keys out as in
// test_move_behind_delete, with K in O1's old slot and S in the stash; level
// 1 has the first D put S in the stash ahead of the cancel of O1.
task automatic end_key(bit host_end, int session, string name);
  if (host_end) begin
    bit [CMD_DATA_W-1:0] data;
    data = '0;
    data[0+:160] = text20(name);
    command(CMD_ORDER_END, session, data, rsp);
  end else begin
    send(report(session, name, "", "4", 0, 0, 0));
  end
endtask

task automatic test_move_behind_duplicate();
  localparam int SESSION = 4;
  localparam int BUCKET_A = 300;
  localparam int BUCKET_B = 310;
  localparam int BUCKET_C = 320;
  string group[$];
  string stash_key;
  gap[DIR_CLIENT] = 1;
  gap[DIR_EXCHANGE] = 1;
  for (int k = 1; k <= 5; k++) begin
    group.push_back(key_at(SESSION, $sformatf("O%0d", k), BUCKET_A, BUCKET_B));
  end
  stash_key = group.pop_back();
  for (int host_end = 0; host_end < 2; host_end++) begin
    string end_name;
    end_name = host_end ? "host end" : "cancel";

    // Level 2: the mover could move K to C and S into K's slot
    case_name = $sformatf("move behind a duplicate, level 2, %s: ", end_name);
    foreach (group[k]) begin
      send(order(SESSION, group[k], "ACC4", "FREE", 1, LOT, PRICE_ONE));
      wait_idle();
    end
    send(order(SESSION, stash_key, "ACC4", "FREE", 1, LOT, PRICE_ONE));
    wait_idle();
    repeat (200) @(negedge clk);
    check(open_in_model(SESSION, stash_key) && model.book[order_key(SESSION, stash_key)].in_stash,
          "the stash key left the stash with no room");
    moved_key = key_at(SESSION, "K", BUCKET_A, BUCKET_C);
    fork
      watch_moved_key();
    join_none
    fork
      send(report(SESSION, group[0], "", "4", 0, 0, 0));
      begin
        repeat (2) @(negedge clk);
        send(order(SESSION, moved_key, "ACC4", "FREE", 1, LOT, PRICE_ONE));
        send(order(SESSION, moved_key, "ACC4", "FREE", 1, LOT, PRICE_ONE));
        repeat (2) @(negedge clk);
        end_key(host_end, SESSION, moved_key);
      end
    join
    wait_idle();
    repeat (100) @(negedge clk);
    check_claim_window();
    check(!open_in_model(SESSION, moved_key), "the end did not end K");
    read_order(SESSION, stash_key);
    read_order(SESSION, moved_key);
    moved_key = "";
    cancel_all();
    repeat (100) @(negedge clk);
    check(model.book.size() == 0, "orders left open");
    check_counters("level 2");

    // Level 1: the mover could move S out of the stash into O1's slot
    case_name = $sformatf("move behind a duplicate, level 1, %s: ", end_name);
    foreach (group[k]) begin
      send(order(SESSION, group[k], "ACC4", "FREE", 1, LOT, PRICE_ONE));
      wait_idle();
    end
    repeat (100) @(negedge clk);
    moved_key = stash_key;
    fork
      watch_moved_key();
    join_none
    fork
      begin
        send(order(SESSION, moved_key, "ACC4", "FREE", 1, LOT, PRICE_ONE));
        send(order(SESSION, moved_key, "ACC4", "FREE", 1, LOT, PRICE_ONE));
      end
      begin
        repeat (2) @(negedge clk);
        send(report(SESSION, group[0], "", "4", 0, 0, 0));
        @(negedge clk);
        end_key(host_end, SESSION, moved_key);
      end
    join
    wait_idle();
    repeat (100) @(negedge clk);
    check_claim_window();
    check(!open_in_model(SESSION, moved_key), "the end did not end S");
    read_order(SESSION, moved_key);
    send(order(SESSION, moved_key, "ACC4", "FREE", 1, LOT, PRICE_ONE));
    moved_key = "";
    wait_idle();
    cancel_all();
    repeat (100) @(negedge clk);
    check(model.book.size() == 0, "orders left open");
    check_counters("level 1");
  end
  case_name = "";
  gap[DIR_CLIENT] = OP_GAP;
  gap[DIR_EXCHANGE] = OP_GAP;
endtask

// An insert issued in the cycle of a move's window entries or in the cycle
// before probes after the move. Way-0 bucket A and way-1 bucket B hold N1 to
// N4, and S waits in the stash. A cancel of N1 lets the mover take S into
// N1's slot, and the D of a key K of buckets A and B follows the cancel by a
// delay that the rounds sweep. A K that issues before the move's read takes
// N1's slot and keeps S in the stash. A K that issues right behind the read
// finds the group full again and goes to the stash. The stash inserts and
// the reads of S and K check the model's order of the two.
longint late_issue;
longint late_push;
string late_key;

task automatic watch_late_key();
  late_issue = 0;
  late_push  = 0;
  while (late_key != "") begin
    @(negedge clk);
    if (u_lookup.u_issue.queue_pop[DIR_CLIENT] && sent[DIR_CLIENT].size() != 0 &&
        sent[DIR_CLIENT][0].op.cl_ord_id == text20(late_key)) begin
      late_issue = cycle;
    end
    if (u_lookup.u_order_index.move_push_valid != '0) late_push = cycle;
  end
endtask

task automatic test_insert_behind_move();
  localparam int SESSION = 4;
  localparam int BUCKET_A = 400;
  localparam int BUCKET_B = 410;
  string group[$];
  string stash_key;
  int behind;
  gap[DIR_CLIENT] = 1;
  gap[DIR_EXCHANGE] = 1;
  for (int k = 1; k <= 4; k++) begin
    group.push_back(key_at(SESSION, $sformatf("N%0d", k), BUCKET_A, BUCKET_B));
  end
  stash_key = key_at(SESSION, "S", BUCKET_A, BUCKET_B);
  behind = 0;
  for (int delay = 0; delay < 24; delay++) begin
    case_name = $sformatf("insert behind a move, delay %0d: ", delay);
    foreach (group[k]) begin
      send(order(SESSION, group[k], "ACC4", "FREE", 1, LOT, PRICE_ONE));
      wait_idle();
    end
    send(order(SESSION, stash_key, "ACC4", "FREE", 1, LOT, PRICE_ONE));
    wait_idle();
    repeat (100) @(negedge clk);
    check(open_in_model(SESSION, stash_key) && model.book[order_key(SESSION, stash_key)].in_stash,
          "the stash key left the stash with no room");
    late_key = key_at(SESSION, $sformatf("K%0d", delay), BUCKET_A, BUCKET_B);
    fork
      watch_late_key();
    join_none
    fork
      send(report(SESSION, group[0], "", "4", 0, 0, 0));
      begin
        repeat (delay) @(negedge clk);
        send(order(SESSION, late_key, "ACC4", "FREE", 1, LOT, PRICE_ONE));
      end
    join
    wait_idle();
    repeat (100) @(negedge clk);
    if (late_issue != 0 && late_push - late_issue inside {0, 1}) behind++;
    read_order(SESSION, stash_key);
    read_order(SESSION, late_key);
    late_key = "";
    cancel_all();
    repeat (100) @(negedge clk);
    check(model.book.size() == 0, "orders left open");
    check_counters("end of round");
  end
  case_name = "";
  check(behind > 0, "insert behind a move: no D issued in the cycle of a move or the one before");
  $display("inserts issued in the cycle of a move or the one before: %0d of 24 rounds", behind);
  gap[DIR_CLIENT] = OP_GAP;
  gap[DIR_EXCHANGE] = OP_GAP;
endtask

task automatic run_stash_tests();
  $display("%0d: test_init", cycle);
  test_init();
  setup_tables();
  release_all();
  $display("%0d: test_far_move", cycle);
  test_far_move();
  $display("%0d: test_held_claim", cycle);
  test_held_claim();
  $display("%0d: test_refusal_order", cycle);
  test_refusal_order();
  $display("%0d: test_table_full_races", cycle);
  test_table_full_races();
  $display("%0d: test_move_behind_delete", cycle);
  test_move_behind_delete();
  $display("%0d: test_move_behind_duplicate", cycle);
  test_move_behind_duplicate();
  $display("%0d: test_insert_behind_move", cycle);
  test_insert_behind_move();
endtask
