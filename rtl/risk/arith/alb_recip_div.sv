// Reciprocal for the tick and lot checks, floor(2^63 / divisor), 0 for 0.
// A restoring divider produces one quotient bit every two cycles. The trial
// subtract is split in halves, the low half in the first cycle and the high
// half with the choice in the second, so no cycle carries 65 bits. A start taken in cycle 0
// raises o_done in cycle 129, and o_recip then holds until the next start. The dividend is a single 1 in bit 63, so it enters the remainder on
// the first step only.
module alb_recip_div
  import alb_ptr_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_start,
    input  logic [RECIP_W-1:0] i_divisor,
    output logic               o_busy,
    output logic               o_done,
    output logic [RECIP_W-1:0] o_recip
);

  localparam int unsigned STEPS = RECIP_W;
  localparam int unsigned COUNT_W = $clog2(STEPS);
  localparam logic [COUNT_W-1:0] LAST_STEP = COUNT_W'(STEPS - 1);

  logic busy_r;
  logic done_r;
  logic first_r;
  logic choose_r;
  logic [COUNT_W-1:0] step_r;
  logic [RECIP_W-1:0] divisor_r;
  logic divisor_zero_r;
  logic [RECIP_W-1:0] remainder_r;
  logic [RECIP_W-1:0] quotient_r;

  logic start;
  logic [RECIP_W:0] shifted;
  localparam int unsigned LOW_W = RECIP_W / 2;
  localparam int unsigned HIGH_W = RECIP_W + 1 - LOW_W;

  logic [LOW_W:0] low;
  logic [LOW_W:0] low_r;  // borrow on top
  logic [HIGH_W-1:0] high;
  logic [RECIP_W-1:0] trial;
  logic fits;

  // A start while busy is ignored, and the assertion below flags it
  assign start = i_start && !busy_r;

  // Control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r   <= 1'b0;
      done_r   <= 1'b0;
      first_r  <= 1'b0;
      choose_r <= 1'b0;
      step_r   <= '0;
    end else begin
      done_r <= busy_r && choose_r && (step_r == LAST_STEP);
      if (start) begin
        busy_r   <= 1'b1;
        first_r  <= 1'b1;
        choose_r <= 1'b0;
        step_r   <= '0;
      end else if (busy_r) begin
        choose_r <= !choose_r;
        if (choose_r) begin
          first_r <= 1'b0;
          step_r  <= step_r + 1'b1;
          if (step_r == LAST_STEP) begin
            busy_r <= 1'b0;
          end
        end
      end
    end
  end

  // One restoring step over two cycles
  assign shifted = {remainder_r, first_r};
  assign low = {1'b0, shifted[LOW_W-1:0]} - {1'b0, divisor_r[LOW_W-1:0]};
  assign high = shifted[RECIP_W:LOW_W] - HIGH_W'(divisor_r[RECIP_W-1:LOW_W]) -
      HIGH_W'(low_r[LOW_W]);
  assign trial = {high[HIGH_W-2:0], low_r[LOW_W-1:0]};
  assign fits = !high[HIGH_W-1] && !divisor_zero_r;

  always_ff @(posedge i_clk) begin
    if (start) begin
      divisor_r      <= i_divisor;
      divisor_zero_r <= (i_divisor == '0);
      remainder_r    <= '0;
      quotient_r     <= '0;
    end else if (busy_r && !choose_r) begin
      low_r <= low;
    end else if (busy_r) begin
      remainder_r <= fits ? trial : shifted[RECIP_W-1:0];
      quotient_r  <= {quotient_r[RECIP_W-2:0], fits};
    end
  end

  assign o_busy  = busy_r;
  assign o_done  = done_r;
  assign o_recip = quotient_r;

`ifndef SYNTHESIS
  // Handshake
  a_no_start_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r)
  else $error("alb_recip_div: start while busy");
  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done)
  else $error("alb_recip_div: done held for more than one cycle");
  a_done_after_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> !o_busy && $past(o_busy))
  else $error("alb_recip_div: done without a run");

  // Partial remainder stays below the divisor
  a_remainder_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   busy_r && !divisor_zero_r |-> remainder_r < divisor_r)
  else $error("alb_recip_div: partial remainder out of range");

  // Known outputs
  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({o_busy, o_done}))
  else $error("alb_recip_div: control output unknown");
  a_recip_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> !$isunknown(o_recip))
  else $error("alb_recip_div: o_recip unknown at done");
`endif

endmodule
