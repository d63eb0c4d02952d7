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

    // A host insert with side 3 is an open buy too
    env.order_insert(s, "H3", 3, 22, "3", price("6010"), quantity("4"));
    check_state(22);
    expect_position(22, "0", "7", "2");
    order_read(s, "H3");
  endtask
endclass
