// Simulation checks of exposure forwarding, bound to every instance.
// We keep a sequential copy of every account and instrument, apply each
// committed op to it in order at the decision stage, and check that every op
// sees the copy's state and that the checks use it. The rules that make the
// forwarding safe (the sweep runs alone, nothing follows a gross clear
// directly) are checked as well.
module alb_exposure_sva
  import alb_ptr_pkg::*;
#(
    parameter int unsigned INSTRUMENTS = 4096,
    localparam int unsigned INSTR_W = $clog2(INSTRUMENTS),
    localparam int unsigned EXPOSURE_W = NOTIONAL_W + 2,
    localparam int unsigned SUM_W = NOTIONAL_W + 5,
    localparam int unsigned QUANTITY_W = POSITION_W + 2,
    localparam int unsigned QSUM_W = POSITION_W + 5
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic               i_sweep_valid,
    input logic [INSTR_W-1:0] i_sweep_index,

    input logic                         i_valid,
    input logic                         i_touch,
    input logic        [ ACCOUNT_W-1:0] i_account,
    input logic        [   INSTR_W-1:0] i_instrument,
    input logic signed [     SUM_W-1:0] i_d_open,
    input logic signed [     SUM_W-1:0] i_d_gross,
    input logic                         i_clear_filled,
    input logic signed [    QSUM_W-1:0] i_d_net,
    input logic signed [    QSUM_W-1:0] i_d_open_buy,
    input logic signed [    QSUM_W-1:0] i_d_open_sell,
    input logic        [NOTIONAL_W-1:0] i_notional,
    input logic        [     QTY_W-1:0] i_qty,
    input logic                         i_buy,
    input logic        [     QTY_W-1:0] i_position_limit,

    input logic                         o_open_ok,
    input logic                         o_gross_ok,
    input logic                         o_position_ok,
    input logic        [EXPOSURE_W-1:0] o_open,
    input logic        [EXPOSURE_W-1:0] o_gross,
    input logic signed [QUANTITY_W-1:0] o_net,
    input logic        [QUANTITY_W-1:0] o_open_buy,
    input logic        [QUANTITY_W-1:0] o_open_sell,
    input logic        [NOTIONAL_W-1:0] o_open_limit,
    input logic        [NOTIONAL_W-1:0] o_gross_limit,
    input logic                         i_commit,

    input logic                    i_limit_we,
    input logic [   ACCOUNT_W-1:0] i_limit_account,
    input logic [2*NOTIONAL_W-1:0] i_limit_data
);

  typedef struct packed {
    logic valid;
    logic touch;
    logic [ACCOUNT_W-1:0] account;
    logic [INSTR_W-1:0] instrument;
    logic signed [SUM_W-1:0] d_open;
    logic signed [SUM_W-1:0] d_gross;
    logic clear_filled;
    logic signed [QSUM_W-1:0] d_net;
    logic signed [QSUM_W-1:0] d_open_buy;
    logic signed [QSUM_W-1:0] d_open_sell;
    logic [NOTIONAL_W-1:0] notional;
    logic [QTY_W-1:0] qty;
    logic buy;
    logic [QTY_W-1:0] position_limit;
  } op_t;

  // Ops at L1, L2 and the write stage
  op_t  op_in;
  op_t  op1_r;
  op_t  op2_r;
  logic write_r;

  always_comb begin
    op_in.valid = i_valid;
    op_in.touch = i_valid && i_touch;
    op_in.account = i_account;
    op_in.instrument = i_instrument;
    op_in.d_open = i_d_open;
    op_in.d_gross = i_d_gross;
    op_in.clear_filled = i_clear_filled;
    op_in.d_net = i_d_net;
    op_in.d_open_buy = i_d_open_buy;
    op_in.d_open_sell = i_d_open_sell;
    op_in.notional = i_notional;
    op_in.qty = i_qty;
    op_in.buy = i_buy;
    op_in.position_limit = i_position_limit;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op1_r   <= '0;
      op2_r   <= '0;
      write_r <= 1'b0;
    end else begin
      op1_r   <= op_in;
      op2_r   <= op1_r;
      write_r <= op2_r.valid;
    end
  end

  // Sequential copy
  // An entry is known once the sweep has cleared it, and only known entries
  // are checked.
  logic [EXPOSURE_W-1:0] open_r[ACCOUNTS];
  logic [EXPOSURE_W-1:0] gross_r[ACCOUNTS];
  logic [2*NOTIONAL_W-1:0] limit_r[ACCOUNTS];
  logic [ACCOUNTS-1:0] account_known_r;
  logic signed [QUANTITY_W-1:0] net_r[INSTRUMENTS];
  logic [QUANTITY_W-1:0] open_buy_r[INSTRUMENTS];
  logic [QUANTITY_W-1:0] open_sell_r[INSTRUMENTS];
  logic [INSTRUMENTS-1:0] instrument_known_r;

  logic [EXPOSURE_W-1:0] model_open;
  logic [EXPOSURE_W-1:0] model_gross;
  logic [EXPOSURE_W-1:0] next_open;
  logic [2*NOTIONAL_W-1:0] model_limit;
  logic signed [QUANTITY_W-1:0] model_net;
  logic [QUANTITY_W-1:0] model_open_buy;
  logic [QUANTITY_W-1:0] model_open_sell;
  logic at_account;
  logic at_instrument;
  logic commit;

  assign model_open = open_r[op2_r.account];
  assign model_gross = gross_r[op2_r.account];
  assign next_open = EXPOSURE_W'($signed(SUM_W'(model_open)) + op2_r.d_open);
  // A limit written by the op ahead, at its W, counts for this op
  assign model_limit = (i_limit_we && i_limit_account == op2_r.account) ? i_limit_data :
                                                                           limit_r[op2_r.account];
  assign model_net = net_r[op2_r.instrument];
  assign model_open_buy = open_buy_r[op2_r.instrument];
  assign model_open_sell = open_sell_r[op2_r.instrument];
  assign at_account = op2_r.valid && account_known_r[op2_r.account];
  assign at_instrument = op2_r.valid && instrument_known_r[op2_r.instrument];
  assign commit = op2_r.touch && i_commit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      account_known_r <= '0;
      instrument_known_r <= '0;
    end else begin
      if (i_sweep_valid && 32'(i_sweep_index) < ACCOUNTS) begin
        account_known_r[ACCOUNT_W'(i_sweep_index)] <= 1'b1;
        open_r[ACCOUNT_W'(i_sweep_index)] <= '0;
        gross_r[ACCOUNT_W'(i_sweep_index)] <= '0;
        limit_r[ACCOUNT_W'(i_sweep_index)] <= '0;
      end
      if (i_sweep_valid) begin
        instrument_known_r[i_sweep_index] <= 1'b1;
        net_r[i_sweep_index] <= '0;
        open_buy_r[i_sweep_index] <= '0;
        open_sell_r[i_sweep_index] <= '0;
      end
      if (i_limit_we) begin
        limit_r[i_limit_account] <= i_limit_data;
      end
      if (commit) begin
        open_r[op2_r.account] <= next_open;
        gross_r[op2_r.account] <= op2_r.clear_filled ? next_open : EXPOSURE_W'($signed(
            SUM_W'(model_gross)
        ) + op2_r.d_gross);
        net_r[op2_r.instrument] <= QUANTITY_W'(QSUM_W'(model_net) + op2_r.d_net);
        open_buy_r[op2_r.instrument] <= QUANTITY_W'($signed(
            QSUM_W'(model_open_buy)
        ) + op2_r.d_open_buy);
        open_sell_r[op2_r.instrument] <= QUANTITY_W'($signed(
            QSUM_W'(model_open_sell)
        ) + op2_r.d_open_sell);
      end
    end
  end

  // Checks on the copy's state
  logic [SUM_W-1:0] open_sum;
  logic [SUM_W-1:0] gross_sum;
  logic signed [QSUM_W-1:0] position_sum;
  logic open_ok;
  logic gross_ok;
  logic position_ok;

  assign open_sum = SUM_W'(model_open) + SUM_W'(op2_r.notional);
  assign gross_sum = SUM_W'(model_gross) + SUM_W'(op2_r.notional);
  assign position_sum = op2_r.buy ? QSUM_W'(model_net) + $signed(
      QSUM_W'(model_open_buy)
  ) + $signed(
      QSUM_W'(op2_r.qty)
  ) : $signed(
      QSUM_W'(model_open_sell)
  ) + $signed(
      QSUM_W'(op2_r.qty)
  ) - QSUM_W'(model_net);
  assign open_ok = open_sum <= SUM_W'(model_limit[NOTIONAL_W-1:0]);
  assign gross_ok = gross_sum <= SUM_W'(model_limit[2*NOTIONAL_W-1:NOTIONAL_W]);
  assign position_ok = position_sum <= $signed(QSUM_W'(op2_r.position_limit));

  // Every op sees every older committed op
  a_account_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    at_account |-> (o_open == model_open && o_gross == model_gross
                    && {o_gross_limit, o_open_limit} == model_limit))
  else $error("alb_exposure: account %0d state differs from the sequential copy", op2_r.account);
  a_account_checks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    at_account |-> (o_open_ok == open_ok && o_gross_ok == gross_ok))
  else
    $error("alb_exposure: account %0d limit check differs from the sequential copy", op2_r.account);
  a_instrument_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    at_instrument |-> (o_net == model_net && o_open_buy == model_open_buy
                       && o_open_sell == model_open_sell))
  else
    $error("alb_exposure: instrument %0d state differs from the sequential copy", op2_r.instrument);
  a_position_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    at_instrument |-> (o_position_ok == position_ok))
  else
    $error(
        "alb_exposure: instrument %0d position check differs from the sequential copy",
        op2_r.instrument
    );

  // Rules of the pipeline around it
  a_sweep_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sweep_valid |-> !(i_valid || op1_r.valid || op2_r.valid || write_r || i_limit_we))
  else $error("alb_exposure: sweep while ops are in flight");
  a_clear_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (op1_r.valid && op1_r.clear_filled) |-> !i_valid)
  else $error("alb_exposure: op directly behind a gross clear");

  a_clear_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_valid && i_clear_filled) |-> (i_d_open == '0))
  else $error("alb_exposure: gross clear with an open notional change");

  // Forwarding exercised
  c_back_to_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    op1_r.touch && op2_r.touch && op1_r.account == op2_r.account && i_commit);

endmodule
