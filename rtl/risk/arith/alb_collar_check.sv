// Price collar: |price - ref| x 10,000 <= band x |ref|, exact, in four stages.
// The first stage registers the operands, the second forms both magnitudes,
// the third multiplies them by 10,000 and the band into 80 bits each, and the
// last compares the two sides. A band of 0 disables the collar.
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
  logic [PRICE_W-1:0] price_s1_r;
  logic [PRICE_W-1:0] ref_s1_r;
  logic [BAND_W-1:0] band_s1_r;

  // Stage 2
  logic [PRICE_W:0] distance_up;
  logic [PRICE_W-1:0] distance_down;
  logic [PRICE_W-1:0] ref_negated;
  logic [PRICE_W-1:0] distance_r;
  logic [PRICE_W-1:0] ref_abs_r;
  logic [BAND_W-1:0] band_s2_r;
  logic band_zero_s2_r;

  // Stage 3
  logic [PART_W-1:0] distance_part[LIMBS];
  logic [PART_W-1:0] ref_part[LIMBS];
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

  // Stage 1: operands
  always_ff @(posedge i_clk) begin
    price_s1_r <= i_price;
    ref_s1_r   <= i_ref;
    band_s1_r  <= i_band;
  end

  // Stage 2: magnitudes
  // The difference needs 65 bits, but its magnitude fits in 64. We form
  // price - ref with its sign and ref - price beside it, and keep the one
  // that is positive.
  assign distance_up   = {price_s1_r[PRICE_W-1], price_s1_r} - {ref_s1_r[PRICE_W-1], ref_s1_r};
  assign distance_down = ref_s1_r - price_s1_r;
  assign ref_negated   = '0 - ref_s1_r;

  always_ff @(posedge i_clk) begin
    distance_r     <= distance_up[PRICE_W] ? distance_down : distance_up[PRICE_W-1:0];
    ref_abs_r      <= ref_s1_r[PRICE_W-1] ? ref_negated : ref_s1_r;
    band_s2_r      <= band_s1_r;
    band_zero_s2_r <= (band_s1_r == '0);
  end

  // Stage 3: both sides
  // Even and odd limbs do not overlap, so each side is a single two-row add
  // behind its 16x16 partial products.
  always_comb begin
    logic [SIDE_W-1:0] moved_row  [2];
    logic [SIDE_W-1:0] allowed_row[2];
    moved_row   = '{default: '0};
    allowed_row = '{default: '0};
    for (int k = 0; k < LIMBS; k++) begin
      distance_part[k] = distance_r[k*LIMB_W+:LIMB_W] * BASIS_POINTS;
      ref_part[k]      = ref_abs_r[k*LIMB_W+:LIMB_W] * band_s2_r;
      moved_row[k%2]   = moved_row[k%2] | (SIDE_W'(distance_part[k]) << (LIMB_W * k));
      allowed_row[k%2] = allowed_row[k%2] | (SIDE_W'(ref_part[k]) << (LIMB_W * k));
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
