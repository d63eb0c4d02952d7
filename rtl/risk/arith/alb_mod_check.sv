// Tick and lot alignment: is value a multiple of divisor, without a divider.
// We estimate the quotient as (value x recip) >> (WIDTH-1), with recip equal
// to floor(2^(WIDTH-1) / divisor) from the reciprocal divider, and subtract
// quotient x divisor from value. The remainder of the estimate is below
// 2 x divisor, so value is a multiple when that remainder is 0 or equals
// divisor (one correction step), or when divisor is 0.
//
// One correction is enough: R = floor(2^(W-1)/d) > 2^(W-1)/d - 1 and
// v < 2^(W-1) put v R / 2^(W-1) in (v/d - 1, v/d], so its floor is floor(v/d)
// or one less. The remainder before correction is then below 2d for every
// nonzero divisor, including those of 2^(W-1) and more, where R is 1 or 0.
module alb_mod_check
  import alb_ptr_pkg::*;
#(
    parameter int unsigned WIDTH  = PRICE_W,
    parameter int unsigned LIMB_W = 16
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    input  logic [WIDTH-1:0] i_value,
    input  logic [WIDTH-1:0] i_divisor,
    input  logic [WIDTH-1:0] i_recip,
    output logic             o_valid,
    output logic             o_multiple
);

  localparam int unsigned LIMBS = WIDTH / LIMB_W;
  localparam int unsigned PART_W = 2 * LIMB_W;
  localparam int unsigned WIDE_W = 2 * WIDTH;
  localparam int unsigned SHIFT = WIDTH - 1;
  localparam int unsigned STAGES = 8;
  localparam int unsigned REMAINDER_STAGE = 7;
  localparam int unsigned LOW_W = WIDTH / 2;
  localparam int unsigned HIGH_W = WIDTH - LOW_W;
  localparam int unsigned LOW_TERMS = LIMBS * (LIMBS + 1) / 2;

  logic [STAGES-1:0] valid_r;

  // Stage 1
  logic [WIDTH-1:0] value_s1_r;
  logic [WIDTH-1:0] recip_s1_r;
  logic [WIDTH-1:0] divisor_s1_r;
  logic divisor_zero_s1_r;

  // Stage 2
  logic [PART_W-1:0] estimate_part_r[LIMBS][LIMBS];
  logic [WIDTH-1:0] value_s2_r;
  logic [WIDTH-1:0] divisor_s2_r;
  logic divisor_zero_s2_r;

  // Stage 3
  logic [WIDE_W-1:0] estimate_nxt;
  logic [WIDTH-1:0] quotient_r;
  logic [WIDTH-1:0] value_s3_r;
  logic [WIDTH-1:0] divisor_s3_r;
  logic divisor_zero_s3_r;

  // Stage 4
  logic [WIDTH-1:0] back_term[LOW_TERMS];
  logic [WIDTH-1:0] value_s4_r;
  logic [WIDTH-1:0] divisor_s4_r;
  logic divisor_zero_s4_r;

  // Stage 5
  logic [WIDTH-1:0] back_nxt;
  logic [WIDTH-1:0] back_r;
  logic [WIDTH-1:0] value_s5_r;
  logic [WIDTH-1:0] divisor_s5_r;
  logic divisor_zero_s5_r;

  // Stage 6
  logic [LOW_W:0] remainder_low;
  logic [LOW_W-1:0] remainder_low_r;
  logic borrow_r;
  logic [HIGH_W-1:0] value_high_s6_r;
  logic [HIGH_W-1:0] back_high_s6_r;
  logic [WIDTH-1:0] divisor_s6_r;
  logic divisor_zero_s6_r;

  // Stage 7
  logic [WIDTH-1:0] remainder_r;
  logic [WIDTH-1:0] divisor_s7_r;
  logic divisor_zero_s7_r;

  // Stage 8
  logic multiple_r;

  // Valid pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  // Stage 1: operands
  // The operands come from logic in the decision pipeline, so they are
  // registered before the first multiply.
  always_ff @(posedge i_clk) begin
    value_s1_r        <= i_value;
    recip_s1_r        <= i_recip;
    divisor_s1_r      <= i_divisor;
    divisor_zero_s1_r <= (i_divisor == '0);
  end

  // Stage 2: value x recip partial products
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < LIMBS; i++) begin
      for (int j = 0; j < LIMBS; j++) begin
        estimate_part_r[i][j] <= value_s1_r[i*LIMB_W+:LIMB_W] * recip_s1_r[j*LIMB_W+:LIMB_W];
      end
    end
    value_s2_r        <= value_s1_r;
    divisor_s2_r      <= divisor_s1_r;
    divisor_zero_s2_r <= divisor_zero_s1_r;
  end

  // Stage 3: sum into the quotient estimate
  // Products of one value limb two recip limbs apart do not overlap, so each
  // pair is packed into one row before the add.
  always_comb begin
    logic [WIDE_W-1:0] row;
    estimate_nxt = '0;
    for (int i = 0; i < LIMBS; i++) begin
      for (int parity = 0; parity < 2; parity++) begin
        row = '0;
        for (int j = parity; j < LIMBS; j += 2) begin
          row = row | (WIDE_W'(estimate_part_r[i][j]) << (LIMB_W * (i + j)));
        end
        estimate_nxt = estimate_nxt + row;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    quotient_r        <= estimate_nxt[SHIFT+:WIDTH];
    value_s3_r        <= value_s2_r;
    divisor_s3_r      <= divisor_s2_r;
    divisor_zero_s3_r <= divisor_zero_s2_r;
  end

  // Stage 4: quotient x divisor partial products, low half only
  // The remainder is known to lie in [0, 2^(WIDTH-1)), so products that only
  // reach bits of WIDTH and above are never formed.
  for (genvar i = 0; i < LIMBS; i++) begin : g_back_row
    for (genvar j = 0; j < LIMBS - i; j++) begin : g_back_col
      localparam int unsigned TERM = i * LIMBS - i * (i - 1) / 2 + j;
      logic [PART_W-1:0] part_r;

      always_ff @(posedge i_clk) begin
        part_r <= quotient_r[i*LIMB_W+:LIMB_W] * divisor_s3_r[j*LIMB_W+:LIMB_W];
      end

      assign back_term[TERM] = WIDTH'(WIDE_W'(part_r) << (LIMB_W * (i + j)));
    end
  end

  always_ff @(posedge i_clk) begin
    value_s4_r        <= value_s3_r;
    divisor_s4_r      <= divisor_s3_r;
    divisor_zero_s4_r <= divisor_zero_s3_r;
  end

  // Stage 5: quotient x divisor modulo 2^WIDTH
  always_comb begin
    back_nxt = '0;
    for (int t = 0; t < LOW_TERMS; t++) begin
      back_nxt = back_nxt + back_term[t];
    end
  end

  always_ff @(posedge i_clk) begin
    back_r            <= back_nxt;
    value_s5_r        <= value_s4_r;
    divisor_s5_r      <= divisor_s4_r;
    divisor_zero_s5_r <= divisor_zero_s4_r;
  end

  // Stages 6 and 7: remainder of the estimate
  // The subtract is split in halves with the borrow registered between them,
  // so that neither cycle holds a carry chain of the full width.
  assign remainder_low = {1'b0, value_s5_r[LOW_W-1:0]} - {1'b0, back_r[LOW_W-1:0]};

  always_ff @(posedge i_clk) begin
    remainder_low_r   <= remainder_low[LOW_W-1:0];
    borrow_r          <= remainder_low[LOW_W];
    value_high_s6_r   <= value_s5_r[WIDTH-1:LOW_W];
    back_high_s6_r    <= back_r[WIDTH-1:LOW_W];
    divisor_s6_r      <= divisor_s5_r;
    divisor_zero_s6_r <= divisor_zero_s5_r;
  end

  always_ff @(posedge i_clk) begin
    remainder_r       <= {value_high_s6_r - back_high_s6_r - HIGH_W'(borrow_r), remainder_low_r};
    divisor_s7_r      <= divisor_s6_r;
    divisor_zero_s7_r <= divisor_zero_s6_r;
  end

  // Stage 8: one correction step, as a compare
  always_ff @(posedge i_clk) begin
    multiple_r <= divisor_zero_s7_r || (remainder_r == '0) || (remainder_r == divisor_s7_r);
  end

  assign o_valid    = valid_r[STAGES-1];
  assign o_multiple = multiple_r;

`ifndef SYNTHESIS
  // The estimate and the value are carried beside the datapath so that the
  // assertions can rebuild value = quotient x divisor + remainder in full width.
  logic [ WIDTH-1:0] quotient_s4_r;
  logic [ WIDTH-1:0] quotient_s5_r;
  logic [ WIDTH-1:0] quotient_s6_r;
  logic [ WIDTH-1:0] quotient_s7_r;
  logic [ WIDTH-1:0] value_s6_r;
  logic [ WIDTH-1:0] value_s7_r;
  logic [   WIDTH:0] reduced;
  logic [ WIDTH-1:0] corrected;
  logic [WIDE_W-1:0] rebuilt;

  always_ff @(posedge i_clk) begin
    quotient_s4_r <= quotient_r;
    quotient_s5_r <= quotient_s4_r;
    quotient_s6_r <= quotient_s5_r;
    quotient_s7_r <= quotient_s6_r;
    value_s6_r    <= value_s5_r;
    value_s7_r    <= value_s6_r;
  end

  assign reduced = {1'b0, remainder_r} - {1'b0, divisor_s7_r};
  assign corrected = reduced[WIDTH] ? remainder_r : reduced[WIDTH-1:0];
  assign rebuilt = (WIDE_W'(quotient_s7_r) + WIDE_W'(!reduced[WIDTH])) * WIDE_W'(divisor_s7_r)
      + WIDE_W'(corrected);

  // Limb split
  initial begin
    assert (WIDTH % LIMB_W == 0)
    else $error("alb_mod_check: WIDTH must be whole limbs");
  end

  // Input range
  a_value_range :
  assert property (@(posedge i_clk) !i_rst_n || !i_valid || !i_value[WIDTH-1])
  else $error("alb_mod_check: value of 2^(WIDTH-1) or more");

  // Reciprocal method equals the true remainder
  // value = (q + c) x divisor + r with r < divisor makes r the true remainder,
  // and r is 0 exactly when the remainder of the estimate is 0 or divisor.
  a_one_correction :
  assert property (@(posedge i_clk) !i_rst_n || !valid_r[REMAINDER_STAGE-1] || divisor_zero_s7_r
                   || ({1'b0, remainder_r} < {divisor_s7_r, 1'b0}))
  else $error("alb_mod_check: remainder needs more than one correction");
  a_true_remainder :
  assert property (@(posedge i_clk) !i_rst_n || !valid_r[REMAINDER_STAGE-1] || divisor_zero_s7_r
                   || (corrected < divisor_s7_r && rebuilt == WIDE_W'(value_s7_r)))
  else $error("alb_mod_check: corrected remainder is not value mod divisor");

`ifndef FORMAL
  // Known outputs
  a_valid_known :
  assert property (@(posedge i_clk) !i_rst_n || !$isunknown(o_valid))
  else $error("alb_mod_check: o_valid unknown");
  a_multiple_known :
  assert property (@(posedge i_clk) !i_rst_n || !o_valid || !$isunknown(o_multiple))
  else $error("alb_mod_check: o_multiple unknown while valid");
`endif
`endif

endmodule
