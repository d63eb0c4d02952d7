// Directed and random tests of the decision pipeline

// Instruments used throughout: ESZ6 has tick 0.25, lot 1, collar 150 bp
// around 6010.00 and a position limit of 100 lots
localparam longint ES_TICK = PRICE_ONE / 4;
localparam longint ES_REF = 6010 * PRICE_ONE;
localparam longint LOT = QTY_ONE;

task automatic setup_tables();
  write_instrument(0, ES_TICK, LOT, 50, 150, ES_REF, 500 * LOT, 100 * LOT);
  write_instrument(1, PRICE_ONE / 100, 10 * LOT, 1, 0, 100 * PRICE_ONE, 100_000 * LOT,
                   1_000_000 * LOT);
  write_instrument(2, 0, 0, 10, 0, 0, 1000 * LOT, 1000 * LOT);
  place_key(HT_SYMBOL, "ESZ6", 0);
  place_key(HT_SYMBOL, "AAPL", 1);
  place_key(HT_SYMBOL, "FREE", 2);
  place_key(HT_ACCOUNT, "ACC1", 1);
  place_key(HT_ACCOUNT, "ACC2", 2);
  place_key(HT_ACCOUNT, "ACC3", 3);
  // Large limits everywhere except account 3
  write_account(1, 128'(1) << 100, 128'(1) << 101);
  write_account(2, 128'(1) << 100, 128'(1) << 101);
  write_account(3, 0, 0);
endtask

// Commands before the sweep ends wait for it
task automatic test_init();
  longint start;
  bit [CMD_DATA_W-1:0] data;
  start = cycle;
  $display("test_init at %0d", cycle);
  data = '0;
  data[0+:64] = 7;
  command(CMD_INSTR_WRITE, 5, data, rsp);
  check(init_done, "command answered before the init sweep ended");
  check(cycle - start >= ORDERS, $sformatf("init sweep took only %0d cycles", cycle - start));
  command(CMD_INSTR_READ, 5, '0, rsp);
  command(CMD_INSTR_READ, INSTRUMENTS, '0, rsp);
  command(CMD_SESSION_READ, 3, '0, rsp);
endtask

task automatic test_basic();
  // Stopped after reset: rejected as stopped
  send(order(0, "A1", "ACC1", "ESZ6", 1, 10 * LOT, 6012 * PRICE_ONE));
  wait_idle();
  release_all();
  send(order(0, "A2", "ACC1", "ESZ6", 1, 10 * LOT, 6012 * PRICE_ONE + ES_TICK));
  send(order(1, "B1", "ACC2", "ESZ6", 0, 5 * LOT, 6012 * PRICE_ONE));
  send(order(0, "A3", "ACC1", "ESZ6", 1, 10 * LOT, 6012 * PRICE_ONE + 300));
  wait_idle();
  read_checks(1, 0);
  read_checks(2, 0);
endtask

task automatic run_tests();
  test_init();
  $display("setup at %0d", cycle);
  setup_tables();
  test_basic();
endtask
