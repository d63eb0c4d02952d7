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
    localparam int unsigned QSUM_W = POSITION_W + 5,
    localparam int unsigned SLICE_W = 32,
    localparam int unsigned SUM_SLICES = (SUM_W + SLICE_W - 1) / SLICE_W,
    localparam int unsigned QSUM_SLICES = (QSUM_W + SLICE_W - 1) / SLICE_W,
    localparam int unsigned PART_W = 34,
    localparam int unsigned PARTS = (SUM_W + PART_W - 1) / PART_W,
    localparam int unsigned LOW_W = SUM_W - (PARTS - 1) * PART_W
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

  // What a candidate adds to the state it reads: our change, and for the
  // second candidate that of the op ahead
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
    logic signed [QSUM_W-1:0] position;
    logic signed [QSUM_W-1:0] new_net;
    logic signed [QSUM_W-1:0] new_open_buy;
    logic signed [QSUM_W-1:0] new_open_sell;
  } addend_t;

  // A wide sum in parts with their carries out, the upper parts with and
  // without a carry in
  typedef struct packed {
    logic [PARTS-1:1][PART_W:0] sum_carry;
    logic [PARTS-1:1][PART_W:0] sum;
    logic [LOW_W:0] low;
  } split_sum_t;

  // Sums of our change and that of the op ahead, formed at L0
  typedef struct packed {
    split_sum_t               open_sum;
    split_sum_t               gross_sum;
    split_sum_t               new_open;
    split_sum_t               new_filled;
    split_sum_t               new_gross;
    logic signed [QSUM_W-1:0] position;
    logic signed [QSUM_W-1:0] new_net;
    logic signed [QSUM_W-1:0] new_open_buy;
    logic signed [QSUM_W-1:0] new_open_sell;
  } ahead_sum_t;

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
    // Position of each side that this op leaves to the op behind it
    logic signed [QSUM_W-1:0] held_buy;
    logic signed [QSUM_W-1:0] held_sell;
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
    l0_op.held_buy = i_d_net + i_d_open_buy;
    l0_op.held_sell = i_d_open_sell - i_d_net;
  end

  // Picks one of two words slice by slice, each slice under its own copy of
  // the select
  function automatic logic [SUM_W-1:0] pick(input logic [SUM_SLICES-1:0] select,
                                            input logic [SUM_W-1:0] when_set,
                                            input logic [SUM_W-1:0] otherwise);
    for (int index = 0; index < SUM_W; index++) begin
      pick[index] = select[index/SLICE_W] ? when_set[index] : otherwise[index];
    end
  endfunction

  // The 133-bit sums are formed at L0 like a carry-select adder, in parts of
  // 34 bits that are added with and without a carry in, and the carries pick
  // the parts at L1 on the early operand. Synthesis builds adders as slow as
  // the cycle allows, and a whole 133-bit sum built that way missed the cycle
  // once layout buffers were counted, while a 34-bit ripple chain fits.
  function automatic split_sum_t split_add(input logic [SUM_W-1:0] a,
                                           input logic [SUM_W-1:0] b);
    split_add.low = {1'b0, a[LOW_W-1:0]} + {1'b0, b[LOW_W-1:0]};
    for (int part = 1; part < PARTS; part++) begin
      split_add.sum[part] = {1'b0, a[LOW_W+(part-1)*PART_W+:PART_W]} +
          {1'b0, b[LOW_W+(part-1)*PART_W+:PART_W]};
      split_add.sum_carry[part] = {1'b0, a[LOW_W+(part-1)*PART_W+:PART_W]} +
          {1'b0, b[LOW_W+(part-1)*PART_W+:PART_W]} + 1'b1;
    end
  endfunction

  function automatic logic [SUM_W-1:0] join_sum(input split_sum_t sum);
    logic carry;
    {carry, join_sum[LOW_W-1:0]} = sum.low;
    for (int part = 1; part < PARTS; part++) begin
      {carry, join_sum[LOW_W+(part-1)*PART_W+:PART_W]} =
          carry ? sum.sum_carry[part] : sum.sum[part];
    end
  endfunction

  // L0: the op ahead (now at L1) plus ours. The sums are formed whether or not
  // it touches our entry, and the address match only picks them at L1, where
  // the state read from the RAM is the late operand. That keeps the match and
  // its fan-out off the adders.
  localparam int unsigned ACCOUNT_FIELDS = 8;
  localparam int unsigned INSTR_FIELDS = 7;
  localparam int unsigned STATE_FIELDS = 3;

  ahead_sum_t ahead_sum_nxt;
  ahead_sum_t l1_ahead_sum;

  always_comb begin
    ahead_sum_nxt.open_sum = split_add(l1_op.d_open, SUM_W'(l0_op.notional));
    ahead_sum_nxt.gross_sum = split_add(l1_op.d_gross, SUM_W'(l0_op.notional));
    ahead_sum_nxt.new_open = split_add(l1_op.d_open, l0_op.d_open);
    ahead_sum_nxt.new_filled = split_add(l1_op.d_filled, l0_op.d_filled);
    ahead_sum_nxt.new_gross = split_add(l1_op.d_gross, l0_op.d_gross);
    ahead_sum_nxt.position = (l0_op.buy ? l1_op.held_buy : l1_op.held_sell) +
        QSUM_W'(l0_op.qty);
    ahead_sum_nxt.new_net = l1_op.d_net + l0_op.d_net;
    ahead_sum_nxt.new_open_buy = l1_op.d_open_buy + l0_op.d_open_buy;
    ahead_sum_nxt.new_open_sell = l1_op.d_open_sell + l0_op.d_open_sell;
  end

  // Address matches, one copy of each for every slice that it steers. The
  // copies carry keep, so that synthesis does not join them into one
  // register with a fan-out of a thousand.
  logic ahead_account;
  logic ahead_instr;
  logic [1:0] forward_account;  // w, w1
  logic [1:0] forward_instr;
  (* keep *) logic [ACCOUNT_FIELDS-1:0][SUM_SLICES-1:0] ahead_account_r;
  (* keep *) logic [INSTR_FIELDS-1:0][QSUM_SLICES-1:0] ahead_instr_r;
  (* keep *) logic [1:0][STATE_FIELDS-1:0][SUM_SLICES-1:0] forward_account_r;
  (* keep *) logic [1:0][STATE_FIELDS-1:0][QSUM_SLICES-1:0] forward_instr_r;

  assign ahead_account = l1_op.valid && l1_op.touch && l1_op.account == l0_op.account;
  assign ahead_instr = l1_op.valid && l1_op.touch && l1_op.instrument == l0_op.instrument;
  assign forward_account[0] = l2_op.valid && l2_op.touch && l2_op.account == l0_op.account;
  assign forward_account[1] = w_r.valid && w_r.touch && w_r.account == l0_op.account;
  assign forward_instr[0] = l2_op.valid && l2_op.touch && l2_op.instrument == l0_op.instrument;
  assign forward_instr[1] = w_r.valid && w_r.touch && w_r.instrument == l0_op.instrument;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      l1_ahead_sum <= '0;
      ahead_account_r <= '0;
      ahead_instr_r <= '0;
      forward_account_r <= '0;
      forward_instr_r <= '0;
    end else begin
      l1_ahead_sum <= ahead_sum_nxt;
      ahead_account_r <= {(ACCOUNT_FIELDS * SUM_SLICES) {ahead_account}};
      ahead_instr_r <= {(INSTR_FIELDS * QSUM_SLICES) {ahead_instr}};
      for (int older = 0; older < 2; older++) begin
        forward_account_r[older] <= {(STATE_FIELDS * SUM_SLICES) {forward_account[older]}};
        forward_instr_r[older]   <= {(STATE_FIELDS * QSUM_SLICES) {forward_instr[older]}};
      end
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

  // L1: forward the decided ops; the newer one wins
  typedef logic [STATE_FIELDS-1:0][EXPOSURE_W-1:0] account_words_t;
  typedef logic [STATE_FIELDS-1:0][QUANTITY_W-1:0] instr_words_t;

  account_words_t w_account;
  account_words_t w1_account;
  account_words_t ram_account;
  account_words_t base_account_words;
  instr_words_t   w_instr;
  instr_words_t   w1_instr;
  instr_words_t   ram_instr;
  instr_words_t   base_instr_words;
  account_state_t base_account;
  instr_state_t   base_instr;

  assign w_account = account_words_t'(w_r.account_state);
  assign w1_account = account_words_t'(w1_r.account_state);
  assign ram_account = account_words_t'(account_q);
  assign w_instr = instr_words_t'(w_r.instr_state);
  assign w1_instr = instr_words_t'(w1_r.instr_state);
  assign ram_instr = instr_words_t'(instr_q);

  always_comb begin
    for (int field = 0; field < STATE_FIELDS; field++) begin
      base_account_words[field] = EXPOSURE_W'(pick(
        forward_account_r[0][field],
        SUM_W'(w_account[field]),
        pick(
          forward_account_r[1][field], SUM_W'(w1_account[field]), SUM_W'(ram_account[field]))
      ));
      base_instr_words[field] = QUANTITY_W'(pick(
        SUM_SLICES'(forward_instr_r[0][field]),
        SUM_W'(w_instr[field]),
        pick(
          SUM_SLICES'(forward_instr_r[1][field]), SUM_W'(w1_instr[field]), SUM_W'(ram_instr[field]))
      ));
    end
  end

  assign base_account = account_state_t'(base_account_words);
  assign base_instr   = instr_state_t'(base_instr_words);

  // What each candidate adds: ours alone, and for the second the sums with
  // the op ahead (now at L2) where it touches our entry
  addend_t [1:0] addend;

  always_comb begin
    addend[0] = '0;
    addend[0].open_sum = SUM_W'(l1_op.notional);
    addend[0].gross_sum = SUM_W'(l1_op.notional);
    addend[0].new_open = l1_op.d_open;
    addend[0].new_filled = l1_op.d_filled;
    addend[0].new_gross = l1_op.d_gross;
    addend[0].position = QSUM_W'(l1_op.qty);
    addend[0].new_net = l1_op.d_net;
    addend[0].new_open_buy = l1_op.d_open_buy;
    addend[0].new_open_sell = l1_op.d_open_sell;

    addend[1].open = pick(ahead_account_r[0], l2_op.d_open, '0);
    addend[1].filled = pick(ahead_account_r[1], l2_op.d_filled, '0);
    addend[1].gross = pick(ahead_account_r[2], l2_op.d_gross, '0);
    addend[1].open_sum =
        pick(ahead_account_r[3], join_sum(l1_ahead_sum.open_sum), addend[0].open_sum);
    addend[1].gross_sum =
        pick(ahead_account_r[4], join_sum(l1_ahead_sum.gross_sum), addend[0].gross_sum);
    addend[1].new_open =
        pick(ahead_account_r[5], join_sum(l1_ahead_sum.new_open), addend[0].new_open);
    addend[1].new_filled =
        pick(ahead_account_r[6], join_sum(l1_ahead_sum.new_filled), addend[0].new_filled);
    addend[1].new_gross =
        pick(ahead_account_r[7], join_sum(l1_ahead_sum.new_gross), addend[0].new_gross);
    addend[1].net = QSUM_W'(pick(SUM_SLICES'(ahead_instr_r[0]), SUM_W'(l2_op.d_net), '0));
    addend[1].open_buy = QSUM_W'(pick(SUM_SLICES'(ahead_instr_r[1]), SUM_W'(l2_op.d_open_buy), '0));
    addend[1].open_sell =
        QSUM_W'(pick(SUM_SLICES'(ahead_instr_r[2]), SUM_W'(l2_op.d_open_sell), '0));
    addend[1].position = QSUM_W'(pick(SUM_SLICES'(ahead_instr_r[3]), SUM_W'(l1_ahead_sum.position),
                                      SUM_W'(addend[0].position)));
    addend[1].new_net = QSUM_W'(pick(SUM_SLICES'(ahead_instr_r[4]), SUM_W'(l1_ahead_sum.new_net),
                                     SUM_W'(addend[0].new_net)));
    addend[1].new_open_buy = QSUM_W'(pick(
      SUM_SLICES'(ahead_instr_r[5]),
      SUM_W'(l1_ahead_sum.new_open_buy),
      SUM_W'(addend[0].new_open_buy)
    ));
    addend[1].new_open_sell = QSUM_W'(pick(
      SUM_SLICES'(ahead_instr_r[6]),
      SUM_W'(l1_ahead_sum.new_open_sell),
      SUM_W'(addend[0].new_open_sell)
    ));
  end

  // Both candidates, one add each after the RAM read
  candidate_t [1:0] cand_nxt;

  always_comb begin
    for (int ahead = 0; ahead < 2; ahead++) begin
      logic signed [ SUM_W-1:0] open;
      logic signed [ SUM_W-1:0] filled;
      logic signed [ SUM_W-1:0] gross;
      logic signed [QSUM_W-1:0] net;
      logic signed [QSUM_W-1:0] open_buy;
      logic signed [QSUM_W-1:0] open_sell;
      open = SUM_W'(base_account.open);
      filled = SUM_W'(base_account.filled);
      gross = SUM_W'(base_account.gross);
      net = QSUM_W'(base_instr.net);
      open_buy = QSUM_W'(base_instr.open_buy);
      open_sell = QSUM_W'(base_instr.open_sell);
      cand_nxt[ahead].open = open + addend[ahead].open;
      cand_nxt[ahead].filled = filled + addend[ahead].filled;
      cand_nxt[ahead].gross = gross + addend[ahead].gross;
      cand_nxt[ahead].open_sum = open + addend[ahead].open_sum;
      cand_nxt[ahead].gross_sum = gross + addend[ahead].gross_sum;
      cand_nxt[ahead].new_open = open + addend[ahead].new_open;
      cand_nxt[ahead].new_filled = l1_op.clear_filled ? '0 : filled + addend[ahead].new_filled;
      // Clearing the filled part leaves gross equal to the open notional
      cand_nxt[ahead].new_gross = l1_op.clear_filled ? cand_nxt[ahead].open :
          gross + addend[ahead].new_gross;
      cand_nxt[ahead].net = net + addend[ahead].net;
      cand_nxt[ahead].open_buy = open_buy + addend[ahead].open_buy;
      cand_nxt[ahead].open_sell = open_sell + addend[ahead].open_sell;
      cand_nxt[ahead].position_sum = l1_op.buy ? net + open_buy + addend[ahead].position :
                                                 open_sell - net + addend[ahead].position;
      cand_nxt[ahead].new_net = net + addend[ahead].new_net;
      cand_nxt[ahead].new_open_buy = open_buy + addend[ahead].new_open_buy;
      cand_nxt[ahead].new_open_sell = open_sell + addend[ahead].new_open_sell;
    end
  end

  // L2: the op ahead has decided
  candidate_t chosen;
  logic ahead_committed;

  assign ahead_committed = w_r.valid && w_commit_r;
  assign chosen = ahead_committed ? l2_cand[1] : l2_cand[0];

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

  // Both candidates are checked, and only the results are picked, so the
  // compares do not wait for the pick of the wide sums
  logic [1:0] open_ok;
  logic [1:0] gross_ok;
  logic [1:0] position_ok;

  always_comb begin
    for (int ahead = 0; ahead < 2; ahead++) begin
      open_ok[ahead] = l2_cand[ahead].open_sum <= $signed(SUM_W'(open_limit));
      gross_ok[ahead] = l2_cand[ahead].gross_sum <= $signed(SUM_W'(gross_limit));
      position_ok[ahead] = l2_cand[ahead].position_sum <= $signed(QSUM_W'(l2_op.position_limit));
    end
  end

  assign o_open_ok = open_ok[ahead_committed];
  assign o_gross_ok = gross_ok[ahead_committed];
  assign o_position_ok = position_ok[ahead_committed];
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

  // The check operands and our own change are used a stage earlier
  logic unused_operands;

  assign unused_operands = ^{l2_op.notional, l2_op.qty, l2_op.buy, l2_op.clear_filled,
                             l2_op.held_buy, l2_op.held_sell,
                             w1_r.valid, w1_r.touch, w1_r.account, w1_r.instrument,
                             chosen.open_sum, chosen.gross_sum, chosen.position_sum};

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
  // Every copy of a match holds the same value
  a_copies_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ahead_account_r == {(ACCOUNT_FIELDS * SUM_SLICES) {ahead_account_r[0][0]}}
    && ahead_instr_r == {(INSTR_FIELDS * QSUM_SLICES) {ahead_instr_r[0][0]}}
    && forward_account_r[0] == {(STATE_FIELDS * SUM_SLICES) {forward_account_r[0][0][0]}}
    && forward_account_r[1] == {(STATE_FIELDS * SUM_SLICES) {forward_account_r[1][0][0]}}
    && forward_instr_r[0] == {(STATE_FIELDS * QSUM_SLICES) {forward_instr_r[0][0][0]}}
    && forward_instr_r[1] == {(STATE_FIELDS * QSUM_SLICES) {forward_instr_r[1][0][0]}})
  else $error("alb_exposure: copies of an address match differ");
`endif

endmodule
