// Unit testbench of alb_hold_editor, both directions side by side
module tb_hold;

  import alb_ptr_pkg::*;

  localparam int unsigned SESSIONS = 64;
  localparam int unsigned SMALL_SESSIONS = 8;

  // Decision to first beat on exchange out: the first-byte target of 28
  // cycles less a decision at cycle 20
  localparam int unsigned LATENCY_BOUND = 8;

  logic clk;
  logic rst_n;
  int unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // The default build and the smallest session count, in both directions
  tb_hold_env #(
      .SESSIONS(SESSIONS),
      .DIR     (DIR_CLIENT)
  ) u_client (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle)
  );

  tb_hold_env #(
      .SESSIONS(SESSIONS),
      .DIR     (DIR_EXCHANGE)
  ) u_exchange (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle)
  );

  tb_hold_env #(
      .SESSIONS(SMALL_SESSIONS),
      .DIR     (DIR_CLIENT)
  ) u_small_client (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle)
  );

  tb_hold_env #(
      .SESSIONS(SMALL_SESSIONS),
      .DIR     (DIR_EXCHANGE)
  ) u_small_exchange (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle)
  );

  int unsigned tests_passed;
  int unsigned tests_failed;
  int unsigned load_count;
  int unsigned load_latency;
  int load_past_unit;
  int unsigned load_late;
  int load_excess;
  int load_ideal_orders;
  int load_ideal_late;
  int load_ideal_excess;
  int load_ideal_behind;

  // A test passes when none of its checks failed
  task automatic result(string name, int unsigned failures_before, int unsigned failures_after);
    if (failures_after == failures_before) begin
      tests_passed++;
      $display("PASS %s", name);
    end else begin
      tests_failed++;
      $display("FAIL %s (%0d failed checks)", name, failures_after - failures_before);
    end
  endtask

  // Every instance runs the same phase at once. Eight sessions can never
  // hold the whole pool with unfinished messages, so the small build skips
  // the exhaustion phase. Only the client direction renumbers and
  // interleaves, so only it runs the grown-quantum and run phases.
  `define TB_HOLD_PHASE(ENV, NAME) \
    case (NAME) \
      "random":   ENV.phase_random(600); \
      "flush":    ENV.phase_flush(300); \
      "exhaust":  if (ENV.SESSIONS >= 32) ENV.phase_exhaust(); \
      "stall":    ENV.phase_stall(); \
      "admin_hold": ENV.phase_admin_hold(); \
      "in_phase": ENV.phase_in_phase(3); \
      "load":     ENV.phase_load(12, 17); \
      "load_21":  ENV.phase_load(12, 14); \
      "pairs":    ENV.phase_pairs(4); \
      "runs":     if (ENV.CLIENT) ENV.phase_runs(6); \
      "grown":    if (ENV.CLIENT) ENV.phase_grown(2); \
      default:    ; \
    endcase

  task automatic run_phase(string name);
    int unsigned failures[4];
    failures = '{
        u_client.failed,
        u_exchange.failed,
        u_small_client.failed,
        u_small_exchange.failed
    };
    $display("phase %s at cycle %0d", name, cycle);
    fork
      begin
        `TB_HOLD_PHASE(u_client, name)
      end
      begin
        `TB_HOLD_PHASE(u_exchange, name)
      end
      begin
        `TB_HOLD_PHASE(u_small_client, name)
      end
      begin
        `TB_HOLD_PHASE(u_small_exchange, name)
      end
    join
    result({name, " client"}, failures[0], u_client.failed);
    if (name != "grown" && name != "runs") result({name, " exchange"}, failures[1], u_exchange.failed);
    if (name != "exhaust") begin
      result({name, " client, 8 sessions"}, failures[2], u_small_client.failed);
    end
    if (name != "exhaust" && name != "grown" && name != "runs") begin
      result({name, " exchange, 8 sessions"}, failures[3], u_small_exchange.failed);
    end
  endtask

  // Reset in mid-traffic, with a beat and a flush in the first cycle after it
  task automatic run_reset();
    int unsigned failures[4];
    failures = '{
        u_client.failed,
        u_exchange.failed,
        u_small_client.failed,
        u_small_exchange.failed
    };
    $display("phase reset at cycle %0d", cycle);
    u_client.start_traffic();
    u_exchange.start_traffic();
    u_small_client.start_traffic();
    u_small_exchange.start_traffic();
    repeat (3000) @(posedge clk);
    rst_n <= 1'b0;
    @(negedge clk);
    u_client.check_reset_idle();
    u_exchange.check_reset_idle();
    u_small_client.check_reset_idle();
    u_small_exchange.check_reset_idle();
    repeat (4) @(posedge clk);
    u_client.forget_all();
    u_exchange.forget_all();
    u_small_client.forget_all();
    u_small_exchange.forget_all();
    u_client.first_cycle_access();
    u_exchange.first_cycle_access();
    u_small_client.first_cycle_access();
    u_small_exchange.first_cycle_access();
    rst_n <= 1'b1;
    fork
      u_client.finish_after_reset();
      u_exchange.finish_after_reset();
      u_small_client.finish_after_reset();
      u_small_exchange.finish_after_reset();
    join
    result("reset client", failures[0], u_client.failed);
    result("reset exchange", failures[1], u_exchange.failed);
    result("reset client, 8 sessions", failures[2], u_small_client.failed);
    result("reset exchange, 8 sessions", failures[3], u_small_exchange.failed);
  endtask

  initial begin
    int unsigned start_failures;
    cycle = 0;
    tests_passed = 0;
    tests_failed = 0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    run_phase("random");
    run_phase("flush");
    run_phase("exhaust");
    run_phase("stall");
    run_phase("admin_hold");
    run_phase("in_phase");
    run_phase("load");
    load_count = u_client.load_latency_count;
    load_latency = u_client.load_latency_max;
    load_past_unit = u_client.load_excess_max;
    load_late = u_client.load_budget_misses;
    load_excess = u_client.load_budget_excess;
    load_ideal_orders = u_client.load_ideal_orders;
    load_ideal_late = u_client.load_ideal_late;
    load_ideal_excess = u_client.load_ideal_excess;
    load_ideal_behind = u_client.load_ideal_behind;
    run_phase("load_21");
    run_phase("pairs");
    run_phase("runs");
    run_phase("grown");

    run_reset();

    $display("flushes: client %0d, exchange %0d", u_client.flushes, u_exchange.flushes);
    $display("messages dropped in the exhaustion phase: client %0d, exchange %0d",
             u_client.exhaust_drops, u_exchange.exhaust_drops);
    $display("admin copies: client %0d, exchange %0d", u_client.admin_copies,
             u_exchange.admin_copies);
    $display("abandoned-message records: client %0d, exchange %0d", u_client.records_seen,
             u_exchange.records_seen);
    $display("abandoned messages that were garbled: client %0d, exchange %0d",
             u_client.garbled_abandoned, u_exchange.garbled_abandoned);
    $display("in-phase orders: first beat into the editor at most %0d cycles after the decision",
             u_client.in_phase_editor_max);
    $display("in-phase orders: first beat on exchange out at most %0d cycles after the decision, %0d cycles past the unit bound",
             u_client.in_phase_latency_max, u_client.in_phase_excess);
    $display(
        "target load: first beat on exchange out at most %0d cycles after the decision, %0d cycles past the unit bound",
        load_latency, load_past_unit);
    start_failures = u_client.failed;
    u_client.check(u_client.in_phase_latency_count == SESSIONS * 3, $sformatf(
                   "%0d in-phase orders measured", u_client.in_phase_latency_count));
    u_client.check(u_client.in_phase_excess <= 0, $sformatf(
                   "in-phase orders: first beat %0d cycles past the later of the decision, the ideal first beat and the earlier message of its session, plus %0d, and that message's last beat plus 5",
                   u_client.in_phase_excess,
                   LATENCY_BOUND
                   ));
    result("first-beat latency, in-phase orders", start_failures, u_client.failed);
    start_failures = u_client.failed;
    u_client.check(load_count == SESSIONS * 12, $sformatf(
                   "%0d orders measured under the target load", load_count));
    u_client.check(load_past_unit <= 0, $sformatf(
                   "target load: first beat %0d cycles past the later of the decision, the ideal first beat and the earlier message of its session, plus %0d, and that message's last beat plus 5",
                   load_past_unit,
                   LATENCY_BOUND
                   ));
    result("first-beat latency, target load", start_failures, u_client.failed);

    // The specification's bound, max(T + 28, ideal first beat + 24)
    $display("in-phase orders: %0d of %0d past the ideal bound, at most %0d cycles past it and %0d behind the ideal",
             u_client.in_phase_ideal_late, u_client.in_phase_ideal_orders,
             u_client.in_phase_ideal_excess, u_client.in_phase_ideal_behind);
    $display("target load: %0d of %0d past the ideal bound, at most %0d cycles past it and %0d behind the ideal",
             load_ideal_late, load_ideal_orders, load_ideal_excess, load_ideal_behind);
    $display("target load, decisions at 18 to 21: %0d of %0d past the ideal bound, at most %0d cycles past it and %0d behind the ideal",
             u_client.load_ideal_late, u_client.load_ideal_orders,
             u_client.load_ideal_excess, u_client.load_ideal_behind);
    $display("short pairs: %0d of %0d past the ideal bound, at most %0d cycles past it and %0d behind the ideal",
             u_client.pairs_ideal_late, u_client.pairs_ideal_orders,
             u_client.pairs_ideal_excess, u_client.pairs_ideal_behind);
    $display("runs of long orders: %0d of %0d past the ideal bound, at most %0d cycles past it and %0d behind the ideal",
             u_client.runs_ideal_late, u_client.runs_ideal_orders, u_client.runs_ideal_excess,
             u_client.runs_ideal_behind);
    $display("runs of long orders, 8 sessions: %0d of %0d past the ideal bound, at most %0d cycles past it and %0d behind the ideal",
             u_small_client.runs_ideal_late, u_small_client.runs_ideal_orders,
             u_small_client.runs_ideal_excess, u_small_client.runs_ideal_behind);
    start_failures = u_client.failed;
    u_client.check(u_client.runs_ideal_late == 0 && u_small_client.runs_ideal_late == 0, $sformatf(
                   "runs of long orders: %0d orders past the ideal bound, and %0d at 8 sessions",
                   u_client.runs_ideal_late,
                   u_small_client.runs_ideal_late
                   ));
    result("first-byte bound against the ideal schedule, runs of long orders", start_failures,
           u_client.failed);
    start_failures = u_client.failed;
    u_client.check(u_client.in_phase_ideal_orders == SESSIONS * 3
                   && load_ideal_orders == SESSIONS * 12
                   && u_client.load_ideal_orders == SESSIONS * 12
                   && u_client.pairs_ideal_orders == SESSIONS * 12, $sformatf(
                   "%0d, %0d, %0d and %0d orders held to the ideal bound",
                   u_client.in_phase_ideal_orders,
                   load_ideal_orders,
                   u_client.load_ideal_orders,
                   u_client.pairs_ideal_orders
                   ));
    u_client.check(u_client.in_phase_ideal_late == 0 && load_ideal_late == 0
                   && u_client.load_ideal_late == 0 && u_client.pairs_ideal_late == 0, $sformatf(
                   "%0d, %0d, %0d and %0d orders past the ideal bound",
                   u_client.in_phase_ideal_late,
                   load_ideal_late,
                   u_client.load_ideal_late,
                   u_client.pairs_ideal_late
                   ));
    result("first-byte bound against the ideal schedule", start_failures, u_client.failed);

    // First beat within 28 cycles of the last input beat, or behind the
    // earlier message of its session. With decisions at 22 to 24 cycles it is
    // reported only, because a message that waits for nothing leaves 4
    // cycles after its decision at best.
    $display(
        "target load, decisions at 21 to 24: first beat %0d cycles past its bound at most, %0d orders late",
        load_excess, load_late);
    $display(
        "target load, decisions at 18 to 21: first beat %0d cycles past its bound at most, %0d of %0d orders late",
        u_client.load_budget_excess, u_client.load_budget_misses, u_client.load_budget_count);
    $display("short pairs: first beat %0d cycles past its bound at most, %0d of %0d orders late",
             u_client.pairs_budget_excess, u_client.pairs_budget_misses,
             u_client.pairs_budget_count);
    start_failures = u_client.failed;
    u_client.check(u_client.pairs_budget_count == SESSIONS * 12, $sformatf(
                   "%0d short-pair orders measured", u_client.pairs_budget_count));
    u_client.check(u_client.pairs_budget_misses == 0, $sformatf(
                   "short pairs: %0d orders late, up to %0d cycles past the bound",
                   u_client.pairs_budget_misses,
                   u_client.pairs_budget_excess
                   ));
    result("first-byte bound, short pairs", start_failures, u_client.failed);
    start_failures = u_client.failed;
    u_client.check(u_client.load_budget_count == SESSIONS * 12, $sformatf(
                   "%0d target-load orders measured", u_client.load_budget_count));
    u_client.check(u_client.load_budget_misses == 0, $sformatf(
                   "target load: %0d orders late, up to %0d cycles past the bound",
                   u_client.load_budget_misses,
                   u_client.load_budget_excess
                   ));
    result("first-byte bound, target load", start_failures, u_client.failed);
    $display("segments checked for added beats: %0d, of which %0d gained beats, %0d of them without a first beat",
             u_client.added_segments, u_client.added_grown, u_client.added_grown_later);
    start_failures = u_client.failed;
    u_client.check(u_client.added_grown != 0, "no segment gained beats in the editor");
    u_client.check(u_client.added_grown_later != 0,
                   "no segment without a first beat gained beats in the editor");
    result("added beats counted by the scheduler", start_failures, u_client.failed);
    $display("checks: %0d passed, %0d failed",
             u_client.passed + u_exchange.passed + u_small_client.passed + u_small_exchange.passed,
             u_client.failed + u_exchange.failed + u_small_client.failed + u_small_exchange.failed);
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    $finish;
  end

  initial begin
    #4000000;
    $error("tb_hold: timeout");
    $display("0 passed, 1 failed");
    $finish;
  end

endmodule
