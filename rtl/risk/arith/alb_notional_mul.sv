// Exact notional, |price| x quantity x multiplier, in four stages.
// The operands are registered first. We then form quantity x multiplier from
// three 16x16 partial products and resolve it in the same cycle. That 64-bit
// value is multiplied by the price as sixteen 16x16 partial products, which
// the last stage sums into 128 bits.
module alb_notional_mul
  import alb_ptr_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_valid,
    input  logic [   PRICE_W-1:0] i_price_abs,
    input  logic [     QTY_W-1:0] i_qty,
    input  logic [    MULT_W-1:0] i_mult,
    output logic                  o_valid,
    output logic [NOTIONAL_W-1:0] o_product
);

  localparam int unsigned LIMB_W = 16;
  localparam int unsigned PART_W = 2 * LIMB_W;
  localparam int unsigned STAGES = 4;
  localparam int unsigned SCALED_W = QTY_W + MULT_W;
  localparam int unsigned QTY_LIMBS = QTY_W / LIMB_W;
  localparam int unsigned PRICE_LIMBS = PRICE_W / LIMB_W;
  localparam int unsigned SCALED_LIMBS = SCALED_W / LIMB_W;

  logic [STAGES-1:0] valid_r;

  logic [QTY_W-1:0] qty_s1_r;
  logic [MULT_W-1:0] mult_s1_r;
  logic [PRICE_W-1:0] price_s1_r;

  logic [PART_W-1:0] qty_part[QTY_LIMBS];
  logic [SCALED_W-1:0] scaled_nxt;
  logic [SCALED_W-1:0] scaled_r;
  logic [PRICE_W-1:0] price_s2_r;

  logic [PART_W-1:0] part_r[PRICE_LIMBS][SCALED_LIMBS];

  logic [NOTIONAL_W-1:0] product_nxt;
  logic [NOTIONAL_W-1:0] product_r;

  // Valid pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  // Stage 1: operands
  // The operands come through selects in the decision pipeline, so they are
  // registered before the first multiply.
  always_ff @(posedge i_clk) begin
    qty_s1_r   <= i_qty;
    mult_s1_r  <= i_mult;
    price_s1_r <= i_price_abs;
  end

  // Stage 2: quantity x multiplier
  always_comb begin
    scaled_nxt = '0;
    for (int k = 0; k < QTY_LIMBS; k++) begin
      qty_part[k] = qty_s1_r[k*LIMB_W+:LIMB_W] * mult_s1_r;
      scaled_nxt  = scaled_nxt + (SCALED_W'(qty_part[k]) << (LIMB_W * k));
    end
  end

  always_ff @(posedge i_clk) begin
    scaled_r   <= scaled_nxt;
    price_s2_r <= price_s1_r;
  end

  // Stage 3: price x scaled quantity partial products
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < PRICE_LIMBS; i++) begin
      for (int j = 0; j < SCALED_LIMBS; j++) begin
        part_r[i][j] <= price_s2_r[i*LIMB_W+:LIMB_W] * scaled_r[j*LIMB_W+:LIMB_W];
      end
    end
  end

  // Stage 4: sum the partial products
  // Products of one price limb two scaled limbs apart do not overlap, so each
  // pair is packed into one row and the adder sees eight operands, not sixteen.
  always_comb begin
    logic [NOTIONAL_W-1:0] row;
    product_nxt = '0;
    for (int i = 0; i < PRICE_LIMBS; i++) begin
      for (int parity = 0; parity < 2; parity++) begin
        row = '0;
        for (int j = parity; j < SCALED_LIMBS; j += 2) begin
          row = row | (NOTIONAL_W'(part_r[i][j]) << (LIMB_W * (i + j)));
        end
        product_nxt = product_nxt + row;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    product_r <= product_nxt;
  end

  assign o_valid   = valid_r[STAGES-1];
  assign o_product = product_r;

`ifndef SYNTHESIS
  // Limb split
  initial begin
    assert (QTY_W % LIMB_W == 0 && PRICE_W % LIMB_W == 0 && SCALED_W % LIMB_W == 0)
    else $error("alb_notional_mul: widths must be whole limbs");
  end

  // Known outputs
  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid))
  else $error("alb_notional_mul: o_valid unknown");
  a_product_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_product))
  else $error("alb_notional_mul: o_product unknown while valid");
`endif

endmodule
