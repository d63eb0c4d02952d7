// Order entries and key presence as an op in flight must see them. Every
// decided op leaves an event (insert, update or end of an order index) that
// we keep for the life of a younger op, and every op that claimed a key
// leaves, by tag, whether the key is present after it, at which index and in
// which place. A probe result is resolved at R2 (price and multiplier), R5
// (entry, registered for R6, where only the op at W is applied) and L2
// (presence and place) by starting from the probe and the table read and
// applying newer events.
module alb_order_forward
  import alb_ptr_pkg::*;
#(
    parameter  int unsigned ORDERS  = 8192,
    localparam int unsigned ORDER_W = $clog2(ORDERS),
    localparam int unsigned TAGS    = 2 ** PIPE_TAG_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // W: the op decided in the last cycle
    input logic                                                i_w_valid,
    input logic         [   PIPE_TAG_W-1:0]                    i_w_tag,
    input logic                                                i_w_claim,
    input logic                                                i_w_insert,
    input logic                                                i_w_present_before,
    input logic         [ORDER_INDEX_W-1:0]                    i_w_index_before,
    input logic         [      ORDER_W-1:0]                    i_w_insert_index,
    input logic                                                i_w_write,
    input logic         [ORDER_INDEX_W-1:0]                    i_w_write_index,
    input order_entry_t                                        i_w_entry,
    input logic         [       MULT_W-1:0]                    i_w_multiplier,
    input logic         [              1:0]                    i_w_del,
    input logic         [              1:0][ORDER_INDEX_W-1:0] i_w_del_index,

    // R2: entries of 11 and 41 and their multipliers for the notionals
    input  order_probe_t [1:0]                    i_r2_probe,
    input  order_entry_t [1:0]                    i_r2_table,
    input  logic         [1:0]                    i_r2_owner_live,
    input  logic         [1:0][INSTR_INDEX_W-1:0] i_r2_instrument,
    input  logic         [1:0][       MULT_W-1:0] i_r2_multiplier,
    output order_entry_t [1:0]                    o_r2_entry,
    output logic         [1:0][       MULT_W-1:0] o_r2_multiplier,

    // R5: the op that is at R6 in the next cycle, and whether the owner of
    // each of its claims will still be in R7 to L2 then
    input  order_probe_t [1:0]                    i_r5_probe,
    input  order_entry_t [1:0]                    i_r5_table,
    input  logic         [1:0]                    i_r5_owner_live,
    input  logic                                  i_l2_claim,
    input  logic         [   PIPE_TAG_W-1:0]      i_l2_tag,

    // R6: entries, presence and indices for the report update
    output logic         [1:0]                    o_r6_present,
    output order_entry_t [1:0]                    o_r6_entry,
    output logic         [1:0][ORDER_INDEX_W-1:0] o_r6_index,

    // L2: presence for the duplicate and target checks
    input  order_probe_t [1:0]                    i_l2_probe,
    output logic         [1:0]                    o_l2_present,
    output logic         [1:0][ORDER_INDEX_W-1:0] o_l2_index,

    // Place that the index gave the insert at L2, and the places of the keys
    // of the op at W as resolved at its L2
    input  order_loc_t       i_l2_place,
    output order_loc_t [1:0] o_w_loc
);

  // Events reach back to the probe, two cycles after issue: R2 is four
  // cycles later, R6 eight and L2 twelve. R5 sees one event fewer in the
  // history, and the op at W.
  localparam int unsigned HISTORY = 12;
  localparam int unsigned VIEW_R2 = 4;
  localparam int unsigned VIEW_R6 = 8;
  localparam int unsigned VIEW_R5 = VIEW_R6 - 1;
  localparam int unsigned ENTRY_HISTORY = VIEW_R6;
  localparam int unsigned MULTIPLIER_HISTORY = VIEW_R2;

  typedef struct packed {
    logic insert;
    logic write;
    logic [ORDER_INDEX_W-1:0] index;
    logic [1:0] del;
    logic [1:0][ORDER_INDEX_W-1:0] del_index;
  } event_t;

  typedef struct packed {
    logic present;
    logic [ORDER_INDEX_W-1:0] index;
    order_loc_t loc;
    order_entry_t entry;
    logic [MULT_W-1:0] multiplier;
  } resolved_t;

  typedef struct packed {
    logic from_owner;
    logic present;
    logic [ORDER_INDEX_W-1:0] index;
    order_loc_t loc;
  } base_t;

  // Event of the op at W, and the ones before it, with the claim tag of
  // each op
  event_t now_event;
  event_t [HISTORY-1:0] event_r;
  logic now_claim;
  logic [HISTORY-1:0] claim_r;
  logic [HISTORY-1:0][PIPE_TAG_W-1:0] claim_tag_r;
  order_entry_t [ENTRY_HISTORY-1:0] entry_r;
  logic [MULTIPLIER_HISTORY-1:0][MULT_W-1:0] multiplier_r;

  always_comb begin
    now_event = '0;
    now_event.insert = i_w_valid && i_w_insert;
    now_event.write = i_w_valid && i_w_write;
    now_event.index = i_w_insert ? ORDER_INDEX_W'(i_w_insert_index) : i_w_write_index;
    now_event.del = i_w_valid ? i_w_del : '0;
    now_event.del_index = i_w_del_index;
  end

  assign now_claim = i_w_valid && i_w_claim;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_r <= '0;
      claim_r <= '0;
      claim_tag_r <= '0;
      entry_r <= '0;
      multiplier_r <= '0;
    end else begin
      event_r <= {event_r[HISTORY-2:0], now_event};
      claim_r <= {claim_r[HISTORY-2:0], now_claim};
      claim_tag_r <= {claim_tag_r[HISTORY-2:0], i_w_tag};
      entry_r <= {entry_r[ENTRY_HISTORY-2:0], i_w_entry};
      multiplier_r <= {multiplier_r[MULTIPLIER_HISTORY-2:0], i_w_multiplier};
    end
  end

  // Key state after each claimer, by tag
  logic [TAGS-1:0] chain_present_r;
  logic [ORDER_INDEX_W-1:0] chain_index_r[TAGS];
  order_loc_t chain_loc_r[TAGS];
  logic w_chain_present;
  logic [ORDER_INDEX_W-1:0] w_chain_index;
  order_loc_t w_chain_loc;
  order_loc_t w_place_r;
  order_loc_t [1:0] w_loc_r;

  assign w_chain_present = i_w_insert || i_w_present_before;
  assign w_chain_index   = i_w_insert ? ORDER_INDEX_W'(i_w_insert_index) : i_w_index_before;
  assign w_chain_loc     = i_w_insert ? w_place_r : w_loc_r[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_present_r <= '0;
    end else if (i_w_valid && i_w_claim) begin
      chain_present_r[i_w_tag] <= w_chain_present;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_w_valid && i_w_claim) begin
      chain_index_r[i_w_tag] <= w_chain_index;
      chain_loc_r[i_w_tag]   <= w_chain_loc;
    end
  end

  // Base of a resolve: the owner's record when the probe found a claim whose
  // owner has decided or is at W, else the committed index
  function automatic base_t base_of(
      input logic found, input logic tentative, input logic [PIPE_TAG_W-1:0] owner_tag,
      input logic [ORDER_INDEX_W-1:0] found_index, input order_loc_t found_loc,
      input logic owner_live);
    base_t base;
    base = '0;
    if (tentative && !owner_live) begin
      base.from_owner = 1'b1;
      if (i_w_valid && i_w_claim && i_w_tag == owner_tag) begin
        base.present = w_chain_present;
        base.index   = w_chain_index;
        base.loc     = w_chain_loc;
      end else begin
        base.present = chain_present_r[owner_tag];
        base.index   = chain_index_r[owner_tag];
        base.loc     = chain_loc_r[owner_tag];
      end
    end else if (found) begin
      base.present = 1'b1;
      base.index   = found_index;
      base.loc     = found_loc;
    end
    return base;
  endfunction

  // One event on a resolved key. The multiplier read with the probe is the
  // instrument's current one. An entry that an insert in flight put on
  // another instrument takes the multiplier that the insert read instead,
  // because the probe saw the old entry of the key or another claim on it.
  function automatic resolved_t apply_event(
      input resolved_t state, input event_t event_now, input order_entry_t entry,
      input logic [MULT_W-1:0] multiplier, input logic with_multiplier,
      input logic [INSTR_INDEX_W-1:0] probe_instrument,
      input logic [MULT_W-1:0] probe_multiplier, input logic skip_ends);
    resolved_t result;
    result = state;
    if (state.present) begin
      if ((event_now.insert || event_now.write) && event_now.index == state.index) begin
        result.entry = entry;
        if (event_now.insert && with_multiplier) begin
          result.multiplier = (entry.instrument != probe_instrument) ? multiplier : probe_multiplier;
        end
      end
      for (int del = 0; del < 2; del++) begin
        if (!skip_ends && event_now.del[del] && event_now.del_index[del] == state.index) begin
          result.present = 1'b0;
        end
      end
    end
    return result;
  endfunction

  // Apply the events newer than the probe, oldest first, then the op at W.
  // A key with no index is absent, because an insert of it would be a newer
  // claim. When the base is the owner's record, the ends older than the
  // owner's own event are skipped: the owner may have taken its index from
  // one of them through the prefetch buffer, and its record already counts
  // them. skip_window_ends skips every end before the owner, for an owner
  // that is at W only in the next cycle.
  function automatic resolved_t resolve(
      input base_t base, input logic [PIPE_TAG_W-1:0] owner_tag, input logic skip_window_ends,
      input order_entry_t table_entry, input logic [INSTR_INDEX_W-1:0] probe_instrument,
      input logic [MULT_W-1:0] probe_multiplier, input int unsigned view);
    resolved_t result;
    logic owner_newer;
    logic [HISTORY-1:0] skip_end;
    result = '0;
    result.present = base.present;
    result.index = base.index;
    result.loc = base.loc;
    result.entry = table_entry;
    result.multiplier = probe_multiplier;

    owner_newer = skip_window_ends ||
        (base.from_owner && now_claim && i_w_tag == owner_tag);
    for (int back = 0; back < HISTORY; back++) begin
      skip_end[back] = owner_newer;
      if (back < int'(view) && base.from_owner && claim_r[back] &&
          claim_tag_r[back] == owner_tag) begin
        owner_newer = 1'b1;
      end
    end

    for (int back = HISTORY - 1; back >= 0; back--) begin
      if (back < int'(view)) begin
        result = apply_event(result, event_r[back],
                             (back < ENTRY_HISTORY) ? entry_r[back % ENTRY_HISTORY] : result.entry,
                             multiplier_r[back % MULTIPLIER_HISTORY], back < MULTIPLIER_HISTORY,
                             probe_instrument, probe_multiplier, skip_end[back]);
      end
    end
    return apply_event(result, now_event, i_w_entry, i_w_multiplier, 1'b1, probe_instrument,
                       probe_multiplier, skip_window_ends);
  endfunction

  // Queries at R2 and L2
  base_t [1:0] l2_base;
  resolved_t [1:0] r2_resolved;
  resolved_t [1:0] l2_resolved;

  always_comb begin
    for (int key = 0; key < 2; key++) begin
      r2_resolved[key] = resolve(
        base_of(
          i_r2_probe[key].found,
          i_r2_probe[key].tentative,
          i_r2_probe[key].owner_tag,
          i_r2_probe[key].attr.order_index,
          i_r2_probe[key].loc,
          i_r2_owner_live[key]
        ),
        i_r2_probe[key].owner_tag,
        1'b0,
        i_r2_table[key],
        i_r2_instrument[key],
        i_r2_multiplier[key],
        VIEW_R2
      );
      // At L2 every older op has decided or is at W
      l2_base[key] = base_of(
        i_l2_probe[key].found,
        i_l2_probe[key].tentative,
        i_l2_probe[key].owner_tag,
        i_l2_probe[key].attr.order_index,
        i_l2_probe[key].loc,
        1'b0
      );
      l2_resolved[key] = resolve(l2_base[key], i_l2_probe[key].owner_tag, 1'b0, '0, '0, '0, HISTORY);
      o_r2_entry[key] = r2_resolved[key].entry;
      o_r2_multiplier[key] = r2_resolved[key].multiplier;
      o_l2_present[key] = l2_resolved[key].present;
      o_l2_index[key] = l2_resolved[key].index;
    end
  end

  // R5: everything up to the op at W, registered. An owner that is at L2 now
  // is at W when the op reaches R6 and its record is not written yet. Its
  // key then sits at the index that its own L2 base names unless it
  // inserts, so we resolve the entry there and let R6 pick.
  base_t [1:0] r5_base;
  logic [1:0] r5_own_w;
  resolved_t [1:0] r5_resolved;
  logic [1:0] own_w_r;
  logic [1:0] r6_present_r;
  logic [1:0][ORDER_INDEX_W-1:0] r6_index_r;
  order_entry_t [1:0] r6_entry_r;

  always_comb begin
    for (int key = 0; key < 2; key++) begin
      r5_base[key] = base_of(
        i_r5_probe[key].found,
        i_r5_probe[key].tentative,
        i_r5_probe[key].owner_tag,
        i_r5_probe[key].attr.order_index,
        i_r5_probe[key].loc,
        i_r5_owner_live[key]
      );
      r5_own_w[key] = r5_base[key].from_owner && i_l2_claim &&
          i_l2_tag == i_r5_probe[key].owner_tag;
      if (r5_own_w[key]) begin
        r5_base[key].present = 1'b1;
        r5_base[key].index = l2_base[0].index;
      end
      r5_resolved[key] = resolve(
        r5_base[key], i_r5_probe[key].owner_tag, r5_own_w[key], i_r5_table[key], '0, '0, VIEW_R5
      );
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      own_w_r <= '0;
      r6_present_r <= '0;
      r6_index_r <= '0;
      r6_entry_r <= '0;
    end else begin
      own_w_r <= r5_own_w;
      for (int key = 0; key < 2; key++) begin
        r6_present_r[key] <= r5_resolved[key].present;
        r6_index_r[key] <= r5_resolved[key].index;
        r6_entry_r[key] <= r5_resolved[key].entry;
      end
    end
  end

  // R6: the op at W alone. Only the owner at W can make a key present here.
  resolved_t [1:0] r6_resolved;

  always_comb begin
    for (int key = 0; key < 2; key++) begin
      r6_resolved[key] = '0;
      r6_resolved[key].present = own_w_r[key] ? w_chain_present : r6_present_r[key];
      r6_resolved[key].index = (own_w_r[key] && i_w_insert) ? w_chain_index : r6_index_r[key];
      r6_resolved[key].entry = r6_entry_r[key];
      r6_resolved[key] = apply_event(r6_resolved[key], now_event, i_w_entry, '0, 1'b0, '0, '0, 1'b0);
      o_r6_present[key] = r6_resolved[key].present;
      o_r6_entry[key] = r6_resolved[key].entry;
      o_r6_index[key] = r6_resolved[key].index;
    end
  end

  // The op at L2 is at W in the next cycle
  always_ff @(posedge i_clk) begin
    w_place_r <= i_l2_place;
    for (int key = 0; key < 2; key++) begin
      w_loc_r[key] <= l2_resolved[key].loc;
    end
  end

  assign o_w_loc = w_loc_r;

  // Probe fields that only the update and the index need
  logic unused_fields;

  always_comb begin
    unused_fields = ^{r2_resolved[0].present, r2_resolved[1].present, r2_resolved[0].index,
                      r2_resolved[1].index, r2_resolved[0].loc, r2_resolved[1].loc,
                      r5_resolved[0].loc, r5_resolved[1].loc, l2_resolved[0].entry,
                      l2_resolved[1].entry, r5_resolved[0].multiplier, r5_resolved[1].multiplier,
                      l2_resolved[0].multiplier, l2_resolved[1].multiplier, l2_base[1].index,
                      r6_resolved[0].loc, r6_resolved[1].loc, r6_resolved[0].multiplier,
                      r6_resolved[1].multiplier};
    for (int key = 0; key < 2; key++) begin
      unused_fields ^= ^{i_r2_probe[key].attr.account,
                         i_r2_probe[key].attr.instrument, i_r2_probe[key].attr.buy,
                         i_r5_probe[key].attr.account,
                         i_r5_probe[key].attr.instrument, i_r5_probe[key].attr.buy,
                         i_l2_probe[key].attr.account,
                         i_l2_probe[key].attr.instrument, i_l2_probe[key].attr.buy};
    end
  end

`ifndef SYNTHESIS
  // An order index is inserted only while it is not present
  a_insert_absent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_w_valid && i_w_insert) |-> !(i_w_write && i_w_write_index == ORDER_INDEX_W'(i_w_insert_index)))
  else $error("alb_order_forward: insert and update of one index in one cycle");

  // The R6 result split over R5 and R6 is the one that a resolve in R6 alone
  // would give. The entry of an absent key is read by no one.
  order_probe_t [1:0] r6_probe_r;
  order_entry_t [1:0] r6_table_r;
  logic [1:0] r6_owner_live_r;
  base_t [1:0] r6_check_base;
  resolved_t [1:0] r6_check;
  logic [1:0] r6_own_w;

  always_ff @(posedge i_clk) begin
    r6_probe_r <= i_r5_probe;
    r6_table_r <= i_r5_table;
    r6_owner_live_r <= i_r5_owner_live;
  end

  always_comb begin
    for (int key = 0; key < 2; key++) begin
      r6_check_base[key] = base_of(
        r6_probe_r[key].found,
        r6_probe_r[key].tentative,
        r6_probe_r[key].owner_tag,
        r6_probe_r[key].attr.order_index,
        r6_probe_r[key].loc,
        r6_owner_live_r[key]
      );
      r6_check[key] = resolve(
        r6_check_base[key], r6_probe_r[key].owner_tag, 1'b0, r6_table_r[key], '0, '0, VIEW_R6
      );
      r6_own_w[key] = r6_check_base[key].from_owner && i_w_valid && i_w_claim &&
          i_w_tag == r6_probe_r[key].owner_tag;
    end
  end

  for (genvar key = 0; key < 2; key++) begin : g_r6_check
    a_own_w_predicted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(!i_rst_n) |->
      own_w_r[key] == r6_own_w[key])
    else $error("alb_order_forward: owner at W taken at R5 differs from the one at R6");
    a_r6_split :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(!i_rst_n) |->
      (o_r6_present[key] == r6_check[key].present && o_r6_index[key] == r6_check[key].index &&
       (!o_r6_present[key] || o_r6_entry[key] == r6_check[key].entry)))
    else $error("alb_order_forward: R6 result of key %0d differs from a resolve at R6", key);
  end
`endif

endmodule
