// Non-blocking writes to elements of one vector from a loop, two iterations a cycle
module nba_loop;
  timeunit 1ns; timeprecision 1ps;

  logic clk = 1'b0;
  logic [1:0] timed_valid;
  logic [1:0] shared_valid;
  logic [1:0][7:0] shared_data;
  int cycle = 0;
  int errors = 0;

  always #1 clk = ~clk;

  // Driver in a process with its own event control
  initial begin
    forever begin
      @(negedge clk);
      for (int i = 0; i < 2; i++) timed_valid[i] <= 1'b1;
    end
  end

  // Plain always block, but another process with timing also writes the vector
  always @(negedge clk) begin
    shared_valid <= '0;
    for (int i = 0; i < 2; i++) begin
      shared_valid[i] <= 1'b1;
      shared_data[i]  <= 8'(16 * i + cycle);
    end
  end

  initial begin
    #0.5;
    timed_valid  <= '0;
    shared_valid <= '0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= 2) begin
      if (timed_valid != 2'b11) begin
        $display("cycle %0d: timed_valid %b, expected 11", cycle, timed_valid);
        errors++;
      end
      if (shared_valid != 2'b11 || shared_data[0] != 8'(cycle) || shared_data[1] != 8'(16 + cycle)) begin
        $display("cycle %0d: shared_valid %b data %h %h, expected 11 data %h %h", cycle,
                 shared_valid, shared_data[1], shared_data[0], 8'(16 + cycle), 8'(cycle));
        errors++;
      end
    end
    if (cycle == 8) begin
      if (errors != 0) $error("nba_loop: %0d cycles with a lost write", errors);
      $display("nba_loop: %0d errors", errors);
      $finish;
    end
  end
endmodule
