// Place for an insert of key a: a free slot of either bucket, else the
// stash. Failing both, the insert shares a place that is free in the table
// but claimed by an op in flight (held), and the risk unit decides at L2
// whether that op left it free.
module alb_order_place
  import alb_ptr_pkg::*;
#(
    parameter  int unsigned ORDERS   = 8192,
    localparam int unsigned BUCKET_W = $clog2(ORDERS / 2),
    localparam int unsigned TAGS     = 2 ** PIPE_TAG_W
) (
    input slot_state_t [1:0][1:0] i_slots,
    input logic [1:0][BUCKET_W-1:0] i_buckets,
    input logic [STASH_ENTRIES-1:0] i_stash_valid,
    input logic [TAGS-1:0] i_claim_valid,
    input order_loc_t i_claim_loc[TAGS],
    input logic [TAGS-1:0] i_tail_live,

    output logic o_place_found,
    output order_loc_t o_place,
    output logic o_held_found,
    output order_loc_t o_held_place,
    output logic [PIPE_TAG_W-1:0] o_held_tag,
    output logic [1:0][1:0] o_slot_tail,
    output logic [1:0][1:0][PIPE_TAG_W-1:0] o_slot_tail_tag,
    output logic [STASH_ENTRIES-1:0] o_stash_tail,
    output logic [STASH_ENTRIES-1:0][PIPE_TAG_W-1:0] o_stash_tail_tag
);

  always_comb begin
    logic [1:0][1:0] slot_taken;
    logic [STASH_ENTRIES-1:0] stash_taken;
    slot_taken = '0;
    stash_taken = i_stash_valid;
    o_slot_tail = '0;
    o_slot_tail_tag = '0;
    o_stash_tail = '0;
    o_stash_tail_tag = '0;
    for (int way = 0; way < 2; way++) begin
      for (int slot = 0; slot < 2; slot++) begin
        slot_taken[way][slot] = i_slots[way][slot].valid;
      end
    end
    for (int tag = 0; tag < TAGS; tag++) begin
      if (i_claim_valid[tag]) begin
        if (i_claim_loc[tag].in_stash) begin
          stash_taken[i_claim_loc[tag].stash_index] = 1'b1;
          if (i_tail_live[tag]) begin
            o_stash_tail[i_claim_loc[tag].stash_index] = 1'b1;
            o_stash_tail_tag[i_claim_loc[tag].stash_index] = PIPE_TAG_W'(tag);
          end
        end else if (i_claim_loc[tag].bucket ==
                     ORDER_BUCKET_W'(i_buckets[i_claim_loc[tag].way])) begin
          slot_taken[i_claim_loc[tag].way][i_claim_loc[tag].slot] = 1'b1;
          if (i_tail_live[tag]) begin
            o_slot_tail[i_claim_loc[tag].way][i_claim_loc[tag].slot] = 1'b1;
            o_slot_tail_tag[i_claim_loc[tag].way][i_claim_loc[tag].slot] = PIPE_TAG_W'(tag);
          end
        end
      end
    end
    o_place_found = 1'b0;
    o_place = '0;
    o_held_found = 1'b0;
    o_held_place = '0;
    o_held_tag = '0;
    for (int way = 0; way < 2; way++) begin
      for (int slot = 0; slot < 2; slot++) begin
        if (!slot_taken[way][slot] && !o_place_found) begin
          o_place_found = 1'b1;
          o_place.way = 1'(way);
          o_place.slot = 1'(slot);
          o_place.bucket = ORDER_BUCKET_W'(i_buckets[way]);
        end
        if (!i_slots[way][slot].valid && o_slot_tail[way][slot] && !o_held_found) begin
          o_held_found = 1'b1;
          o_held_place.way = 1'(way);
          o_held_place.slot = 1'(slot);
          o_held_place.bucket = ORDER_BUCKET_W'(i_buckets[way]);
          o_held_tag = o_slot_tail_tag[way][slot];
        end
      end
    end
    for (int entry = 0; entry < STASH_ENTRIES; entry++) begin
      if (!stash_taken[entry] && !o_place_found) begin
        o_place_found = 1'b1;
        o_place.in_stash = 1'b1;
        o_place.stash_index = STASH_INDEX_W'(entry);
      end
      if (!i_stash_valid[entry] && o_stash_tail[entry] && !o_held_found) begin
        o_held_found = 1'b1;
        o_held_place.in_stash = 1'b1;
        o_held_place.stash_index = STASH_INDEX_W'(entry);
        o_held_tag = o_stash_tail_tag[entry];
      end
    end
  end

`ifndef SYNTHESIS
  // A place is offered only when nothing holds it, and a held place only
  // when the table has it free
  always_comb begin
    a_place_free :
    assert final (!o_place_found ||
                  (o_place.in_stash ? !i_stash_valid[o_place.stash_index] :
                                      !i_slots[o_place.way][o_place.slot].valid))
    else $error("alb_order_place: place offered that the table holds");
    a_held_free :
    assert final (!o_held_found ||
                  (o_held_place.in_stash ? !i_stash_valid[o_held_place.stash_index] :
                                           !i_slots[o_held_place.way][o_held_place.slot].valid))
    else $error("alb_order_place: held place that the table holds");
  end
`endif

endmodule
