// Order entries and key presence as an op in flight must see them. Every
// decided op leaves an event (insert, update or end of an order index) that
// we keep for the life of a younger op, and every op that claimed a key
// leaves, by tag, whether the key is present after it, at which index and in
// which place. A probe result is resolved at R2 (price and multiplier), R6
// (entry) and L2 (presence and place) by starting from the probe and the
// table read and applying newer events.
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

    // R6: entries, presence and indices for the report update
    input  order_probe_t [1:0]                    i_r6_probe,
    input  order_entry_t [1:0]                    i_r6_table,
    input  logic         [1:0]                    i_r6_owner_live,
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
  // cycles later, R6 eight and L2 twelve
  localparam int unsigned HISTORY = 12;
  localparam int unsigned VIEW_R2 = 4;
  localparam int unsigned VIEW_R6 = 8;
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

  // Event of the op at W, and the ones before it
  event_t now_event;
  event_t [HISTORY-1:0] event_r;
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_r <= '0;
      entry_r <= '0;
      multiplier_r <= '0;
    end else begin
      event_r <= {event_r[HISTORY-2:0], now_event};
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

  // Start from the probe, then apply the events newer than it, oldest first.
  // The multiplier read with the probe is the instrument's current one. An
  // entry that an insert in flight put on another instrument takes the
  // multiplier that the insert read instead, because the probe saw the old
  // entry of the key or another claim on it.
  function automatic resolved_t resolve(
      input logic found, input logic tentative, input logic [PIPE_TAG_W-1:0] owner_tag,
      input logic [ORDER_INDEX_W-1:0] found_index, input order_loc_t found_loc,
      input order_entry_t table_entry, input logic [INSTR_INDEX_W-1:0] probe_instrument,
      input logic [MULT_W-1:0] probe_multiplier, input int unsigned view, input logic owner_live);
    resolved_t result;
    logic owner_present;
    logic [ORDER_INDEX_W-1:0] owner_index;
    order_loc_t owner_loc;
    result = '0;
    result.entry = table_entry;
    result.multiplier = probe_multiplier;
    if (i_w_valid && i_w_claim && i_w_tag == owner_tag) begin
      owner_present = w_chain_present;
      owner_index   = w_chain_index;
      owner_loc     = w_chain_loc;
    end else begin
      owner_present = chain_present_r[owner_tag];
      owner_index   = chain_index_r[owner_tag];
      owner_loc     = chain_loc_r[owner_tag];
    end
    // An owner still in flight has no record yet; without it the key is as
    // the committed index has it
    if (tentative && !owner_live) begin
      result.present = owner_present;
      result.index   = owner_index;
      result.loc     = owner_loc;
    end else if (found) begin
      result.present = 1'b1;
      result.index   = found_index;
      result.loc     = found_loc;
    end
    // A key with no index is absent, because an insert of it would be a
    // newer claim
    for (int back = HISTORY - 1; back >= 0; back--) begin
      if (back < int'(view) && result.present) begin
        if ((event_r[back].insert || event_r[back].write) && event_r[back].index == result.index) begin
          if (back < ENTRY_HISTORY) result.entry = entry_r[back];
          if (event_r[back].insert && back < MULTIPLIER_HISTORY) begin
            result.multiplier = (entry_r[back].instrument != probe_instrument) ?
                multiplier_r[back] : probe_multiplier;
          end
        end
        for (int del = 0; del < 2; del++) begin
          if (event_r[back].del[del] && event_r[back].del_index[del] == result.index) begin
            result.present = 1'b0;
          end
        end
      end
    end
    if (result.present) begin
      if ((now_event.insert || now_event.write) && now_event.index == result.index) begin
        result.entry = i_w_entry;
        if (now_event.insert) begin
          result.multiplier = (i_w_entry.instrument != probe_instrument) ?
              i_w_multiplier : probe_multiplier;
        end
      end
      for (int del = 0; del < 2; del++) begin
        if (now_event.del[del] && now_event.del_index[del] == result.index) result.present = 1'b0;
      end
    end
    return result;
  endfunction

  // Queries
  resolved_t [1:0] r2_resolved;
  resolved_t [1:0] r6_resolved;
  resolved_t [1:0] l2_resolved;

  always_comb begin
    for (int key = 0; key < 2; key++) begin
      r2_resolved[key] = resolve(
        i_r2_probe[key].found,
        i_r2_probe[key].tentative,
        i_r2_probe[key].owner_tag,
        i_r2_probe[key].attr.order_index,
        i_r2_probe[key].loc,
        i_r2_table[key],
        i_r2_instrument[key],
        i_r2_multiplier[key],
        VIEW_R2,
        i_r2_owner_live[key]
      );
      r6_resolved[key] = resolve(
        i_r6_probe[key].found,
        i_r6_probe[key].tentative,
        i_r6_probe[key].owner_tag,
        i_r6_probe[key].attr.order_index,
        i_r6_probe[key].loc,
        i_r6_table[key],
        '0,
        '0,
        VIEW_R6,
        i_r6_owner_live[key]
      );
      l2_resolved[key] = resolve(
        i_l2_probe[key].found,
        i_l2_probe[key].tentative,
        i_l2_probe[key].owner_tag,
        i_l2_probe[key].attr.order_index,
        i_l2_probe[key].loc,
        '0,
        '0,
        '0,
        HISTORY,
        // At L2 every older op has decided or is at W
        1'b0
      );
      o_r2_entry[key] = r2_resolved[key].entry;
      o_r2_multiplier[key] = r2_resolved[key].multiplier;
      o_r6_present[key] = r6_resolved[key].present;
      o_r6_entry[key] = r6_resolved[key].entry;
      o_r6_index[key] = r6_resolved[key].index;
      o_l2_present[key] = l2_resolved[key].present;
      o_l2_index[key] = l2_resolved[key].index;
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
                      r6_resolved[0].loc, r6_resolved[1].loc, l2_resolved[0].entry,
                      l2_resolved[1].entry, r6_resolved[0].multiplier, r6_resolved[1].multiplier,
                      l2_resolved[0].multiplier, l2_resolved[1].multiplier};
    for (int key = 0; key < 2; key++) begin
      unused_fields ^= ^{i_r2_probe[key].attr.account,
                         i_r2_probe[key].attr.instrument, i_r2_probe[key].attr.buy,
                         i_r6_probe[key].attr.account,
                         i_r6_probe[key].attr.instrument, i_r6_probe[key].attr.buy,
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
`endif

endmodule
