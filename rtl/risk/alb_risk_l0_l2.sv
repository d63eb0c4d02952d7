// Decision stages L0 to L2 of the risk engine. L0 reads the exposure of the
// op's account and instrument and selects its session's token bucket, L1
// adds the tick and lot results, and L2 reads the session state, picks the
// variant of a report and decides. Exposure, session state and the variant
// choice are forwarded from the decisions just ahead.
module alb_risk_l0_l2
  import alb_ptr_pkg::*;
#(
    parameter int unsigned SESSIONS = 64,
    parameter int unsigned INSTRUMENTS = 4096,
    parameter int unsigned RELEASE_DELAY = 14,
    parameter int unsigned STAGE_L0 = 8,
    parameter int unsigned STAGE_L1 = 9,
    parameter int unsigned STAGE_L2 = 10,
    parameter int unsigned STAGE_W = 11,
    localparam int unsigned INSTR_W = $clog2(INSTRUMENTS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Stage records from the one before L0 up to W, and the decision at W
    input risk_op_t       [STAGE_W-1:STAGE_L0-2] i_stage,
    input risk_decision_t                        i_out,

    input logic                               i_tick_multiple,
    input logic                               i_lot_multiple,
    input logic      [1:0]                    i_present,
    input logic                               i_place_found,
    input logic      [1:0][ORDER_INDEX_W-1:0] i_index,
    input host_cmd_t                          i_cmd,
    input logic                               i_free_avail_next,

    input logic               i_sweep_valid,
    input logic [INSTR_W-1:0] i_sweep_index,

    input  logic                 i_release_valid,
    input  logic [SESSION_W-1:0] i_release_session,
    output logic [ SESSIONS-1:0] o_session_stopped,

    // Records that enter L2 and W, and the decision
    output risk_op_t       o_l1,
    output risk_op_t       o_l2,
    output risk_decision_t o_out
);

  localparam int unsigned TAGS = 2 ** PIPE_TAG_W;
  localparam int unsigned EXPOSURE_W = NOTIONAL_W + 2;
  localparam int unsigned QUANTITY_W = POSITION_W + 2;

  risk_op_t w;
  risk_op_t l0;
  risk_op_t l2;

  // Variant choice of a report at L2, from the commit of the op it names
  logic [TAGS-1:0] applied_r;
  logic variant_applied;
  logic select_b;
  logic select_b_r;

  assign w  = i_stage[STAGE_W-1];
  assign l0 = i_stage[STAGE_L0-1];

  // At L2 every older op has decided. A report with two variants takes its
  // table and index changes from the slot behind when the op it waited on
  // did not commit, and its indices from the keys as resolved here, because
  // an insert in flight had none at R6.
  always_comb begin
    l2 = i_stage[STAGE_L2-1];
    if (l2.valid && l2.variant) begin
      if (select_b) begin
        l2.touch = i_stage[STAGE_L1-1].touch;
        l2.entry_write = i_stage[STAGE_L1-1].entry_write;
        l2.entry_new = i_stage[STAGE_L1-1].entry_new;
        l2.del_valid = i_stage[STAGE_L1-1].del_valid;
        l2.acting_orig = i_stage[STAGE_L1-1].acting_orig;
        l2.report_unknown = i_stage[STAGE_L1-1].report_unknown;
        l2.report_malformed = i_stage[STAGE_L1-1].report_malformed;
      end
      l2.entry_index   = i_index[l2.acting_orig];
      l2.free_index[0] = i_index[l2.acting_orig];
      l2.free_index[1] = i_index[1];
    end
  end

  always_comb begin
    o_l1 = i_stage[STAGE_L1-1];
    o_l1.tick_ok = i_tick_multiple;
    o_l1.lot_ok = i_lot_multiple;
  end

  logic exp_open_ok;
  logic exp_gross_ok;
  logic exp_position_ok;
  logic [EXPOSURE_W-1:0] exp_open;
  logic [EXPOSURE_W-1:0] exp_gross;
  logic signed [QUANTITY_W-1:0] exp_net;
  logic [QUANTITY_W-1:0] exp_open_buy;
  logic [QUANTITY_W-1:0] exp_open_sell;
  logic [NOTIONAL_W-1:0] exp_open_limit;
  logic [NOTIONAL_W-1:0] exp_gross_limit;
  logic commit;
  logic exposure_commit;

  // A report with two variants commits exposure in its own slot (A) when the
  // op it waited on committed, and otherwise in the slot behind (B)
  assign variant_applied = (i_out.valid && w.tag == i_stage[STAGE_L2-1].variant_tag) ?
      (i_out.apply || i_out.commit_insert) : applied_r[i_stage[STAGE_L2-1].variant_tag];
  assign select_b = i_stage[STAGE_L2-1].valid && i_stage[STAGE_L2-1].variant && !variant_applied;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      applied_r  <= '0;
      select_b_r <= 1'b0;
    end else begin
      if (i_out.valid) applied_r[w.tag] <= i_out.apply || i_out.commit_insert;
      select_b_r <= select_b;
    end
  end

  assign exposure_commit = l2.orig_end ? (i_out.valid && i_out.apply) :
      l2.alt_b ? (i_out.valid && i_out.apply && select_b_r) : (commit && !select_b);

  alb_exposure #(
      .INSTRUMENTS(INSTRUMENTS)
  ) u_exposure (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_sweep_valid   (i_sweep_valid),
      .i_sweep_index   (i_sweep_index),
      .i_valid         (l0.valid || l0.orig_end || l0.alt_b),
      .i_touch         (l0.touch),
      .i_account       (l0.account),
      .i_instrument    (l0.instrument[INSTR_W-1:0]),
      .i_d_open        (l0.d_open),
      .i_d_filled      (l0.d_filled),
      .i_d_gross       (l0.d_gross),
      .i_clear_filled  (l0.clear_filled),
      .i_d_net         (l0.d_net),
      .i_d_open_buy    (l0.d_open_buy),
      .i_d_open_sell   (l0.d_open_sell),
      .i_notional      (l0.notional),
      .i_qty           (l0.num.qty),
      .i_buy           (l0.buy),
      .i_position_limit(l0.position_limit),
      .o_open_ok       (exp_open_ok),
      .o_gross_ok      (exp_gross_ok),
      .o_position_ok   (exp_position_ok),
      .o_open          (exp_open),
      .o_gross         (exp_gross),
      .o_net           (exp_net),
      .o_open_buy      (exp_open_buy),
      .o_open_sell     (exp_open_sell),
      .o_open_limit    (exp_open_limit),
      .o_gross_limit   (exp_gross_limit),
      .i_commit        (exposure_commit),
      .i_limit_we      (i_out.valid && i_out.limit_we),
      .i_limit_account (i_stage[STAGE_W-1].account),
      .i_limit_data    (i_cmd.data[0+:2*NOTIONAL_W])
  );

  // Session state
  logic [SEQ_W-1:0] expected;
  logic [SEQ_W-1:0] expected_client;
  logic [SEQ_W-1:0] expected_exchange;
  logic [EPOCH_W-1:0] epoch_client;
  logic stopped;
  logic [31:0] tokens;
  logic [15:0] token_rate;
  logic [15:0] token_depth;
  logic seq_write;
  logic [SEQ_W-1:0] seq_value;
  logic stop_set;
  logic take_token;
  logic session_write;

  alb_session_state #(
      .SESSIONS     (SESSIONS),
      .RELEASE_DELAY(RELEASE_DELAY)
  ) u_session (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_select_session_valid(i_stage[STAGE_L0-2].valid),
      .i_select_session      (i_stage[STAGE_L0-2].session),
      .i_refill_valid        (l0.valid),
      .i_session             (l2.session),
      .i_dir                 (l2.dir),
      .o_expected            (expected),
      .o_expected_client     (expected_client),
      .o_expected_exchange   (expected_exchange),
      .o_epoch_client        (epoch_client),
      .o_stopped             (stopped),
      .o_tokens              (tokens),
      .o_rate                (token_rate),
      .o_depth               (token_depth),
      .i_seq_write           (seq_write),
      .i_seq_value           (seq_value),
      .i_stop                (stop_set),
      .i_take_token          (take_token),
      .i_host_write          (session_write),
      .i_host_mask           (i_cmd.data[2:0]),
      .i_host_client_seq     (i_cmd.data[32+:SEQ_W]),
      .i_host_exchange_seq   (i_cmd.data[64+:SEQ_W]),
      .i_host_rate           (i_cmd.data[96+:16]),
      .i_host_depth          (i_cmd.data[128+:16]),
      .i_release_valid       (i_release_valid),
      .i_release_session     (i_release_session),
      .o_stopped_all         (o_session_stopped)
  );

  // An insert has its place when the index found one after every older op
  risk_op_t l2_placed;

  always_comb begin
    l2_placed = l2;
    l2_placed.no_slot = !(l2.claim && i_place_found);
    if (!l2.host && l2.dir == DIR_CLIENT) l2_placed.entry_new.origin_epoch = epoch_client;
  end

  alb_risk_decide #(
      .SESSIONS   (SESSIONS),
      .INSTRUMENTS(INSTRUMENTS)
  ) u_decide (
      .i_op               (l2_placed),
      .i_present          (i_present),
      .i_index            (i_index),
      .i_cmd              (i_cmd),
      .i_expected         (expected),
      .i_expected_client  (expected_client),
      .i_expected_exchange(expected_exchange),
      .i_stopped          (stopped),
      .i_tokens           (tokens),
      .i_token_rate       (token_rate),
      .i_token_depth      (token_depth),
      .i_open_ok          (exp_open_ok),
      .i_gross_ok         (exp_gross_ok),
      .i_position_ok      (exp_position_ok),
      .i_open             (exp_open),
      .i_gross            (exp_gross),
      .i_net              (exp_net),
      .i_open_buy         (exp_open_buy),
      .i_open_sell        (exp_open_sell),
      .i_open_limit       (exp_open_limit),
      .i_gross_limit      (exp_gross_limit),
      .i_free_avail_next  (i_free_avail_next),
      .o_out              (o_out),
      .o_commit           (commit),
      .o_seq_write        (seq_write),
      .o_seq_value        (seq_value),
      .o_stop             (stop_set),
      .o_take_token       (take_token),
      .o_session_write    (session_write)
  );

  assign o_l2 = l2_placed;

  // Fields of the records ahead and of the decision at W that these stages
  // do not read
  logic unused_fields;

  assign unused_fields = ^{i_out, w, l0};

`ifndef SYNTHESIS
  a_variant_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_stage[STAGE_L2-1].valid && i_stage[STAGE_L2-1].variant) |-> i_stage[STAGE_L1-1].alt_b)
  else $error("alb_risk_l0_l2: variant B not right behind its report");
  a_select_b_variant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    select_b |-> (i_stage[STAGE_L2-1].valid && i_stage[STAGE_L2-1].variant))
  else $error("alb_risk_l0_l2: slot behind chosen for a report without two variants");
  a_decision_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_out.valid))
  else $error("alb_risk_l0_l2: decision valid unknown");
`endif

endmodule
