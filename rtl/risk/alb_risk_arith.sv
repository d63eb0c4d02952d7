// Arithmetic of the risk engine between R1 and R6: tick and lot checks,
// collar, the notional of the order or fill, and the leaves notional of the
// entries of 11 and 41. A fill also gets a notional at the multiplier of the
// 41's instrument, in case it acts on the 41. Each unit keeps its own
// latency, which the stage numbers of alb_risk follow.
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
    input logic                            i_r2_valid,
    input logic [        1:0][PRICE_W-1:0] i_leaves_price,
    input logic [  QTY_W-1:0]              i_leaves,
    input logic [        1:0][ MULT_W-1:0] i_r2_multiplier,
    input logic [PRICE_W-1:0]              i_fill_price,
    input logic [  QTY_W-1:0]              i_fill_qty,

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
    output logic                                  o_fill_orig_valid,
    output logic [NOTIONAL_W-1:0]                 o_fill_orig_notional
);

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
      .i_mult     (i_r1_multiplier),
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

  alb_notional_mul u_mul_fill_orig (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (i_r2_valid),
      .i_price_abs(i_fill_price),
      .i_qty      (i_fill_qty),
      .i_mult     (i_r2_multiplier[1]),
      .o_valid    (o_fill_orig_valid),
      .o_product  (o_fill_orig_notional)
  );

  // Fields of the number record and the entry that the checks do not use
  logic unused_entry;

  assign unused_entry = ^{i_r1_num, i_r1_entry.multiplier, i_r1_entry.max_qty,
                         i_r1_entry.position_limit};

endmodule
