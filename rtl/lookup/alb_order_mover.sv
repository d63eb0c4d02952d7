// Mover of the ClOrdID index. It takes stash keys back into the table: into
// a free slot of the key's own buckets (level 1), or into the slot of an
// occupant that it moves to its other way (level 2). When no occupant has
// room, it moves one key of the occupants' other buckets to its own other
// bucket (level 3), so that the next try on the same stash key finds level 2.
// Each read takes an issue cycle left empty and is decided at once, and a
// move never takes a key or fills a slot that an op in flight has matched or
// claimed, nor touches the buckets of an insert whose place is still open. Stash entries are tried in turn, and one without room is skipped
// until a delete, a dropped claim or a far move.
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
    input logic       [TAGS-1:0][         1:0] i_match_valid,
    input order_loc_t [TAGS-1:0][         1:0] i_match_loc,
    input logic       [TAGS-1:0]               i_claim_valid,
    input order_loc_t                          i_claim_loc  [TAGS],
    input logic       [TAGS-1:0]               i_open_valid,
    input logic       [     1:0][BUCKET_W-1:0] i_open_home  [TAGS],

    // Index changes of this cycle other than the mover's own
    input logic [2:0]               i_touch_valid,
    input logic [2:0]               i_touch_way,
    input logic [2:0][BUCKET_W-1:0] i_touch_bucket,
    input logic                     i_retry,

    // A decided move: up to two window entries; done when the stash key is placed
    output logic                                             o_done,
    output logic        [STASH_INDEX_W-1:0]                  o_entry,
    output logic        [              1:0]                  o_push_valid,
    output logic        [              1:0]                  o_push_insert,
    output logic        [              1:0]                  o_push_way,
    output logic        [              1:0][   BUCKET_W-1:0] o_push_bucket,
    output logic        [              1:0]                  o_push_slot,
    output logic        [              1:0][ORDER_KEY_W-1:0] o_push_key,
    output order_attr_t [              1:0]                  o_push_attr
);

  localparam int unsigned MOVE_INTERVAL = 16;
  localparam int unsigned INTERVAL_W = $clog2(MOVE_INTERVAL);

  // State
  typedef enum logic [3:0] {
    MOVE_IDLE,
    MOVE_READ,
    MOVE_FIRST,
    MOVE_HASH,
    MOVE_WAIT_ALT,
    MOVE_ALT,
    MOVE_SECOND,
    MOVE_HASH_THIRD,
    MOVE_WAIT_THIRD,
    MOVE_READ_THIRD,
    MOVE_THIRD
  } move_state_e;

  move_state_e move_state_r;
  logic [STASH_INDEX_W-1:0] move_entry_r;
  logic [STASH_INDEX_W-1:0] next_entry;
  logic next_found;
  logic [STASH_ENTRIES-1:0] stuck_r;
  logic repeat_r;
  logic [1:0][BUCKET_W-1:0] move_home_r;  // way
  slot_state_t [1:0][1:0] move_occupant_r;  // way, slot of the stash key's buckets
  logic [1:0][1:0][BUCKET_W-1:0] move_alt_r;  // occupant's bucket in its other way
  slot_state_t [1:0][1:0][1:0] move_far_r;  // way, occupant slot, slot in the occupant's other bucket
  logic [1:0][1:0][BUCKET_W-1:0] move_far_alt_r;  // way, slot of the far key's other bucket
  logic group_r;  // occupant slot whose far keys level 3 reads
  logic third_room_r;
  logic [INTERVAL_W-1:0] interval_r;
  logic [1:0] home_touched_r;
  logic [1:0][1:0] alt_touched_r;

  // A place that an op in flight has matched or claimed. An insert whose
  // place is still open counts its free slots as they were at its probe, so
  // we keep out of its buckets until it has chosen.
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
      if (i_open_valid[tag] && i_open_home[tag][way] == bucket) hit = 1'b1;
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

  // Next stash entry after the last one tried; a level-3 step retries the same one
  always_comb begin
    logic [STASH_INDEX_W-1:0] entry;
    next_found = 1'b0;
    next_entry = move_entry_r;
    for (int offset = STASH_ENTRIES; offset >= 1; offset--) begin
      entry = move_entry_r + STASH_INDEX_W'(offset);
      if (i_stash_valid[entry] && !stuck_r[entry]) begin
        next_found = 1'b1;
        next_entry = entry;
      end
    end
    if (repeat_r && i_stash_valid[move_entry_r]) begin
      next_found = 1'b1;
      next_entry = move_entry_r;
    end
  end

  logic stash_ok;

  assign o_want = ((move_state_r == MOVE_IDLE) && next_found && (interval_r == '0)) ||
      (move_state_r == MOVE_WAIT_ALT) || (move_state_r == MOVE_WAIT_THIRD);
  assign stash_ok = i_stash_valid[move_entry_r] && !stash_blocked(move_entry_r);

  // Level 1: a free slot in one of the stash key's own buckets
  logic first_free;
  logic first_room;
  logic first_way;
  logic first_slot;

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
  end

  // Other buckets: of the occupants for level 2, of the far keys for level 3.
  // Hash [way][slot] gives a bucket of that way.
  logic [1:0][1:0][ORDER_KEY_W-1:0] hash_key;
  logic [1:0][1:0][BUCKET_W-1:0] hash_bucket;
  logic [1:0][1:0][HASH_W-BUCKET_W-1:0] unused_hash_high;
  logic third_hash;

  assign third_hash = (move_state_r == MOVE_HASH_THIRD);

  always_comb begin
    for (int way = 0; way < 2; way++) begin
      for (int slot = 0; slot < 2; slot++) begin
        hash_key[way][slot] = third_hash ? move_far_r[way][group_r][slot].key :
            move_occupant_r[1-way][slot].key;
        {unused_hash_high[way][slot], hash_bucket[way][slot]} =
            h3_hash(HT_ORDER, 1'(way), KEY_W'(hash_key[way][slot]));
      end
    end
  end

  // Level 2: an occupant whose other bucket has room; occupant (way, slot)
  // was read through copy slot, way 1 - way
  logic second_free;
  logic second_room;
  logic second_way;
  logic second_slot;
  logic second_target_slot;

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

  // Level 3: a far key whose other bucket has room. Far key (way, group, slot)
  // sits in slot slot of the other bucket of occupant (way, group), and its
  // own other bucket was read through copy slot, way way.
  logic third_free;
  logic third_room;
  logic third_way;
  logic third_slot;
  logic third_target_slot;

  always_comb begin
    third_free = 1'b0;
    third_room = 1'b0;
    third_way = 1'b0;
    third_slot = 1'b0;
    third_target_slot = 1'b0;
    for (int way = 0; way < 2; way++) begin
      for (int slot = 0; slot < 2; slot++) begin
        for (int target = 0; target < 2; target++) begin
          if (move_far_r[way][group_r][slot].valid && !i_state[slot][way][target].valid) begin
            third_room = 1'b1;
          end
          if (move_far_r[way][group_r][slot].valid && !i_state[slot][way][target].valid &&
              !third_free && !alt_touched_r[way][group_r] &&
              !slot_blocked(
                  1'(1 - way), move_alt_r[way][group_r], 1'(slot)
              ) && !slot_blocked(
                  1'(way), move_far_alt_r[way][slot], 1'(target)
              )) begin
            third_free = 1'b1;
            third_way = 1'(way);
            third_slot = 1'(slot);
            third_target_slot = 1'(target);
          end
        end
      end
    end
  end

  // Reads
  assign o_read = (move_state_r == MOVE_READ) || (move_state_r == MOVE_ALT) ||
      (move_state_r == MOVE_READ_THIRD);

  always_comb begin
    o_addr = '0;
    if (move_state_r == MOVE_READ) begin
      for (int copy = 0; copy < 2; copy++) begin
        o_addr[copy] = i_stash_home[move_entry_r];
      end
    end else if (move_state_r == MOVE_READ_THIRD) begin
      for (int way = 0; way < 2; way++) begin
        for (int slot = 0; slot < 2; slot++) begin
          o_addr[slot][way] = move_far_alt_r[way][slot];
        end
      end
    end else begin
      for (int way = 0; way < 2; way++) begin
        for (int slot = 0; slot < 2; slot++) begin
          o_addr[slot][1-way] = move_alt_r[way][slot];
        end
      end
    end
  end

  // Window entries of a decided move
  logic third_move;

  assign third_move = (move_state_r == MOVE_THIRD) && third_free;

  always_comb begin
    o_push_valid = '0;
    o_push_insert = 2'b11;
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
    if (move_state_r == MOVE_SECOND && second_free) begin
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
    // The far key's old slot is cleared, with no key, so that nothing reads
    // the clear as a place of that key
    if (third_move) begin
      o_push_valid = 2'b11;
      o_push_insert = 2'b01;
      o_push_way[0] = third_way;
      o_push_bucket[0] = move_far_alt_r[third_way][third_slot];
      o_push_slot[0] = third_target_slot;
      o_push_key[0] = move_far_r[third_way][group_r][third_slot].key;
      o_push_attr[0] = move_far_r[third_way][group_r][third_slot].attr;
      o_push_way[1] = !third_way;
      o_push_bucket[1] = move_alt_r[third_way][group_r];
      o_push_slot[1] = third_slot;
    end
  end

  // Sequence of one try
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      move_state_r <= MOVE_IDLE;
      move_entry_r <= '0;
      move_home_r <= '0;
      move_alt_r <= '0;
      move_occupant_r <= '0;
      move_far_r <= '0;
      move_far_alt_r <= '0;
      group_r <= 1'b0;
      third_room_r <= 1'b0;
      stuck_r <= '0;
      repeat_r <= 1'b0;
      interval_r <= '0;
    end else begin
      if (interval_r != '0) interval_r <= interval_r - 1'b1;

      // A delete, a dropped claim or a far move may open room next to a stuck
      // entry; an empty entry starts afresh
      if (i_retry || third_move) begin
        stuck_r <= '0;
      end else begin
        stuck_r <= stuck_r & i_stash_valid;
      end

      case (move_state_r)
        MOVE_IDLE: begin
          if (i_go) begin
            move_state_r <= MOVE_READ;
            move_entry_r <= next_entry;
            repeat_r <= 1'b0;
          end
        end
        MOVE_READ: begin
          move_home_r  <= i_stash_home[move_entry_r];
          move_state_r <= MOVE_FIRST;
        end
        // A free slot that an op in flight holds, or a stash key that one
        // has matched, is tried again later
        MOVE_FIRST: begin
          move_occupant_r <= i_state[0];
          if (first_free) begin
            move_state_r <= MOVE_IDLE;
          end else if (first_room || !stash_ok) begin
            move_state_r <= MOVE_IDLE;
            interval_r   <= INTERVAL_W'(MOVE_INTERVAL - 1);
          end else begin
            move_state_r <= MOVE_HASH;
          end
        end
        // Other buckets are hashed from a register, and the result is
        // registered before it addresses the RAMs
        MOVE_HASH: begin
          for (int way = 0; way < 2; way++) begin
            for (int slot = 0; slot < 2; slot++) begin
              move_alt_r[way][slot] <= hash_bucket[1-way][slot];
            end
          end
          move_state_r <= MOVE_WAIT_ALT;
        end
        MOVE_WAIT_ALT: begin
          if (i_go) move_state_r <= MOVE_ALT;
        end
        MOVE_ALT: begin
          move_state_r <= MOVE_SECOND;
        end
        MOVE_SECOND: begin
          for (int way = 0; way < 2; way++) begin
            for (int group = 0; group < 2; group++) begin
              for (int slot = 0; slot < 2; slot++) begin
                move_far_r[way][group][slot] <= i_state[group][1-way][slot];
              end
            end
          end
          group_r <= 1'b0;
          third_room_r <= 1'b0;
          if (second_free) begin
            move_state_r <= MOVE_IDLE;
          end else if (second_room || !stash_ok) begin
            move_state_r <= MOVE_IDLE;
            interval_r   <= INTERVAL_W'(MOVE_INTERVAL - 1);
          end else begin
            move_state_r <= MOVE_HASH_THIRD;
          end
        end
        MOVE_HASH_THIRD: begin
          move_far_alt_r <= hash_bucket;
          move_state_r   <= MOVE_WAIT_THIRD;
        end
        MOVE_WAIT_THIRD: begin
          if (i_go) move_state_r <= MOVE_READ_THIRD;
        end
        MOVE_READ_THIRD: begin
          move_state_r <= MOVE_THIRD;
        end
        // After a far key moved, the same stash key is tried again at once
        default: begin
          third_room_r <= third_room_r || third_room;
          if (third_free) begin
            move_state_r <= MOVE_IDLE;
            repeat_r <= 1'b1;
          end else if (!group_r) begin
            group_r <= 1'b1;
            move_state_r <= MOVE_HASH_THIRD;
          end else begin
            move_state_r <= MOVE_IDLE;
            if (third_room_r || third_room) begin
              interval_r <= INTERVAL_W'(MOVE_INTERVAL - 1);
            end else if (!i_retry) begin
              stuck_r[move_entry_r] <= 1'b1;
            end
          end
        end
      endcase
    end
  end

  // Deletes and commits that land on a bucket read earlier in the try
  logic [1:0] home_touched;
  logic [1:0][1:0] alt_touched;

  always_comb begin
    home_touched = '0;
    alt_touched  = '0;
    for (int push = 0; push < 3; push++) begin
      if (i_touch_valid[push] && i_touch_bucket[push] == move_home_r[i_touch_way[push]]) begin
        home_touched[i_touch_way[push]] = 1'b1;
      end
      for (int way = 0; way < 2; way++) begin
        for (int slot = 0; slot < 2; slot++) begin
          if (i_touch_valid[push] && i_touch_way[push] == 1'(1 - way) &&
              i_touch_bucket[push] == move_alt_r[way][slot]) begin
            alt_touched[way][slot] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      home_touched_r <= '0;
      alt_touched_r  <= '0;
    end else begin
      if (move_state_r == MOVE_FIRST) begin
        home_touched_r <= home_touched;
      end else begin
        home_touched_r <= home_touched_r | home_touched;
      end
      if (move_state_r == MOVE_SECOND) begin
        alt_touched_r <= alt_touched;
      end else begin
        alt_touched_r <= alt_touched_r | alt_touched;
      end
    end
  end

  assign o_entry = move_entry_r;

`ifndef SYNTHESIS
  a_move_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_push_valid[0] && o_push_insert[0]) |-> !slot_blocked(
      o_push_way[0], o_push_bucket[0], o_push_slot[0]
  ))
  else $error("alb_order_mover: move into a place that an op in flight holds");
  a_far_move_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    third_move |-> (o_push_valid == 2'b11 && !o_done && !slot_blocked(
      o_push_way[1], o_push_bucket[1], o_push_slot[1]
  )))
  else $error("alb_order_mover: far key moved from a place that an op in flight holds");
`endif

endmodule
