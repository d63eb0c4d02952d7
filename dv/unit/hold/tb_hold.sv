// Unit testbench of alb_hold_editor, both directions side by side
module tb_hold;

  import alb_ptr_pkg::*;

  localparam int unsigned SESSIONS = 64;

  // Decision to first beat on exchange out: the first-byte target of 28
  // cycles less a decision at cycle 21 of its budget
  localparam int unsigned LATENCY_BOUND = 7;

  logic clk;
  logic rst_n;
  int unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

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

  int unsigned tests_passed;
  int unsigned tests_failed;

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

  // Both directions run the same phase at once
  task automatic run_phase(string name);
    int unsigned client_before;
    int unsigned exchange_before;
    client_before   = u_client.failed;
    exchange_before = u_exchange.failed;
    $display("phase %s at cycle %0d", name, cycle);
    fork
      begin
        case (name)
          "random":   u_client.phase_random(600);
          "flush":    u_client.phase_flush(300);
          "exhaust":  u_client.phase_exhaust();
          "in_phase": u_client.phase_in_phase(3);
          default:    ;
        endcase
      end
      begin
        case (name)
          "random":   u_exchange.phase_random(600);
          "flush":    u_exchange.phase_flush(300);
          "exhaust":  u_exchange.phase_exhaust();
          "in_phase": u_exchange.phase_in_phase(3);
          default:    ;
        endcase
      end
    join
    result({name, " client"}, client_before, u_client.failed);
    result({name, " exchange"}, exchange_before, u_exchange.failed);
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
    run_phase("in_phase");

    $display("flushes: client %0d, exchange %0d", u_client.flushes, u_exchange.flushes);
    $display("messages dropped in the exhaustion phase: client %0d, exchange %0d",
             u_client.overflowed, u_exchange.overflowed);
    $display("admin copies: client %0d, exchange %0d", u_client.admin_copies,
             u_exchange.admin_copies);
    $display("in-phase orders: first beat into the editor at most %0d cycles after the decision",
             u_client.latency_max);
    $display("in-phase orders: first beat on exchange out at most %0d cycles after the decision",
             u_client.out_latency_max);
    start_failures = u_client.failed;
    u_client.check(u_client.out_latency_count == SESSIONS * 3, $sformatf(
                   "%0d in-phase orders measured", u_client.out_latency_count));
    u_client.check(u_client.out_latency_max <= LATENCY_BOUND, $sformatf(
                   "first beat %0d cycles after the decision, bound %0d",
                   u_client.out_latency_max,
                   LATENCY_BOUND
                   ));
    result("first-beat latency", start_failures, u_client.failed);
    $display("checks: %0d passed, %0d failed", u_client.passed + u_exchange.passed,
             u_client.failed + u_exchange.failed);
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
