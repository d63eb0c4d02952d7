// Lazy token bucket refill: min(depth << 16, tokens + (now - last) x rate).
// Tokens are 16.16 fixed point and rate is in 1/65536 token per cycle, so the
// gain needs no shift. The first stage forms partial products, the second sums
// them with the tokens and clamps the result to the bucket depth.
module alb_token_refill
  import alb_ptr_pkg::*;
#(
    localparam int unsigned TOKEN_W = 32,
    localparam int unsigned STAMP_W = 48,
    localparam int unsigned RATE_W  = 16,
    localparam int unsigned DEPTH_W = 16
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    input  logic [TOKEN_W-1:0] i_tokens,
    input  logic [STAMP_W-1:0] i_last,
    input  logic [STAMP_W-1:0] i_now,
    input  logic [ RATE_W-1:0] i_rate,
    input  logic [DEPTH_W-1:0] i_depth,
    output logic               o_valid,
    output logic [TOKEN_W-1:0] o_tokens
);

  localparam int unsigned FRACTION_W = TOKEN_W - DEPTH_W;
  localparam int unsigned LIMB_W = 16;
  localparam int unsigned PART_W = LIMB_W + RATE_W;
  localparam int unsigned SPAN_W = TOKEN_W;
  localparam int unsigned SPAN_LIMBS = SPAN_W / LIMB_W;
  localparam int unsigned GAIN_W = SPAN_W + RATE_W;
  localparam int unsigned SUM_W = GAIN_W + 2;
  localparam int unsigned STAGES = 2;

  logic [STAGES-1:0] valid_r;

  // Stage 1
  logic wrapped;
  logic [STAMP_W-SPAN_W-1:0] elapsed_high;
  logic [PART_W-1:0] now_part_r[SPAN_LIMBS];
  logic [PART_W-1:0] last_part_r[SPAN_LIMBS];
  logic wrapped_r;
  logic long_wait_r;
  logic [RATE_W-1:0] rate_r;
  logic [TOKEN_W-1:0] tokens_r;
  logic [DEPTH_W-1:0] depth_r;

  // Stage 2
  logic [SUM_W-1:0] total;
  logic [TOKEN_W-1:0] cap;
  logic [TOKEN_W-1:0] tokens_nxt;
  logic [TOKEN_W-1:0] tokens_out_r;

  // Valid pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  // Stage 1: partial products of both stamps
  // A subtract ahead of the multiply does not fit in one cycle, so we multiply
  // the low 32 bits of now and of last separately and subtract the products in
  // the next stage. When the low halves wrap, rate x 2^32 is added back. Any
  // elapsed time of 2^32 cycles or more with a nonzero rate fills the bucket.
  assign wrapped = i_now[SPAN_W-1:0] < i_last[SPAN_W-1:0];
  assign elapsed_high = i_now[STAMP_W-1:SPAN_W] - i_last[STAMP_W-1:SPAN_W] - (STAMP_W - SPAN_W)'(wrapped);

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < SPAN_LIMBS; k++) begin
      now_part_r[k]  <= i_now[k*LIMB_W+:LIMB_W] * i_rate;
      last_part_r[k] <= i_last[k*LIMB_W+:LIMB_W] * i_rate;
    end
    wrapped_r   <= wrapped;
    long_wait_r <= (elapsed_high != '0) && (i_rate != '0);
    rate_r      <= i_rate;
    tokens_r    <= i_tokens;
    depth_r     <= i_depth;
  end

  // Stage 2: sum and clamp
  // Partial sums may wrap, but the final one is below 2^49 and exact.
  always_comb begin
    total = SUM_W'(tokens_r);
    for (int k = 0; k < SPAN_LIMBS; k++) begin
      total = total + (SUM_W'(now_part_r[k]) << (LIMB_W * k));
      total = total - (SUM_W'(last_part_r[k]) << (LIMB_W * k));
    end
    if (wrapped_r) begin
      total = total + (SUM_W'(rate_r) << SPAN_W);
    end
  end

  assign cap = {depth_r, {FRACTION_W{1'b0}}};
  assign tokens_nxt = (long_wait_r || total > SUM_W'(cap)) ? cap : total[TOKEN_W-1:0];

  always_ff @(posedge i_clk) begin
    tokens_out_r <= tokens_nxt;
  end

  assign o_valid  = valid_r[STAGES-1];
  assign o_tokens = tokens_out_r;

`ifndef SYNTHESIS
  // Known outputs
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid))
  else $error("alb_token_refill: o_valid unknown");
  a_tokens_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_tokens))
  else $error("alb_token_refill: o_tokens unknown while valid");
`endif

endmodule
