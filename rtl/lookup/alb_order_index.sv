// ClOrdID index: a two-way cuckoo table of two-slot buckets with an
// eight-entry stash, probed for two keys per op. Inserts are decided late, so
// undecided inserts are kept as claims and decided writes in a window that
// overrides the RAM until they land. An insert's place is chosen at its
// decision, from the free places that it has followed since its probe. A
// mover takes stash entries back into the table, moving occupants to their
// other way when it has to.
module alb_order_index
  import alb_ptr_pkg::*;
#(
    parameter int unsigned ORDERS = 8192,
    parameter int unsigned WINDOW = 32,
    localparam int unsigned BUCKETS = ORDERS / 2,
    localparam int unsigned BUCKET_W = $clog2(BUCKETS),
    localparam int unsigned WINDOW_W = $clog2(WINDOW),
    localparam int unsigned TAGS = 2 ** PIPE_TAG_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Probe at issue
    input logic                               i_probe_valid,
    input logic                               i_probe_track,
    input logic [ORDER_KEY_W-1:0]             i_key_a,
    input logic [            1:0][HASH_W-1:0] i_hash_a,
    input logic [ORDER_KEY_W-1:0]             i_key_b,
    input logic [            1:0][HASH_W-1:0] i_hash_b,
    input logic [ PIPE_TAG_W-1:0]             i_tag,
    input logic                               i_claim_req,
    input logic                               i_claim_from_b,

    // Results one cycle after issue
    input  order_attr_t  i_claim_attr,
    output order_probe_t o_probe_a,
    output order_probe_t o_probe_b,
    output logic         o_claim,

    // Decisions from the risk unit
    input risk_feedback_t i_feedback,

    // Place of an insert at its decision, after every older op; the insert
    // is named a cycle ahead, at L1
    input  logic                        i_place_next_valid,
    input  logic       [PIPE_TAG_W-1:0] i_place_next_tag,
    output logic                        o_place_found,
    output order_loc_t                  o_place,

    // Init sweep
    input logic                i_sweep_valid,
    input logic [BUCKET_W-1:0] i_sweep_bucket,

    // Mover: it asks for an issue cycle left empty, so that its RAM read in
    // the next cycle finds the read ports free; a two-level move asks twice
    output logic o_mover_want,
    input  logic i_mover_go,
    output logic o_relocation,

    output logic [WINDOW_W:0] o_window_count,
    output logic              o_stash_insert
);

  localparam int unsigned SLOT_W = $bits(slot_state_t);

  typedef struct packed {
    logic insert;
    logic way;
    logic [BUCKET_W-1:0] bucket;
    logic slot;
    logic [ORDER_KEY_W-1:0] key;
    order_attr_t attr;
  } window_entry_t;

  // Mover reads
  logic mover_read;
  logic [1:0][1:0][BUCKET_W-1:0] mover_addr;  // copy, way
  logic [STASH_INDEX_W-1:0] move_entry;

  // Stage 1 registers
  logic [ORDER_KEY_W-1:0] s1_key_a;
  logic [ORDER_KEY_W-1:0] s1_key_b;
  logic [1:0][BUCKET_W-1:0] s1_bucket_a;
  logic [1:0][BUCKET_W-1:0] s1_bucket_b;
  logic [PIPE_TAG_W-1:0] s1_tag;
  logic s1_claim_req;
  logic s1_claim_from_b;

  // Slots that the probes of ops in flight matched, by tag; the mover leaves
  // them alone, because those ops write back to the place they found
  logic s1_track;
  logic [TAGS-1:0][1:0] match_valid_r;
  order_loc_t [TAGS-1:0][1:0] match_loc_r;

  // Claimer that each probe found on its key, by tag. An op that found a
  // claim deletes where that claimer's record puts the key, so when the
  // claimer decides, its place becomes the op's matched place.
  logic [TAGS-1:0][1:0] follow_valid_r;
  logic [TAGS-1:0][1:0][PIPE_TAG_W-1:0] follow_owner_r;

  // Claims of ops in flight, by tag
  logic [TAGS-1:0] claim_valid_r;
  logic [TAGS-1:0] claim_head_r;
  logic [TAGS-1:0] claim_placed_r;
  logic query_valid_r;  // insert at L2, named a cycle ahead
  logic [PIPE_TAG_W-1:0] query_tag_r;
  logic [ORDER_KEY_W-1:0] claim_key_r[TAGS];
  order_loc_t claim_loc_r[TAGS];
  order_attr_t claim_attr_r[TAGS];
  logic [1:0][BUCKET_W-1:0] claim_home_r[TAGS];

  // Stash
  logic [STASH_ENTRIES-1:0] stash_valid_r;
  logic [ORDER_KEY_W-1:0] stash_key_r[STASH_ENTRIES];
  order_attr_t stash_attr_r[STASH_ENTRIES];
  logic [1:0][BUCKET_W-1:0] stash_home_r[STASH_ENTRIES];

  // Window of decided index writes, oldest at head; entries between head and
  // write have landed and stay one more cycle for probes that read before
  window_entry_t window_r[WINDOW];
  logic [WINDOW_W-1:0] head_r;
  logic [WINDOW_W-1:0] write_r;
  logic [WINDOW_W-1:0] tail_r;
  logic [WINDOW_W:0] count_r;
  logic [WINDOW_W:0] unwritten_r;
  // Per window place: holds an entry, and no younger entry is for its slot
  logic [WINDOW-1:0] window_live_r;
  logic [WINDOW-1:0] window_newest_r;

  slot_state_t [1:0][1:0][1:0] ram_q;  // copy, way, slot

  // Stage 1 capture
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_track <= 1'b0;
      s1_claim_req <= 1'b0;
      s1_claim_from_b <= 1'b0;
      s1_tag <= '0;
      s1_key_a <= '0;
      s1_key_b <= '0;
      s1_bucket_a <= '0;
      s1_bucket_b <= '0;
    end else begin
      s1_track <= i_probe_valid && i_probe_track && !mover_read;
      s1_claim_req <= i_probe_valid && i_claim_req;
      s1_claim_from_b <= i_claim_from_b;
      if (mover_read) begin
        s1_key_a <= stash_key_r[move_entry];
        s1_bucket_a <= {mover_addr[0][1], mover_addr[0][0]};
        s1_bucket_b <= {mover_addr[1][1], mover_addr[1][0]};
      end else if (i_probe_valid) begin
        s1_tag   <= i_tag;
        s1_key_a <= i_key_a;
        s1_key_b <= i_key_b;
        for (int way = 0; way < 2; way++) begin
          s1_bucket_a[way] <= i_hash_a[way][BUCKET_W-1:0];
          s1_bucket_b[way] <= i_hash_b[way][BUCKET_W-1:0];
        end
      end
    end
  end

  // Window write port
  window_entry_t write_entry;
  logic write_fire;

  assign write_entry = window_r[write_r];
  assign write_fire  = (unwritten_r != '0) && !i_sweep_valid;

  // Index RAMs: two copies, each two ways of two slots
  for (genvar copy = 0; copy < 2; copy++) begin : g_copy
    for (genvar way = 0; way < 2; way++) begin : g_way
      for (genvar slot = 0; slot < 2; slot++) begin : g_slot
        logic [SLOT_W-1:0] rdata;
        logic we;
        logic [BUCKET_W-1:0] waddr;
        logic [SLOT_W-1:0] wdata;
        logic [BUCKET_W-1:0] raddr;

        assign raddr = mover_read ? mover_addr[copy][way] :
            (copy == 0) ? i_hash_a[way][BUCKET_W-1:0] : i_hash_b[way][BUCKET_W-1:0];
        assign we = i_sweep_valid ||
            (write_fire && (write_entry.way == 1'(way)) && (write_entry.slot == 1'(slot)));
        assign waddr = i_sweep_valid ? i_sweep_bucket : write_entry.bucket;
        assign wdata = i_sweep_valid ? '0 :
            SLOT_W'({write_entry.insert, write_entry.key, write_entry.attr});

        alb_ram_1r1w #(
            .DEPTH(BUCKETS),
            .WIDTH(SLOT_W)
        ) u_ram (
            .i_clk  (i_clk),
            .i_re   (i_probe_valid || mover_read),
            .i_raddr(raddr),
            .o_rdata(rdata),
            .i_we   (we),
            .i_waddr(waddr),
            .i_wdata(wdata)
        );

        assign ram_q[copy][way][slot] = slot_state_t'(rdata);
      end
    end
  end

  // Slot states after the window. At most one live entry is the newest for
  // a slot, so the matching places are ORed together with no age compare and
  // no priority between them.
  slot_state_t [1:0][1:0][1:0] state;  // copy, way, slot
  logic [1:0][1:0][1:0][WINDOW-1:0] window_hit;

  always_comb begin
    for (int copy = 0; copy < 2; copy++) begin
      for (int way = 0; way < 2; way++) begin
        for (int slot = 0; slot < 2; slot++) begin
          logic [BUCKET_W-1:0] bucket;
          slot_state_t written;
          bucket  = (copy == 0) ? s1_bucket_a[way] : s1_bucket_b[way];
          written = '0;
          for (int position = 0; position < WINDOW; position++) begin
            window_hit[copy][way][slot][position] =
                window_live_r[position] && window_newest_r[position] &&
                window_r[position].way == 1'(way) && window_r[position].slot == 1'(slot) &&
                window_r[position].bucket == bucket;
            if (window_hit[copy][way][slot][position]) begin
              written = written | {window_r[position].insert, window_r[position].key,
                                   window_r[position].attr};
            end
          end
          state[copy][way][slot] = (|window_hit[copy][way][slot]) ? written :
              ram_q[copy][way][slot];
        end
      end
    end
  end

  // Key probes. Found settles late, after the window and the key compares,
  // so the newest claim's place is picked without it and found only selects
  // between the two places at the end. Tested at every tag, it had a chain
  // of 32 muxes behind it.
  function automatic order_probe_t probe(
      input logic [ORDER_KEY_W-1:0] key, input slot_state_t [1:0][1:0] slots,
      input logic [1:0][BUCKET_W-1:0] buckets, input logic [STASH_ENTRIES-1:0] stash_valid,
      input logic [TAGS-1:0] claim_valid, input logic [TAGS-1:0] claim_hit);
    order_probe_t result;
    logic [3:0] slot_hit;
    logic [STASH_ENTRIES-1:0] stash_hit;
    logic [TAGS-1:0] claim_any;
    logic [3:0] slot_first;
    logic [STASH_ENTRIES-1:0] stash_first;
    logic [TAGS-1:0] claim_newest;
    logic seen;
    order_loc_t table_loc;
    order_attr_t table_attr;
    order_loc_t claim_loc;
    order_attr_t claim_attr;

    // Hits
    for (int place = 0; place < 4; place++) begin
      slot_hit[place] = slots[place/2][place%2].valid && slots[place/2][place%2].key == key;
    end
    for (int entry = 0; entry < STASH_ENTRIES; entry++) begin
      stash_hit[entry] = stash_valid[entry] && stash_key_r[entry] == key;
    end
    claim_any = claim_valid & claim_hit;

    // First slot or stash hit. The newest claim on the key names the op
    // whose outcome decides it.
    seen = 1'b0;
    for (int place = 0; place < 4; place++) begin
      slot_first[place] = slot_hit[place] && !seen;
      seen = seen || slot_hit[place];
    end
    for (int entry = 0; entry < STASH_ENTRIES; entry++) begin
      stash_first[entry] = stash_hit[entry] && !seen;
      seen = seen || stash_hit[entry];
    end
    seen = 1'b0;
    for (int tag = TAGS - 1; tag >= 0; tag--) begin
      claim_newest[tag] = claim_any[tag] && !seen;
      seen = seen || claim_any[tag];
    end

    // One-hot selects
    table_loc = '0;
    table_attr = '0;
    for (int place = 0; place < 4; place++) begin
      if (slot_first[place]) begin
        table_loc.way = table_loc.way | 1'(place / 2);
        table_loc.slot = table_loc.slot | 1'(place % 2);
        table_loc.bucket = table_loc.bucket | ORDER_BUCKET_W'(buckets[place/2]);
        table_attr = table_attr | slots[place/2][place%2].attr;
      end
    end
    for (int entry = 0; entry < STASH_ENTRIES; entry++) begin
      if (stash_first[entry]) begin
        table_loc.in_stash = 1'b1;
        table_loc.stash_index = table_loc.stash_index | STASH_INDEX_W'(entry);
        table_attr = table_attr | stash_attr_r[entry];
      end
    end
    result = '0;
    claim_loc = '0;
    claim_attr = '0;
    for (int tag = 0; tag < TAGS; tag++) begin
      if (claim_newest[tag]) begin
        result.owner_tag = result.owner_tag | PIPE_TAG_W'(tag);
        claim_loc = claim_loc | claim_loc_r[tag];
        claim_attr = claim_attr | claim_attr_r[tag];
      end
    end

    // A committed key keeps its own place and index
    result.found = (|slot_hit) || (|stash_hit);
    result.tentative = |claim_any;
    result.loc = result.found ? table_loc : claim_loc;
    result.attr = result.found ? table_attr : claim_attr;
    return result;
  endfunction

  logic [TAGS-1:0] claim_hit_a;
  logic [TAGS-1:0] claim_hit_b;

  always_comb begin
    for (int tag = 0; tag < TAGS; tag++) begin
      claim_hit_a[tag] = (claim_key_r[tag] == s1_key_a);
      claim_hit_b[tag] = (claim_key_r[tag] == s1_key_b);
    end
    o_probe_a = probe(s1_key_a, state[0], s1_bucket_a, stash_valid_r, claim_valid_r & claim_head_r,
                      claim_hit_a);
    o_probe_b = probe(s1_key_b, state[1], s1_bucket_b, stash_valid_r, claim_valid_r & claim_head_r,
                      claim_hit_b);
  end

  // An insert whose key is still claimed by an undecided op joins that claim
  // as the head that later probes see. At most one op of the chain commits,
  // since the risk unit rejects every later one as a duplicate once an
  // earlier one has committed. Every insert claims, and its place is chosen
  // only at its decision.
  logic claim_now;
  logic claim_join;
  order_attr_t claim_attr;

  assign claim_join = s1_claim_req && o_probe_a.tentative;
  assign claim_now = s1_claim_req;
  assign o_claim = claim_now;
  assign claim_attr = s1_claim_from_b ? o_probe_b.attr : i_claim_attr;

  // Feedback: claims become entries or vanish, deletes join the window
  logic fb_claim;
  logic fb_commit;
  order_loc_t fb_claim_loc;
  window_entry_t [4:0] push_entry;
  logic [4:0] push_valid;
  window_entry_t [1:0] move_push;
  logic [1:0] move_push_valid;
  logic move_done;

  assign fb_claim = i_feedback.valid && claim_valid_r[i_feedback.tag];
  assign fb_commit = fb_claim && i_feedback.commit;
  assign fb_claim_loc = claim_loc_r[i_feedback.tag];

  // Place that a deciding claimer leaves its key in: its own place when it
  // commits, else the place that it matched or followed itself
  logic handoff_valid;
  order_loc_t handoff_loc;

  assign handoff_valid = fb_commit || match_valid_r[i_feedback.tag][0];
  assign handoff_loc   = fb_commit ? fb_claim_loc : match_loc_r[i_feedback.tag][0];

  // A probe of this cycle that found the claim of the op now at W takes the
  // handoff at once. The claimer is picked from the hit bits rather than the
  // owner tag, to keep it off the probe's own path.
  order_probe_t [1:0] s1_probe;
  logic [1:0] probe_owner_decides;

  assign s1_probe = {o_probe_b, o_probe_a};
  assign probe_owner_decides[0] = fb_claim && claim_head_r[i_feedback.tag] &&
      claim_hit_a[i_feedback.tag];
  assign probe_owner_decides[1] = fb_claim && claim_head_r[i_feedback.tag] &&
      claim_hit_b[i_feedback.tag];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      match_valid_r  <= '0;
      match_loc_r    <= '0;
      follow_valid_r <= '0;
      follow_owner_r <= '0;
    end else begin
      for (int tag = 0; tag < TAGS; tag++) begin
        for (int key = 0; key < 2; key++) begin
          if (fb_claim && follow_valid_r[tag][key] &&
              follow_owner_r[tag][key] == i_feedback.tag) begin
            follow_valid_r[tag][key] <= 1'b0;
            match_valid_r[tag][key]  <= handoff_valid;
            match_loc_r[tag][key]    <= handoff_loc;
          end
        end
      end
      if (i_feedback.valid) begin
        match_valid_r[i_feedback.tag]  <= '0;
        follow_valid_r[i_feedback.tag] <= '0;
      end
      if (s1_track) begin
        for (int key = 0; key < 2; key++) begin
          follow_owner_r[s1_tag][key] <= s1_probe[key].owner_tag;
          if (probe_owner_decides[key]) begin
            follow_valid_r[s1_tag][key] <= 1'b0;
            match_valid_r[s1_tag][key]  <= handoff_valid;
            match_loc_r[s1_tag][key]    <= handoff_loc;
          end else begin
            follow_valid_r[s1_tag][key] <= s1_probe[key].tentative;
            match_valid_r[s1_tag][key]  <= s1_probe[key].found;
            match_loc_r[s1_tag][key]    <= s1_probe[key].loc;
          end
        end
      end
    end
  end

  always_comb begin
    push_valid = '0;
    push_entry = '0;
    for (int del = 0; del < 2; del++) begin
      push_valid[del] = i_feedback.valid && i_feedback.del_valid[del] &&
          !i_feedback.del_loc[del].in_stash;
      push_entry[del].insert = 1'b0;
      push_entry[del].way = i_feedback.del_loc[del].way;
      push_entry[del].bucket = BUCKET_W'(i_feedback.del_loc[del].bucket);
      push_entry[del].slot = i_feedback.del_loc[del].slot;
    end
    push_valid[2] = fb_commit && !fb_claim_loc.in_stash;
    push_entry[2].insert = 1'b1;
    push_entry[2].way = fb_claim_loc.way;
    push_entry[2].bucket = BUCKET_W'(fb_claim_loc.bucket);
    push_entry[2].slot = fb_claim_loc.slot;
    push_entry[2].key = claim_key_r[i_feedback.tag];
    push_entry[2].attr = claim_attr_r[i_feedback.tag];
    push_entry[2].attr.order_index = i_feedback.order_index;
    push_valid[4:3] = move_push_valid;
    push_entry[4:3] = move_push;
  end

  // Claims and stash
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claim_valid_r  <= '0;
      claim_head_r   <= '0;
      claim_placed_r <= '0;

      stash_valid_r  <= '0;
    end else begin
      if (fb_claim) begin
        claim_valid_r[i_feedback.tag] <= 1'b0;
      end
      if (claim_join) begin
        claim_head_r <= claim_head_r & ~(claim_valid_r & claim_hit_a);
      end
      if (query_valid_r && o_place_found) claim_placed_r[query_tag_r] <= 1'b1;
      if (claim_now) begin
        claim_valid_r[s1_tag]  <= 1'b1;
        claim_head_r[s1_tag]   <= 1'b1;
        claim_placed_r[s1_tag] <= 1'b0;
      end
      if (fb_commit && fb_claim_loc.in_stash) begin
        stash_valid_r[fb_claim_loc.stash_index] <= 1'b1;
      end
      for (int del = 0; del < 2; del++) begin
        if (i_feedback.valid && i_feedback.del_valid[del] && i_feedback.del_loc[del].in_stash) begin
          stash_valid_r[i_feedback.del_loc[del].stash_index] <= 1'b0;
        end
      end
      if (move_done) begin
        stash_valid_r[move_entry] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (query_valid_r) claim_loc_r[query_tag_r] <= o_place;
    if (claim_now) begin
      claim_key_r[s1_tag]  <= s1_key_a;
      claim_attr_r[s1_tag] <= claim_attr;
      claim_home_r[s1_tag] <= s1_bucket_a;
    end
    if (fb_commit && fb_claim_loc.in_stash) begin
      stash_key_r[fb_claim_loc.stash_index]  <= claim_key_r[i_feedback.tag];
      stash_attr_r[fb_claim_loc.stash_index] <= push_entry[2].attr;
      stash_home_r[fb_claim_loc.stash_index] <= claim_home_r[i_feedback.tag];
    end
  end

  assign o_stash_insert = fb_commit && fb_claim_loc.in_stash;

  // Mover
  logic [1:0] move_push_insert;
  logic [1:0] move_push_way;
  logic [1:0][BUCKET_W-1:0] move_push_bucket;
  logic [1:0] move_push_slot;
  logic [1:0][ORDER_KEY_W-1:0] move_push_key;
  order_attr_t [1:0] move_push_attr;
  logic [2:0] touch_way;
  logic [2:0][BUCKET_W-1:0] touch_bucket;

  always_comb begin
    for (int push = 0; push < 3; push++) begin
      touch_way[push] = push_entry[push].way;
      touch_bucket[push] = push_entry[push].bucket;
    end
    for (int push = 0; push < 2; push++) begin
      move_push[push] = '0;
      move_push[push].insert = move_push_insert[push];
      move_push[push].way = move_push_way[push];
      move_push[push].bucket = move_push_bucket[push];
      move_push[push].slot = move_push_slot[push];
      move_push[push].key = move_push_key[push];
      move_push[push].attr = move_push_attr[push];
    end
  end

  alb_order_mover #(
      .ORDERS(ORDERS)
  ) u_mover (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_go          (i_mover_go),
      .o_want        (o_mover_want),
      .o_read        (mover_read),
      .o_addr        (mover_addr),
      .i_state       (state),
      .i_stash_valid (stash_valid_r),
      .i_stash_key   (stash_key_r),
      .i_stash_attr  (stash_attr_r),
      .i_stash_home  (stash_home_r),
      .i_match_valid (match_valid_r),
      .i_match_loc   (match_loc_r),
      .i_claim_valid (claim_valid_r & claim_placed_r),
      .i_claim_loc   (claim_loc_r),
      .i_open_valid  (claim_valid_r & ~claim_placed_r),
      .i_open_home   (claim_home_r),
      .i_touch_valid (push_valid[2:0]),
      .i_touch_way   (touch_way),
      .i_touch_bucket(touch_bucket),
      .i_retry       ((|push_valid[1:0]) || (fb_claim && !fb_commit)),
      .o_done        (move_done),
      .o_entry       (move_entry),
      .o_push_valid  (move_push_valid),
      .o_push_insert (move_push_insert),
      .o_push_way    (move_push_way),
      .o_push_bucket (move_push_bucket),
      .o_push_slot   (move_push_slot),
      .o_push_key    (move_push_key),
      .o_push_attr   (move_push_attr)
  );

  assign o_relocation = move_done;

  // Free places of each insert in flight: its four slots and the stash as
  // its probe saw them, then every delete and commit of an older op. Claims
  // of other ops do not count, because an op that is rejected leaves its
  // place free. The mover keeps out of these buckets, and a stash entry that
  // it empties is left for later inserts, so the answer is the one at issue.
  logic [TAGS-1:0][1:0][1:0] cand_slot_r;
  logic [TAGS-1:0][STASH_ENTRIES-1:0] cand_stash_r;
  logic [TAGS-1:0][1:0][1:0] cand_slot_now;
  logic [TAGS-1:0][STASH_ENTRIES-1:0] cand_stash_now;
  logic [1:0][1:0] probe_slot_free;
  logic [1:0][1:0] probe_slot_now;
  logic [STASH_ENTRIES-1:0] probe_stash_now;
  logic [STASH_ENTRIES-1:0] stash_taken;
  logic [STASH_ENTRIES-1:0] stash_freed;

  function automatic logic [1:0][1:0] slots_after(
      input logic [1:0][1:0] free, input logic [1:0][BUCKET_W-1:0] home, input logic [2:0] valid,
      input window_entry_t [2:0] entry);
    logic [1:0][1:0] result;
    result = free;
    for (int push = 0; push < 3; push++) begin
      if (valid[push] && entry[push].bucket == home[entry[push].way]) begin
        result[entry[push].way][entry[push].slot] = !entry[push].insert;
      end
    end
    return result;
  endfunction

  // Stash changes of this cycle from ops
  always_comb begin
    stash_taken = '0;
    stash_freed = '0;
    if (fb_commit && fb_claim_loc.in_stash) stash_taken[fb_claim_loc.stash_index] = 1'b1;
    for (int del = 0; del < 2; del++) begin
      if (i_feedback.valid && i_feedback.del_valid[del] && i_feedback.del_loc[del].in_stash) begin
        stash_freed[i_feedback.del_loc[del].stash_index] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int tag = 0; tag < TAGS; tag++) begin
      cand_slot_now[tag] =
          slots_after(cand_slot_r[tag], claim_home_r[tag], push_valid[2:0], push_entry[2:0]);
      cand_stash_now[tag] = (cand_stash_r[tag] & ~stash_taken) | stash_freed;
    end
    for (int way = 0; way < 2; way++) begin
      for (int slot = 0; slot < 2; slot++) begin
        probe_slot_free[way][slot] = !state[0][way][slot].valid;
      end
    end
    probe_slot_now  = slots_after(probe_slot_free, s1_bucket_a, push_valid[2:0], push_entry[2:0]);
    probe_stash_now = (~stash_valid_r & ~stash_taken) | stash_freed;
  end

  always_ff @(posedge i_clk) begin
    cand_slot_r  <= cand_slot_now;
    cand_stash_r <= cand_stash_now;
    if (claim_now) begin
      cand_slot_r[s1_tag]  <= probe_slot_now;
      cand_stash_r[s1_tag] <= probe_stash_now;
    end
  end

  // The insert at L1 is read out a cycle early. At L2 only the deletes and
  // the commit of the op at W are applied, from registers, to keep the
  // lookup of the tag off the decision path. The op at W was asked in the
  // last cycle, so its place is the last answer.
  logic [1:0][1:0] query_slot_r;
  logic [STASH_ENTRIES-1:0] query_stash_r;
  logic [1:0][BUCKET_W-1:0] query_home_r;
  order_loc_t last_place_r;
  logic commit_now;
  logic [2:0] query_push_valid;
  window_entry_t [2:0] query_push;
  logic [STASH_ENTRIES-1:0] commit_stash;
  logic [1:0][1:0] query_slot_now;
  logic [STASH_ENTRIES-1:0] query_stash_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      query_valid_r <= 1'b0;
    end else begin
      query_valid_r <= i_place_next_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    query_tag_r   <= i_place_next_tag;
    query_slot_r  <= cand_slot_now[i_place_next_tag];
    query_stash_r <= cand_stash_now[i_place_next_tag];
    query_home_r  <= claim_home_r[i_place_next_tag];
    last_place_r  <= o_place;
  end

  assign commit_now = i_feedback.valid && i_feedback.commit;

  always_comb begin
    query_push_valid = push_valid[2:0];
    query_push = push_entry[2:0];
    query_push_valid[2] = commit_now && !last_place_r.in_stash;
    query_push[2].way = last_place_r.way;
    query_push[2].bucket = BUCKET_W'(last_place_r.bucket);
    query_push[2].slot = last_place_r.slot;
    commit_stash = '0;
    if (commit_now && last_place_r.in_stash) commit_stash[last_place_r.stash_index] = 1'b1;
    query_slot_now  = slots_after(query_slot_r, query_home_r, query_push_valid, query_push);
    query_stash_now = (query_stash_r & ~commit_stash) | stash_freed;
  end

  alb_order_place #(
      .ORDERS(ORDERS)
  ) u_place (
      .i_slot_free (query_slot_now),
      .i_buckets   (query_home_r),
      .i_stash_free(query_stash_now),
      .o_found     (o_place_found),
      .o_place     (o_place)
  );

  // Window pointers
  logic [2:0] push_count;
  logic retire;

  always_comb begin
    push_count = '0;
    for (int push = 0; push < 5; push++) begin
      push_count = push_count + 3'(push_valid[push]);
    end
  end

  assign retire = (count_r != unwritten_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= '0;
      write_r <= '0;
      tail_r <= '0;
      count_r <= '0;
      unwritten_r <= '0;
    end else begin
      head_r <= head_r + WINDOW_W'(retire);
      write_r <= write_r + WINDOW_W'(write_fire);
      tail_r <= tail_r + WINDOW_W'(push_count);
      count_r <= count_r + (WINDOW_W + 1)'(push_count) - (WINDOW_W + 1)'(retire);
      unwritten_r <= unwritten_r + (WINDOW_W + 1)'(push_count) - (WINDOW_W + 1)'(write_fire);
    end
  end

  // Live and newest flags. A push makes every older entry for its slot stale,
  // including one pushed earlier in the same cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_live_r   <= '0;
      window_newest_r <= '0;
    end else begin
      logic [WINDOW-1:0] live;
      logic [WINDOW-1:0] newest;
      logic [WINDOW_W-1:0] slot_index;
      logic [4:0][WINDOW_W-1:0] push_place;
      live   = window_live_r;
      newest = window_newest_r;
      if (retire) begin
        live[head_r] = 1'b0;
      end
      slot_index = tail_r;
      for (int push = 0; push < 5; push++) begin
        push_place[push] = slot_index;
        if (push_valid[push]) begin
          slot_index = slot_index + 1'b1;
        end
      end
      for (int push = 0; push < 5; push++) begin
        if (push_valid[push]) begin
          for (int position = 0; position < WINDOW; position++) begin
            if (window_r[position].way == push_entry[push].way &&
                window_r[position].slot == push_entry[push].slot &&
                window_r[position].bucket == push_entry[push].bucket) begin
              newest[position] = 1'b0;
            end
          end
        end
      end
      for (int push = 0; push < 5; push++) begin
        if (push_valid[push]) begin
          live[push_place[push]] = 1'b1;
        end
      end
      for (int push = 0; push < 5; push++) begin
        if (push_valid[push]) begin
          newest[push_place[push]] = 1'b1;
        end
      end
      for (int push = 0; push < 5; push++) begin
        for (int later = push + 1; later < 5; later++) begin
          if (push_valid[push] && push_valid[later] &&
              push_entry[later].way == push_entry[push].way &&
              push_entry[later].slot == push_entry[push].slot &&
              push_entry[later].bucket == push_entry[push].bucket) begin
            newest[push_place[push]] = 1'b0;
          end
        end
      end
      window_live_r   <= live;
      window_newest_r <= newest;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [WINDOW_W-1:0] slot_index;
    slot_index = tail_r;
    for (int push = 0; push < 5; push++) begin
      if (push_valid[push]) begin
        window_r[slot_index] <= push_entry[push];
        slot_index = slot_index + 1'b1;
      end
    end
  end

  assign o_window_count = count_r;

  // Credits are the issue stage's business
  logic unused_feedback;

  assign unused_feedback = i_feedback.credit_return;

`ifndef SYNTHESIS
  // The newest flags give the same slot states as a scan from the oldest entry
  slot_state_t [1:0][1:0][1:0] scan_state;

  always_comb begin
    for (int copy = 0; copy < 2; copy++) begin
      for (int way = 0; way < 2; way++) begin
        for (int slot = 0; slot < 2; slot++) begin
          logic [BUCKET_W-1:0] bucket;
          bucket = (copy == 0) ? s1_bucket_a[way] : s1_bucket_b[way];
          scan_state[copy][way][slot] = ram_q[copy][way][slot];
          for (int rank = 0; rank < WINDOW; rank++) begin
            logic [WINDOW_W-1:0] index;
            index = head_r + WINDOW_W'(rank);
            if ((WINDOW_W + 1)'(rank) < count_r && window_r[index].way == 1'(way) &&
                window_r[index].slot == 1'(slot) && window_r[index].bucket == bucket) begin
              scan_state[copy][way][slot].valid = window_r[index].insert;
              scan_state[copy][way][slot].key   = window_r[index].key;
              scan_state[copy][way][slot].attr  = window_r[index].attr;
            end
          end
        end
      end
    end
  end

  // One newest window entry per slot
  logic window_hit_shared;

  always_comb begin
    window_hit_shared = 1'b0;
    for (int copy = 0; copy < 2; copy++) begin
      for (int way = 0; way < 2; way++) begin
        for (int slot = 0; slot < 2; slot++) begin
          if (!$onehot0(window_hit[copy][way][slot])) window_hit_shared = 1'b1;
        end
      end
    end
  end

  a_window_one_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !window_hit_shared)
  else $error("alb_order_index: two window entries are newest for one slot");
  a_window_newest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_sweep_valid) !$isunknown(
      ram_q
  ) |-> (state == scan_state))
  else $error("alb_order_index: window newest flags disagree with the window scan");

  // Window and claims
  a_window_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (count_r + (WINDOW_W + 1)'(push_count)) <= (WINDOW_W + 1)'(WINDOW))
  else $error("alb_order_index: window overflow");
  a_commit_has_claim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_feedback.valid && i_feedback.commit) |-> claim_valid_r[i_feedback.tag])
  else $error("alb_order_index: commit without a claim");
  a_claim_tag_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    claim_now |-> (!claim_valid_r[s1_tag] || (fb_claim && i_feedback.tag == s1_tag)))
  else $error("alb_order_index: tag already holds a claim");
  a_place_query_claimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    query_valid_r |-> claim_valid_r[query_tag_r])
  else $error("alb_order_index: place asked for an op without a claim");
  a_commit_last_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fb_commit |-> (last_place_r == fb_claim_loc))
  else $error("alb_order_index: commit at W of another place than its answer");
  a_query_matches_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    query_valid_r |-> (query_slot_now == cand_slot_now[query_tag_r] &&
                       query_stash_now == cand_stash_now[query_tag_r]))
  else $error("alb_order_index: early read of an insert's places disagrees with its tag");
  a_commit_placed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fb_commit |-> claim_placed_r[i_feedback.tag])
  else $error("alb_order_index: commit of a claim without a place");
  a_stash_commit_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (fb_commit && fb_claim_loc.in_stash) |-> !stash_valid_r[fb_claim_loc.stash_index])
  else $error("alb_order_index: stash entry committed twice");

  // Claim follows
  logic follow_orphan;

  always_comb begin
    follow_orphan = 1'b0;
    for (int tag = 0; tag < TAGS; tag++) begin
      for (int key = 0; key < 2; key++) begin
        if (follow_valid_r[tag][key] && !claim_valid_r[follow_owner_r[tag][key]]) begin
          follow_orphan = 1'b1;
        end
      end
    end
  end

  a_owner_decides :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_track |-> ((probe_owner_decides[0] == (o_probe_a.tentative && fb_claim &&
                                             o_probe_a.owner_tag == i_feedback.tag)) &&
                  (probe_owner_decides[1] == (o_probe_b.tentative && fb_claim &&
                                             o_probe_b.owner_tag == i_feedback.tag))))
  else $error("alb_order_index: claimer at W differs from the claim that a probe found");
  a_follow_claimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !follow_orphan)
  else $error("alb_order_index: probe follows a claimer that has decided");
  a_mover_reads_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mover_read |-> !i_probe_valid)
  else $error("alb_order_index: mover read in a cycle with a probe");
  a_mover_go_when_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mover_go |-> o_mover_want)
  else $error("alb_order_index: mover started without a request");
  a_no_write_while_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sweep_valid |-> (unwritten_r == '0))
  else $error("alb_order_index: index write pending during the sweep");
`endif

endmodule
