// Account and instrument exposure with forwarding between ops in flight.
// State is read two cycles before the decision and written one cycle after
// it, and the older ops that have decided but not yet landed are forwarded by
// value. The op one cycle ahead is still deciding, so every check and new
// value is computed both with and without its change, and the choice is made
// once its decision is known.
module alb_exposure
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

    // Stage L0: an op and its change if it commits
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

    // Stage L2: checks against the state that every older op left
    output logic                         o_open_ok,
    output logic                         o_gross_ok,
    output logic                         o_position_ok,
    output logic        [EXPOSURE_W-1:0] o_open,
    output logic        [EXPOSURE_W-1:0] o_gross,
    output logic signed [QUANTITY_W-1:0] o_net,
    output logic        [QUANTITY_W-1:0] o_open_buy,
    output logic        [QUANTITY_W-1:0] o_open_sell,
    output logic        [NOTIONAL_W-1:0] o_open_limit,
    output logic        [NOTIONAL_W-1:0] o_gross_limit,
    input  logic                         i_commit,

    // Limits written by a host command at its W
    input logic                    i_limit_we,
    input logic [   ACCOUNT_W-1:0] i_limit_account,
    input logic [2*NOTIONAL_W-1:0] i_limit_data
);

  // Gross is kept beside its parts, so its check is a two-operand sum
  typedef struct packed {
    logic [EXPOSURE_W-1:0] open;
    logic [EXPOSURE_W-1:0] filled;
    logic [EXPOSURE_W-1:0] gross;
  } account_state_t;

  // Our change plus, for the second assumption, that of the op ahead
  typedef struct packed {
    logic signed [SUM_W-1:0] open;
    logic signed [SUM_W-1:0] filled;
    logic signed [SUM_W-1:0] gross;
    logic signed [SUM_W-1:0] open_sum;
    logic signed [SUM_W-1:0] gross_sum;
    logic signed [SUM_W-1:0] new_open;
    logic signed [SUM_W-1:0] new_filled;
    logic signed [SUM_W-1:0] new_gross;
  } addend_t;

  typedef struct packed {
    logic signed [QUANTITY_W-1:0] net;
    logic [QUANTITY_W-1:0] open_buy;
    logic [QUANTITY_W-1:0] open_sell;
  } instr_state_t;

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
  } op_t;

  // Sums for one assumption about the op ahead
  typedef struct packed {
    logic signed [SUM_W-1:0]  open;
    logic signed [SUM_W-1:0]  filled;
    logic signed [SUM_W-1:0]  gross;
    logic signed [SUM_W-1:0]  open_sum;
    logic signed [SUM_W-1:0]  gross_sum;
    logic signed [SUM_W-1:0]  new_open;
    logic signed [SUM_W-1:0]  new_filled;
    logic signed [SUM_W-1:0]  new_gross;
    logic signed [QSUM_W-1:0] net;
    logic signed [QSUM_W-1:0] open_buy;
    logic signed [QSUM_W-1:0] open_sell;
    logic signed [QSUM_W-1:0] position_sum;
    logic signed [QSUM_W-1:0] new_net;
    logic signed [QSUM_W-1:0] new_open_buy;
    logic signed [QSUM_W-1:0] new_open_sell;
  } candidate_t;

  typedef struct packed {
    logic valid;
    logic touch;
    logic [ACCOUNT_W-1:0] account;
    logic [INSTR_W-1:0] instrument;
    account_state_t account_state;
    instr_state_t instr_state;
  } final_t;

  op_t l0_op;
  op_t l1_op;
  op_t l2_op;
  candidate_t [1:0] l2_cand;
  logic [NOTIONAL_W-1:0] l2_open_limit;
  logic [NOTIONAL_W-1:0] l2_gross_limit;
  final_t w_r;
  final_t w1_r;
  logic w_commit_r;

  logic [$bits(account_state_t)-1:0] account_q;
  logic [$bits(instr_state_t)-1:0] instr_q;
  logic [2*NOTIONAL_W-1:0] limit_q;

  always_comb begin
    l0_op = '0;
    l0_op.valid = i_valid;
    l0_op.touch = i_valid && i_touch;
    l0_op.account = i_account;
    l0_op.instrument = i_instrument;
    l0_op.d_open = i_d_open;
    l0_op.d_filled = i_d_filled;
    l0_op.d_gross = i_d_gross;
    l0_op.clear_filled = i_clear_filled;
    l0_op.d_net = i_d_net;
    l0_op.d_open_buy = i_d_open_buy;
    l0_op.d_open_sell = i_d_open_sell;
    l0_op.notional = i_notional;
    l0_op.qty = i_qty;
    l0_op.buy = i_buy;
    l0_op.position_limit = i_position_limit;
  end

  // What each candidate adds to the state: our change, and for the second
  // candidate that of the op ahead. The op ahead at L1 is the one at L1 now,
  // so the sums and every address match are formed a stage early and
  // registered, which leaves one add after the RAM read.
  addend_t [1:0] addend_nxt;
  addend_t [1:0] l1_addend;
  logic ahead_instr_r;
  logic [1:0] forward_account_r;  // w, w1
  logic [1:0] forward_instr_r;

  always_comb begin
    logic ahead_account;
    ahead_account = l1_op.valid && l1_op.touch && l1_op.account == l0_op.account;
    for (int ahead = 0; ahead < 2; ahead++) begin
      logic signed [SUM_W-1:0] open;
      logic signed [SUM_W-1:0] filled;
      logic signed [SUM_W-1:0] gross;
      open   = '0;
      filled = '0;
      gross  = '0;
      if (ahead == 1 && ahead_account) begin
        open   = l1_op.d_open;
        filled = l1_op.d_filled;
        gross  = l1_op.d_gross;
      end
      addend_nxt[ahead].open = open;
      addend_nxt[ahead].filled = filled;
      addend_nxt[ahead].gross = gross;
      addend_nxt[ahead].open_sum = open + SUM_W'(l0_op.notional);
      addend_nxt[ahead].gross_sum = gross + SUM_W'(l0_op.notional);
      addend_nxt[ahead].new_open = open + l0_op.d_open;
      addend_nxt[ahead].new_filled = filled + l0_op.d_filled;
      addend_nxt[ahead].new_gross = gross + l0_op.d_gross;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      l1_addend <= '0;
      ahead_instr_r <= 1'b0;
      forward_account_r <= '0;
      forward_instr_r <= '0;
    end else begin
      l1_addend <= addend_nxt;
      ahead_instr_r <= l1_op.valid && l1_op.touch && l1_op.instrument == l0_op.instrument;
      forward_account_r[0] <= l2_op.valid && l2_op.touch && l2_op.account == l0_op.account;
      forward_account_r[1] <= w_r.valid && w_r.touch && w_r.account == l0_op.account;
      forward_instr_r[0] <= l2_op.valid && l2_op.touch && l2_op.instrument == l0_op.instrument;
      forward_instr_r[1] <= w_r.valid && w_r.touch && w_r.instrument == l0_op.instrument;
    end
  end

  // State RAMs, written at W
  final_t final_nxt;

  alb_ram_1r1w #(
      .DEPTH(ACCOUNTS),
      .WIDTH($bits(account_state_t))
  ) u_account_state (
      .i_clk  (i_clk),
      .i_re   (i_valid),
      .i_raddr(i_account),
      .o_rdata(account_q),
      .i_we   ((i_sweep_valid && 32'(i_sweep_index) < ACCOUNTS) || (w_r.valid && w_r.touch)),
      .i_waddr(i_sweep_valid ? i_sweep_index[ACCOUNT_W-1:0] : w_r.account),
      .i_wdata(i_sweep_valid ? '0 : w_r.account_state)
  );

  alb_ram_1r1w #(
      .DEPTH(INSTRUMENTS),
      .WIDTH($bits(instr_state_t))
  ) u_instr_state (
      .i_clk  (i_clk),
      .i_re   (i_valid),
      .i_raddr(i_instrument),
      .o_rdata(instr_q),
      .i_we   (i_sweep_valid || (w_r.valid && w_r.touch)),
      .i_waddr(i_sweep_valid ? i_sweep_index : w_r.instrument),
      .i_wdata(i_sweep_valid ? '0 : w_r.instr_state)
  );

  alb_ram_1r1w #(
      .DEPTH(ACCOUNTS),
      .WIDTH(2 * NOTIONAL_W)
  ) u_limits (
      .i_clk  (i_clk),
      .i_re   (i_valid),
      .i_raddr(i_account),
      .o_rdata(limit_q),
      .i_we   ((i_sweep_valid && 32'(i_sweep_index) < ACCOUNTS) || i_limit_we),
      .i_waddr(i_sweep_valid ? i_sweep_index[ACCOUNT_W-1:0] : i_limit_account),
      .i_wdata(i_sweep_valid ? '0 : i_limit_data)
  );

  // Limit writes forwarded to the op at L1: the one of the cycle of its
  // read, which the RAM does not return yet, and the one of this cycle
  logic limit_we_r;
  logic [ACCOUNT_W-1:0] limit_account_r;
  logic [2*NOTIONAL_W-1:0] limit_data_r;
  logic [2*NOTIONAL_W-1:0] l1_limit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      limit_we_r <= 1'b0;
      limit_account_r <= '0;
      limit_data_r <= '0;
    end else begin
      limit_we_r <= i_limit_we;
      limit_account_r <= i_limit_account;
      limit_data_r <= i_limit_data;
    end
  end

  always_comb begin
    l1_limit = limit_q;
    if (limit_we_r && limit_account_r == l1_op.account) l1_limit = limit_data_r;
    if (i_limit_we && i_limit_account == l1_op.account) l1_limit = i_limit_data;
  end

  // L1: forward the decided ops, then both candidates
  account_state_t base_account;
  instr_state_t base_instr;
  candidate_t [1:0] cand_nxt;

  always_comb begin
    base_account = account_state_t'(account_q);
    base_instr   = instr_state_t'(instr_q);
    if (forward_account_r[1]) begin
      base_account = w1_r.account_state;
    end
    if (forward_account_r[0]) begin
      base_account = w_r.account_state;
    end
    if (forward_instr_r[1]) begin
      base_instr = w1_r.instr_state;
    end
    if (forward_instr_r[0]) begin
      base_instr = w_r.instr_state;
    end
  end

  always_comb begin
    for (int ahead = 0; ahead < 2; ahead++) begin
      logic signed [ SUM_W-1:0] open;
      logic signed [QSUM_W-1:0] net;
      logic signed [QSUM_W-1:0] open_buy;
      logic signed [QSUM_W-1:0] open_sell;
      net = QSUM_W'(base_instr.net);
      open_buy = QSUM_W'(base_instr.open_buy);
      open_sell = QSUM_W'(base_instr.open_sell);
      if (ahead == 1 && ahead_instr_r) begin
        net = net + l2_op.d_net;
        open_buy = open_buy + l2_op.d_open_buy;
        open_sell = open_sell + l2_op.d_open_sell;
      end
      open = SUM_W'(base_account.open) + l1_addend[ahead].open;
      cand_nxt[ahead].open = open;
      cand_nxt[ahead].filled = SUM_W'(base_account.filled) + l1_addend[ahead].filled;
      cand_nxt[ahead].gross = SUM_W'(base_account.gross) + l1_addend[ahead].gross;
      cand_nxt[ahead].open_sum = SUM_W'(base_account.open) + l1_addend[ahead].open_sum;
      cand_nxt[ahead].gross_sum = SUM_W'(base_account.gross) + l1_addend[ahead].gross_sum;
      cand_nxt[ahead].new_open = SUM_W'(base_account.open) + l1_addend[ahead].new_open;
      cand_nxt[ahead].new_filled = l1_op.clear_filled ? '0 :
          SUM_W'(base_account.filled) + l1_addend[ahead].new_filled;
      // Clearing the filled part leaves gross equal to the open notional
      cand_nxt[ahead].new_gross = l1_op.clear_filled ? open :
          SUM_W'(base_account.gross) + l1_addend[ahead].new_gross;
      cand_nxt[ahead].net = net;
      cand_nxt[ahead].open_buy = open_buy;
      cand_nxt[ahead].open_sell = open_sell;
      cand_nxt[ahead].position_sum = l1_op.buy ? net + open_buy + QSUM_W'(l1_op.qty) :
                                                 open_sell + QSUM_W'(l1_op.qty) - net;
      cand_nxt[ahead].new_net = net + l1_op.d_net;
      cand_nxt[ahead].new_open_buy = open_buy + l1_op.d_open_buy;
      cand_nxt[ahead].new_open_sell = open_sell + l1_op.d_open_sell;
    end
  end

  // L2: the op ahead has decided
  candidate_t chosen;

  assign chosen = (w_r.valid && w_commit_r) ? l2_cand[1] : l2_cand[0];

  // Limits written since the read: the write of the cycle after it was
  // taken at L1, and the op ahead may write one now
  logic [NOTIONAL_W-1:0] open_limit;
  logic [NOTIONAL_W-1:0] gross_limit;

  always_comb begin
    open_limit  = l2_open_limit;
    gross_limit = l2_gross_limit;
    if (i_limit_we && i_limit_account == l2_op.account) begin
      {gross_limit, open_limit} = i_limit_data;
    end
  end

  assign o_open_ok = chosen.open_sum <= $signed(SUM_W'(open_limit));
  assign o_gross_ok = chosen.gross_sum <= $signed(SUM_W'(gross_limit));
  assign o_position_ok = chosen.position_sum <= $signed(QSUM_W'(l2_op.position_limit));
  assign o_open = EXPOSURE_W'(chosen.open);
  assign o_gross = EXPOSURE_W'(chosen.gross);
  assign o_net = QUANTITY_W'(chosen.net);
  assign o_open_buy = QUANTITY_W'(chosen.open_buy);
  assign o_open_sell = QUANTITY_W'(chosen.open_sell);
  assign o_open_limit = open_limit;
  assign o_gross_limit = gross_limit;

  always_comb begin
    final_nxt.valid = l2_op.valid;
    final_nxt.touch = l2_op.touch;
    final_nxt.account = l2_op.account;
    final_nxt.instrument = l2_op.instrument;
    if (i_commit) begin
      final_nxt.account_state.open = EXPOSURE_W'(chosen.new_open);
      final_nxt.account_state.filled = EXPOSURE_W'(chosen.new_filled);
      final_nxt.account_state.gross = EXPOSURE_W'(chosen.new_gross);
      final_nxt.instr_state.net = QUANTITY_W'(chosen.new_net);
      final_nxt.instr_state.open_buy = QUANTITY_W'(chosen.new_open_buy);
      final_nxt.instr_state.open_sell = QUANTITY_W'(chosen.new_open_sell);
    end else begin
      final_nxt.account_state.open = EXPOSURE_W'(chosen.open);
      final_nxt.account_state.filled = EXPOSURE_W'(chosen.filled);
      final_nxt.account_state.gross = EXPOSURE_W'(chosen.gross);
      final_nxt.instr_state.net = QUANTITY_W'(chosen.net);
      final_nxt.instr_state.open_buy = QUANTITY_W'(chosen.open_buy);
      final_nxt.instr_state.open_sell = QUANTITY_W'(chosen.open_sell);
    end
  end

  // Stage registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      l1_op <= '0;
      l2_op <= '0;
      l2_cand <= '0;
      l2_open_limit <= '0;
      l2_gross_limit <= '0;
      w_r <= '0;
      w1_r <= '0;
      w_commit_r <= 1'b0;
    end else begin
      l1_op <= l0_op;
      l2_op <= l1_op;
      l2_cand <= cand_nxt;
      {l2_gross_limit, l2_open_limit} <= l1_limit;
      w_r <= final_nxt;
      w_commit_r <= i_commit && l2_op.valid;
      w1_r <= w_r;
    end
  end

  // The check operands and the op ahead's account change are used a stage earlier
  logic unused_operands;

  assign unused_operands = ^{l2_op.notional, l2_op.qty, l2_op.buy, l2_op.d_open, l2_op.d_filled,
                             l2_op.d_gross, l2_op.clear_filled, w1_r.valid, w1_r.touch,
                             w1_r.account, w1_r.instrument};

`ifndef SYNTHESIS
  // Exposure never goes below zero
  a_open_not_negative :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (l2_op.valid && l2_op.touch && i_commit) |-> (chosen.new_open >= 0))
  else $error("alb_exposure: open notional below zero");
  a_open_qty_not_negative :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (l2_op.valid && l2_op.touch && i_commit) |->
      (chosen.new_open_buy >= 0 && chosen.new_open_sell >= 0))
  else $error("alb_exposure: open quantity below zero");
  // Forwarding carries an op's own change, never a clear, so nothing may
  // follow a gross clear directly
  a_clear_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (l1_op.valid && l1_op.clear_filled) |-> !i_valid)
  else $error("alb_exposure: op directly behind a gross clear");
`endif

endmodule
