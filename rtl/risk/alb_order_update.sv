// What an op changes if it commits: the reservation of a new order, or the
// new state of the entry that an execution report or a host command acts on,
// with the index entries to delete and the order indices to free.
module alb_order_update
  import alb_ptr_pkg::*;
(
    input  risk_op_t                                  i_op,
    input  logic     [NOTIONAL_W-1:0]                 i_leaves_notional,
    // Fill notional at the multiplier of the entry of 11 and of 41
    input  logic     [           1:0][NOTIONAL_W-1:0] i_fill_notional,
    input  logic     [           7:0]                 i_host_side,
    output risk_op_t                                  o_op
);

  function automatic logic is_report(input logic host, input dir_e dir, input msg_type_e msg_type);
    return !host && dir == DIR_EXCHANGE && msg_type inside {MT_EXEC_REPORT, MT_CANCEL_REJ};
  endfunction


  function automatic logic quantity_ok(input num_status_t status);
    return status.present && !status.bad && !status.off_scale;
  endfunction

  always_comb begin
    risk_op_t op;
    logic report8;
    logic report9;
    logic well_formed;
    logic known;
    logic fill;
    logic ends;
    logic use_orig;
    logic end_orig;
    order_entry_t acting;
    logic [ORDER_INDEX_W-1:0] acting_index;
    logic signed [RISK_SUM_W-1:0] d_open;
    logic signed [RISK_QSUM_W-1:0] d_qty;
    logic order_like;
    logic origin_ok;

    op = i_op;
    op.touch = 1'b0;
    op.clear_filled = 1'b0;
    op.d_open = '0;
    op.d_filled = '0;
    op.d_net = '0;
    op.d_open_buy = '0;
    op.d_open_sell = '0;
    op.entry_write = 1'b0;
    op.entry_index = '0;
    op.del_valid = '0;
    op.free_index = '0;
    op.report_unknown = 1'b0;
    op.report_malformed = 1'b0;
    op.acting_orig = 1'b0;
    d_open = '0;
    d_qty = '0;
    ends = 1'b0;
    end_orig = 1'b0;

    // New order, replace or host insert: reserve N
    order_like = (!op.host && op.dir == DIR_CLIENT &&
                  op.msg_type inside {MT_NEW_ORDER, MT_REPLACE}) ||
        (op.host && op.cmd == CMD_ORDER_INSERT);
    op.entry_new.price = op.num.price;
    op.entry_new.open_qty = op.num.qty;
    op.entry_new.reservation = op.notional;
    op.entry_new.side = op.host ? i_host_side : op.side;
    op.entry_new.account = op.account;
    op.entry_new.instrument = op.instrument;
    op.entry_new.pending = !op.host && op.msg_type == MT_REPLACE;
    op.entry_new.origin_valid = !op.host;
    op.entry_new.origin_seq = op.host ? '0 : op.num.seq;
    if (!op.host && op.msg_type == MT_REPLACE) begin
      op.entry_new.side = op.buy ? "1" : "2";
    end
    if (order_like) begin
      op.touch  = op.instr_found && op.account_found;
      op.d_open = RISK_SUM_W'(op.notional);
      if (op.buy) op.d_open_buy = RISK_QSUM_W'(op.num.qty);
      else op.d_open_sell = RISK_QSUM_W'(op.num.qty);
    end

    // Host end of an entry, on the entry's own account, instrument and side.
    // The probe may have seen an older entry of the key that ended in flight.
    if (op.host && op.cmd == CMD_ORDER_END && op.ord.found) begin
      op.account = op.entry_ord.account;
      op.instrument = op.entry_ord.instrument;
      op.buy = side_is_buy(op.entry_ord.side);
      op.touch = 1'b1;
      op.d_open = -RISK_SUM_W'(op.entry_ord.reservation);
      if (op.buy) op.d_open_buy = -RISK_QSUM_W'(op.entry_ord.open_qty);
      else op.d_open_sell = -RISK_QSUM_W'(op.entry_ord.open_qty);
      op.del_valid[0]  = 1'b1;
      op.free_index[0] = op.ord.attr.order_index;
    end

    if (op.host && op.cmd == CMD_GROSS_CLEAR) begin
      op.touch = 1'b1;
      op.clear_filled = 1'b1;
    end

    // Execution reports
    report8 = is_report(op.host, op.dir, op.msg_type) && op.msg_type == MT_EXEC_REPORT;
    report9 = is_report(op.host, op.dir, op.msg_type) && op.msg_type == MT_CANCEL_REJ;
    fill = (op.exec_type == "F");
    well_formed = !op.malformed &&
        (!report8 ||
         (quantity_ok(op.num.leaves_status) &&
          (!fill || (quantity_ok(op.num.last_px_status) && quantity_ok(op.num.last_qty_status)))));
    known = op.ord.found || op.orig.found;
    op.report_malformed = (report8 || report9) && !well_formed;
    op.report_unknown = (report8 || report9) && well_formed && !known;
    use_orig = (op.exec_type == "E") || !op.ord.found;

    // A refusal as a report has no fields of its own to check and counts
    // nothing. It ends only the entry that its named D or G inserted.
    origin_ok = 1'b1;
    if (op.ref_end) begin
      well_formed = 1'b1;
      known = op.ord.found;
      use_orig = 1'b0;
      op.report_malformed = 1'b0;
      op.report_unknown = 1'b0;
      origin_ok = op.entry_ord.origin_valid && op.entry_ord.origin_seq == op.ref_seq &&
          op.entry_ord.origin_epoch == op.ref_epoch;
    end
    acting = use_orig ? op.entry_orig : op.entry_ord;
    acting_index = use_orig ? op.orig.attr.order_index : op.ord.attr.order_index;
    if (report8) op.acting_orig = use_orig;

    // A report moves the exposure of the entry it acts on. The probe's
    // account may be that of an insert still in flight that was then refused.
    if ((report8 || report9) && known) begin
      op.account = acting.account;
      op.instrument = acting.instrument;
      op.buy = side_is_buy(acting.side);
    end

    if (report8 && well_formed && known && origin_ok && !(op.exec_type == "E" && !op.orig.found)) begin
      op.touch = 1'b1;
      if (fill && op.exec_type != "E") begin
        op.d_filled = RISK_SUM_W'(i_fill_notional[use_orig]);
        op.d_net = op.buy ? RISK_QSUM_W'(op.num.last_qty) : -RISK_QSUM_W'(op.num.last_qty);
      end
      ends = (op.exec_type inside {"4", "8", "C", "3"}) || (op.num.leaves == '0);
      if (ends) begin
        d_open = -RISK_SUM_W'(acting.reservation);
        d_qty = -RISK_QSUM_W'(acting.open_qty);
        op.del_valid[0] = 1'b1;
        op.free_index[0] = acting_index;
      end else begin
        d_open = RISK_SUM_W'(i_leaves_notional) - RISK_SUM_W'(acting.reservation);
        d_qty = RISK_QSUM_W'(op.num.leaves) - RISK_QSUM_W'(acting.open_qty);
        op.entry_write = 1'b1;
        op.entry_index = acting_index;
        op.entry_new = acting;
        op.entry_new.open_qty = op.num.leaves;
        op.entry_new.reservation = i_leaves_notional;
        if (op.exec_type == "5" && !use_orig) op.entry_new.pending = 1'b0;
      end
      // The entry of 41 that a replaced report ends is released in the slot
      // behind, on its own account, instrument and side
      end_orig = (op.exec_type == "5") && op.ord.found && op.orig.found &&
          (op.orig.attr.order_index != op.ord.attr.order_index);
      if (end_orig) begin
        op.del_valid[1]  = 1'b1;
        op.free_index[1] = op.orig.attr.order_index;
      end
      op.d_open = d_open;
      if (op.buy) op.d_open_buy = d_qty;
      else op.d_open_sell = d_qty;
    end

    if (report9 && well_formed && op.ord.found && op.cxl_rej_to == "2" &&
        op.entry_ord.pending) begin
      op.touch  = 1'b1;
      op.d_open = -RISK_SUM_W'(op.entry_ord.reservation);
      if (op.buy) op.d_open_buy = -RISK_QSUM_W'(op.entry_ord.open_qty);
      else op.d_open_sell = -RISK_QSUM_W'(op.entry_ord.open_qty);
      op.del_valid[0]  = 1'b1;
      op.free_index[0] = op.ord.attr.order_index;
    end
    o_op = op;
  end

endmodule
