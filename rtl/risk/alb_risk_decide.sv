// Decision stage of the risk engine: the sequence check, the checks of D
// and G in reason order, the outcomes of abandoned messages and the answers
// of host commands, for the op at L2. It also says what the op writes to the
// session state in the same cycle.
module alb_risk_decide
  import alb_ptr_pkg::*;
#(
    parameter int unsigned SESSIONS = 64,
    parameter int unsigned INSTRUMENTS = 4096,
    localparam int unsigned EXPOSURE_W = NOTIONAL_W + 2,
    localparam int unsigned QUANTITY_W = POSITION_W + 2
) (
    // The op at L2 and what forwarding resolved for it
    input risk_op_t                           i_op,
    input logic      [1:0]                    i_present,
    input logic      [1:0][ORDER_INDEX_W-1:0] i_index,
    input host_cmd_t                          i_cmd,

    // Session state
    input logic [SEQ_W-1:0] i_expected,
    input logic [SEQ_W-1:0] i_expected_client,
    input logic [SEQ_W-1:0] i_expected_exchange,
    input logic             i_stopped,
    input logic [     31:0] i_tokens,
    input logic [     15:0] i_token_rate,
    input logic [     15:0] i_token_depth,

    // Exposure
    input logic                         i_open_ok,
    input logic                         i_gross_ok,
    input logic                         i_position_ok,
    input logic        [EXPOSURE_W-1:0] i_open,
    input logic        [EXPOSURE_W-1:0] i_gross,
    input logic signed [QUANTITY_W-1:0] i_net,
    input logic        [QUANTITY_W-1:0] i_open_buy,
    input logic        [QUANTITY_W-1:0] i_open_sell,
    input logic        [NOTIONAL_W-1:0] i_open_limit,
    input logic        [NOTIONAL_W-1:0] i_gross_limit,

    input logic i_free_avail_next,

    // Decision and state writes
    output risk_decision_t             o_out,
    output logic                       o_commit,
    output logic                       o_seq_write,
    output logic           [SEQ_W-1:0] o_seq_value,
    output logic                       o_stop,
    output logic                       o_take_token,
    output logic                       o_session_write
);

  localparam logic [31:0] ONE_TOKEN = 32'h0001_0000;

  logic session_ok;

  assign session_ok = (32'(i_cmd.index) < SESSIONS);

  function automatic logic [COUNTERS-1:0] counter_bit(input counter_e counter);
    return COUNTERS'(1) << counter;
  endfunction

  function automatic logic is_session_msg(input msg_type_e msg_type);
    return msg_type inside {MT_LOGON, MT_RESEND, MT_SEQ_RESET, MT_LOGOUT};
  endfunction

  // MsgTypes 0, 1, 2, 3, 4, 5 and A
  function automatic logic is_session_level(input msg_type_e msg_type);
    return msg_type inside {MT_HEARTBEAT, MT_TEST_REQUEST, MT_RESEND, MT_SESSION_REJ,
                            MT_SEQ_RESET, MT_LOGOUT, MT_LOGON};
  endfunction

  always_comb begin
    logic dg;
    logic replace;
    logic price_needed;
    logic malformed;
    reason_e reason;
    logic seq_pass;
    action_e action;
    admin_cause_e cause;

    o_out = '0;
    o_out.valid = i_op.valid;
    price_needed = 1'b0;
    malformed = 1'b0;
    o_out.dir = i_op.dir;
    o_commit = 1'b0;
    o_seq_write = 1'b0;
    o_seq_value = '0;
    o_stop = 1'b0;
    o_take_token = 1'b0;
    o_session_write = 1'b0;
    action = ACT_FORWARD;
    cause = ADM_SESSION_MSG;
    seq_pass = 1'b0;
    reason = RSN_NONE;

    dg = !i_op.host && i_op.dir == DIR_CLIENT && i_op.msg_type inside {MT_NEW_ORDER, MT_REPLACE};
    replace = i_op.msg_type == MT_REPLACE;

    if (i_op.valid && !i_op.host) begin
      // Sequence check first; only a SequenceReset in reset mode skips it
      if (i_op.msg_type == MT_SEQ_RESET && !i_op.gap_fill) begin
        seq_pass = 1'b1;
        if (i_op.num.new_seq_ok) begin
          o_seq_write = 1'b1;
          o_seq_value = i_op.num.new_seq;
        end
      end else if (i_op.num.seq_ok && i_op.num.seq == i_expected) begin
        seq_pass = 1'b1;
        o_seq_write = 1'b1;
        o_seq_value = i_expected + 1'b1;
        // A gap fill moves on to its 36 only when 36 is above its own 34, as
        // FIX requires. Otherwise it consumes one number, and the host sees
        // it on the admin queue with the session stopped.
        if (i_op.msg_type == MT_SEQ_RESET && i_op.num.new_seq_ok &&
            i_op.num.new_seq > i_op.num.seq) begin
          o_seq_value = i_op.num.new_seq;
        end
      end else if (i_op.num.seq_ok && i_op.num.seq < i_expected && i_op.poss_dup) begin
        action = ACT_DISCARD;
        o_out.cnt |= counter_bit((i_op.dir == DIR_CLIENT) ? CNT_C_POSS_DUP : CNT_X_POSS_DUP);
      end else begin
        action = ACT_ADMIN;
        cause  = i_op.overflow ? ADM_ABANDONED : ADM_SEQ_GAP;
        o_stop = 1'b1;
        o_out.cnt |= counter_bit((i_op.dir == DIR_CLIENT) ? CNT_C_SEQ_GAP : CNT_X_SEQ_GAP);
      end

      // Abandoned messages: a client application message is rejected and
      // keeps its number, anything else only leaves an admin record
      if (i_op.overflow) begin
        o_out.cnt |= counter_bit((i_op.dir == DIR_CLIENT) ? CNT_C_OVERFLOW : CNT_X_OVERFLOW);
        if (seq_pass) begin
          seq_pass = 1'b0;
          if (i_op.dir == DIR_CLIENT && !is_session_level(i_op.msg_type)) begin
            reason = RSN_OVERFLOW;
            o_out.reject = 1'b1;
            o_out.kind = (i_op.msg_type == MT_NEW_ORDER) ? REJ_EXEC_REPORT :
                (i_op.msg_type inside {MT_REPLACE, MT_CANCEL}) ? REJ_CANCEL_REJ : REJ_BUSINESS_REJ;
          end else begin
            action = ACT_ADMIN;
            cause = ADM_ABANDONED;
            o_stop = 1'b1;
            o_seq_write = 1'b0;
          end
        end
      end

      if (seq_pass) begin
        if (is_session_msg(i_op.msg_type)) begin
          action = ACT_ADMIN;
          cause  = ADM_SESSION_MSG;
          o_stop = 1'b1;
        end else if (i_op.dir == DIR_EXCHANGE) begin
          if (i_op.msg_type inside {MT_SESSION_REJ, MT_BUSINESS_REJ} || i_op.ref_end) begin
            action = ACT_FORWARD_ADMIN;
            cause  = ADM_EXCH_REJECT;
          end
          o_commit = i_op.touch;
          if (i_op.report_unknown) o_out.cnt |= counter_bit(CNT_X_UNKNOWN_ORDER);
          if (i_op.report_malformed) o_out.cnt |= counter_bit(CNT_MALFORMED_REPORT);
        end else if (dg) begin
          price_needed = (i_op.ord_type == "2");
          malformed = i_op.malformed || !i_op.num.qty_status.present || i_op.num.qty_status.bad ||
              (price_needed && (!i_op.num.price_status.present || i_op.num.price_status.bad));
          if (i_stopped) reason = RSN_SESSION_STOPPED;
          else if (i_op.session_kill) reason = RSN_SESSION_KILL;
          else if (i_op.account_kill) reason = RSN_ACCOUNT_KILL;
          else if (malformed) reason = RSN_MALFORMED;
          else if (i_op.ord_type != "2") reason = RSN_ORD_TYPE;
          else if (!replace && !i_op.instr_found) reason = RSN_UNKNOWN_SYMBOL;
          else if (!replace && !i_op.account_found) reason = RSN_UNKNOWN_ACCOUNT;
          else if (i_present[0]) reason = RSN_DUP_CL_ORD_ID;
          else if (replace && !i_present[1]) reason = RSN_UNKNOWN_TARGET;
          else if (i_op.num.price_status.off_scale || !i_op.tick_ok) reason = RSN_OFF_TICK;
          else if (i_op.num.qty_status.off_scale || !i_op.lot_ok) reason = RSN_OFF_LOT;
          else if (i_op.num.qty > i_op.max_qty) reason = RSN_MAX_QTY;
          else if (!i_op.collar_ok) reason = RSN_COLLAR;
          else if (!i_position_ok) reason = RSN_POSITION;
          else if (!i_open_ok) reason = RSN_OPEN_NOTIONAL;
          else if (!i_gross_ok) reason = RSN_GROSS_NOTIONAL;
          else if (i_op.no_slot || !i_free_avail_next) reason = RSN_TABLE_FULL;
          else if (i_token_depth != '0 && i_tokens < ONE_TOKEN) reason = RSN_THROTTLE;
          if (reason == RSN_NONE) begin
            o_commit = 1'b1;
            o_out.commit_insert = 1'b1;
            o_take_token = (i_token_depth != '0);
          end else begin
            o_out.reject = 1'b1;
            o_out.kind   = replace ? REJ_CANCEL_REJ : REJ_EXEC_REPORT;
          end
        end else if (i_op.msg_type == MT_CANCEL) begin
          if (i_stopped) reason = RSN_SESSION_STOPPED;
          else if (i_op.malformed) reason = RSN_MALFORMED;
          if (reason != RSN_NONE) begin
            o_out.reject = 1'b1;
            o_out.kind   = REJ_CANCEL_REJ;
          end
        end else if (!(i_op.msg_type inside {MT_HEARTBEAT, MT_TEST_REQUEST, MT_SESSION_REJ,
                                            MT_STATUS_REQ})) begin
          reason = RSN_UNSUPPORTED_MSG;
          o_out.reject = 1'b1;
          o_out.kind = REJ_BUSINESS_REJ;
        end
      end

      if (o_out.reject) begin
        action = ACT_DISCARD;
        o_out.cnt |= counter_bit(CNT_C_REJECTED);
        o_out.cnt |= counter_bit(counter_e'(CNT_REASON_BASE + 7'(reason)));
        if (reason == RSN_TABLE_FULL) o_out.cnt |= counter_bit(CNT_TABLE_FULL);
      end
      if (action inside {ACT_ADMIN, ACT_FORWARD_ADMIN}) begin
        o_out.cnt |= counter_bit((i_op.dir == DIR_CLIENT) ? CNT_C_ADMIN : CNT_X_ADMIN);
      end
      if (action inside {ACT_FORWARD, ACT_FORWARD_ADMIN}) begin
        o_out.cnt |= counter_bit((i_op.dir == DIR_CLIENT) ? CNT_C_FORWARDED : CNT_X_FORWARDED);
      end
      o_out.cnt |= counter_bit((i_op.dir == DIR_CLIENT) ? CNT_C_MESSAGES : CNT_X_MESSAGES);
      o_out.dec_valid = 1'b1;
      o_out.dec.session = i_op.session;
      o_out.dec.action = action;
      o_out.dec.cause = cause;
      o_out.reason = reason;
      o_out.ref_seq = i_op.num.seq;
      o_out.seq_ok = i_op.num.seq_ok;
      o_out.credit_return = i_op.credit && !o_out.reject;
    end

    // Host commands that run through the pipeline
    if (i_op.valid && i_op.host) begin
      o_out.rsp_valid  = 1'b1;
      o_out.rsp.status = CST_OK;
      case (i_op.cmd)
        CMD_ACCOUNT_WRITE: begin
          if (i_cmd.index >= CMD_INDEX_W'(ACCOUNTS)) o_out.rsp.status = CST_REFUSED;
          else o_out.limit_we = 1'b1;
        end
        CMD_ACCOUNT_READ: begin
          if (i_cmd.index >= CMD_INDEX_W'(ACCOUNTS)) begin
            o_out.rsp.status = CST_REFUSED;
          end else begin
            o_out.rsp.data[0+:NOTIONAL_W]   = i_open_limit;
            o_out.rsp.data[128+:NOTIONAL_W] = i_gross_limit;
            o_out.rsp.data[256+:NOTIONAL_W] = NOTIONAL_W'(i_open);
            o_out.rsp.data[384+:NOTIONAL_W] = NOTIONAL_W'(i_gross);
          end
        end
        CMD_GROSS_CLEAR: begin
          if (i_cmd.index >= CMD_INDEX_W'(ACCOUNTS)) o_out.rsp.status = CST_REFUSED;
          else o_commit = 1'b1;
        end
        CMD_POSITION_READ: begin
          if (i_cmd.index >= CMD_INDEX_W'(INSTRUMENTS)) begin
            o_out.rsp.status = CST_REFUSED;
          end else begin
            o_out.rsp.data[0+:64]   = 64'(i_net);
            o_out.rsp.data[64+:64]  = 64'(i_open_buy);
            o_out.rsp.data[128+:64] = 64'(i_open_sell);
          end
        end
        CMD_ORDER_INSERT: begin
          if (!session_ok || !i_op.instr_found || !i_op.account_found) begin
            o_out.rsp.status = CST_REFUSED;
          end else if (i_present[0]) begin
            o_out.rsp.status = CST_EXISTS;
          end else if (i_op.no_slot || !i_free_avail_next) begin
            o_out.rsp.status = CST_REFUSED;
            o_out.cnt |= counter_bit(CNT_TABLE_FULL);
          end else begin
            o_commit = 1'b1;
            o_out.commit_insert = 1'b1;
          end
        end
        CMD_ORDER_READ: begin
          if (!session_ok) begin
            o_out.rsp.status = CST_REFUSED;
          end else if (!i_op.ord.found) begin
            o_out.rsp.status = CST_NOT_FOUND;
          end else begin
            o_out.rsp.data[160+:32] = 32'(i_op.entry_ord.account);
            o_out.rsp.data[192+:32] = 32'(i_op.entry_ord.instrument);
            o_out.rsp.data[224+:8] = i_op.entry_ord.side;
            o_out.rsp.data[232] = i_op.entry_ord.pending;
            o_out.rsp.data[256+:PRICE_W] = i_op.entry_ord.price;
            o_out.rsp.data[320+:QTY_W] = i_op.entry_ord.open_qty;
            o_out.rsp.data[384+:32] = 32'(i_op.ord.attr.order_index);
          end
        end
        CMD_ORDER_END: begin
          if (!session_ok) o_out.rsp.status = CST_REFUSED;
          else if (!i_op.ord.found) o_out.rsp.status = CST_NOT_FOUND;
          else o_commit = 1'b1;
        end
        CMD_SESSION_WRITE: begin
          if (!session_ok) o_out.rsp.status = CST_REFUSED;
          else o_session_write = 1'b1;
        end
        CMD_SESSION_READ: begin
          if (!session_ok) begin
            o_out.rsp.status = CST_REFUSED;
          end else begin
            o_out.rsp.data[32+:32]  = i_expected_client;
            o_out.rsp.data[64+:32]  = i_expected_exchange;
            o_out.rsp.data[96+:16]  = i_token_rate;
            o_out.rsp.data[128+:16] = i_token_depth;
            o_out.rsp.data[160+:16] = i_tokens[31:16];
          end
        end
        // INSTR_WRITE comes here only for its answer, and shares the default
        // arm on purpose. An arm of its own moved the synthesis of the exposure
        // compares enough that the L0 to L2 layout missed setup by 33 ps.
        default: begin
          if (i_op.cmd != CMD_INSTR_WRITE || i_cmd.index >= CMD_INDEX_W'(INSTRUMENTS)) begin
            o_out.rsp.status = CST_REFUSED;
          end
        end
      endcase
    end
    o_out.apply = o_commit && i_op.touch;
    o_out.present_before = i_present[0];
    o_out.index_before = i_index[0];
  end

  // Fields that earlier stages used, and state bits above the mailbox fields
  logic unused_fields;

  assign unused_fields = ^{i_op, i_index[1], i_cmd, i_open[EXPOSURE_W-1:NOTIONAL_W],
                           i_gross[EXPOSURE_W-1:NOTIONAL_W], i_net[QUANTITY_W-1:64],
                           i_open_buy[QUANTITY_W-1:64], i_open_sell[QUANTITY_W-1:64]};

endmodule
