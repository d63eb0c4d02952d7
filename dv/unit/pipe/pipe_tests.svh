// Directed and random tests of the decision pipeline

// ESZ6: tick 0.25, lot 1, multiplier 50, collar 150 bp around 6010.00,
// maximum 500 lots, position limit 100 lots
localparam longint ES_TICK = PRICE_ONE / 4;
localparam longint ES_REF = 6010 * PRICE_ONE;
localparam longint ES_PRICE = 6012 * PRICE_ONE + ES_TICK;
localparam longint LOT = QTY_ONE;

int order_number;

function automatic string next_id(string prefix);
  order_number++;
  return $sformatf("%s%0d", prefix, order_number);
endfunction

task automatic setup_tables();
  write_instrument(0, ES_TICK, LOT, 50, 150, ES_REF, 500 * LOT, 100 * LOT);
  write_instrument(1, PRICE_ONE / 100, 10 * LOT, 1, 0, 100 * PRICE_ONE, 100_000 * LOT,
                   1_000_000 * LOT);
  write_instrument(2, 0, 0, 10, 0, 0, 1000 * LOT, 1_000_000 * LOT);
  write_instrument(3, PRICE_ONE / 100, 0, 1, 100, 100 * PRICE_ONE, 1000 * LOT, 1000 * LOT);
  place_key(HT_SYMBOL, "ESZ6", 0);
  place_key(HT_SYMBOL, "AAPL", 1);
  place_key(HT_SYMBOL, "FREE", 2);
  place_key(HT_SYMBOL, "BAND", 3);
  place_key(HT_ACCOUNT, "ACC1", 1);
  place_key(HT_ACCOUNT, "ACC2", 2);
  place_key(HT_ACCOUNT, "ACC3", 3);
  place_key(HT_ACCOUNT, "ACC4", 4);
  write_account(1, 128'(1) << 100, 128'(1) << 101);
  write_account(2, 128'(1) << 100, 128'(1) << 101);
  write_account(3, 0, 0);
  write_account(4, 128'(1) << 100, 128'(1) << 101);
  command(CMD_INSTR_READ, 0, '0, rsp);
  command(CMD_INSTR_READ, 3, '0, rsp);
  command(CMD_SYMBOL_SLOT_RD, 0, '0, rsp);
  command(CMD_ACCOUNT_SLOT_RD, 200, '0, rsp);
endtask

// Commands before the sweep ends wait for it
task automatic test_init();
  longint start;
  bit [CMD_DATA_W-1:0] data;
  start = cycle;
  data = '0;
  data[0+:64] = 7;
  command(CMD_INSTR_WRITE, 5, data, rsp);
  check(init_done, "command answered before the init sweep ended");
  check(cycle - start >= ORDERS, $sformatf("init sweep took only %0d cycles", cycle - start));
  command(CMD_INSTR_READ, 5, '0, rsp);
  command(CMD_INSTR_READ, INSTRUMENTS, '0, rsp);
  command(CMD_SESSION_READ, 3, '0, rsp);
  command(CMD_SESSION_READ, SESSIONS, '0, rsp);
  command(CMD_ACCOUNT_READ, 7, '0, rsp);
  command(CMD_POSITION_READ, 7, '0, rsp);
  // One past the last account and instrument
  command(CMD_ACCOUNT_READ, ACCOUNTS, '0, rsp);
  command(CMD_ACCOUNT_WRITE, ACCOUNTS, '1, rsp);
  command(CMD_GROSS_CLEAR, ACCOUNTS, '0, rsp);
  command(CMD_POSITION_READ, INSTRUMENTS, '0, rsp);
endtask

// Each reason, hit and missed by one tick or one unit
task automatic test_reasons();
  string id;
  // Stopped after reset
  send(order(0, next_id("S"), "ACC1", "ESZ6", 1, LOT, ES_PRICE));
  send(cancel(0, next_id("S"), "S1"));
  wait_idle();
  release_all();
  // Session and account kill
  session_kill[2] = 1'b1;
  account_kill[2] = 1'b1;
  send(order(2, next_id("K"), "ACC1", "ESZ6", 1, LOT, ES_PRICE));
  send(order(1, next_id("K"), "ACC2", "ESZ6", 1, LOT, ES_PRICE));
  send(cancel(2, next_id("K"), "K1"));
  wait_idle();
  session_kill[2] = 1'b0;
  account_kill[2] = 1'b0;
  send(order(2, next_id("K"), "ACC1", "ESZ6", 1, LOT, ES_PRICE));
  send(order(1, next_id("K"), "ACC2", "ESZ6", 1, LOT, ES_PRICE));
  // Malformed: flag, bad quantity, price missing for a limit order
  begin
    message_t m;
    m = order(0, next_id("M"), "ACC1", "ESZ6", 1, LOT, ES_PRICE);
    m.op.malformed = 1'b1;
    send(m);
    m = order(0, next_id("M"), "ACC1", "ESZ6", 1, LOT, ES_PRICE);
    m.num.status[NUM_ORDER_QTY].bad = 1'b1;
    send(m);
    m = order(0, next_id("M"), "ACC1", "ESZ6", 1, LOT, ES_PRICE);
    m.num.status[NUM_PRICE] = '0;
    send(m);
    m = order(0, next_id("M"), "ACC1", "ESZ6", 1, LOT, ES_PRICE);
    m.op.ord_type = "1";
    m.num.status[NUM_PRICE] = '0;
    send(m);
    m = cancel(0, next_id("M"), "X");
    m.op.malformed = 1'b1;
    send(m);
  end
  // Unknown symbol and account
  send(order(0, next_id("U"), "ACC1", "NOPE", 1, LOT, ES_PRICE));
  send(order(0, next_id("U"), "NOBODY", "ESZ6", 1, LOT, ES_PRICE));
  // Duplicate on a live entry, and unknown target
  id = next_id("D");
  send(order(0, id, "ACC1", "ESZ6", 1, LOT, ES_PRICE));
  wait_idle();
  send(order(0, id, "ACC1", "ESZ6", 1, LOT, ES_PRICE));
  send(replace(0, next_id("R"), "NOSUCH", 1, LOT, ES_PRICE));
  // Off tick by one price unit and off scale
  send(order(0, next_id("T"), "ACC1", "ESZ6", 1, LOT, ES_PRICE + 1));
  send(order(0, next_id("T"), "ACC1", "ESZ6", 1, LOT, ES_PRICE - ES_TICK));
  begin
    message_t m;
    m = order(0, next_id("T"), "ACC1", "ESZ6", 1, LOT, ES_PRICE);
    m.num.status[NUM_PRICE].off_scale = 1'b1;
    send(m);
    m = order(0, next_id("L"), "ACC1", "ESZ6", 1, LOT, ES_PRICE);
    m.num.status[NUM_ORDER_QTY].off_scale = 1'b1;
    send(m);
  end
  // Off lot by one unit
  send(order(0, next_id("L"), "ACC1", "ESZ6", 1, LOT + 1, ES_PRICE));
  send(order(0, next_id("L"), "ACC1", "AAPL", 1, 10 * LOT + 1, 100 * PRICE_ONE));
  send(order(0, next_id("L"), "ACC1", "AAPL", 1, 20 * LOT, 100 * PRICE_ONE));
  // Maximum quantity by one unit (no lot on FREE)
  send(order(0, next_id("Q"), "ACC4", "FREE", 1, 1000 * LOT, 5 * PRICE_ONE));
  send(order(0, next_id("Q"), "ACC4", "FREE", 0, 1000 * LOT + 1, 5 * PRICE_ONE));
  // Collar of 100 bp around 100.00: 101.00 in, 101.01 out, both sides
  send(order(1, next_id("C"), "ACC4", "BAND", 1, LOT, 101 * PRICE_ONE));
  send(order(1, next_id("C"), "ACC4", "BAND", 1, LOT, 101 * PRICE_ONE + 100));
  send(order(1, next_id("C"), "ACC4", "BAND", 0, LOT, 99 * PRICE_ONE));
  send(order(1, next_id("C"), "ACC4", "BAND", 0, LOT, 99 * PRICE_ONE - 100));
  // Unsupported client types, and the ones that pass
  send(message(DIR_CLIENT, 1, MT_EXEC_REPORT));
  send(message(DIR_CLIENT, 1, MT_OTHER));
  send(message(DIR_CLIENT, 1, MT_HEARTBEAT));
  send(message(DIR_CLIENT, 1, MT_STATUS_REQ));
  send(message(DIR_CLIENT, 1, MT_SESSION_REJ));
  wait_idle();
  read_checks(1, 0);
  read_checks(4, 2);
endtask

// Open and gross notional of account 3, by one unit of notional
task automatic test_notional_limits();
  bit [127:0] n;
  bit [127:0] huge;
  string id;
  // N of 2 lots at 6012.25 with multiplier 50
  n = 128'(ES_PRICE) * 128'(2 * LOT) * 50;
  huge = 128'(1) << 120;
  id = next_id("N");
  write_account(3, n - 1, huge);
  send(order(3, next_id("N"), "ACC3", "ESZ6", 1, 2 * LOT, ES_PRICE));
  wait_idle();
  write_account(3, n, huge);
  send(order(3, id, "ACC3", "ESZ6", 1, 2 * LOT, ES_PRICE));
  send(order(3, next_id("N"), "ACC3", "ESZ6", 1, LOT, ES_PRICE));
  wait_idle();
  // Fill it: open back to zero, filled n
  send(report(3, id, "", "F", 0, 2 * LOT, ES_PRICE));
  wait_idle();
  read_checks(3, 0);
  // Gross: exactly one more lot fits
  write_account(3, huge, n + n / 2);
  send(order(3, next_id("N"), "ACC3", "ESZ6", 0, LOT, ES_PRICE));
  send(order(3, next_id("N"), "ACC3", "ESZ6", 0, LOT, ES_PRICE));
  wait_idle();
  read_checks(3, 0);
  command(CMD_GROSS_CLEAR, 3, '0, rsp);
  send(order(3, next_id("N"), "ACC3", "ESZ6", 0, LOT, ES_PRICE));
  send(order(3, next_id("N"), "ACC3", "ESZ6", 0, LOT, ES_PRICE));
  wait_idle();
  read_checks(3, 0);
  write_account(3, 128'(1) << 100, 128'(1) << 101);
endtask

// Two orders of one account from two sessions, issued back to back
task automatic test_back_to_back();
  bit [127:0] n;
  string twins[$];
  string target;
  gap[DIR_CLIENT] = 1;
  n = 128'(ES_PRICE) * 128'(LOT) * 50;
  for (int step = 0; step < 4; step++) begin
    command(CMD_ACCOUNT_READ, 4, '0, rsp);
    // Leave room for exactly one, then two, more lots
    write_account(4, 128'(rsp.data[256+:128]) + n * (1 + step % 2) - (step / 2), 128'(1) << 101);
    send(order(4, next_id("B"), "ACC4", "ESZ6", 0, LOT, ES_PRICE));
    send(order(5, next_id("B"), "ACC4", "ESZ6", 0, LOT, ES_PRICE));
    send(order(6, next_id("B"), "ACC4", "ESZ6", 0, LOT, ES_PRICE));
    wait_idle();
  end
  write_account(4, 128'(1) << 100, 128'(1) << 101);
  // Duplicate ClOrdID back to back, and from two sessions (not a duplicate)
  begin
    string id;
    id = next_id("DUP");
    send(order(4, id, "ACC4", "FREE", 1, LOT, PRICE_ONE));
    send(order(4, id, "ACC4", "FREE", 1, LOT, PRICE_ONE));
    send(order(5, id, "ACC4", "FREE", 1, LOT, PRICE_ONE));
    // A rejected order in flight inserts nothing, so its twin is judged alone
    id = next_id("DUP");
    send(order(4, id, "ACC4", "NOPE", 1, LOT, PRICE_ONE));
    send(order(5, next_id("DUP"), "ACC4", "FREE", 1, LOT, PRICE_ONE));
    send(order(4, id, "ACC4", "FREE", 1, LOT, PRICE_ONE));
    // Off tick, then the same 11 on tick right behind it
    id = next_id("TWIN");
    twins.push_back(id);
    send(order(3, id, "ACC1", "ESZ6", 1, LOT, ES_PRICE + ES_TICK / 5));
    send(order(3, id, "ACC1", "ESZ6", 1, LOT, ES_PRICE));
    // Rejected, accepted, then a duplicate of the accepted one
    id = next_id("TWIN");
    twins.push_back(id);
    send(order(4, id, "ACC4", "NOPE", 1, LOT, PRICE_ONE));
    send(order(4, id, "ACC4", "FREE", 1, LOT, PRICE_ONE));
    send(order(4, id, "ACC4", "FREE", 0, 2 * LOT, PRICE_ONE));
    // A replace whose own 11 was just rejected is judged on its 41
    target = next_id("TWIN");
    id = next_id("TWIN");
    twins.push_back(id);
    send(order(3, target, "ACC1", "ESZ6", 1, LOT, ES_PRICE));
    send(order(3, id, "ACC1", "ESZ6", 1, LOT, ES_PRICE + 1));
    send(replace(3, id, target, 1, 2 * LOT, ES_PRICE));
    // A replace of a key claimed twice in flight, with different sides
    id = next_id("TWIN");
    send(order(4, id, "ACC4", "FREE", 1, LOT, PRICE_ONE + 1));
    send(order(4, id, "ACC4", "FREE", 0, LOT, PRICE_ONE));
    send(replace(4, next_id("TWIN"), id, 1, 2 * LOT, PRICE_ONE));
    id = next_id("TWIN");
    send(order(4, id, "ACC4", "NOPE", 1, LOT, PRICE_ONE));
    send(order(4, id, "ACC4", "FREE", 0, LOT, PRICE_ONE));
    send(replace(4, next_id("TWIN"), id, 1, 2 * LOT, PRICE_ONE));
  end
  wait_idle();
  foreach (twins[i]) begin
    check(model.book.exists({SESSION_W'(i == 1 ? 4 : 3), text20(twins[i])}),
          $sformatf("%s was not accepted after its rejected twin", twins[i]));
  end
  gap[DIR_CLIENT] = OP_GAP;
endtask

// Names whose ClOrdID key lands in a chosen bucket of one way
function automatic string key_in_bucket(int session, int way, int bucket, string prefix);
  for (int attempt = 0; attempt < 200_000; attempt++) begin
    string name;
    name = $sformatf("%s%0d", prefix, attempt);
    if (h3_hash(
            HT_ORDER, 1'(way), KEY_W'({SESSION_W'(session), text20(name)})
        ) % (ORDERS / 2) == bucket) begin
      return name;
    end
  end
  return "";
endfunction

function automatic int bucket_of(int session, int way, string name);
  return h3_hash(HT_ORDER, 1'(way), KEY_W'({SESSION_W'(session), text20(name)})) % (ORDERS / 2);
endfunction

// Two keys into one bucket back to back, then the stash
task automatic test_buckets();
  string first;
  string second;
  string third;
  string filler  [4];
  string target;
  string way1_key[2];
  gap[DIR_CLIENT] = 1;
  first = "BK0";
  second = key_in_bucket(6, 0, bucket_of(6, 0, first), "BKA");
  third = key_in_bucket(6, 0, bucket_of(6, 0, first), "BKB");
  send(order(6, first, "ACC4", "FREE", 1, LOT, PRICE_ONE));
  send(order(6, second, "ACC4", "FREE", 1, LOT, PRICE_ONE));
  send(order(7, next_id("BK"), "ACC4", "FREE", 1, LOT, PRICE_ONE));
  send(order(6, third, "ACC4", "FREE", 1, LOT, PRICE_ONE));
  wait_idle();
  // The three share a way-0 bucket: the third went to way 1
  send(report(6, first, "", "4", 0, 0, 0));
  send(report(6, third, "", "0", 2 * LOT, 0, 0));
  wait_idle();
  read_checks(4, 2);

  // Stash: fill both buckets of a target key
  target = "STASHKEY";
  for (int way = 0; way < 2; way++) begin
    for (int slot = 0; slot < 2; slot++) begin
      if (way == 0) begin
        filler[slot] = key_in_bucket(6, 0, bucket_of(6, 0, target), $sformatf("SF%0d_", slot));
        send(order(6, filler[slot], "ACC4", "FREE", 1, LOT, PRICE_ONE));
      end else begin
        string blocker[2];
        int home;
        way1_key[slot] = key_in_bucket(6, 1, bucket_of(6, 1, target), $sformatf("SW%0d_", slot));
        home = bucket_of(6, 0, way1_key[slot]);
        blocker[0] = key_in_bucket(6, 0, home, $sformatf("SB%0d_", slot));
        blocker[1] = key_in_bucket(6, 0, home, $sformatf("SC%0d_", slot));
        send(order(6, blocker[0], "ACC4", "FREE", 1, LOT, PRICE_ONE));
        send(order(6, blocker[1], "ACC4", "FREE", 1, LOT, PRICE_ONE));
        send(order(6, way1_key[slot], "ACC4", "FREE", 1, LOT, PRICE_ONE));
      end
      wait_idle();
    end
  end
  send(order(6, target, "ACC4", "FREE", 1, LOT, PRICE_ONE));
  wait_idle();
  check(model.counters[CNT_STASH_INSERTS] >= 1, "stash test did not reach the stash");
  // Read, fill and end the stash entry
  begin
    bit [CMD_DATA_W-1:0] data;
    data = '0;
    data[0+:160] = text20(target);
    command(CMD_ORDER_READ, 6, data, rsp);
    send(report(6, target, "", "F", LOT / 2, LOT / 2, PRICE_ONE));
    send(report(6, target, "", "F", 0, LOT / 2, PRICE_ONE));
    wait_idle();
    command(CMD_ORDER_READ, 6, data, rsp);
    send(order(6, target, "ACC4", "FREE", 0, LOT, PRICE_ONE));
    wait_idle();
    command(CMD_ORDER_END, 6, data, rsp);
    command(CMD_ORDER_END, 6, data, rsp);
  end
  read_checks(4, 2);
  gap[DIR_CLIENT] = OP_GAP;
endtask

// Replace against a fill still in the reverse pipeline, every order
task automatic test_replace_races();
  for (int order_of_arrival = 0; order_of_arrival < 6; order_of_arrival++) begin
    string old_id;
    string new_id;
    old_id = next_id("R");
    new_id = next_id("R");
    send(order(2, old_id, "ACC2", "ESZ6", 1, 4 * LOT, ES_PRICE));
    wait_idle();
    case (order_of_arrival)
      0: begin
        // G then partial fill then replaced
        send(replace(2, new_id, old_id, 1, 6 * LOT, ES_PRICE));
        send(report(2, old_id, "", "F", 3 * LOT, LOT, ES_PRICE));
        wait_idle();
        send(report(2, new_id, old_id, "5", 5 * LOT, 0, 0));
      end
      1: begin
        // Fill then G in the same few cycles
        send(report(2, old_id, "", "F", 2 * LOT, 2 * LOT, ES_PRICE));
        send(replace(2, new_id, old_id, 1, 6 * LOT, ES_PRICE));
        wait_idle();
        send(report(2, new_id, old_id, "5", 4 * LOT, 0, 0));
      end
      2: begin
        // The fill ends the old order before the G: unknown target
        send(report(2, old_id, "", "F", 0, 4 * LOT, ES_PRICE));
        send(replace(2, new_id, old_id, 1, 6 * LOT, ES_PRICE));
      end
      3: begin
        // G, then a fill ends the old order, then the exchange refuses the replace
        send(replace(2, new_id, old_id, 1, 6 * LOT, ES_PRICE));
        send(report(2, old_id, "", "F", 0, 4 * LOT, ES_PRICE));
        wait_idle();
        send(cancel_reject(2, new_id, old_id, "2"));
      end
      4: begin
        // Pending replace keeps the pending entry whole
        send(replace(2, new_id, old_id, 1, 6 * LOT, ES_PRICE));
        wait_idle();
        send(report(2, new_id, old_id, "E", 4 * LOT, 0, 0));
        wait_idle();
        read_checks(2, 0);
        send(report(2, new_id, old_id, "5", 6 * LOT, 0, 0));
      end
      default: begin
        // Replaced arrives with a fill of the new order right behind it
        send(replace(2, new_id, old_id, 1, 6 * LOT, ES_PRICE));
        wait_idle();
        send(report(2, new_id, old_id, "5", 6 * LOT, 0, 0));
        send(report(2, new_id, "", "F", 0, 6 * LOT, ES_PRICE));
        send(cancel_reject(2, old_id, new_id, "1"));
      end
    endcase
    wait_idle();
    read_checks(2, 0);
    // Close whatever is left
    send(report(2, new_id, "", "4", 0, 0, 0));
    send(report(2, old_id, "", "4", 0, 0, 0));
    wait_idle();
  end
  read_checks(2, 0);
endtask

// Fills up to the position limit and one lot more, each side
task automatic test_position();
  string id;
  message_t m;
  bit [CMD_DATA_W-1:0] data;
  // Buy 100 lots and fill them: net +100, nothing open
  id = next_id("P");
  send(order(3, id, "ACC1", "ESZ6", 1, 60 * LOT, ES_PRICE));
  send(order(3, next_id("P"), "ACC1", "ESZ6", 1, 40 * LOT, ES_PRICE));
  send(order(3, next_id("P"), "ACC1", "ESZ6", 1, LOT, ES_PRICE));
  wait_idle();
  send(report(3, id, "", "F", 0, 60 * LOT, ES_PRICE));
  wait_idle();
  read_checks(1, 0);
  send(order(3, next_id("P"), "ACC1", "ESZ6", 1, LOT, ES_PRICE));
  // Sell side: 200 lots of room against the long position, then one more
  send(order(3, next_id("P"), "ACC1", "ESZ6", 0, 100 * LOT, ES_PRICE));
  send(order(3, next_id("P"), "ACC1", "ESZ6", 0, 100 * LOT, ES_PRICE));
  send(order(3, next_id("P"), "ACC1", "ESZ6", 0, LOT, ES_PRICE));
  wait_idle();
  read_checks(1, 0);

  // Buy minus (54=3) is a buy and sell short (54=5) a sell, against a limit
  // of 10 lots: the second buy does not fit, and a fill raises the position
  write_instrument(6, 0, 0, 1, 0, 0, 1000 * LOT, 10 * LOT);
  place_key(HT_SYMBOL, "SIDE", 6);
  m = order(3, next_id("P"), "ACC1", "SIDE", 0, 8 * LOT, PRICE_ONE);
  m.op.side = "5";
  send(m);
  id = next_id("P");
  m = order(3, id, "ACC1", "SIDE", 1, 6 * LOT, PRICE_ONE);
  m.op.side = "3";
  send(m);
  send(order(3, next_id("P"), "ACC1", "SIDE", 1, 5 * LOT, PRICE_ONE));
  wait_idle();
  read_checks(1, 6);
  send(report(3, id, "", "F", 2 * LOT, 4 * LOT, PRICE_ONE));
  wait_idle();
  read_checks(1, 6);

  // A host insert with side 3 reserves as a buy
  data = '0;
  data[0+:160] = text20("HOSTSIDE");
  data[160+:32] = 1;
  data[192+:32] = 6;
  data[224+:8] = "3";
  data[256+:64] = PRICE_ONE;
  data[320+:48] = LOT;
  command(CMD_ORDER_INSERT, 3, data, rsp);
  read_checks(1, 6);
endtask

// Token bucket: depth 2 and no refill, then a fast refill
task automatic test_throttle();
  write_session(5, 4, 0, 0, 0, 2);
  for (int n = 0; n < 4; n++) send(order(5, next_id("TH"), "ACC4", "FREE", 1, LOT, PRICE_ONE));
  wait_idle();
  command(CMD_SESSION_READ, 5, '0, rsp);
  write_session(5, 4, 0, 0, 65536 / 6, 1);
  gap[DIR_CLIENT] = 3;
  for (int n = 0; n < 12; n++) send(order(5, next_id("TH"), "ACC4", "FREE", 1, LOT, PRICE_ONE));
  wait_idle();
  command(CMD_SESSION_READ, 5, '0, rsp);
  // Orders of one session on consecutive cycles take forwarded tokens
  write_session(5, 4, 0, 0, 65536 / 3, 3);
  write_session(6, 4, 0, 0, 65536 / 2, 2);
  gap[DIR_CLIENT] = 1;
  for (int n = 0; n < 24; n++) begin
    send(order((n % 3 == 2) ? 6 : 5, next_id("TB"), "ACC4", "FREE", 1, LOT, PRICE_ONE));
  end
  wait_idle();
  command(CMD_SESSION_READ, 5, '0, rsp);
  command(CMD_SESSION_READ, 6, '0, rsp);
  write_session(5, 4, 0, 0, 0, 0);
  write_session(6, 4, 0, 0, 0, 0);
  gap[DIR_CLIENT] = OP_GAP;
endtask

// Sequence numbers, session messages and the stop bit
task automatic test_sequence();
  message_t m;
  // Gap on the client side stops the session
  next_seq[DIR_CLIENT][1] += 3;
  send(order(1, next_id("G"), "ACC1", "FREE", 1, LOT, PRICE_ONE));
  send(order(1, next_id("G"), "ACC1", "FREE", 1, LOT, PRICE_ONE));
  // PossDup below the expected number is dropped
  m = order(2, next_id("G"), "ACC1", "FREE", 1, LOT, PRICE_ONE);
  m.num.seq = 1;
  m.op.poss_dup = 1'b1;
  next_seq[DIR_CLIENT][2]--;
  send(m);
  // Abandoned order is rejected, abandoned report leaves a record
  m = order(2, next_id("G"), "ACC1", "FREE", 1, LOT, PRICE_ONE);
  m.overflow = 1'b1;
  send(m);
  m = report(2, "NONE", "", "0", LOT, 0, 0);
  m.overflow = 1'b1;
  send(m);
  next_seq[DIR_EXCHANGE][2]--;
  send(order(2, next_id("G"), "ACC1", "FREE", 1, LOT, PRICE_ONE));
  // Exchange session reject and business reject go to admin as well
  send(message(DIR_EXCHANGE, 2, MT_SESSION_REJ));
  send(message(DIR_EXCHANGE, 2, MT_BUSINESS_REJ));
  send(message(DIR_EXCHANGE, 2, MT_HEARTBEAT));
  // Unknown and malformed reports
  send(report(2, "GHOST", "", "0", LOT, 0, 0));
  m = report(2, "GHOST", "", "F", LOT, LOT, PRICE_ONE);
  m.num.status[NUM_LAST_PX] = '0;
  send(m);
  // SequenceReset moves the expected number and stops the session
  m = message(DIR_EXCHANGE, 3, MT_SEQ_RESET);
  m.num.new_seq = 50;
  m.num.status[NUM_NEW_SEQ] = good();
  m.num.seq = 999;
  send(m);
  next_seq[DIR_EXCHANGE][3] = 50;
  send(message(DIR_EXCHANGE, 3, MT_HEARTBEAT));
  send(order(3, next_id("G"), "ACC1", "FREE", 1, LOT, PRICE_ONE));
  send(message(DIR_CLIENT, 4, MT_LOGON));
  send(cancel(4, next_id("G"), "X"));
  send(message(DIR_CLIENT, 4, MT_HEARTBEAT));
  wait_idle();
  // The host sets the expected numbers and releases
  write_session(1, 3, next_seq[DIR_CLIENT][1], next_seq[DIR_EXCHANGE][1], 0, 0);
  command(CMD_SESSION_READ, 1, '0, rsp);
  release_all();
  send(order(1, next_id("G"), "ACC1", "FREE", 1, LOT, PRICE_ONE));
  send(order(3, next_id("G"), "ACC1", "FREE", 1, LOT, PRICE_ONE));
  send(order(4, next_id("G"), "ACC1", "FREE", 1, LOT, PRICE_ONE));
  wait_idle();
endtask

// Host order commands
task automatic test_host_orders();
  bit [CMD_DATA_W-1:0] data;
  data = '0;
  data[0+:160] = text20("HOST1");
  data[160+:32] = 1;
  data[192+:32] = 0;
  data[224+:8] = "2";
  data[256+:64] = ES_PRICE;
  data[320+:48] = 3 * LOT;
  command(CMD_ORDER_INSERT, 0, data, rsp);
  command(CMD_ORDER_INSERT, 0, data, rsp);
  command(CMD_ORDER_READ, 0, data, rsp);
  send(order(0, "HOST1", "ACC1", "ESZ6", 1, LOT, ES_PRICE));
  wait_idle();
  read_checks(1, 0);
  command(CMD_ORDER_END, 0, data, rsp);
  command(CMD_ORDER_READ, 0, data, rsp);
  command(CMD_ORDER_END, 0, data, rsp);
  data[192+:32] = INSTRUMENTS;
  command(CMD_ORDER_INSERT, 0, data, rsp);
  command(CMD_ORDER_INSERT, SESSIONS, data, rsp);
  read_checks(1, 0);
endtask

// A kill bit set while ops are in flight
task automatic test_kill_in_flight();
  fork
    begin
      for (int n = 0; n < 12; n++) begin
        send(order(7, next_id("KF"), "ACC2", "FREE", 1, LOT, PRICE_ONE));
      end
    end
    begin
      repeat (17) @(negedge clk);
      session_kill[7] = 1'b1;
      repeat (9) @(negedge clk);
      account_kill[2] = 1'b1;
      repeat (9) @(negedge clk);
      session_kill[7] = 1'b0;
      repeat (9) @(negedge clk);
      account_kill[2] = 1'b0;
    end
  join
  wait_idle();
endtask

// An instrument write racing orders on that instrument
task automatic test_instrument_race();
  fork
    begin
      for (int n = 0; n < 16; n++) begin
        send(order(
             n % 4, next_id("IR"), "ACC1", "AAPL", n % 2, 10 * LOT, 100 * PRICE_ONE + ((n % 3) * 50)
             ));
      end
    end
    begin
      repeat (20) @(negedge clk);
      write_instrument(1, PRICE_ONE / 2, 10 * LOT, 1, 0, 100 * PRICE_ONE, 100_000 * LOT,
                       1_000_000 * LOT);
      write_instrument(1, PRICE_ONE / 100, 10 * LOT, 1, 0, 100 * PRICE_ONE, 100_000 * LOT,
                       1_000_000 * LOT);
    end
  join
  wait_idle();
endtask

// Fill the order table to ORDERS, then one more is table full
task automatic test_table_full();
  bit [CMD_DATA_W-1:0] data;
  int live;
  live = model.book.size();
  gap[DIR_CLIENT] = 2;
  for (int n = live; n < ORDERS + 3; n++) begin
    send(order(n % SESSIONS, $sformatf("FULL%0d", n), "ACC4", "FREE", 1, LOT, PRICE_ONE));
  end
  wait_idle();
  data = '0;
  data[0+:160] = text20("HOSTFULL");
  data[160+:32] = 4;
  data[192+:32] = 2;
  data[224+:8] = "1";
  data[320+:48] = LOT;
  command(CMD_ORDER_INSERT, 0, data, rsp);
  check(model.counters[CNT_TABLE_FULL] >= 2, "table full was not reached");
  check(moves_in_traffic > 0, "the mover never moved a key while ops were in flight");
  $display("relocations while ops were in flight: %0d", moves_in_traffic);
  // Full table: a cancel frees one entry and its ClOrdID comes back 0 to 11
  // cycles behind. A D that issues after the cancel must take the freed entry.
  gap[DIR_EXCHANGE] = 1;
  for (int delay = 0; delay < 12; delay++) begin
    int n;
    n = live + delay;
    fork
      send(report(n % SESSIONS, $sformatf("FULL%0d", n), "", "4", 0, 0, 0));
      begin
        repeat (delay) @(negedge clk);
        send(order(n % SESSIONS, $sformatf("FULL%0d", n), "ACC4", "FREE", 1, LOT, PRICE_ONE));
      end
    join
    wait_idle();
    // A D that issued ahead of its cancel was a duplicate; fill the table again
    if (model.book.size() < ORDERS) begin
      send(order(n % SESSIONS, $sformatf("FULL%0d", n), "ACC4", "FREE", 1, LOT, PRICE_ONE));
      wait_idle();
    end
    check(model.book.size() == ORDERS, $sformatf("order table not full after delay %0d", delay));
  end
  gap[DIR_EXCHANGE] = OP_GAP;
  // Cancel them all through the exchange
  for (int n = live; n < ORDERS + 3; n++) begin
    send(report(n % SESSIONS, $sformatf("FULL%0d", n), "", "4", 0, 0, 0));
  end
  wait_idle();
  read_checks(4, 2);
  gap[DIR_CLIENT] = OP_GAP;
endtask

// Random traffic on both directions at the highest op rate
task automatic test_random(int count);
  string live_ids[$];
  int live_session[$];
  for (int n = 0; n < count; n++) begin
    int kind;
    int session;
    kind = $urandom % 20;
    session = $urandom % SESSIONS;
    if (kind < 9 || live_ids.size() == 0) begin
      string id;
      string symbol;
      id = next_id("RN");
      symbol = ($urandom % 2) ? "ESZ6" : "AAPL";
      if (symbol == "ESZ6") begin
        send(order(
             session,
             id,
             ($urandom % 2) ? "ACC1" : "ACC2",
             symbol,
             $urandom % 2,
             (1 + $urandom % 20) * LOT,
             ES_PRICE + ES_TICK * ($urandom % 400 - 200) + (($urandom % 10 == 0) ? 1 : 0)
             ));
      end else begin
        send(order(
             session,
             id,
             ($urandom % 2) ? "ACC1" : "ACC2",
             symbol,
             $urandom % 2,
             (1 + $urandom % 20) * 10 * LOT,
             100 * PRICE_ONE + ($urandom % 100)
             ));
      end
      live_ids.push_back(id);
      live_session.push_back(session);
    end else begin
      int pick;
      string id;
      pick = $urandom % live_ids.size();
      id = live_ids[pick];
      session = live_session[pick];
      case (kind)
        9, 10: send(report(session, id, "", "F", $urandom % 3 * LOT, LOT, ES_PRICE));
        11: send(report(session, id, "", "4", 0, 0, 0));
        12: send(report(session, id, "", "0", (1 + $urandom % 5) * LOT, 0, 0));
        13, 14: begin
          string new_id;
          new_id = next_id("RN");
          send(replace(session, new_id, id, 1, (1 + $urandom % 5) * LOT, ES_PRICE));
          live_ids.push_back(new_id);
          live_session.push_back(session);
        end
        15: send(report(session, next_id("RN"), id, "5", 2 * LOT, 0, 0));
        16: send(cancel(session, next_id("RN"), id));
        17: send(message(DIR_EXCHANGE, session, MT_HEARTBEAT));
        18: send(cancel_reject(session, id, "", "2"));
        default: send(message(DIR_CLIENT, session, MT_HEARTBEAT));
      endcase
    end
    if (n % 97 == 96) begin
      wait_idle();
      read_checks(1, 0);
      read_checks(2, 1);
    end
  end
  wait_idle();
  read_checks(1, 0);
  read_checks(2, 1);
  // Close everything
  for (int pick = 0; pick < live_ids.size(); pick++) begin
    send(report(live_session[pick], live_ids[pick], "", "4", 0, 0, 0));
  end
  wait_idle();
  read_checks(1, 0);
  read_checks(2, 1);
endtask

// Decision latency under the op rate of both inputs, no host commands
longint load_latency_max;

task automatic test_latency();
  longint before_max;
  before_max  = latency_max;
  latency_max = 0;
  jitter_on   = 1'b1;
  for (int n = 0; n < 400; n++) begin
    int session;
    session = $urandom % SESSIONS;
    send(order(session, next_id("LT"), "ACC1", "AAPL", $urandom % 2, 10 * LOT, 100 * PRICE_ONE));
    if ($urandom % 2) send(message(DIR_EXCHANGE, $urandom % SESSIONS, MT_HEARTBEAT));
    else send(report(session, "UNKNOWN", "", "0", LOT, 0, 0));
  end
  wait_idle();
  jitter_on = 1'b0;
  load_latency_max = latency_max;
  check(latency_max <= LATENCY_TARGET, $sformatf(
        "decision latency %0d over %0d cycles", latency_max, LATENCY_TARGET));
  latency_max = (before_max > latency_max) ? before_max : latency_max;
endtask

// Reset in the middle of traffic, and a command in the first cycle after it
task automatic test_reset_in_traffic();
  for (int n = 0; n < 30; n++) begin
    send(order(n % SESSIONS, next_id("RS"), "ACC1", "AAPL", 1, 10 * LOT, 100 * PRICE_ONE));
    send(message(DIR_EXCHANGE, n % SESSIONS, MT_HEARTBEAT));
  end
  repeat (50) @(negedge clk);
  rst_n = 1'b0;
  cmd_valid <= 1'b0;
  release_valid <= 1'b0;
  flush_testbench();
  repeat (4) @(negedge clk);
  check(!init_done, "init done in reset");
  rst_n = 1'b1;
  // First cycle after reset: the command waits for the sweep
  command(CMD_SESSION_READ, 0, '0, rsp);
  check(init_done, "command answered during the sweep after reset");
  setup_tables();
  release_all();
  for (int n = 0; n < 20; n++) begin
    send(order(n % SESSIONS, next_id("RS"), "ACC1", "AAPL", 1, 10 * LOT, 100 * PRICE_ONE));
  end
  wait_idle();
  read_checks(1, 1);
  check_counters("after reset");
endtask

// Every outcome of an abandoned message, one session per direction pair
task automatic test_abandoned();
  message_t m;
  int unsigned seq;
  msg_type_e kinds[4];
  kinds = '{MT_STATUS_REQ, MT_EXEC_REPORT, MT_BUSINESS_REJ, MT_OTHER};
  // Client application messages with the expected 34 are rejected
  m = order(6, next_id("AB"), "ACC1", "FREE", 1, LOT, PRICE_ONE);
  m.overflow = 1'b1;
  send(m);
  m = replace(6, next_id("AB"), "NONE", 1, LOT, PRICE_ONE);
  m.overflow = 1'b1;
  send(m);
  m = cancel(6, next_id("AB"), "NONE");
  m.overflow = 1'b1;
  send(m);
  for (int i = 0; i < 4; i++) begin
    m = message(DIR_CLIENT, 6, kinds[i]);
    m.overflow = 1'b1;
    send(m);
  end
  // The numbers were consumed, so this one passes
  send(order(6, next_id("AB"), "ACC1", "FREE", 1, LOT, PRICE_ONE));
  // PossDup below the expected number is dropped, abandoned or not
  m = order(6, next_id("AB"), "ACC1", "FREE", 1, LOT, PRICE_ONE);
  m.num.seq = 2;
  m.op.poss_dup = 1'b1;
  m.overflow = 1'b1;
  next_seq[DIR_CLIENT][6]--;
  send(m);
  // Exchange report abandoned: record only, then the replay is handled once
  seq = next_seq[DIR_EXCHANGE][6];
  m = report(6, "GHOST6", "", "0", LOT, 0, 0);
  m.overflow = 1'b1;
  send(m);
  m = report(6, "GHOST6", "", "0", LOT, 0, 0);
  m.num.seq = seq;
  send(m);
  // A session-level client message abandoned stops the session and keeps the number
  seq = next_seq[DIR_CLIENT][6];
  m = message(DIR_CLIENT, 6, MT_HEARTBEAT);
  m.overflow = 1'b1;
  send(m);
  m = message(DIR_CLIENT, 6, MT_TEST_REQUEST);
  m.num.seq = seq;
  send(m);
  send(order(6, next_id("AB"), "ACC1", "FREE", 1, LOT, PRICE_ONE));
  // A gap of an abandoned message
  next_seq[DIR_EXCHANGE][6] += 5;
  m = message(DIR_EXCHANGE, 6, MT_HEARTBEAT);
  m.overflow = 1'b1;
  send(m);
  // An abandoned SequenceReset in reset mode does not move the expected number
  m = message(DIR_EXCHANGE, 7, MT_SEQ_RESET);
  m.num.new_seq = 400;
  m.num.status[NUM_NEW_SEQ] = good();
  m.overflow = 1'b1;
  send(m);
  next_seq[DIR_EXCHANGE][7]--;
  send(message(DIR_EXCHANGE, 7, MT_HEARTBEAT));
  // Without a conversion the record carries 34 as 0
  m = message(DIR_EXCHANGE, 7, MT_HEARTBEAT);
  m.num.status[NUM_SEQ] = '0;
  m.overflow = 1'b1;
  send(m);
  wait_idle();
  write_session(6, 3, next_seq[DIR_CLIENT][6], next_seq[DIR_EXCHANGE][6], 0, 0);
  write_session(7, 3, next_seq[DIR_CLIENT][7], next_seq[DIR_EXCHANGE][7], 0, 0);
  release_all();
  send(order(6, next_id("AB"), "ACC1", "FREE", 1, LOT, PRICE_ONE));
  wait_idle();
endtask

// SequenceReset in gap-fill mode is sequence-checked
task automatic test_gap_fill();
  message_t m;
  // Expected 34 and a higher 36: the expected number becomes 36, so the
  // orders right behind it are rejected as stopped, not taken for gaps
  gap[DIR_CLIENT] = 1;
  gap[DIR_EXCHANGE] = 1;
  m = message(DIR_CLIENT, 5, MT_SEQ_RESET);
  m.op.gap_fill = 1'b1;
  m.num.new_seq = m.num.seq + 4;
  m.num.status[NUM_NEW_SEQ] = good();
  send(m);
  next_seq[DIR_CLIENT][5] = m.num.new_seq;
  send(order(5, next_id("GF"), "ACC1", "FREE", 1, LOT, PRICE_ONE));
  send(order(5, next_id("GF"), "ACC1", "FREE", 1, LOT, PRICE_ONE));
  m = message(DIR_EXCHANGE, 5, MT_SEQ_RESET);
  m.op.gap_fill = 1'b1;
  m.num.new_seq = m.num.seq + 9;
  m.num.status[NUM_NEW_SEQ] = good();
  send(m);
  next_seq[DIR_EXCHANGE][5] = m.num.new_seq;
  send(report(5, "NONE", "", "0", LOT, 0, 0));
  // Expected 34 and a 36 that is not higher: one number is consumed
  m = message(DIR_CLIENT, 5, MT_SEQ_RESET);
  m.op.gap_fill = 1'b1;
  m.num.new_seq = m.num.seq;
  m.num.status[NUM_NEW_SEQ] = good();
  send(m);
  send(message(DIR_CLIENT, 5, MT_HEARTBEAT));
  wait_idle();
  gap[DIR_CLIENT] = OP_GAP;
  gap[DIR_EXCHANGE] = OP_GAP;
  // A higher 34 is a gap and leaves the expected number
  m = message(DIR_EXCHANGE, 5, MT_SEQ_RESET);
  m.op.gap_fill = 1'b1;
  m.num.seq = m.num.seq + 7;
  m.num.new_seq = 300;
  m.num.status[NUM_NEW_SEQ] = good();
  send(m);
  next_seq[DIR_EXCHANGE][5]--;
  send(message(DIR_EXCHANGE, 5, MT_HEARTBEAT));
  // A lower 34 with PossDup is dropped
  m = message(DIR_EXCHANGE, 5, MT_SEQ_RESET);
  m.op.gap_fill = 1'b1;
  m.op.poss_dup = 1'b1;
  m.num.seq = 1;
  m.num.new_seq = 300;
  m.num.status[NUM_NEW_SEQ] = good();
  next_seq[DIR_EXCHANGE][5]--;
  send(m);
  // Gap fill without a clean 36
  m = message(DIR_EXCHANGE, 5, MT_SEQ_RESET);
  m.op.gap_fill = 1'b1;
  send(m);
  send(message(DIR_EXCHANGE, 5, MT_HEARTBEAT));
  // Abandoned gap fill with the expected number leaves only a record
  m = message(DIR_EXCHANGE, 5, MT_SEQ_RESET);
  m.op.gap_fill = 1'b1;
  m.num.new_seq = 500;
  m.num.status[NUM_NEW_SEQ] = good();
  m.overflow = 1'b1;
  send(m);
  next_seq[DIR_EXCHANGE][5]--;
  send(message(DIR_EXCHANGE, 5, MT_HEARTBEAT));
  wait_idle();
  command(CMD_SESSION_READ, 5, '0, rsp);
  write_session(5, 3, next_seq[DIR_CLIENT][5], next_seq[DIR_EXCHANGE][5], 0, 0);
  release_all();
  send(order(5, next_id("GF"), "ACC1", "FREE", 1, LOT, PRICE_ONE));
  wait_idle();
endtask

// Ops on one order in flight together: each sees the older ones' outcome
task automatic test_forwarding();
  string id;
  string other;
  string target;
  string padding[$];
  // Fills of one order queued back to back
  gap[DIR_EXCHANGE] = 1;
  for (int round = 0; round < 3; round++) begin
    id = next_id("FW");
    send(order(4, id, "ACC2", "ESZ6", round % 2, 10 * LOT, ES_PRICE));
    wait_idle();
    for (int fill = 0; fill < 4; fill++) begin
      send(report(4, id, "", "F", (8 - 2 * fill) * LOT, 2 * LOT, ES_PRICE + fill * ES_TICK));
    end
    send(report(4, id, "", "0", LOT, 0, 0));
    wait_idle();
    read_checks(2, 0);
  end
  // An order ended and its ClOrdID used again at once, from either side of
  // the issue stage; a third key of the same bucket probes while the delete
  // and the insert of one slot are both in the window. The window is a ring,
  // so the rounds shift where the pair sits. From round 48 on, padding puts
  // the delete in the ring's last place, so that the insert behind it wraps.
  for (int offset = 0; offset < 51 || (wrapped_slot_cycles == 0 && offset < 63); offset++) begin
    id = next_id("RU");
    other = key_in_bucket(4, 0, bucket_of(4, 0, id), $sformatf("RV%0d_", offset));
    send(order(4, id, "ACC2", "FREE", 1, LOT, PRICE_ONE));
    for (int extra = 0; extra < offset % 4; extra++) begin
      padding.push_back(next_id("RP"));
      send(order(5, padding[$], "ACC2", "FREE", 1, LOT, PRICE_ONE));
    end
    wait_idle();
    // Each accepted padding order pushes one insert. A mover push or a
    // padding order placed in the stash leaves the ring off its mark, so
    // the padding is topped up a few times.
    for (int attempt = 0; offset >= 48 && attempt < 4; attempt++) begin
      int places;
      places = (u_lookup.WINDOW - 1 - int'(u_lookup.u_order_index.tail_r)) % u_lookup.WINDOW;
      if (places == 0) break;
      repeat (places) begin
        padding.push_back(next_id("RP"));
        send(order(5, padding[$], "ACC2", "FREE", 1, LOT, PRICE_ONE));
      end
      wait_idle();
    end
    fork
      send(report(4, id, "", "4", 0, 0, 0));
      begin
        repeat (offset % 3) @(negedge clk);
        send(order(4, id, "ACC2", "FREE", 1, 2 * LOT, PRICE_ONE));
      end
      begin
        repeat (10 + offset) @(negedge clk);
        send(order(4, other, "ACC2", "FREE", 1, LOT, PRICE_ONE));
      end
    join
    wait_idle();
    send(report(4, id, "", "4", 0, 0, 0));
    send(report(4, other, "", "4", 0, 0, 0));
    // End the padding a window's worth at a time. Left live, it filled the
    // order table in the rounds past 48 and the padding was refused.
    if (padding.size() >= u_lookup.WINDOW) begin
      repeat (u_lookup.WINDOW) send(report(5, padding.pop_front(), "", "4", 0, 0, 0));
    end
    wait_idle();
    read_checks(2, 2);
  end
  while (padding.size() != 0) send(report(5, padding.pop_front(), "", "4", 0, 0, 0));
  wait_idle();
  // A replace right behind the fill that ends its target
  for (int offset = 0; offset < 3; offset++) begin
    target = next_id("RT");
    send(order(4, target, "ACC2", "ESZ6", 1, 4 * LOT, ES_PRICE));
    wait_idle();
    fork
      send(report(4, target, "", "F", 0, 4 * LOT, ES_PRICE));
      begin
        repeat (offset) @(negedge clk);
        send(replace(4, next_id("RT"), target, 1, 2 * LOT, ES_PRICE));
      end
    join
    wait_idle();
    read_checks(2, 0);
  end
  // A report right behind the order it names
  for (int offset = 0; offset < 3; offset++) begin
    id = next_id("RB");
    fork
      send(order(4, id, "ACC2", "ESZ6", 0, 6 * LOT, ES_PRICE));
      begin
        repeat (offset) @(negedge clk);
        send(report(4, id, "", "F", 2 * LOT, 4 * LOT, ES_PRICE));
        send(report(4, id, "", "4", 0, 0, 0));
      end
    join
    wait_idle();
    read_checks(2, 0);
  end
  // A replaced report whose 11 is an order still in flight and whose 41 is
  // live: the new order becomes live and the old one ends
  for (int offset = 0; offset < 4; offset++) begin
    string old_id;
    old_id = next_id("RL");
    id = next_id("RL");
    send(order(4, old_id, "ACC2", "AAPL", 0, 10 * LOT, 100 * PRICE_ONE));
    wait_idle();
    fork
      send(order(4, id, "ACC2", "AAPL", 1, 10 * LOT, 100 * PRICE_ONE));
      begin
        repeat (offset * 3) @(negedge clk);
        send(report(4, id, old_id, "5", 10 * LOT, 0, 0));
      end
    join
    wait_idle();
    read_checks(2, 1);
    send(report(4, id, "", "4", 0, 0, 0));
    wait_idle();
    read_checks(2, 1);
  end
  // A replace naming another account and symbol keeps the target's
  for (int offset = 0; offset < 2; offset++) begin
    message_t m;
    target = next_id("RA");
    send(order(4, target, "ACC2", "ESZ6", 1, 3 * LOT, ES_PRICE));
    if (offset == 0) wait_idle();
    m = replace(4, next_id("RA"), target, 0, 2 * LOT, ES_PRICE + ES_TICK);
    m.op.account = text16("ACC1");
    m.op.symbol = text16("AAPL");
    for (int way = 0; way < 2; way++) begin
      m.op.symbol_hash[way]  = h3_hash(HT_SYMBOL, 1'(way), KEY_W'(m.op.symbol));
      m.op.account_hash[way] = h3_hash(HT_ACCOUNT, 1'(way), KEY_W'(m.op.account));
    end
    send(m);
    wait_idle();
    read_checks(2, 0);
    read_checks(1, 1);
  end
  gap[DIR_EXCHANGE] = OP_GAP;
  check(shared_slot_cycles > 0, "no cycle with two live window entries for one slot");
  check(wrapped_slot_cycles > 0, "no two live window entries for one slot across the ring's wrap");
  $display("window entries sharing a slot: %0d cycles, %0d across the wrap", shared_slot_cycles,
           wrapped_slot_cycles);
endtask

// A replaced report ends the entry of its 41 on that entry's own account,
// instrument and side, whichever account and side the entry of 11 has
task automatic test_replaced_accounts();
  string live_id;
  string ended_id;
  for (int offset = 0; offset < 8; offset++) begin
    live_id  = next_id("RX");
    ended_id = next_id("RX");
    if (offset >= 6) begin
      // The order of 11 is refused in flight (no limit on ACC3), so the
      // report acts on the entry of 41 alone
      send(order(4, ended_id, "ACC2", "AAPL", 1, 40 * LOT, 100 * PRICE_ONE));
      if (offset == 6) wait_idle();
      send(order(4, live_id, "ACC3", "AAPL", 0, 10 * LOT, 100 * PRICE_ONE));
    end else if (offset % 2 == 0) begin
      send(order(4, live_id, "ACC1", "AAPL", 1, 10 * LOT, 100 * PRICE_ONE));
      send(order(4, ended_id, "ACC2", "BAND", 0, 3 * LOT, 100 * PRICE_ONE));
    end else begin
      // Same account and instrument, the entry of 41 on the other side
      send(order(4, live_id, "ACC2", "AAPL", 0, 10 * LOT, 100 * PRICE_ONE));
      send(order(4, ended_id, "ACC2", "AAPL", 1, 40 * LOT, 100 * PRICE_ONE));
    end
    if (offset < 2) begin
      wait_idle();
      send(report(4, live_id, ended_id, "5", 10 * LOT, 0, 0));
    end else begin
      // The report right behind the orders, and a D right behind the report
      repeat (offset % 4) @(negedge clk);
      send(report(4, live_id, ended_id, "5", 10 * LOT, 0, 0));
      send(order(4, next_id("RY"), "ACC2", "AAPL", 1, LOT, 100 * PRICE_ONE));
    end
    wait_idle();
    read_checks(1, 1);
    read_checks(2, 3);
    read_checks(2, 1);
    send(report(4, live_id, "", "4", 0, 0, 0));
    send(report(4, ended_id, "", "4", 0, 0, 0));
    wait_idle();
    read_checks(1, 1);
    read_checks(2, 3);
    read_checks(2, 1);
  end
endtask

// Reports a few cycles behind an op on the same order issue at once with a
// second variant; the op ahead commits, is dropped as a PossDup or is refused
task automatic test_report_variants();
  message_t m;
  string id;
  string live_id;
  gap[DIR_EXCHANGE] = 1;
  for (int round = 0; round < 8; round++) begin
    id = next_id("VR");
    live_id = next_id("VL");
    send(order(4, id, "ACC2", "AAPL", round % 2, 20 * LOT, 100 * PRICE_ONE));
    send(order(4, live_id, "ACC1", "BAND", 1, 5 * LOT, 100 * PRICE_ONE));
    wait_idle();
    // The op ahead: a fill, a cancel, or either of them as a PossDup resend
    // below the expected number, which is dropped
    m = (round % 4 < 2) ? report(4, id, "", "F", 14 * LOT, 6 * LOT, 100 * PRICE_ONE) :
        report(4, id, "", "4", 0, 0, 0);
    if (round >= 4) begin
      m.num.seq = 1;
      m.op.poss_dup = 1'b1;
      next_seq[DIR_EXCHANGE][4]--;
    end
    send(m);
    send(report(4, id, "", "F", 10 * LOT, 4 * LOT, 100 * PRICE_ONE + PRICE_ONE / 100));
    if (round % 2 == 1) send(report(4, live_id, id, "5", 5 * LOT, 0, 0));
    wait_idle();
    read_checks(2, 1);
    read_checks(1, 3);
    send(report(4, id, "", "4", 0, 0, 0));
    send(report(4, live_id, "", "4", 0, 0, 0));
    wait_idle();
    read_checks(2, 1);
    read_checks(1, 3);
  end
  // A report a few cycles behind the insert of its 11, accepted or refused
  for (int offset = 3; offset < 9; offset++) begin
    id = next_id("VI");
    live_id = next_id("VL");
    send(order(4, live_id, "ACC2", "AAPL", 1, 8 * LOT, 100 * PRICE_ONE));
    wait_idle();
    fork
      send(order(4, id, (offset % 2) ? "ACC3" : "ACC1", "AAPL", 0, 3 * LOT, 100 * PRICE_ONE));
      begin
        repeat (offset) @(negedge clk);
        send(report(4, id, live_id, "F", LOT, 2 * LOT, 100 * PRICE_ONE));
      end
    join
    wait_idle();
    read_checks(1, 1);
    read_checks(2, 1);
    send(report(4, id, "", "4", 0, 0, 0));
    send(report(4, live_id, "", "4", 0, 0, 0));
    wait_idle();
    read_checks(1, 1);
    read_checks(2, 1);
  end
  // A D that resends a live ClOrdID, with a fill of that order right behind,
  // and the same after a cancel of the order, when the D inserts again
  for (int offset = 0; offset < 8; offset++) begin
    id = next_id("VD");
    send(order(4, id, "ACC2", "AAPL", 1, 6 * LOT, 100 * PRICE_ONE));
    wait_idle();
    fork
      begin
        if (offset >= 4) send(report(4, id, "", "4", 0, 0, 0));
        send(order(4, id, "ACC2", "AAPL", 0, 4 * LOT, 100 * PRICE_ONE));
      end
      begin
        repeat (offset % 4 + 1) @(negedge clk);
        send(report(4, id, "", "F", 2 * LOT, 2 * LOT, 100 * PRICE_ONE));
      end
    join
    wait_idle();
    read_checks(2, 1);
    send(report(4, id, "", "4", 0, 0, 0));
    wait_idle();
    read_checks(2, 1);
  end
  gap[DIR_EXCHANGE] = OP_GAP;
endtask

// A fill whose 11 is an order refused in flight acts on its 41, which is of
// another instrument (multiplier 1 against 50)
task automatic test_fallback_multiplier();
  string id;
  string live_id;
  for (int offset = 3; offset < 7; offset++) begin
    id = next_id("FM");
    live_id = next_id("FL");
    send(order(4, live_id, "ACC2", "AAPL", 1, 10 * LOT, 100 * PRICE_ONE));
    wait_idle();
    fork
      send(order(4, id, "ACC3", "ESZ6", 0, LOT, ES_PRICE));
      begin
        repeat (offset) @(negedge clk);
        send(report(4, id, live_id, "F", 8 * LOT, 2 * LOT, 100 * PRICE_ONE));
      end
    join
    wait_idle();
    read_checks(2, 1);
    send(report(4, live_id, "", "4", 0, 0, 0));
    wait_idle();
    read_checks(2, 1);
  end
endtask

// Host pipeline commands issue among traffic without draining the pipeline
task automatic test_host_in_traffic();
  longint start;
  int commands;
  bit host_done;
  bit [CMD_DATA_W-1:0] data;
  commands = 0;
  host_done = 0;
  start = cycle;
  // Client ops queue up, so the ops right behind a command are traffic
  gap[DIR_CLIENT] = 1;
  fork
    begin
      for (int n = 0; !host_done; n++) begin
        string id;
        while (send_queue[DIR_CLIENT].size() > 2) @(negedge clk);
        id = next_id("HT");
        send(order(n % 4, id, (n % 3 == 0) ? "ACC1" : "ACC2", (n % 2) ? "AAPL" : "ESZ6", n % 2,
                   (n % 2) ? 10 * LOT : LOT, (n % 2) ? 100 * PRICE_ONE : ES_PRICE));
        if (n % 4 == 1) send(report(n % 4, id, "", "F", 0, 10 * LOT, 100 * PRICE_ONE));
        if (n % 4 == 2) send(report(n % 4, id, "", "4", 0, 0, 0));
      end
    end
    begin
      for (int round = 0; round < 6; round++) begin
        read_checks(1, 1);
        read_checks(2, 0);
        write_account(2, (round % 2) ? 128'(1) << 100 : 128'(40) * 128'(ES_PRICE) * 50 * LOT,
                      128'(1) << 101);
        command(CMD_GROSS_CLEAR, 1, '0, rsp);
        write_session(round % 4, 4, 0, 0, 65536 / (round + 2), 3);
        command(CMD_SESSION_READ, round % 4, '0, rsp);
        data = '0;
        data[0+:160] = text20($sformatf("HOSTT%0d", round));
        data[160+:32] = 1;
        data[192+:32] = 1;
        data[224+:8] = "1";
        data[256+:64] = 100 * PRICE_ONE;
        data[320+:48] = 10 * LOT;
        command(CMD_ORDER_INSERT, 2, data, rsp);
        command(CMD_ORDER_READ, 2, data, rsp);
        command(CMD_ORDER_END, 2, data, rsp);
        commands += 12;
      end
      host_done = 1;
    end
  join
  wait_idle();
  gap[DIR_CLIENT] = OP_GAP;
  for (int s = 0; s < 4; s++) write_session(s, 4, 0, 0, 0, 0);
  write_account(2, 128'(1) << 100, 128'(1) << 101);
  read_checks(1, 1);
  read_checks(2, 0);
  $display("host commands among traffic: %0d in %0d cycles", commands, cycle - start);
endtask

task automatic run_tests();
  order_number = 0;
  $display("%0d: test_init", cycle);
  test_init();
  setup_tables();
  $display("%0d: test_reasons", cycle);
  test_reasons();
  $display("%0d: test_notional_limits", cycle);
  test_notional_limits();
  $display("%0d: test_back_to_back", cycle);
  test_back_to_back();
  $display("%0d: test_buckets", cycle);
  test_buckets();
  $display("%0d: test_replace_races", cycle);
  test_replace_races();
  $display("%0d: test_position", cycle);
  test_position();
  $display("%0d: test_throttle", cycle);
  test_throttle();
  $display("%0d: test_sequence", cycle);
  test_sequence();
  $display("%0d: test_abandoned", cycle);
  test_abandoned();
  $display("%0d: test_gap_fill", cycle);
  test_gap_fill();
  $display("%0d: test_host_orders", cycle);
  test_host_orders();
  $display("%0d: test_kill_in_flight", cycle);
  test_kill_in_flight();
  $display("%0d: test_instrument_race", cycle);
  test_instrument_race();
  $display("%0d: test_latency", cycle);
  test_latency();
  $display("%0d: test_host_in_traffic", cycle);
  test_host_in_traffic();
  $display("%0d: test_forwarding", cycle);
  test_forwarding();
  $display("%0d: test_replaced_accounts", cycle);
  test_replaced_accounts();
  $display("%0d: test_report_variants", cycle);
  test_report_variants();
  if (FALLBACK_MULTIPLIER) begin
    $display("%0d: test_fallback_multiplier", cycle);
    test_fallback_multiplier();
  end
  $display("%0d: test_random", cycle);
  test_random(600);
  $display("%0d: test_table_full", cycle);
  test_table_full();
  check_counters("directed");
  for (int r = RSN_SESSION_STOPPED; r <= RSN_OVERFLOW; r++) begin
    check(model.counters[CNT_REASON_BASE+r] != 0, $sformatf("reason %0d never hit", r));
  end
  $display("%0d: test_reset_in_traffic", cycle);
  test_reset_in_traffic();
endtask
