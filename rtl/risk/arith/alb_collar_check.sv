// Price collar: |price - ref| x 10,000 <= band x |ref|, exact, in four stages.
// The first stage forms both magnitudes, the second their 16x16 partial
// products with 10,000 and the band, the third sums each side into 80 bits and
// the last compares them. A band of 0 disables the collar.
module alb_collar_check
  import alb_ptr_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  logic signed [PRICE_W-1:0] i_price,
    input  logic signed [PRICE_W-1:0] i_ref,
    input  logic        [ BAND_W-1:0] i_band,
    output logic                      o_valid,
    output logic                      o_within
);

  localparam int unsigned LIMB_W = 16;
  localparam int unsigned PART_W = 2 * LIMB_W;
  localparam int unsigned STAGES = 4;
  localparam int unsigned LIMBS = PRICE_W / LIMB_W;
  localparam int unsigned SIDE_W = PRICE_W + LIMB_W;
  localparam logic [LIMB_W-1:0] BASIS_POINTS = LIMB_W'(10_000);

  logic [STAGES-1:0] valid_r;

  // Stage 1
  logic [PRICE_W:0] distance_up;
  logic [PRICE_W-1:0] distance_down;
  logic [PRICE_W-1:0] ref_negated;
  logic [PRICE_W-1:0] distance_r;
  logic [PRICE_W-1:0] ref_abs_r;
  logic [BAND_W-1:0] band_r;
  logic band_zero_s1_r;

  // Stage 2
  logic [PART_W-1:0] distance_part_r[LIMBS];
  logic [PART_W-1:0] ref_part_r[LIMBS];
  logic band_zero_s2_r;

  // Stage 3
  logic [SIDE_W-1:0] moved_nxt;
  logic [SIDE_W-1:0] allowed_nxt;
  logic [SIDE_W-1:0] moved_r;
  logic [SIDE_W-1:0] allowed_r;
  logic band_zero_s3_r;

  // Stage 4
  logic within_r;

  // Valid pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  // Stage 1: magnitudes
  // The difference needs 65 bits, but its magnitude fits in 64. We form
  // price - ref with its sign and ref - price beside it, and keep the one
  // that is positive.
  assign distance_up   = {i_price[PRICE_W-1], i_price} - {i_ref[PRICE_W-1], i_ref};
  assign distance_down = $unsigned(i_ref) - $unsigned(i_price);
  assign ref_negated   = '0 - i_ref;

  always_ff @(posedge i_clk) begin
    distance_r     <= distance_up[PRICE_W] ? distance_down : distance_up[PRICE_W-1:0];
    ref_abs_r      <= i_ref[PRICE_W-1] ? ref_negated : i_ref;
    band_r         <= i_band;
    band_zero_s1_r <= (i_band == '0);
  end

  // Stage 2: partial products
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < LIMBS; k++) begin
      distance_part_r[k] <= distance_r[k*LIMB_W+:LIMB_W] * BASIS_POINTS;
      ref_part_r[k]      <= ref_abs_r[k*LIMB_W+:LIMB_W] * band_r;
    end
    band_zero_s2_r <= band_zero_s1_r;
  end

  // Stage 3: sum each side
  // Even and odd limbs do not overlap, so each side is a single two-row add.
  always_comb begin
    logic [SIDE_W-1:0] moved_row  [2];
    logic [SIDE_W-1:0] allowed_row[2];
    moved_row   = '{default: '0};
    allowed_row = '{default: '0};
    for (int k = 0; k < LIMBS; k++) begin
      moved_row[k%2]   = moved_row[k%2] | (SIDE_W'(distance_part_r[k]) << (LIMB_W * k));
      allowed_row[k%2] = allowed_row[k%2] | (SIDE_W'(ref_part_r[k]) << (LIMB_W * k));
    end
    moved_nxt   = moved_row[0] + moved_row[1];
    allowed_nxt = allowed_row[0] + allowed_row[1];
  end

  always_ff @(posedge i_clk) begin
    moved_r        <= moved_nxt;
    allowed_r      <= allowed_nxt;
    band_zero_s3_r <= band_zero_s2_r;
  end

  // Stage 4: compare
  always_ff @(posedge i_clk) begin
    within_r <= band_zero_s3_r || (moved_r <= allowed_r);
  end

  assign o_valid  = valid_r[STAGES-1];
  assign o_within = within_r;

`ifndef SYNTHESIS
  // Limb split
  initial begin
    assert (PRICE_W % LIMB_W == 0 && BAND_W <= LIMB_W)
    else $error("alb_collar_check: widths must be whole limbs");
  end

  // Known outputs
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid))
  else $error("alb_collar_check: o_valid unknown");
  a_within_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_within))
  else $error("alb_collar_check: o_within unknown while valid");
`endif

endmodule
