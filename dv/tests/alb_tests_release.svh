// Buy minus, gap-fill NewSeqNo, and reports meeting duplicate orders in the pipeline

// Side 3 (Buy minus) is a buy for the position check, open quantities and fills
class alb_test_buy_minus extends alb_test;
  int s = 3;

  function new(alb_env env);
    super.new(env);
  endfunction

  // The model's outcome against the rule, so that a model fault is not taken for the design's
  function void expect_open(string id, bit open);
    alb_log::check((env.model.find_order(s, id) != null) == open, $sformatf(
                   "model: %s is %s", id, open ? "missing" : "open"));
  endfunction

  function void expect_position(int index, string net, string buy, string sell);
    alb_log::check(
        env.model.net(index) == quantity(net) && env.model.buy_open(index) == quantity(buy) &&
            env.model.sell_open(index) == quantity(sell), $sformatf(
        "model: instrument %0d net %0d buy %0d sell %0d, expected %s %s %s", index,
        env.model.net(index), env.model.buy_open(index), env.model.sell_open(index), net, buy, sell
        ));
  endfunction

  task check_state(int index);
    env.drain();
    env.check_account(3);
    env.check_position(index);
  endtask

  virtual task run();
    alb_fix_msg fill;
    env.wait_init();
    setup_example(s, 1);

    // Position limit of 10 lots, no position
    env.instrument_write(21, price("0.25"), quantity("1"), 50, 0, price("6010"), quantity("100"),
                         quantity("10"));
    env.key_add(HT_SYMBOL, "BMZ6", 21);
    env.instrument_write(22, price("0.25"), quantity("1"), 50, 0, price("6010"), quantity("100"),
                         quantity("100"));
    env.key_add(HT_SYMBOL, "BMH7", 22);

    // Sell short of 8, then a buy minus of 6 (0 + 0 + 6 <= 10), then a buy of 5 (6 + 5 > 10)
    send_client(s, new_order(s, "B1", "ACC3", "BMZ6", "5", "8", "6010"));
    check_state(21);
    send_client(s, new_order(s, "B2", "ACC3", "BMZ6", "3", "6", "6010"));
    check_state(21);
    send_client(s, new_order(s, "B3", "ACC3", "BMZ6", "1", "5", "6010"));
    check_state(21);
    expect_open("B2", 1);
    expect_open("B3", 0);
    expect_position(21, "0", "6", "8");
    order_read(s, "B2");

    // A fill of the buy minus raises the net position
    fill = env.execution(s, "B2", "", "F", "1", "BMZ6", "3", 4);
    fill.add("31", "6010");
    fill.add("32", "2");
    env.send_exchange(s, fill);
    check_state(21);
    expect_position(21, "2", "4", "8");

    // Now 2 + 4 + 4 = 10 passes and 5 more on the sell side (8 + 5 - 2 = 11) does not
    send_client(s, new_order(s, "B4", "ACC3", "BMZ6", "3", "4", "6010"));
    send_client(s, new_order(s, "B5", "ACC3", "BMZ6", "2", "5", "6010"));
    check_state(21);
    expect_open("B4", 1);
    expect_open("B5", 0);

    // Open sell and open buy side by side
    send_client(s, new_order(s, "C1", "ACC3", "BMH7", "5", "2", "6010"));
    send_client(s, new_order(s, "C2", "ACC3", "BMH7", "3", "3", "6010"));
    check_state(22);
    expect_position(22, "0", "3", "2");

    // A G keeps its target's side, read back as 1 for Buy minus and 2 for Sell short
    send_client(s, replace(s, "C3", "C2", "ACC3", "BMH7", "2", "4", "6010"));
    send_client(s, replace(s, "C4", "C1", "ACC3", "BMH7", "1", "1", "6010"));
    check_state(22);
    expect_position(22, "0", "7", "3");
    order_read(s, "C3");
    order_read(s, "C4");

    // A host insert with side 3 is an open buy too
    env.order_insert(s, "H3", 3, 22, "3", price("6010"), quantity("4"));
    check_state(22);
    expect_position(22, "0", "11", "3");
    order_read(s, "H3");
  endtask
endclass

// A gap fill with the expected 34 sets the next number to its 36 and stops the session, so the
// orders behind it in the same segment are rejected as stopped, not diverted as gaps
class alb_test_gap_fill_new_seq extends alb_test_gap_fill;
  function new(alb_env env);
    super.new(env);
  endfunction

  function alb_fix_msg numbered(alb_fix_msg m, longint number, bit poss_dup = 0);
    m.set("34", $sformatf("%0d", number));
    if (poss_dup) m.add("43", "Y");
    return m;
  endfunction

  // A message of the direction with the given 34: a D on client in, a report on exchange in
  function string message(int dir, int session, longint number, string id, bit poss_dup = 0);
    alb_fix_msg m;
    if (dir == DIR_CLIENT) m = new_order(session, id, "ACC3", "ESZ6", "1", "1", "6010");
    else m = env.execution(session, id, "", "0", "0", "ESZ6", "1", 1);
    return numbered(m, number, poss_dup).build();
  endfunction

  function void expect_count(int counter, longint want, string what);
    alb_log::check(env.model.counters[counter] == want, $sformatf(
                   "model: %s counted %0d, the test %0d", what, env.model.counters[counter], want));
  endfunction

  virtual task run();
    int s = 3;
    env.wait_init();
    setup_example(s, 1);
    for (int dir = 0; dir < 2; dir++) begin
      string tag = dir == DIR_CLIENT ? "C" : "X";
      longint stopped_before = env.model.counters[CNT_REASON_BASE+RSN_STOPPED];
      longint forwarded_before = env.model.counters[dir_counter(CNT_FORWARDED, dir)];
      longint gaps_before = env.model.counters[dir_counter(CNT_SEQ_GAP, dir)];
      longint poss_dup_before = env.model.counters[dir_counter(CNT_POSS_DUP, dir)];

      // The client's orders give the exchange's reports an open entry to act on
      if (dir == DIR_EXCHANGE)
        for (int k = 0; k < 2; k++) begin
          env.next_seq[DIR_CLIENT][s] = env.model.expected_in[DIR_CLIENT][s];
          env.send(DIR_CLIENT, s, message(DIR_CLIENT, s, env.next_seq[DIR_CLIENT][s]++, $sformatf(
                   "X%0d", 5 + k)));
          env.emit(DIR_CLIENT);
          settle();
        end

      // One segment: 35=4 with 34=1, 123=Y and 36=5, then messages with 34=5 and 34=6
      env.driver[dir].push_segment(s, {
                                   sequence_reset(dir, s, 1, "5", "Y").build(),
                                   message(dir, s, 5, {tag, "5"}),
                                   message(dir, s, 6, {tag, "6"})
                                   }, 10);
      settle();
      alb_log::check(env.model.expected_in[dir][s] == 7 && env.model.stopped[s], $sformatf(
                     "direction %0d: model expects 34=%0d, stopped %0d; the test 34=7, stopped",
                     dir, env.model.expected_in[dir][s], env.model.stopped[s]));
      check_stopped();
      expect_count(dir_counter(CNT_SEQ_GAP, dir), gaps_before, "sequence gaps");
      if (dir == DIR_CLIENT) begin
        expect_count(CNT_REASON_BASE + RSN_STOPPED, stopped_before + 2, "orders rejected as stopped");
        expect_count(dir_counter(CNT_FORWARDED, dir), forwarded_before, "orders forwarded");
      end else begin
        expect_count(dir_counter(CNT_FORWARDED, dir), forwarded_before + 2, "reports forwarded");
      end

      // A resent message below the number is still dropped as PossDup
      env.send(dir, s, message(dir, s, 3, {tag, "3"}, 1));
      env.emit(dir);
      settle();
      expect_count(dir_counter(CNT_POSS_DUP, dir), poss_dup_before + 1, "PossDup drops");

      // After the release the next message, 34=7, passes
      env.release_session(s);
      env.send(dir, s, message(dir, s, 7, {tag, "7"}));
      env.emit(dir);
      settle();
      expect_count(dir_counter(CNT_FORWARDED, dir), forwarded_before + (dir == DIR_CLIENT ? 1 : 3),
                   "messages forwarded");
      alb_log::check(env.model.expected_in[dir][s] == 8, $sformatf(
                     "direction %0d: model expects 34=%0d, the test 34=8", dir,
                     env.model.expected_in[dir][s]));
      check_stopped();
    end
    env.drain();
    env.check_account(3);
    env.check_position(17);
  endtask
endclass

// Bursts of short client and exchange messages on a small pool of ClOrdIDs per session, sent
// together on both inputs so that they meet in the decision pipeline: D (many of them
// duplicates of live ClOrdIDs), G and F against 150=0, 5, F and 4 reports. About half the
// bursts hold a replace report on one entry, then a fill ending another entry with a duplicate
// D of that entry between them. After every burst (+MESSAGES bursts) exposure and the burst
// session's entries are read back, and the account and position registers are also compared
// with the sums over the entries read back.
class alb_test_dup_report_burst extends alb_test_pipe_base;
  string pool[] = '{"A", "B", "C", "D", "E"};
  string symbols[] = '{"ESZ6", "NQZ6"};
  int instruments_used[] = '{17, 18};
  int session_count;
  int cancel_id;

  function new(alb_env env);
    super.new(env);
  endfunction

  function string pick(string names[]);
    return names[$urandom_range(names.size() - 1)];
  endfunction

  function string random_price(string symbol);
    return symbol == "ESZ6" ? $sformatf("%0d.%0d", $urandom_range(6020, 6000), 25 * $urandom_range(
                                        3)) : $sformatf("%0d", $urandom_range(21010, 20990));
  endfunction

  function alb_fix_msg burst_order(int s, string id);
    string symbol = pick(symbols);
    string sides[] = '{"1", "2", "3", "5"};
    alb_fix_msg m = short_header(DIR_CLIENT, s, "D");
    m.add("11", id);
    m.add("1", "ACC3");
    m.add("55", symbol);
    m.add("54", pick(sides));
    m.add("38", $sformatf("%0d", $urandom_range(20, 1)));
    m.add("40", "2");
    m.add("44", random_price(symbol));
    return m;
  endfunction

  function alb_fix_msg fill(int s, string id, int leaves);
    alb_fix_msg m = short_report(s, id, "", "F", $sformatf("%0d", leaves));
    m.add("31", random_price(pick(symbols)));
    m.add("32", $sformatf("%0d", $urandom_range(10, 1)));
    return m;
  endfunction

  function alb_fix_msg random_client(int s);
    string id = pick(pool);
    case ($urandom_range(9))
      0, 1, 2, 3, 4, 5: return burst_order(s, id);
      6, 7: return short_replace(s, id, pick(pool), $sformatf("%0d", $urandom_range(20, 1)),
                                 "6010");
      default: return short_cancel(s, $sformatf("K%0d", cancel_id++), id);
    endcase
  endfunction

  function alb_fix_msg random_report(int s);
    string id = pick(pool);
    int leaves = $urandom_range(3) == 0 ? 0 : $urandom_range(15, 1);
    case ($urandom_range(7))
      0, 1: return short_report(s, id, "", "0", $sformatf("%0d", leaves));
      2, 3: return short_report(s, id, pick(pool), "5", $sformatf("%0d", leaves));
      4, 5: return fill(s, id, leaves);
      default: return short_report(s, $sformatf("K%0d", cancel_id++), id, "4", "0");
    endcase
  endfunction

  // Live ClOrdIDs of the session, as the model holds them at a drained point
  function void live_ids(int s, ref string live[$]);
    live.delete();
    foreach (pool[k]) if (env.model.find_order(s, pool[k]) != null) live.push_back(pool[k]);
  endfunction

  task burst(int s);
    alb_fix_msg client[$];
    alb_fix_msg exchange[$];
    string live[$];
    string client_text = "";
    string exchange_text = "";
    live_ids(s, live);
    for (int k = $urandom_range(4, 1); k > 0; k--) client.push_back(random_client(s));
    for (int k = $urandom_range(4, 1); k > 0; k--) exchange.push_back(random_report(s));

    // 150=5 with 11=A and 41=E, then a fill with 151=0 on a live X, and a duplicate D of X
    if (live.size() >= 2 && $urandom_range(1)) begin
      string target = live[$urandom_range(live.size() - 1)];
      string other;
      int at = $urandom_range(exchange.size());
      do other = live[$urandom_range(live.size() - 1)]; while (other == target);
      env.model.hit("burst: replace report, duplicate D and fill");
      exchange.insert(at, fill(s, target, 0));
      exchange.insert(at, short_report(s, other, pick(pool), "5", $sformatf("%0d", $urandom_range(
                                       15, 1))));
      client.insert($urandom_range(client.size()), burst_order(s, target));
    end

    // The 34 follow the order in the segment, not the order of building
    foreach (client[k]) begin
      client[k].set("34", $sformatf("%0d", env.next_seq[DIR_CLIENT][s] - client.size() + k));
      client_text = {client_text, client[k].build()};
    end
    foreach (exchange[k]) begin
      exchange[k].set("34", $sformatf("%0d", env.next_seq[DIR_EXCHANGE][s] - exchange.size() + k));
      exchange_text = {exchange_text, exchange[k].build()};
    end
    env.driver[DIR_CLIENT].push_segment(s, client_text, $urandom_range(24));
    env.driver[DIR_EXCHANGE].push_segment(s, exchange_text, $urandom_range(24));
  endtask

  // Entries as the design reads them back, by session and ClOrdID
  s192_t read_reservation[string];
  s192_t read_quantity[string];
  int read_instrument[string];
  bit read_buy[string];

  // The burst session's entries against the model, kept for the sums below
  task read_entries(int s);
    foreach (pool[k]) begin
      string key = env.model.order_key(s, pool[k]);
      int status;
      bit [31:0] data[16];
      bit [31:0] answer[16];
      s192_t entry_price;
      order_read(s, pool[k]);
      string_words(pool[k], 5, data, 0);
      env.command(CMD_ORDER_READ, s, data, 5, status, answer, 12);
      read_reservation.delete(key);
      read_quantity.delete(key);
      read_instrument.delete(key);
      read_buy.delete(key);
      if (status != CST_OK) continue;
      entry_price = s192_t'($signed({answer[9], answer[8]}));
      read_instrument[key] = answer[6];
      read_buy[key] = env.model.is_buy(answer[7][7:0]);
      read_quantity[key] = {answer[11], answer[10]};
      read_reservation[key] = env.model.notional(entry_price, read_quantity[key],
                                                 env.model.instrument(answer[6]).multiplier);
    end
  endtask

  // Open notional and open quantities against the sums over the entries that the design
  // reads back, which holds whatever the model says
  task check_sums();
    int status;
    bit [31:0] data[16];
    bit [31:0] answer[16];
    s192_t open_value = 0;
    s192_t open_sum = 0;
    foreach (read_reservation[key]) open_sum += read_reservation[key];
    env.command(CMD_ACCOUNT_READ, 3, data, 0, status, answer, 12);
    for (int k = 0; k < 4; k++) open_value[32*k+:32] = answer[8+k];
    alb_log::check(open_value == open_sum, $sformatf(
                   "account 3: open notional %0d, sum over the entries read back %0d", open_value,
                   open_sum));
    foreach (instruments_used[i]) begin
      s192_t buy_sum = 0;
      s192_t sell_sum = 0;
      bit signed [63:0] buy_value;
      bit signed [63:0] sell_value;
      foreach (read_quantity[key])
      if (read_instrument[key] == instruments_used[i]) begin
        if (read_buy[key]) buy_sum += read_quantity[key];
        else sell_sum += read_quantity[key];
      end
      env.command(CMD_POSITION_READ, instruments_used[i], data, 0, status, answer, 6);
      buy_value  = {answer[3], answer[2]};
      sell_value = {answer[5], answer[4]};
      alb_log::check(buy_value == buy_sum && sell_value == sell_sum, $sformatf(
                     "instrument %0d: open buy %0d sell %0d, sums over the entries read back %0d %0d",
                     instruments_used[i], buy_value, sell_value, buy_sum, sell_sum));
    end
  endtask

  task check_state(int s);
    env.drain(50);
    env.check_account(3);
    env.check_position(17);
    env.check_position(18);
    read_entries(s);
    check_sums();
  endtask

  virtual task run();
    int bursts = 200;
    void'($value$plusargs("MESSAGES=%d", bursts));
    session_count = sessions < 4 ? sessions : 4;
    env.wait_init();
    setup_example(0, 1);
    env.instrument_write(18, price("0.25"), quantity("1"), 20, 0, price("21000"), quantity("1000"),
                         quantity("1000000"));
    env.key_add(HT_SYMBOL, "NQZ6", 18);
    for (int s = 1; s < session_count; s++) begin
      env.session_write(s, 3, 1, 1);
      env.release_session(s);
    end
    for (int n = 0; n < bursts; n++) begin
      int s = $urandom_range(session_count - 1);
      burst(s);
      check_state(s);
    end
    $display("dup_report_burst: %0d bursts by cycle %0d", bursts, g_cycle);
  endtask
endclass
