// Stash places held by claims in flight (run with +STASH_TESTS)

// Keys of one session that share both buckets with base. The hash is linear,
// so flipping bits 0 and 1 of the first 16 characters moves the buckets by
// the XOR of those bits' rows; combinations whose rows cancel keep them.
function automatic void pair_keys(int session, string base, int count, ref string keys[$]);
  localparam int FLIPS = 32;
  int bucket_bits;
  logic [31:0] pivot_vec[32];
  logic [31:0] pivot_comb[32];
  bit pivot_valid[32];
  logic [31:0] null_comb[$];
  bucket_bits = $clog2(ORDERS / 2);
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
  keys.delete();
  for (int n = 1; n < (1 << null_comb.size()) && keys.size() < count; n++) begin
    logic [31:0] comb;
    string key;
    comb = 0;
    for (int j = 0; j < null_comb.size(); j++) if (n[j]) comb ^= null_comb[j];
    key = base;
    for (int flip = 0; flip < FLIPS; flip++) begin
      if (comb[flip]) key[flip/2] = byte'(key[flip/2] ^ (8'(1) << (flip % 2)));
    end
    keys.push_back(key);
  end
  check(keys.size() == count, $sformatf("only %0d keys share the buckets of %s", keys.size(),
                                        base));
  foreach (keys[k]) begin
    for (int way = 0; way < 2; way++) begin
      check(bucket_of(session, way, keys[k]) == bucket_of(session, way, base), $sformatf(
            "key %s is not in the buckets of %s", keys[k], base));
    end
  end
endfunction

// Eight pairs of buckets: groups 0 to 6 fill their four slots and one stash
// entry each, group 7 its four slots, so one stash entry is left. Each round
// then sends three or four D back to back, and the outcome follows from the
// decided state: a rejected claim leaves its place to the D behind it.
task automatic test_held_claim();
  localparam int GROUPS = 8;
  localparam int SESSION = 6;
  string keys[GROUPS][$];
  longint full_before;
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
  for (int g = 0; g < GROUPS; g++) begin
    for (int k = 0; k < ((g < GROUPS - 1) ? 5 : 4); k++) begin
      send(order(SESSION, keys[g][k], "ACC4", "FREE", 1, LOT, PRICE_ONE));
    end
  end
  wait_idle();
  check(model.counters[CNT_STASH_INSERTS] == GROUPS - 1, $sformatf(
        "stash inserts %0d, expected %0d", model.counters[CNT_STASH_INSERTS], GROUPS - 1));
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
  check_counters("held claims");
endtask

task automatic run_stash_tests();
  $display("%0d: test_init", cycle);
  test_init();
  setup_tables();
  release_all();
  $display("%0d: test_held_claim", cycle);
  test_held_claim();
endtask
