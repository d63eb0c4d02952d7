// Arithmetic of the risk engine between R1 and R6: tick and lot checks,
// collar, the notional of the order, and the leaves and fill notionals of the
// entries of 11 and 41. Each unit keeps its own latency, which the stage
// numbers of alb_risk follow.
module alb_risk_arith
  import alb_ptr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // R1
    input logic                       i_r1_valid,
    input risk_num_t                  i_r1_num,
    input logic                       i_r1_fill,
    input logic         [ MULT_W-1:0] i_r1_multiplier,
    input instr_entry_t               i_r1_entry,
    input logic         [RECIP_W-1:0] i_tick_recip,
    input logic         [RECIP_W-1:0] i_lot_recip,

    // R2
    input logic                          i_r2_valid,
    input logic [      1:0][PRICE_W-1:0] i_leaves_price,
    input logic [QTY_W-1:0]              i_leaves,
    input logic [      1:0][ MULT_W-1:0] i_r2_multiplier,

    // R5: multipliers of the entries of 11 and 41 as resolved at R2
    input logic [1:0][MULT_W-1:0] i_r5_multiplier,

    output logic                                  o_tick_valid,
    output logic                                  o_tick_multiple,
    output logic                                  o_lot_valid,
    output logic                                  o_lot_multiple,
    output logic                                  o_collar_valid,
    output logic                                  o_collar_within,
    output logic                                  o_notional_valid,
    output logic [NOTIONAL_W-1:0]                 o_notional,
    output logic [           1:0]                 o_leaves_valid,
    output logic [           1:0][NOTIONAL_W-1:0] o_leaves_notional,
    output logic                                  o_fill_valid,
    output logic [           1:0][NOTIONAL_W-1:0] o_fill_notional
);

  localparam int unsigned LIMB_W = 16;
  localparam int unsigned FILL_LIMBS = (PRICE_W + QTY_W) / LIMB_W;

  alb_mod_check u_tick (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (i_r1_valid),
      .i_value   (i_r1_num.price_abs),
      .i_divisor (i_r1_entry.tick),
      .i_recip   (i_tick_recip),
      .o_valid   (o_tick_valid),
      .o_multiple(o_tick_multiple)
  );

  alb_mod_check u_lot (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (i_r1_valid),
      .i_value   (PRICE_W'(i_r1_num.qty)),
      .i_divisor (PRICE_W'(i_r1_entry.lot)),
      .i_recip   (i_lot_recip),
      .o_valid   (o_lot_valid),
      .o_multiple(o_lot_multiple)
  );

  alb_collar_check u_collar (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_r1_valid),
      .i_price (i_r1_num.price),
      .i_ref   (i_r1_entry.ref_price),
      .i_band  (i_r1_entry.band),
      .o_valid (o_collar_valid),
      .o_within(o_collar_within)
  );

  alb_notional_mul u_mul_order (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (i_r1_valid),
      .i_price_abs(i_r1_fill ? i_r1_num.last_px_abs : i_r1_num.price_abs),
      .i_qty      (i_r1_fill ? i_r1_num.last_qty : i_r1_num.qty),
      .i_mult     (i_r1_fill ? MULT_W'(1) : i_r1_multiplier),
      .o_valid    (o_notional_valid),
      .o_product  (o_notional)
  );

  for (genvar key = 0; key < 2; key++) begin : g_leaves
    alb_notional_mul u_mul_leaves (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_valid    (i_r2_valid),
        .i_price_abs(i_leaves_price[key]),
        .i_qty      (i_leaves),
        .i_mult     (i_r2_multiplier[key]),
        .o_valid    (o_leaves_valid[key]),
        .o_product  (o_leaves_notional[key])
    );
  end

  // A report's fill passes the order multiplier with a multiplier of 1,
  // because the multiplier of the entry it acts on is known only at R2. At R5
  // we scale |LastPx| x LastQty by the multiplier of either entry. Partial
  // products of limbs two apart do not overlap, so they form two rows.
  function automatic logic [NOTIONAL_W-1:0] scaled(input logic [NOTIONAL_W-1:0] product,
                                                   input logic [MULT_W-1:0] multiplier);
    logic [1:0][NOTIONAL_W-1:0] row;
    logic [2*LIMB_W-1:0] part;
    row = '0;
    for (int limb = 0; limb < FILL_LIMBS; limb++) begin
      part = product[limb*LIMB_W+:LIMB_W] * multiplier;
      row[limb%2] = row[limb%2] | (NOTIONAL_W'(part) << (LIMB_W * limb));
    end
    return row[0] + row[1];
  endfunction

  logic fill_valid_r;
  logic [1:0][NOTIONAL_W-1:0] fill_notional_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_valid_r <= 1'b0;
    end else begin
      fill_valid_r <= o_notional_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int key = 0; key < 2; key++) begin
      fill_notional_r[key] <= scaled(o_notional, i_r5_multiplier[key]);
    end
  end

  assign o_fill_valid = fill_valid_r;
  assign o_fill_notional = fill_notional_r;

  // Fields of the number record and the entry that the checks do not use,
  // and the product bits above a fill's
  logic unused_entry;

  assign unused_entry = ^{i_r1_num, i_r1_entry.multiplier, i_r1_entry.max_qty,
                         i_r1_entry.position_limit, o_notional[NOTIONAL_W-1:FILL_LIMBS*LIMB_W]};

`ifndef SYNTHESIS
  // A multiplier is one limb, and a fill's product whole limbs
  initial begin
    assert (MULT_W == LIMB_W && (PRICE_W + QTY_W) % LIMB_W == 0)
    else $error("alb_risk_arith: a fill product must split into limbs of the multiplier's width");
  end
`endif

endmodule
