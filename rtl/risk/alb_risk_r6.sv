// R6 and R7 of the risk engine. A report sees its entries as every decided
// op left them (variant B) and, when it was issued with a variant slot, also
// with the one op on them that has not decided applied (variant A). That op's
// change is already in its stage record. Both views go through the order
// update, and the slot behind a report carries its variant B or the end of a
// replaced 41. The gross change is added over R6 and R7.
module alb_risk_r6
  import alb_ptr_pkg::*;
#(
    parameter int unsigned STAGE_DELTA = 6,
    parameter int unsigned STAGE_W = 11
) (
    input logic i_clk,
    input logic i_rst_n,

    // Stage records of R6 and R7, the fields of L0 to L2 that the variant
    // search reads, and the stages that hold the claim that each probe names
    input risk_op_t     [STAGE_DELTA:STAGE_DELTA-1]                        i_stage,
    input logic         [STAGE_W-2:STAGE_DELTA+1]                          i_ahead_valid,
    input logic         [STAGE_W-2:STAGE_DELTA+1][   PIPE_TAG_W-1:0]       i_ahead_tag,
    input order_entry_t [STAGE_W-2:STAGE_DELTA+1]                          i_ahead_entry_new,
    input logic         [STAGE_W-2:STAGE_DELTA+1]                          i_ahead_entry_write,
    input logic         [STAGE_W-2:STAGE_DELTA+1][ORDER_INDEX_W-1:0]       i_ahead_entry_index,
    input logic         [STAGE_W-2:STAGE_DELTA+1][              1:0]       i_ahead_del_valid,
    input logic         [STAGE_W-2:STAGE_DELTA+1][1:0][ORDER_INDEX_W-1:0]  i_ahead_free_index,
    input logic         [              1:0][STAGE_W-2:STAGE_DELTA]         i_owner_match,

    // Entries and order indices as every decided op left them
    input logic         [1:0]                    i_present,
    input order_entry_t [1:0]                    i_entry,
    input logic         [1:0][ORDER_INDEX_W-1:0] i_index,

    input logic [1:0][NOTIONAL_W-1:0] i_leaves_notional,
    input logic [1:0][NOTIONAL_W-1:0] i_fill_notional,
    input logic [7:0]                 i_host_side,

    // Record that enters the stage after R6, and R7's
    output risk_op_t o_stage,
    output risk_op_t o_r7
);

  // Search fields of R7 to L2
  logic [STAGE_W-2:STAGE_DELTA] search_valid;
  logic [STAGE_W-2:STAGE_DELTA][PIPE_TAG_W-1:0] search_tag;
  order_entry_t [STAGE_W-2:STAGE_DELTA] search_entry_new;
  logic [STAGE_W-2:STAGE_DELTA] search_entry_write;
  logic [STAGE_W-2:STAGE_DELTA][ORDER_INDEX_W-1:0] search_entry_index;
  logic [STAGE_W-2:STAGE_DELTA][1:0] search_del_valid;
  logic [STAGE_W-2:STAGE_DELTA][1:0][ORDER_INDEX_W-1:0] search_free_index;

  always_comb begin
    search_valid = {i_ahead_valid, i_stage[STAGE_DELTA].valid};
    search_tag = {i_ahead_tag, i_stage[STAGE_DELTA].tag};
    search_entry_new = {i_ahead_entry_new, i_stage[STAGE_DELTA].entry_new};
    search_entry_write = {i_ahead_entry_write, i_stage[STAGE_DELTA].entry_write};
    search_entry_index = {i_ahead_entry_index, i_stage[STAGE_DELTA].entry_index};
    search_del_valid = {i_ahead_del_valid, i_stage[STAGE_DELTA].del_valid};
    search_free_index = {i_ahead_free_index, i_stage[STAGE_DELTA].free_index};
  end

  risk_op_t r6_in;
  risk_op_t r6_in_b;
  risk_op_t r6;
  risk_op_t r6_b;
  logic [1:0] a_present;
  order_entry_t [1:0] a_entry;
  logic r6_variant;
  logic [PIPE_TAG_W-1:0] r6_variant_tag;
  logic [NOTIONAL_W-1:0] r6_leaves_notional;
  logic [NOTIONAL_W-1:0] r6_leaves_notional_b;
  always_comb begin
    a_present = i_present;
    a_entry = i_entry;
    r6_variant = 1'b0;
    r6_variant_tag = '0;
    for (int stage = STAGE_DELTA; stage < STAGE_W - 1; stage++) begin
      for (int key = 0; key < 2; key++) begin
        if (i_stage[STAGE_DELTA-1].variant_slot && search_valid[stage]) begin
          if (i_owner_match[key][stage]) begin
            a_present[key] = 1'b1;
            a_entry[key] = search_entry_new[stage];
            r6_variant = 1'b1;
            r6_variant_tag = search_tag[stage];
          end
          if (i_present[key] && search_entry_write[stage] &&
              search_entry_index[stage] == i_index[key]) begin
            a_entry[key] = search_entry_new[stage];
            r6_variant = 1'b1;
            r6_variant_tag = search_tag[stage];
          end
          for (int del = 0; del < 2; del++) begin
            if (i_present[key] && search_del_valid[stage][del] &&
                search_free_index[stage][del] == i_index[key]) begin
              a_present[key] = 1'b0;
              r6_variant = 1'b1;
              r6_variant_tag = search_tag[stage];
            end
          end
        end
      end
    end
  end

  // The D or G that a refusal names decided before it left on exchange out.
  // An insert of the key that was still undecided when the refusal probed is
  // a later order, and its entry carries no epoch before L2, so the refusal
  // takes the key as absent.
  logic r6_named_in_flight;

  assign r6_named_in_flight = i_stage[STAGE_DELTA-1].ref_end &&
      i_stage[STAGE_DELTA-1].ord.tentative && !i_stage[STAGE_DELTA-1].ord.found;

  // One view of the report's entries, and the leaves notional of the entry
  // it acts on in that view
  function automatic risk_op_t r6_view(
      input risk_op_t op, input logic [1:0] present, input order_entry_t [1:0] entry,
      input logic [1:0][ORDER_INDEX_W-1:0] index, input logic named_in_flight,
      input logic [1:0][NOTIONAL_W-1:0] leaves, output logic [NOTIONAL_W-1:0] leaves_notional);
    risk_op_t view;
    view = op;
    view.ord.found = present[0] && !named_in_flight;
    view.orig.found = present[1];
    view.entry_ord = entry[0];
    view.entry_orig = entry[1];
    view.ord.attr.order_index = index[0];
    view.orig.attr.order_index = index[1];
    leaves_notional = (op.exec_type == "E" || !present[0]) ? leaves[1] : leaves[0];
    return view;
  endfunction

  always_comb begin
    r6_in = r6_view(
      i_stage[STAGE_DELTA-1],
      a_present,
      a_entry,
      i_index,
      r6_named_in_flight,
      i_leaves_notional,
      r6_leaves_notional
    );
    r6_in_b = r6_view(
      i_stage[STAGE_DELTA-1],
      i_present,
      i_entry,
      i_index,
      r6_named_in_flight,
      i_leaves_notional,
      r6_leaves_notional_b
    );
  end

  risk_op_t r6_a;

  alb_order_update u_update (
      .i_op             (r6_in),
      .i_leaves_notional(r6_leaves_notional),
      .i_fill_notional  (i_fill_notional),
      .i_host_side      (i_host_side),
      .o_op             (r6_a)
  );

  alb_order_update u_update_b (
      .i_op             (r6_in_b),
      .i_leaves_notional(r6_leaves_notional_b),
      .i_fill_notional  (i_fill_notional),
      .i_host_side      (i_host_side),
      .o_op             (r6_b)
  );

  always_comb begin
    r6 = r6_a;
    r6.variant = r6_variant;
    r6.variant_tag = r6_variant_tag;
    // Presence at L2 is resolved again from the decided view
    r6.ord.found = i_present[0];
    r6.orig.found = i_present[1];
  end

  // Variant B waits a cycle and then fills the empty slot behind the report
  risk_op_t b_slot_r;
  logic b_due;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_slot_r <= '0;
    end else if (r6.valid && r6.variant_slot) begin
      b_slot_r <= r6_b;
      b_slot_r.valid <= 1'b0;
      b_slot_r.alt_b <= 1'b1;
      b_slot_r.variant <= r6_variant;
      b_slot_r.variant_tag <= r6_variant_tag;
    end
  end

  assign b_due = i_stage[STAGE_DELTA].valid && i_stage[STAGE_DELTA].variant_slot;

  // Slot behind a replaced report: the end of its 41 entry, on that entry's
  // own account and instrument. It reaches exposure like an op but makes no
  // decision, and commits with the report.
  risk_op_t orig_end_op;
  logic orig_end_due;

  assign orig_end_due = i_stage[STAGE_DELTA].valid && i_stage[STAGE_DELTA].del_valid[1];

  always_comb begin
    orig_end_op = '0;
    orig_end_op.orig_end = 1'b1;
    orig_end_op.tag = i_stage[STAGE_DELTA].tag;
    orig_end_op.dir = i_stage[STAGE_DELTA].dir;
    orig_end_op.session = i_stage[STAGE_DELTA].session;
    orig_end_op.touch = 1'b1;
    orig_end_op.account = i_stage[STAGE_DELTA].entry_orig.account;
    orig_end_op.instrument = i_stage[STAGE_DELTA].entry_orig.instrument;
    orig_end_op.buy = side_is_buy(i_stage[STAGE_DELTA].entry_orig.side);
    orig_end_op.d_open = -RISK_SUM_W'(i_stage[STAGE_DELTA].entry_orig.reservation);
    if (orig_end_op.buy) orig_end_op.d_open_buy = -RISK_QSUM_W'(i_stage[STAGE_DELTA].entry_orig.open_qty);
    else orig_end_op.d_open_sell = -RISK_QSUM_W'(i_stage[STAGE_DELTA].entry_orig.open_qty);
  end

  // The gross change is added in two halves. Every record that leaves R6
  // carries the low half and its carry in d_gross, which no stage reads
  // before R7 replaces it with the whole sum.
  localparam int unsigned GROSS_LOW_W = RISK_SUM_W / 2;
  localparam int unsigned GROSS_HIGH_W = RISK_SUM_W - GROSS_LOW_W;

  risk_op_t r6_out;
  logic [GROSS_LOW_W:0] gross_low;

  assign r6_out = orig_end_due ? orig_end_op : b_due ? b_slot_r : r6;
  assign gross_low = {1'b0, r6_out.d_open[GROSS_LOW_W-1:0]} + {1'b0, r6_out.d_filled[GROSS_LOW_W-1:0]};

  always_comb begin
    o_stage = r6_out;
    o_stage.d_gross = RISK_SUM_W'(gross_low);
  end

  // R7: the upper half, one add ahead of the exposure stages
  risk_op_t r7;

  always_comb begin
    r7 = i_stage[STAGE_DELTA];
    r7.d_gross[RISK_SUM_W-1:GROSS_LOW_W] = r7.d_open[RISK_SUM_W-1:GROSS_LOW_W] +
        r7.d_filled[RISK_SUM_W-1:GROSS_LOW_W] + GROSS_HIGH_W'(r7.d_gross[GROSS_LOW_W]);
  end

  assign o_r7 = r7;

`ifndef SYNTHESIS
  a_variant_slot_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_due |-> !r6.valid)
  else $error("alb_risk_r6: no empty slot behind a report with two variants");
  a_orig_end_slot_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) orig_end_due |-> !r6.valid)
  else $error("alb_risk_r6: no empty slot behind a replaced report");
  a_gross_split :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_r7.d_gross == i_stage[STAGE_DELTA].d_open + i_stage[STAGE_DELTA].d_filled)
  else $error("alb_risk_r6: gross change added in halves differs from the whole sum");
`endif

endmodule
