// Mover of the ClOrdID index. It takes stash keys back into the table:
// into a free slot of the key's own buckets, or into the slot of an occupant
// that it moves to its other way. It reads in cycles that the issue stage
// leaves empty and decides at once, so its window entries are decided when
// later ops probe. It never moves a key, or fills a slot, that an op in
// flight has matched or claimed, and a two-level move gives up when its
// buckets changed between its two reads. The new slot is written before the
// old one is reused.
module alb_order_mover
  import alb_ptr_pkg::*;
#(
    parameter int unsigned ORDERS = 8192,
    localparam int unsigned BUCKETS = ORDERS / 2,
    localparam int unsigned BUCKET_W = $clog2(BUCKETS),
    localparam int unsigned TAGS = 2 ** PIPE_TAG_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Empty issue cycles: asked for, and granted
    input  logic i_go,
    output logic o_want,

    // Reads of the index RAMs, through both copies
    output logic                          o_read,
    output logic [1:0][1:0][BUCKET_W-1:0] o_addr,

    // Slot states after the window, for the buckets read in the last cycle
    input slot_state_t [1:0][1:0][1:0] i_state,

    // Stash
    input logic        [STASH_ENTRIES-1:0]               i_stash_valid,
    input logic        [  ORDER_KEY_W-1:0]               i_stash_key  [STASH_ENTRIES],
    input order_attr_t                                   i_stash_attr [STASH_ENTRIES],
    input logic        [              1:0][BUCKET_W-1:0] i_stash_home [STASH_ENTRIES],

    // Places that ops in flight matched or claimed
    input logic       [TAGS-1:0][1:0] i_match_valid,
    input order_loc_t [TAGS-1:0][1:0] i_match_loc,
    input logic       [TAGS-1:0]      i_claim_valid,
    input order_loc_t                 i_claim_loc  [TAGS],

    // Index changes of this cycle other than the mover's own
    input logic [2:0]               i_touch_valid,
    input logic [2:0]               i_touch_way,
    input logic [2:0][BUCKET_W-1:0] i_touch_bucket,
    input logic                     i_retry,

    // A decided move: up to two inserts into the window
    output logic                                             o_done,
    output logic        [STASH_INDEX_W-1:0]                  o_entry,
    output logic        [              1:0]                  o_push_valid,
    output logic        [              1:0]                  o_push_way,
    output logic        [              1:0][   BUCKET_W-1:0] o_push_bucket,
    output logic        [              1:0]                  o_push_slot,
    output logic        [              1:0][ORDER_KEY_W-1:0] o_push_key,
    output order_attr_t [              1:0]                  o_push_attr
);

  localparam int unsigned MOVE_INTERVAL = 16;
  localparam int unsigned INTERVAL_W = $clog2(MOVE_INTERVAL);

  // State
  typedef enum logic [2:0] {
    MOVE_IDLE,
    MOVE_READ,
    MOVE_FIRST,
    MOVE_HASH,
    MOVE_WAIT_ALT,
    MOVE_ALT,
    MOVE_SECOND
  } move_state_e;

  move_state_e move_state_r;
  logic [STASH_INDEX_W-1:0] move_entry_r;
  logic [1:0][BUCKET_W-1:0] move_home_r;  // the stash key's bucket in each way
  logic [1:0][1:0][BUCKET_W-1:0] move_alt;  // occupant's bucket in its other way
  logic [1:0][1:0][BUCKET_W-1:0] move_alt_r;
  slot_state_t [1:0][1:0] move_occupant_r;
  logic move_level2;
  logic retry_ok_r;
  logic [INTERVAL_W-1:0] interval_r;

  // A place that an op in flight has matched or claimed
  function automatic logic slot_blocked(input logic way, input logic [BUCKET_W-1:0] bucket,
                                        input logic slot);
    logic hit;
    hit = 1'b0;
    for (int tag = 0; tag < TAGS; tag++) begin
      for (int key = 0; key < 2; key++) begin
        if (i_match_valid[tag][key] && !i_match_loc[tag][key].in_stash &&
            i_match_loc[tag][key].way == way && i_match_loc[tag][key].slot == slot &&
            i_match_loc[tag][key].bucket == ORDER_BUCKET_W'(bucket)) begin
          hit = 1'b1;
        end
      end
      if (i_claim_valid[tag] && !i_claim_loc[tag].in_stash && i_claim_loc[tag].way == way &&
          i_claim_loc[tag].slot == slot && i_claim_loc[tag].bucket == ORDER_BUCKET_W'(bucket)) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  function automatic logic stash_blocked(input logic [STASH_INDEX_W-1:0] entry);
    logic hit;
    hit = 1'b0;
    for (int tag = 0; tag < TAGS; tag++) begin
      for (int key = 0; key < 2; key++) begin
        if (i_match_valid[tag][key] && i_match_loc[tag][key].in_stash &&
            i_match_loc[tag][key].stash_index == entry) begin
          hit = 1'b1;
        end
      end
      if (i_claim_valid[tag] && i_claim_loc[tag].in_stash && i_claim_loc[tag].stash_index == entry) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  // Mover. It reads in cycles that the issue stage leaves empty and decides
  // at once, so its window entries are decided when later ops probe. It
  // never moves a key, or fills a slot, that an op in flight has matched or
  // claimed, and a two-level move gives up when its buckets changed between
  // its two reads. The new slot is written before the old one is reused.
  logic [STASH_INDEX_W-1:0] first_stash;
  logic [1:0][BUCKET_W-1:0] stash_home;
  logic [1:0][1:0][HASH_W-BUCKET_W-1:0] unused_alt_high;
  logic first_free;
  logic first_way;
  logic first_slot;
  logic second_free;
  logic second_way;
  logic second_slot;
  logic second_target_slot;
  logic second_room;
  logic first_room;
  logic stash_ok;
  logic [1:0] home_touched_r;

  always_comb begin
    first_stash = '0;
    for (int entry = STASH_ENTRIES - 1; entry >= 0; entry--) begin
      if (i_stash_valid[entry]) first_stash = STASH_INDEX_W'(entry);
    end
  end

  // The buckets of a stash key are kept from its insert, so the mover needs no hash here
  assign stash_home = i_stash_home[move_entry_r];

  assign o_want = ((move_state_r == MOVE_IDLE) && (i_stash_valid != '0) && retry_ok_r &&
                         (interval_r == '0)) || (move_state_r == MOVE_WAIT_ALT);
  assign stash_ok = i_stash_valid[move_entry_r] && !stash_blocked(move_entry_r);

  // Level 1: a free slot in one of the stash key's own buckets
  always_comb begin
    first_free = 1'b0;
    first_room = 1'b0;
    first_way  = 1'b0;
    first_slot = 1'b0;
    for (int way = 0; way < 2; way++) begin
      for (int slot = 0; slot < 2; slot++) begin
        if (!i_state[0][way][slot].valid) first_room = 1'b1;
        if (!i_state[0][way][slot].valid && !first_free && stash_ok && !slot_blocked(
                1'(way), move_home_r[way], 1'(slot)
            )) begin
          first_free = 1'b1;
          first_way  = 1'(way);
          first_slot = 1'(slot);
        end
      end
    end
    for (int way = 0; way < 2; way++) begin
      for (int slot = 0; slot < 2; slot++) begin
        {unused_alt_high[way][slot], move_alt[way][slot]} =
            h3_hash(HT_ORDER, 1'(1 - way), KEY_W'(move_occupant_r[way][slot].key));
      end
    end
  end

  // Level 2: an occupant whose other bucket has room; occupant (way, slot)
  // was read through copy slot, way 1 - way
  always_comb begin
    second_free = 1'b0;
    second_room = 1'b0;
    second_way = 1'b0;
    second_slot = 1'b0;
    second_target_slot = 1'b0;
    for (int way = 0; way < 2; way++) begin
      for (int slot = 0; slot < 2; slot++) begin
        for (int target = 0; target < 2; target++) begin
          if (move_occupant_r[way][slot].valid && !i_state[slot][1-way][target].valid) begin
            second_room = 1'b1;
          end
          if (move_occupant_r[way][slot].valid && !i_state[slot][1-way][target].valid &&
              !second_free && stash_ok && !home_touched_r[way] &&
              !slot_blocked(
                  1'(way), move_home_r[way], 1'(slot)
              ) && !slot_blocked(
                  1'(1 - way), move_alt_r[way][slot], 1'(target)
              )) begin
            second_free = 1'b1;
            second_way = 1'(way);
            second_slot = 1'(slot);
            second_target_slot = 1'(target);
          end
        end
      end
    end
  end

  assign o_read = (move_state_r == MOVE_READ) || (move_state_r == MOVE_ALT);
  assign move_level2 = (move_state_r == MOVE_SECOND);

  always_comb begin
    o_addr = '0;
    if (move_state_r == MOVE_READ) begin
      for (int copy = 0; copy < 2; copy++) begin
        o_addr[copy] = stash_home;
      end
    end else begin
      for (int way = 0; way < 2; way++) begin
        for (int slot = 0; slot < 2; slot++) begin
          o_addr[slot][1-way] = move_alt_r[way][slot];
        end
      end
    end
  end

  always_comb begin
    o_push_valid = '0;
    o_push_way = '0;
    o_push_bucket = '0;
    o_push_slot = '0;
    o_push_key = '0;
    o_push_attr = '0;
    o_done = 1'b0;
    if (move_state_r == MOVE_FIRST && first_free) begin
      o_done = 1'b1;
      o_push_valid[0] = 1'b1;
      o_push_way[0] = first_way;
      o_push_bucket[0] = move_home_r[first_way];
      o_push_slot[0] = first_slot;
      o_push_key[0] = i_stash_key[move_entry_r];
      o_push_attr[0] = i_stash_attr[move_entry_r];
    end
    if (move_level2 && second_free) begin
      o_done = 1'b1;
      o_push_valid = 2'b11;
      o_push_way[0] = !second_way;
      o_push_bucket[0] = move_alt_r[second_way][second_slot];
      o_push_slot[0] = second_target_slot;
      o_push_key[0] = move_occupant_r[second_way][second_slot].key;
      o_push_attr[0] = move_occupant_r[second_way][second_slot].attr;
      o_push_way[1] = second_way;
      o_push_bucket[1] = move_home_r[second_way];
      o_push_slot[1] = second_slot;
      o_push_key[1] = i_stash_key[move_entry_r];
      o_push_attr[1] = i_stash_attr[move_entry_r];
    end
  end

  logic unused_occupant;

  assign unused_occupant = ^{move_occupant_r[0][0].valid, move_occupant_r[0][1].valid,
                             move_occupant_r[1][0].valid, move_occupant_r[1][1].valid};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      move_state_r <= MOVE_IDLE;
      move_entry_r <= '0;
      move_home_r <= '0;
      move_alt_r <= '0;
      move_occupant_r <= '0;
      retry_ok_r <= 1'b1;
      interval_r <= '0;
    end else begin
      if (interval_r != '0) interval_r <= interval_r - 1'b1;
      // A delete or a new stash entry may make a move possible again
      if (i_retry) retry_ok_r <= 1'b1;
      case (move_state_r)
        MOVE_IDLE: begin
          if (i_go) begin
            move_state_r <= MOVE_READ;
            move_entry_r <= first_stash;
          end
        end
        MOVE_READ: begin
          move_home_r  <= stash_home;
          move_state_r <= MOVE_FIRST;
        end
        // A free slot that an op in flight holds, or a stash key that one
        // has matched, is tried again later
        MOVE_FIRST: begin
          move_occupant_r <= i_state[0];
          move_state_r <= (first_free || first_room || !stash_ok) ? MOVE_IDLE : MOVE_HASH;
          if (first_free || first_room || !stash_ok) interval_r <= INTERVAL_W'(MOVE_INTERVAL - 1);
        end
        // The occupants' other buckets are hashed from a register, and the
        // result is registered before it addresses the RAMs
        MOVE_HASH: begin
          move_alt_r   <= move_alt;
          move_state_r <= MOVE_WAIT_ALT;
        end
        MOVE_WAIT_ALT: begin
          if (i_go) move_state_r <= MOVE_ALT;
        end
        MOVE_ALT: begin
          move_state_r <= MOVE_SECOND;
        end
        default: begin
          move_state_r <= MOVE_IDLE;
          interval_r   <= INTERVAL_W'(MOVE_INTERVAL - 1);
          if (!second_free && !second_room && !(i_retry)) begin
            retry_ok_r <= 1'b0;
          end
        end
      endcase
    end
  end

  // Changes to the stash key's buckets between the two reads of a move
  logic [1:0] home_touched;

  always_comb begin
    home_touched = '0;
    for (int push = 0; push < 3; push++) begin
      if (i_touch_valid[push] && i_touch_bucket[push] == move_home_r[i_touch_way[push]]) begin
        home_touched[i_touch_way[push]] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      home_touched_r <= '0;
    end else if (move_state_r == MOVE_FIRST) begin
      home_touched_r <= home_touched;
    end else begin
      home_touched_r <= home_touched_r | home_touched;
    end
  end

  assign o_entry = move_entry_r;

`ifndef SYNTHESIS
  a_move_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done |-> (!o_push_valid[0] || !slot_blocked(
      o_push_way[0], o_push_bucket[0], o_push_slot[0]
  )))
  else $error("alb_order_mover: move into a place that an op in flight holds");
`endif

endmodule
