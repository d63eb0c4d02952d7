// Place for an insert: the first free slot of its two buckets, else the
// first free stash entry
module alb_order_place
  import alb_ptr_pkg::*;
#(
    parameter  int unsigned ORDERS   = 8192,
    localparam int unsigned BUCKET_W = $clog2(ORDERS / 2)
) (
    input logic [1:0][1:0] i_slot_free,
    input logic [1:0][BUCKET_W-1:0] i_buckets,
    input logic [STASH_ENTRIES-1:0] i_stash_free,

    output logic o_found,
    output order_loc_t o_place
);

  always_comb begin
    o_found = 1'b0;
    o_place = '0;
    for (int way = 0; way < 2; way++) begin
      for (int slot = 0; slot < 2; slot++) begin
        if (i_slot_free[way][slot] && !o_found) begin
          o_found = 1'b1;
          o_place.way = 1'(way);
          o_place.slot = 1'(slot);
          o_place.bucket = ORDER_BUCKET_W'(i_buckets[way]);
        end
      end
    end
    for (int entry = 0; entry < STASH_ENTRIES; entry++) begin
      if (i_stash_free[entry] && !o_found) begin
        o_found = 1'b1;
        o_place.in_stash = 1'b1;
        o_place.stash_index = STASH_INDEX_W'(entry);
      end
    end
  end

`ifndef SYNTHESIS
  // Places of a tag with no claim are never set, so only known inputs count
  always_comb begin
    a_found_when_free :
    assert final ($isunknown(
        {i_slot_free, i_stash_free}
    ) || o_found == ((|i_slot_free) || (|i_stash_free)))
    else $error("alb_order_place: free place missed");
    a_place_free :
    assert final ($isunknown(
        {i_slot_free, i_stash_free}
    ) || !o_found || (o_place.in_stash ? i_stash_free[o_place.stash_index] :
                      i_slot_free[o_place.way][o_place.slot]))
    else $error("alb_order_place: place offered that is taken");
  end
`endif

endmodule
