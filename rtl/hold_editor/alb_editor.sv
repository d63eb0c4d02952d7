// Field editor for 34, 9 and 10, and a translated 45, on one output stream.
// The first stage looks up the session's message context, drops the old
// digits of the rewritten values, squeezes the beat and adds its bytes to the
// running checksum. On a message's first beat it also takes the session's BCD
// counter, and a two-cycle side pipeline prepares the new digits of 34, 45 and
// 9 before any beat needs them. The packer inserts the digits and packs beats.
module alb_editor
  import alb_ptr_pkg::*;
  import alb_editor_pkg::*;
#(
    parameter int unsigned SESSIONS = 64,
    parameter bit OUTPUT = 0
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_valid,
    output logic              o_ready,
    input  edit_beat_t        i_beat,
    output logic              m_tvalid,
    input  logic              m_tready,
    output logic       [63:0] m_tdata,
    output logic       [ 7:0] m_tkeep,
    output logic              m_tlast,
    output logic       [ 5:0] m_tuser,
    input  logic              i_cmd_valid,
    input  host_cmd_t         i_cmd,
    output logic              o_rsp_valid,
    output host_rsp_t         o_rsp,

    // Number given to each renumbered message, for the RefSeqNum map
    output logic                  o_sent_valid,
    output logic [ SESSION_W-1:0] o_sent_session,
    output logic [SEQ_TEXT_W-1:0] o_sent_number,
    output logic                  o_sent_client,
    output logic [SEQ_TEXT_W-1:0] o_sent_seq_text
);

  localparam int unsigned SESSION_INDEX_W = (SESSIONS > 1) ? $clog2(SESSIONS) : 1;
  localparam logic [7:0] CHECKSUM_TAG_SUM = 8'h9E;

  // Message context of every session
  logic [SESSIONS-1:0] active_r;
  logic [SESSIONS-1:0] renumber_r;
  logic [BEAT_INDEX_W-1:0] beat_index_r[SESSIONS];
  edit_positions_t positions_r[SESSIONS];
  lane_classes_t classes_r[SESSIONS];
  logic [7:0] running_r[SESSIONS];
  logic [7:0] digit_sum_r[SESSIONS];
  logic [SEQ_BCD_W-1:0] seq_digits_r[SESSIONS];
  logic [SEQ_LEN_W-1:0] seq_len_r[SESSIONS];
  logic [BODY_BCD_W-1:0] body_digits_r[SESSIONS];
  logic [BODY_LEN_W-1:0] body_len_r[SESSIONS];
  logic [SEQ_BCD_W-1:0] ref_digits_r[SESSIONS];
  logic [SEQ_LEN_W-1:0] ref_len_r[SESSIONS];

  // First stage
  edit_marks_t marks;
  logic accept;
  logic packer_ready;
  logic [SESSION_INDEX_W-1:0] session;
  logic renumber;
  logic [BEAT_INDEX_W-1:0] beat_index;
  edit_positions_t positions;
  logic [7:0] running;
  lane_classes_t classes;
  lane_classes_t next_classes;
  logic classes_pending_r;
  logic [SESSION_INDEX_W-1:0] classes_session_r;
  lane_classes_t classes_next_r;
  logic [KEEP_W-1:0] kept;
  logic [KEEP_W-1:0] summed;
  logic [EDIT_FIELDS-1:0][KEEP_W-1:0] anchor_lane;
  logic [KEEP_W-1:0][LANE_COUNT_W-1:0] slot;
  logic [7:0] beat_sum;
  logic [7:0] running_next;
  logic [7:0] checksum_base;
  compact_beat_t compact;

  // Counter and digit preparation
  logic [SEQ_BCD_W-1:0] counter_value;
  logic [SEQ_LEN_W-1:0] counter_len;
  logic start_renumber;
  logic translate;
  logic swap;
  logic [SEQ_LEN_W-1:0] ref_new_len;
  logic [BODY_BIN_W-1:0] ref_growth;

  logic prep1_valid_r;
  logic [SESSION_INDEX_W-1:0] prep1_session_r;
  logic [SEQ_BCD_W-1:0] prep1_seq_r;
  logic [SEQ_LEN_W-1:0] prep1_seq_len_r;
  logic [BODY_BIN_W-1:0] prep1_body_r;
  logic [BODY_BCD_W-1:0] prep1_body_bcd;
  logic [BODY_LEN_W-1:0] prep1_body_len;
  logic [SEQ_BCD_W-1:0] prep1_ref_r;
  logic [SEQ_LEN_W-1:0] prep1_ref_len_r;

  logic prep2_valid_r;
  logic [SESSION_INDEX_W-1:0] prep2_session_r;
  logic [SEQ_BCD_W-1:0] prep2_seq_r;
  logic [SEQ_LEN_W-1:0] prep2_seq_len_r;
  logic [BODY_BCD_W-1:0] prep2_body_r;
  logic [BODY_LEN_W-1:0] prep2_body_len_r;
  logic [7:0] prep2_digit_sum;
  logic [SEQ_BCD_W-1:0] prep2_ref_r;
  logic [SEQ_LEN_W-1:0] prep2_ref_len_r;
  logic [SEQ_BCD_W-1:0] prep2_ref_next;
  logic [SEQ_BCD_W-1:0] packer_ref_digits_r;
  logic [SEQ_LEN_W-1:0] packer_ref_len_r;

  logic [SEQ_BCD_W-1:0] prep2_seq_next;
  logic [BODY_BCD_W-1:0] prep2_body_next;
  logic [SEQ_BCD_W-1:0] packer_seq_digits_r;
  logic [SEQ_LEN_W-1:0] packer_seq_len_r;
  logic [BODY_BCD_W-1:0] packer_body_digits_r;
  logic [BODY_LEN_W-1:0] packer_body_len_r;

  assign o_ready = packer_ready;
  assign accept = i_valid && o_ready;
  assign session = i_beat.desc.session[SESSION_INDEX_W-1:0];
  assign start_renumber = accept && i_beat.first && i_beat.desc.renumber;

  // Only client out translates 45
  always_comb begin
    marks = i_beat.desc.marks;
    marks.ref_found = OUTPUT && i_beat.desc.marks.ref_found;
  end

  // Context of this beat
  always_comb begin
    if (i_beat.first) begin
      renumber = i_beat.desc.renumber;
      beat_index = '0;
      positions = positions_from_marks(marks);
      running = '0;
    end else begin
      renumber = renumber_r[session];
      beat_index = beat_index_r[session];
      positions = positions_r[session];
      running = running_r[session];
    end
    // Exchange out keeps no 45, so synthesis drops its stored range
    if (!OUTPUT) begin
      positions.ref_start = '0;
      positions.ref_end   = '0;
    end
  end

  // Lane classes. Those of a session's next beat are worked out while the
  // current one passes, so this stage needs no compare on the beat path. They
  // reach the context a cycle later and are forwarded until then. The first
  // beat of a message never holds a rewritten value.
  always_comb begin
    next_classes = classify(positions, beat_index + 1'b1, renumber);
    classes = classes_r[session];
    if (classes_pending_r && (classes_session_r == session)) begin
      classes = classes_next_r;
    end
    if (!OUTPUT) classes.anchor[EDIT_REF] = '0;
    if (i_beat.first) begin
      classes = '0;
      classes.summed = '1;
    end
    kept   = i_beat.keep & ~classes.removed;
    summed = i_beat.keep & classes.summed;
    for (int field = 0; field < EDIT_FIELDS; field++) begin
      anchor_lane[field] = classes.anchor[field] & i_beat.keep;
    end
  end

  // Running checksum. The beat's own sum goes in last, because its lane
  // masks arrive late.
  always_comb begin
    logic [  KEEP_W-1:0][7:0] term;
    logic [KEEP_W/2-1:0][7:0] pair;
    logic [KEEP_W/4-1:0][7:0] quad;
    for (int lane = 0; lane < KEEP_W; lane++) begin
      term[lane] = summed[lane] ? i_beat.data[lane*8+:8] : 8'd0;
    end
    for (int index = 0; index < KEEP_W / 2; index++) begin
      pair[index] = term[2*index] + term[2*index+1];
    end
    for (int index = 0; index < KEEP_W / 4; index++) begin
      quad[index] = pair[2*index] + pair[2*index+1];
    end
    beat_sum = quad[0] + quad[1];
    running_next = running + beat_sum;
    checksum_base = running + digit_sum_r[session];
  end

  // Squeeze out removed lanes
  always_comb begin
    for (int lane = 0; lane < KEEP_W; lane++) begin
      slot[lane] = '0;
      for (int lower = 0; lower < lane; lower++) begin
        slot[lane] = slot[lane] + LANE_COUNT_W'(kept[lower]);
      end
    end

    compact = '0;
    compact.session = i_beat.desc.session;
    compact.count = slot[KEEP_W-1] + LANE_COUNT_W'(kept[KEEP_W-1]);
    compact.flush = i_beat.seg_end || i_beat.last;
    compact.start = i_beat.first;
    compact.start_renumber = i_beat.first && i_beat.desc.renumber;
    compact.next_removed = !i_beat.last && (next_classes.removed == '1);
    compact.checksum = checksum_base + beat_sum;
    for (int index = 0; index < KEEP_W; index++) begin
      for (int lane = 0; lane < KEEP_W; lane++) begin
        if (kept[lane] && (slot[lane] == LANE_COUNT_W'(index))) begin
          compact.bytes[index] = i_beat.data[lane*8+:8];
        end
      end
    end
    for (int field = 0; field < EDIT_FIELDS; field++) begin
      compact.anchor[field] = (anchor_lane[field] != '0);
      for (int lane = 0; lane < KEEP_W; lane++) begin
        if (anchor_lane[field][lane]) begin
          compact.anchor_index[field] = slot[lane][LANE_W-1:0];
        end
      end
    end
  end

  // Context update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r   <= '0;
      renumber_r <= '0;
      for (int index = 0; index < SESSIONS; index++) begin
        beat_index_r[index] <= '0;
      end
    end else if (accept) begin
      active_r[session] <= !i_beat.last;
      renumber_r[session] <= renumber;
      beat_index_r[session] <= beat_index + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      running_r[session] <= running_next;
      if (i_beat.first) begin
        positions_r[session] <= positions;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      classes_pending_r <= 1'b0;
    end else begin
      classes_pending_r <= accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      classes_session_r <= session;
      classes_next_r <= next_classes;
    end
    if (classes_pending_r) begin
      classes_r[classes_session_r] <= classes_next_r;
    end
  end

  // Outbound counters
  alb_editor_counters #(
      .SESSIONS(SESSIONS),
      .OUTPUT  (OUTPUT)
  ) u_counters (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_read_session(i_beat.desc.session),
      .o_read_value  (counter_value),
      .i_advance     (start_renumber),
      .i_cmd_valid   (i_cmd_valid),
      .i_cmd         (i_cmd),
      .o_rsp_valid   (o_rsp_valid),
      .o_rsp         (o_rsp)
  );

  assign counter_len = seq_digit_count(counter_value);

  // The new digits of a translated 45 replace the old ones, so BodyLength
  // grows by the difference, which may be negative
  assign translate = marks.ref_found;
  assign swap = translate && (marks.ref_offset < marks.seq_offset);
  assign ref_new_len = translate ? seq_digit_count(marks.ref_text) : '0;
  assign ref_growth  = translate ?
      BODY_BIN_W'(ref_new_len) - BODY_BIN_W'(i_beat.desc.marks.ref_len) : '0;

  // Number of each renumbered message, held until its first beat is taken on
  // the output, so the map sees a message from the cycle it has left
  typedef struct packed {
    logic [SESSION_W-1:0] session;
    logic [SEQ_TEXT_W-1:0] number;
    logic client;
    logic [SEQ_TEXT_W-1:0] seq_text;
  } sent_t;

  localparam int unsigned SENT_DEPTH = 4;

  sent_t sent_in;
  sent_t sent_head;
  logic sent_full;
  logic sent_empty;
  logic [$clog2(SENT_DEPTH+1)-1:0] sent_count;
  logic port_start;

  assign sent_in.session  = i_beat.desc.session;
  assign sent_in.number   = counter_value;
  assign sent_in.client   = i_beat.desc.marks.from_client;
  assign sent_in.seq_text = i_beat.desc.marks.seq_text;

  alb_fifo #(
      .DEPTH(SENT_DEPTH),
      .WIDTH($bits(sent_t))
  ) u_sent (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (start_renumber),
      .i_data (sent_in),
      .o_full (sent_full),
      .i_pop  (port_start),
      .o_data (sent_head),
      .o_empty(sent_empty),
      .o_count(sent_count)
  );

  assign o_sent_valid    = port_start;
  assign o_sent_session  = sent_head.session;
  assign o_sent_number   = sent_head.number;
  assign o_sent_client   = sent_head.client;
  assign o_sent_seq_text = sent_head.seq_text;

  // First preparation cycle, new BodyLength in BCD
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prep1_valid_r <= 1'b0;
    end else begin
      prep1_valid_r <= start_renumber;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_renumber) begin
      prep1_session_r <= session;
      prep1_seq_r <= swap ? marks.ref_text : counter_value;
      prep1_seq_len_r <= swap ? ref_new_len : counter_len;
      prep1_body_r <= BODY_BIN_W'(i_beat.desc.marks.body_length) + BODY_BIN_W'(counter_len) -
          BODY_BIN_W'(i_beat.desc.marks.seq_len) + ref_growth;
      prep1_ref_r <= swap ? counter_value : (translate ? marks.ref_text : '0);
      prep1_ref_len_r <= swap ? counter_len : ref_new_len;
    end
  end

  assign prep1_body_bcd = body_to_bcd(prep1_body_r);
  assign prep1_body_len = body_digit_count(prep1_body_bcd);

  // Second preparation cycle, digits left-aligned into the session's context
  // and their checksum
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prep2_valid_r <= 1'b0;
    end else begin
      prep2_valid_r <= prep1_valid_r;
    end
  end

  assign prep2_seq_next  = prep1_seq_r << (BCD_W * (SEQ_DIGITS - int'(prep1_seq_len_r)));
  assign prep2_body_next = prep1_body_bcd << (BCD_W * (BODY_DIGITS - int'(prep1_body_len)));
  assign prep2_ref_next  = prep1_ref_r << (BCD_W * (SEQ_DIGITS - int'(prep1_ref_len_r)));

  always_ff @(posedge i_clk) begin
    if (prep1_valid_r) begin
      prep2_session_r <= prep1_session_r;
      prep2_seq_r <= prep2_seq_next;
      prep2_seq_len_r <= prep1_seq_len_r;
      prep2_body_r <= prep2_body_next;
      prep2_body_len_r <= prep1_body_len;
      prep2_ref_r <= prep2_ref_next;
      prep2_ref_len_r <= prep1_ref_len_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (prep2_valid_r) begin
      ref_digits_r[prep2_session_r] <= prep2_ref_r;
      ref_len_r[prep2_session_r] <= prep2_ref_len_r;
      seq_digits_r[prep2_session_r] <= prep2_seq_r;
      seq_len_r[prep2_session_r] <= prep2_seq_len_r;
      body_digits_r[prep2_session_r] <= prep2_body_r;
      body_len_r[prep2_session_r] <= prep2_body_len_r;
    end
  end

  // The running sum also covers the "10=" before the checksum digits, so
  // their sum (0x9E) is taken off here in advance
  always_comb begin
    logic [7:0] digit_count;
    digit_count = 8'(prep2_seq_len_r) + 8'(prep2_body_len_r) + 8'(prep2_ref_len_r);
    prep2_digit_sum = bcd_digit_sum(prep2_seq_r) + bcd_digit_sum(SEQ_BCD_W'(prep2_body_r)) +
        bcd_digit_sum(prep2_ref_r) + (digit_count << 5) + (digit_count << 4) - CHECKSUM_TAG_SUM;
  end

  always_ff @(posedge i_clk) begin
    if (prep2_valid_r) begin
      digit_sum_r[prep2_session_r] <= prep2_digit_sum;
    end
  end

  // Digits of the beat's session go into the packer with the beat, so the
  // session lookup stays off the packer's buffer path. The second beat of a
  // message can be taken while its digits are still being prepared, so they
  // are forwarded from either preparation cycle.
  always_ff @(posedge i_clk) begin
    if (accept) begin
      if (prep1_valid_r && (prep1_session_r == session)) begin
        packer_seq_digits_r <= prep2_seq_next;
        packer_seq_len_r <= prep1_seq_len_r;
        packer_body_digits_r <= prep2_body_next;
        packer_body_len_r <= prep1_body_len;
        packer_ref_digits_r <= prep2_ref_next;
        packer_ref_len_r <= prep1_ref_len_r;
      end else if (prep2_valid_r && (prep2_session_r == session)) begin
        packer_seq_digits_r <= prep2_seq_r;
        packer_seq_len_r <= prep2_seq_len_r;
        packer_body_digits_r <= prep2_body_r;
        packer_body_len_r <= prep2_body_len_r;
        packer_ref_digits_r <= prep2_ref_r;
        packer_ref_len_r <= prep2_ref_len_r;
      end else begin
        packer_seq_digits_r <= seq_digits_r[session];
        packer_seq_len_r <= seq_len_r[session];
        packer_body_digits_r <= body_digits_r[session];
        packer_body_len_r <= body_len_r[session];
        packer_ref_digits_r <= ref_digits_r[session];
        packer_ref_len_r <= ref_len_r[session];
      end
    end
  end

  // Digit insertion and packing
  alb_editor_packer u_packer (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (i_valid),
      .o_ready      (packer_ready),
      .i_beat       (compact),
      .i_seq_digits (packer_seq_digits_r),
      .i_seq_len    (packer_seq_len_r),
      .i_ref_digits (packer_ref_digits_r),
      .i_ref_len    (packer_ref_len_r),
      .i_body_digits(packer_body_digits_r),
      .i_body_len   (packer_body_len_r),
      .m_tvalid     (m_tvalid),
      .m_tready     (m_tready),
      .m_tdata      (m_tdata),
      .m_tkeep      (m_tkeep),
      .m_tlast      (m_tlast),
      .m_tuser      (m_tuser),
      .o_start      (port_start)
  );

`ifndef SYNTHESIS
  logic [SESSION_W-1:0] last_session_r;
  logic last_flush_r;
  logic seen_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_beat_r <= 1'b0;
      last_flush_r <= 1'b1;
      last_session_r <= '0;
    end else if (accept) begin
      seen_beat_r <= 1'b1;
      last_flush_r <= i_beat.seg_end || i_beat.last;
      last_session_r <= i_beat.desc.session;
    end
  end

  // Numbers waiting for their message's first output beat
  a_sent_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start_renumber |-> !sent_full || port_start)
  else $error("alb_editor: more renumbered message starts in flight than the queue holds");

  a_sent_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) port_start |-> !sent_empty)
  else $error("alb_editor: message start on the output with no number waiting");

  logic unused_sent_count;
  assign unused_sent_count = ^sent_count;

  // Input stream rules
  a_session_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> (int'(i_beat.desc.session) < SESSIONS))
  else $error("alb_editor: session %0d out of range", i_beat.desc.session);

  a_first_starts_message :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && i_beat.first |-> !active_r[session])
  else $error("alb_editor: first beat while session %0d is mid-message", session);

  a_no_beat_outside_message :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && !i_beat.first |-> active_r[session])
  else $error("alb_editor: beat without first for idle session %0d", session);

  a_full_unless_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && !i_beat.last |-> (i_beat.keep == '1))
  else $error("alb_editor: partial beat %b before the message end", i_beat.keep);

  a_keep_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> (i_beat.keep != '0) && ((i_beat.keep & (i_beat.keep + 1'b1)) == '0))
  else $error("alb_editor: input tkeep %b not contiguous from byte 0", i_beat.keep);

  a_switch_at_segment_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && seen_beat_r && (i_beat.desc.session != last_session_r) |-> last_flush_r)
  else $error("alb_editor: session %0d starts without a segment end", i_beat.desc.session);

  a_valid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !o_ready |=> i_valid && $stable(
      i_beat
  ))
  else $error("alb_editor: input beat changed before ready");

  // The digits of 34 and 9 are ready only from the second beat on, and the
  // digit checksum from the fourth, which every valid message allows
  a_marks_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start_renumber |-> (positions.body_start >= POS_W'(KEEP_W)) &&
      (positions.body_start < positions.body_end) &&
      (positions.body_end < positions.seq_start) &&
      (positions.seq_start < positions.seq_end) &&
      (positions.seq_end + POS_W'(3) < positions.checksum_start) &&
      (positions.checksum_start < positions.checksum_end) &&
      (positions.checksum_start >= POS_W'(3 * KEEP_W)) &&
      ((positions.ref_end == positions.ref_start) ||
       ((positions.seq_end < positions.ref_start) && (positions.ref_start < positions.ref_end) &&
        (positions.ref_end + POS_W'(3) < positions.checksum_start))) &&
      (i_beat.desc.marks.msg_len <= MSG_LEN_W'(MAX_MSG_BYTES)))
  else $error("alb_editor: edit marks out of order for session %0d: %p", session, positions);
`endif

endmodule
