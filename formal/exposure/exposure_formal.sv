// Proof harness: exposure forwarding loses no update.
// We follow one account and one instrument, picked freely and held, with a
// sequential model that applies each committed op in order. Every op must see
// the model's state at its decision stage, and the state RAMs must hold the
// model's state whenever no write of the followed entry is pending.
module exposure_formal
  import alb_ptr_pkg::*;
#(
    parameter int unsigned INSTRUMENTS = 256,
    parameter bit CHECK_ACCOUNT = 1'b1,
    parameter bit CHECK_INSTRUMENT = 1'b1,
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
    input logic signed [     SUM_W-1:0] i_d_filled,
    input logic signed [     SUM_W-1:0] i_d_gross,
    input logic                         i_clear_filled,
    input logic signed [    QSUM_W-1:0] i_d_net,
    input logic signed [    QSUM_W-1:0] i_d_open_buy,
    input logic signed [    QSUM_W-1:0] i_d_open_sell,
    input logic        [NOTIONAL_W-1:0] i_notional,
    input logic        [     QTY_W-1:0] i_qty,
    input logic                         i_buy,
    input logic        [     QTY_W-1:0] i_position_limit,
    input logic                         i_commit,

    input logic                    i_limit_we,
    input logic [   ACCOUNT_W-1:0] i_limit_account,
    input logic [2*NOTIONAL_W-1:0] i_limit_data
);

  logic                         open_ok;
  logic                         gross_ok;
  logic                         position_ok;
  logic        [EXPOSURE_W-1:0] open;
  logic        [EXPOSURE_W-1:0] gross;
  logic signed [QUANTITY_W-1:0] net;
  logic        [QUANTITY_W-1:0] open_buy;
  logic        [QUANTITY_W-1:0] open_sell;
  logic        [NOTIONAL_W-1:0] open_limit;
  logic        [NOTIONAL_W-1:0] gross_limit;

  alb_exposure #(
      .INSTRUMENTS(INSTRUMENTS)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_sweep_valid   (i_sweep_valid),
      .i_sweep_index   (i_sweep_index),
      .i_valid         (i_valid),
      .i_touch         (i_touch),
      .i_account       (i_account),
      .i_instrument    (i_instrument),
      .i_d_open        (i_d_open),
      .i_d_filled      (i_d_filled),
      .i_d_gross       (i_d_gross),
      .i_clear_filled  (i_clear_filled),
      .i_d_net         (i_d_net),
      .i_d_open_buy    (i_d_open_buy),
      .i_d_open_sell   (i_d_open_sell),
      .i_notional      (i_notional),
      .i_qty           (i_qty),
      .i_buy           (i_buy),
      .i_position_limit(i_position_limit),
      .o_open_ok       (open_ok),
      .o_gross_ok      (gross_ok),
      .o_position_ok   (position_ok),
      .o_open          (open),
      .o_gross         (gross),
      .o_net           (net),
      .o_open_buy      (open_buy),
      .o_open_sell     (open_sell),
      .o_open_limit    (open_limit),
      .o_gross_limit   (gross_limit),
      .i_commit        (i_commit),
      .i_limit_we      (i_limit_we),
      .i_limit_account (i_limit_account),
      .i_limit_data    (i_limit_data)
  );

  // First two cycles
  logic started = 1'b0;
  logic settled = 1'b0;

  always_ff @(posedge i_clk) begin
    started <= 1'b1;
    settled <= started;
  end

  m_reset_first :
  assume property (@(posedge i_clk) started || !i_rst_n);

  // Followed account and instrument
  // Both registers hold their first value, which the solver picks freely.
  logic [ACCOUNT_W-1:0] account_id_r;
  logic [  INSTR_W-1:0] instrument_id_r;

  always_ff @(posedge i_clk) begin
    account_id_r <= account_id_r;
    instrument_id_r <= instrument_id_r;
  end

  // Ops at L1 and L2
  typedef struct packed {
    logic valid;
    logic touch;
    logic [ACCOUNT_W-1:0] account;
    logic [INSTR_W-1:0] instrument;
    logic signed [SUM_W-1:0] d_open;
    logic signed [SUM_W-1:0] d_filled;
    logic signed [SUM_W-1:0] d_gross;
    logic clear_filled;
    logic signed [QSUM_W-1:0] d_net;
    logic signed [QSUM_W-1:0] d_open_buy;
    logic signed [QSUM_W-1:0] d_open_sell;
    logic [NOTIONAL_W-1:0] notional;
    logic [QTY_W-1:0] qty;
    logic buy;
    logic [QTY_W-1:0] position_limit;
    logic signed [QSUM_W-1:0] held_buy;
    logic signed [QSUM_W-1:0] held_sell;
  } op_t;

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
    op_in.d_filled = i_d_filled;
    op_in.d_gross = i_d_gross;
    op_in.clear_filled = i_clear_filled;
    op_in.d_net = i_d_net;
    op_in.d_open_buy = i_d_open_buy;
    op_in.d_open_sell = i_d_open_sell;
    op_in.notional = i_notional;
    op_in.qty = i_qty;
    op_in.buy = i_buy;
    op_in.position_limit = i_position_limit;
    op_in.held_buy = i_d_net + i_d_open_buy;
    op_in.held_sell = i_d_open_sell - i_d_net;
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

  // Sequential model
  logic [EXPOSURE_W-1:0] model_open_r;
  logic [EXPOSURE_W-1:0] model_filled_r;
  logic [EXPOSURE_W-1:0] model_gross_r;
  logic signed [QUANTITY_W-1:0] model_net_r;
  logic [QUANTITY_W-1:0] model_open_buy_r;
  logic [QUANTITY_W-1:0] model_open_sell_r;
  logic [2*NOTIONAL_W-1:0] model_limit_r;
  logic [2*NOTIONAL_W-1:0] model_limit;

  logic commit_account;
  logic commit_instrument;
  logic signed [SUM_W-1:0] next_open;
  logic signed [SUM_W-1:0] next_filled;
  logic signed [SUM_W-1:0] next_gross;
  logic signed [QSUM_W-1:0] next_net;
  logic signed [QSUM_W-1:0] next_open_buy;
  logic signed [QSUM_W-1:0] next_open_sell;

  assign commit_account = i_rst_n && op2_r.touch && i_commit && op2_r.account == account_id_r;
  assign commit_instrument = i_rst_n && op2_r.touch && i_commit && op2_r.instrument == instrument_id_r;

  assign next_open = $signed(SUM_W'(model_open_r)) + op2_r.d_open;
  assign next_filled = op2_r.clear_filled ? '0 : $signed(SUM_W'(model_filled_r)) + op2_r.d_filled;
  assign next_gross = op2_r.clear_filled ? next_open : $signed(
      SUM_W'(model_gross_r)
  ) + op2_r.d_gross;
  assign next_net = QSUM_W'(model_net_r) + op2_r.d_net;
  assign next_open_buy = $signed(QSUM_W'(model_open_buy_r)) + op2_r.d_open_buy;
  assign next_open_sell = $signed(QSUM_W'(model_open_sell_r)) + op2_r.d_open_sell;

  // A limit written by the op ahead, at its W, counts for the op at L2
  assign model_limit = (i_limit_we && i_limit_account == account_id_r) ? i_limit_data :
                                                                          model_limit_r;

  // The sweep clears the model like the RAMs.
  always_ff @(posedge i_clk) begin
    if (i_sweep_valid && ACCOUNT_W'(i_sweep_index) == account_id_r) begin
      model_open_r   <= '0;
      model_filled_r <= '0;
      model_gross_r  <= '0;
      model_limit_r  <= '0;
    end else begin
      if (commit_account) begin
        model_open_r   <= EXPOSURE_W'(next_open);
        model_filled_r <= EXPOSURE_W'(next_filled);
        model_gross_r  <= EXPOSURE_W'(next_gross);
      end
      if (i_limit_we && i_limit_account == account_id_r) begin
        model_limit_r <= i_limit_data;
      end
    end
    if (i_sweep_valid && i_sweep_index == instrument_id_r) begin
      model_net_r <= '0;
      model_open_buy_r <= '0;
      model_open_sell_r <= '0;
    end else if (commit_instrument) begin
      model_net_r <= QUANTITY_W'(next_net);
      model_open_buy_r <= QUANTITY_W'(next_open_buy);
      model_open_sell_r <= QUANTITY_W'(next_open_sell);
    end
  end

  // RAM words of the followed entries
  logic [3*EXPOSURE_W-1:0] ram_account;
  logic [3*QUANTITY_W-1:0] ram_instrument;
  logic [2*NOTIONAL_W-1:0] ram_limit;

  assign ram_account = u_dut.u_account_state.g_flops.mem_r[account_id_r];
  assign ram_instrument = u_dut.u_instr_state.g_flops.mem_r[instrument_id_r];
  assign ram_limit = u_dut.u_limits.g_flops.mem_r[account_id_r];

  // The model starts from whatever the RAMs hold in the cycle after the first
  // reset, because the write stage holds random state before it and can write
  // any word once.
  m_start_account :
  assume property (@(posedge i_clk) settled || !started
                   || ram_account == {model_open_r, model_filled_r, model_gross_r});
  m_start_instrument :
  assume property (@(posedge i_clk) settled || !started
                   || ram_instrument == {model_net_r, model_open_buy_r, model_open_sell_r});
  m_start_limit :
  assume property (@(posedge i_clk) settled || !started || ram_limit == model_limit_r);

  // Pipeline rules
  // The sweep runs with the pipeline empty, as after reset. An op that clears
  // the filled notional is a host command, and the issue stage leaves the
  // cycle after it empty.
  logic busy;

  assign busy = i_valid || op1_r.valid || op2_r.valid || write_r;

  m_sweep_alone :
  assume property (@(posedge i_clk) !i_sweep_valid || !(busy || i_limit_we));
  m_clear_alone :
  assume property (@(posedge i_clk) !(op1_r.valid && op1_r.clear_filled && i_valid));
  m_clear_only :
  assume property (@(posedge i_clk) !(i_valid && i_clear_filled) || i_d_open == '0);

  // Associativity of the wide sums
  // The module adds the change of the op ahead to ours one stage early, so it
  // computes base + (ahead + ours) where the model has (base + ahead) + ours.
  // The solver cannot reorder 133-bit sums in reasonable time, so we state the
  // identity for each sum that differs. Each holds for all values.
  logic signed [SUM_W-1:0] base_open;
  logic signed [SUM_W-1:0] base_filled;
  logic signed [SUM_W-1:0] base_gross;

  assign base_open   = SUM_W'(u_dut.base_account.open);
  assign base_filled = SUM_W'(u_dut.base_account.filled);
  assign base_gross  = SUM_W'(u_dut.base_account.gross);

  m_assoc_open :
  assume property (@(posedge i_clk) base_open + (op2_r.d_open + op1_r.d_open)
                   == (base_open + op2_r.d_open) + op1_r.d_open);
  m_assoc_open_sum :
  assume property (@(posedge i_clk) base_open + (op2_r.d_open + SUM_W'(op1_r.notional))
                   == (base_open + op2_r.d_open) + SUM_W'(op1_r.notional));
  m_assoc_filled :
  assume property (@(posedge i_clk) base_filled + (op2_r.d_filled + op1_r.d_filled)
                   == (base_filled + op2_r.d_filled) + op1_r.d_filled);
  m_assoc_gross :
  assume property (@(posedge i_clk) base_gross + (op2_r.d_gross + op1_r.d_gross)
                   == (base_gross + op2_r.d_gross) + op1_r.d_gross);
  m_assoc_gross_sum :
  assume property (@(posedge i_clk) base_gross + (op2_r.d_gross + SUM_W'(op1_r.notional))
                   == (base_gross + op2_r.d_gross) + SUM_W'(op1_r.notional));

  // The instrument sums are regrouped the same way, and the position check
  // adds the state's terms first and the op's terms, formed a stage early,
  // after them.
  logic signed [QSUM_W-1:0] base_net;
  logic signed [QSUM_W-1:0] base_open_buy;
  logic signed [QSUM_W-1:0] base_open_sell;
  logic signed [QSUM_W-1:0] qty_1;

  assign base_net = QSUM_W'(u_dut.base_instr.net);
  assign base_open_buy = QSUM_W'(u_dut.base_instr.open_buy);
  assign base_open_sell = QSUM_W'(u_dut.base_instr.open_sell);
  assign qty_1 = QSUM_W'(op1_r.qty);

  m_assoc_net :
  assume property (@(posedge i_clk) base_net + (op2_r.d_net + op1_r.d_net)
                   == (base_net + op2_r.d_net) + op1_r.d_net);
  m_assoc_open_buy :
  assume property (@(posedge i_clk) base_open_buy + (op2_r.d_open_buy + op1_r.d_open_buy)
                   == (base_open_buy + op2_r.d_open_buy) + op1_r.d_open_buy);
  m_assoc_open_sell :
  assume property (@(posedge i_clk) base_open_sell + (op2_r.d_open_sell + op1_r.d_open_sell)
                   == (base_open_sell + op2_r.d_open_sell) + op1_r.d_open_sell);
  m_assoc_position_buy :
  assume property (@(posedge i_clk) (base_net + base_open_buy)
                   + (op2_r.d_net + op2_r.d_open_buy + qty_1)
                   == (base_net + op2_r.d_net) + (base_open_buy + op2_r.d_open_buy) + qty_1);
  m_assoc_position_sell :
  assume property (@(posedge i_clk) (base_open_sell - base_net)
                   + (op2_r.d_open_sell - op2_r.d_net + qty_1)
                   == (base_open_sell + op2_r.d_open_sell) + qty_1 - (base_net + op2_r.d_net));
  m_assoc_position_sell_alone :
  assume property (@(posedge i_clk) (base_open_sell - base_net) + qty_1
                   == base_open_sell + qty_1 - base_net);

  // Committed state stays in range, as the decision logic ensures
  m_open_range :
  assume property (@(posedge i_clk) !commit_account || (next_open >= 0 && next_open < $signed(
      SUM_W'(1) << EXPOSURE_W
  )));
  m_filled_range :
  assume property (@(posedge i_clk) !commit_account || (next_filled >= 0 && next_filled < $signed(
      SUM_W'(1) << EXPOSURE_W
  )));
  m_gross_range :
  assume property (@(posedge i_clk) !commit_account || (next_gross >= 0 && next_gross < $signed(
      SUM_W'(1) << EXPOSURE_W
  )));
  m_net_range :
  assume property (@(posedge i_clk) !commit_instrument || (next_net >= -$signed(
      QSUM_W'(1) << (QUANTITY_W - 1)
  ) && next_net < $signed(
      QSUM_W'(1) << (QUANTITY_W - 1)
  )));
  m_open_buy_range :
  assume property (@(posedge i_clk) !commit_instrument || (next_open_buy >= 0
                   && next_open_buy < $signed(
      QSUM_W'(1) << QUANTITY_W
  )));
  m_open_sell_range :
  assume property (@(posedge i_clk) !commit_instrument || (next_open_sell >= 0
                   && next_open_sell < $signed(
      QSUM_W'(1) << QUANTITY_W
  )));

  // Checks against the model's state
  logic [SUM_W-1:0] open_sum;
  logic [SUM_W-1:0] gross_sum;
  logic signed [QSUM_W-1:0] position_sum;
  logic at_account;
  logic at_instrument;

  assign open_sum = SUM_W'(model_open_r) + SUM_W'(op2_r.notional);
  assign gross_sum = SUM_W'(model_gross_r) + SUM_W'(op2_r.notional);
  assign position_sum = op2_r.buy ? QSUM_W'(model_net_r) + $signed(
      QSUM_W'(model_open_buy_r)
  ) + $signed(
      QSUM_W'(op2_r.qty)
  ) : $signed(
      QSUM_W'(model_open_sell_r)
  ) + $signed(
      QSUM_W'(op2_r.qty)
  ) - QSUM_W'(model_net_r);
  assign at_account = op2_r.valid && op2_r.account == account_id_r;
  assign at_instrument = op2_r.valid && op2_r.instrument == instrument_id_r;

  // Write stage
  logic write_account;
  logic write_account_1;
  logic write_instrument;
  logic write_instrument_1;

  assign write_account = u_dut.w_r.valid && u_dut.w_r.touch && u_dut.w_r.account == account_id_r;
  assign write_account_1 = u_dut.w1_r.valid && u_dut.w1_r.touch
      && u_dut.w1_r.account == account_id_r;
  assign write_instrument = u_dut.w_r.valid && u_dut.w_r.touch
      && u_dut.w_r.instrument == instrument_id_r;
  assign write_instrument_1 = u_dut.w1_r.valid && u_dut.w1_r.touch
      && u_dut.w1_r.instrument == instrument_id_r;

  // The model's stages match the module's
  a_stage_1 :
  assert property (@(posedge i_clk) !started || op1_r == u_dut.l1_op);
  a_stage_2 :
  assert property (@(posedge i_clk) !started || op2_r == u_dut.l2_op);
  a_stage_write :
  assert property (@(posedge i_clk) !started || write_r == u_dut.w_r.valid);

  // Account: what every op sees, and what the RAMs hold
  // The write stage holds the model's state whenever it writes a followed
  // entry, and the RAM word holds it whenever the write stage does not.
  if (CHECK_ACCOUNT) begin : g_account
    a_open :
    assert property (@(posedge i_clk) !i_rst_n || !at_account || open == model_open_r);
    a_gross :
    assert property (@(posedge i_clk) !i_rst_n || !at_account || gross == model_gross_r);
    a_limits :
    assert property (@(posedge i_clk) !i_rst_n || !at_account
                     || {gross_limit, open_limit} == model_limit);
    a_open_ok :
    assert property (@(posedge i_clk) !i_rst_n || !at_account
                     || open_ok == (open_sum <= SUM_W'(model_limit[NOTIONAL_W-1:0])));
    a_gross_ok :
    assert property (@(posedge i_clk) !i_rst_n || !at_account
                     || gross_ok == (gross_sum <= SUM_W'(model_limit[2*NOTIONAL_W-1:NOTIONAL_W])));
    a_ram_account :
    assert property (@(posedge i_clk) !started || write_account
                     || ram_account == {model_open_r, model_filled_r, model_gross_r});
    a_write_account :
    assert property (@(posedge i_clk) !started || !write_account
                     || u_dut.w_r.account_state == {model_open_r, model_filled_r, model_gross_r});
    a_write_account_1 :
    assert property (@(posedge i_clk) !started || !write_account_1 || write_account
                     || u_dut.w1_r.account_state == {model_open_r, model_filled_r, model_gross_r});
    a_ram_limit :
    assert property (@(posedge i_clk) !started || ram_limit == model_limit_r);
  end

  // Instrument: what every op sees, and what the RAM holds
  if (CHECK_INSTRUMENT) begin : g_instrument
    a_net :
    assert property (@(posedge i_clk) !i_rst_n || !at_instrument || net == model_net_r);
    a_open_buy :
    assert property (@(posedge i_clk) !i_rst_n || !at_instrument || open_buy == model_open_buy_r);
    a_open_sell :
    assert property (@(posedge i_clk) !i_rst_n || !at_instrument || open_sell == model_open_sell_r);
    a_position_ok :
    assert property (@(posedge i_clk) !i_rst_n || !at_instrument
                     || position_ok == (position_sum <= $signed(
        QSUM_W'(op2_r.position_limit)
    )));
    a_ram_instrument :
    assert property (@(posedge i_clk) !started || write_instrument
                     || ram_instrument == {model_net_r, model_open_buy_r, model_open_sell_r});
    a_write_instrument :
    assert property (@(posedge i_clk) !started || !write_instrument
                     || u_dut.w_r.instr_state == {model_net_r, model_open_buy_r, model_open_sell_r});
    a_write_instrument_1 :
    assert property (@(posedge i_clk) !started || !write_instrument_1 || write_instrument
                     || u_dut.w1_r.instr_state == {model_net_r, model_open_buy_r, model_open_sell_r});
  end

endmodule
