// Second stage of the field editor, which inserts the new digits and packs
// full output beats. Each compacted beat is taken in one pass, or in one pass
// per rewritten value when a beat holds more than one. A pass places its bytes
// behind the bytes still buffered, and the front eight leave as an output
// beat. A beat that ends a segment or a message flushes the buffer with tlast.
module alb_editor_packer
  import alb_ptr_pkg::*;
  import alb_editor_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_valid,
    output logic                           o_ready,
    input  compact_beat_t                  i_beat,
    input  logic          [ SEQ_BCD_W-1:0] i_seq_digits,
    input  logic          [ SEQ_LEN_W-1:0] i_seq_len,
    input  logic          [ SEQ_BCD_W-1:0] i_ref_digits,
    input  logic          [ SEQ_LEN_W-1:0] i_ref_len,
    input  logic          [BODY_BCD_W-1:0] i_body_digits,
    input  logic          [BODY_LEN_W-1:0] i_body_len,
    output logic                           m_tvalid,
    input  logic                           m_tready,
    output logic          [    DATA_W-1:0] m_tdata,
    output logic          [    KEEP_W-1:0] m_tkeep,
    output logic                           m_tlast,
    output logic          [ SESSION_W-1:0] m_tuser,
    // The first beat of a renumbered message is taken on the output
    output logic                           o_start
);

  localparam int unsigned CHUNK_COUNT_W = $clog2(CHUNK_BYTES + 1);

  // Held beat and pass progress
  logic beat_valid_r;
  compact_beat_t beat_r;
  logic [LANE_COUNT_W-1:0] pass_start_r;
  logic [EDIT_FIELDS-1:0] current_r;
  logic [EDIT_FIELDS-1:0] following_r;
  logic [EDIT_FIELDS-1:0] pending_r;
  logic [LANE_COUNT_W-1:0] pass_end_r;
  logic [LANE_COUNT_W-1:0] lead_r;
  logic [LANE_COUNT_W-1:0] span_r;
  logic next_removed_r;

  // Packer buffer
  logic [BUFFER_BYTES-1:0][7:0] buffer_r;
  logic [BUFFER_COUNT_W-1:0] count_r;
  logic flush_r;
  logic [SESSION_W-1:0] buffer_session_r;

  // Output register
  logic out_valid_r;
  logic [DATA_W-1:0] out_data_r;
  logic [KEEP_W-1:0] out_keep_r;
  logic out_last_r;
  logic [SESSION_W-1:0] out_user_r;

  logic take;
  logic pass_final;
  logic load;
  logic [EDIT_FIELDS-1:0] first_current;
  logic [EDIT_FIELDS-1:0] first_following;
  logic [LANE_COUNT_W-1:0] first_insert_at;
  logic [LANE_COUNT_W-1:0] first_pass_end;
  logic [EDIT_FIELDS-1:0] next_pending;
  logic [EDIT_FIELDS-1:0] next_following;
  logic [LANE_COUNT_W-1:0] next_insert_at;
  logic [LANE_COUNT_W-1:0] next_pass_end;
  logic [SEQ_LEN_W-1:0] insert_len;
  logic [SEQ_DIGITS-1:0][7:0] digit_bytes;
  logic [CHECKSUM_DIGITS*BCD_W-1:0] checksum_bcd;
  logic [CHUNK_BYTES-1:0][7:0] chunk;
  logic [CHUNK_COUNT_W-1:0] chunk_count;
  logic [BUFFER_BYTES-1:0][7:0] combined;
  logic [BUFFER_COUNT_W-1:0] combined_count;
  logic combined_flush;
  logic [SESSION_W-1:0] combined_session;
  logic out_free;
  logic emit;
  logic emit_last;
  logic next_removed;
  logic [LANE_COUNT_W-1:0] emit_count;

  // The anchors of the held beat live on in the pass registers
  logic unused_anchor;
  assign unused_anchor = ^beat_r.anchor;

  // Pass bounds. Rewritten fields come in message order, so the lowest
  // anchor left is the next in the beat. The bounds of a beat's first pass
  // are worked out as it loads, and those of each following pass as the one
  // before it is taken, so no pass decodes them on the buffer path.
  always_comb begin
    first_current   = i_beat.anchor & (~i_beat.anchor + 1'b1);
    first_following = i_beat.anchor & ~first_current;
    first_following = first_following & (~first_following + 1'b1);
    first_insert_at = i_beat.count;
    first_pass_end  = i_beat.count;
    for (int field = 0; field < EDIT_FIELDS; field++) begin
      if (first_current[field]) begin
        first_insert_at = LANE_COUNT_W'(i_beat.anchor_index[field]);
      end
      if (first_following[field]) begin
        first_pass_end = LANE_COUNT_W'(i_beat.anchor_index[field]);
      end
    end

    next_pending   = pending_r & ~following_r;
    next_following = next_pending & (~next_pending + 1'b1);
    next_insert_at = beat_r.count;
    next_pass_end  = beat_r.count;
    for (int field = 0; field < EDIT_FIELDS; field++) begin
      if (following_r[field]) begin
        next_insert_at = LANE_COUNT_W'(beat_r.anchor_index[field]);
      end
      if (next_following[field]) begin
        next_pass_end = LANE_COUNT_W'(beat_r.anchor_index[field]);
      end
    end
  end

  always_comb begin
    insert_len = '0;
    if (current_r[EDIT_BODY_LENGTH]) begin
      insert_len = SEQ_LEN_W'(i_body_len);
    end else if (current_r[EDIT_SEQ]) begin
      insert_len = i_seq_len;
    end else if (current_r[EDIT_REF]) begin
      insert_len = i_ref_len;
    end else if (current_r[EDIT_CHECKSUM]) begin
      insert_len = SEQ_LEN_W'($countones(beat_r.checksum_digits));
    end
  end

  assign pass_final   = (following_r == '0);

  // New digits of the current field, most significant first. A beat that
  // holds the end of a split 10 starts at the first digit it owns.
  always_comb begin
    checksum_bcd = checksum_to_bcd(beat_r.checksum);
    if (!beat_r.checksum_digits[0]) checksum_bcd = checksum_bcd << BCD_W;
    if (beat_r.checksum_digits[1:0] == 2'b00) checksum_bcd = checksum_bcd << BCD_W;
  end

  always_comb begin
    for (int digit = 0; digit < SEQ_DIGITS; digit++) begin
      digit_bytes[digit] = ASCII_ZERO | 8'(i_seq_digits[SEQ_BCD_W-1-digit*BCD_W-:BCD_W]);
      if (current_r[EDIT_REF]) begin
        digit_bytes[digit] = ASCII_ZERO | 8'(i_ref_digits[SEQ_BCD_W-1-digit*BCD_W-:BCD_W]);
      end
      if (current_r[EDIT_BODY_LENGTH] && (digit < BODY_DIGITS)) begin
        digit_bytes[digit] = ASCII_ZERO | 8'(i_body_digits[BODY_BCD_W-1-digit*BCD_W-:BCD_W]);
      end
      if (current_r[EDIT_CHECKSUM] && (digit < CHECKSUM_DIGITS)) begin
        digit_bytes[digit] =
            ASCII_ZERO | 8'(checksum_bcd[CHECKSUM_DIGITS*BCD_W-1-digit*BCD_W-:BCD_W]);
      end
    end
  end

  // Chunk of this pass: bytes before the anchor, new digits, the rest
  always_comb begin
    int lead;
    int tail_start;
    lead = int'(lead_r);
    tail_start = lead + int'(insert_len);
    for (int index = 0; index < CHUNK_BYTES; index++) begin
      chunk[index] = '0;
      for (int digit = 0; digit < SEQ_DIGITS; digit++) begin
        if ((digit < int'(insert_len)) && (index == lead + digit)) begin
          chunk[index] = digit_bytes[digit];
        end
      end
      for (int lane = 0; lane < KEEP_W; lane++) begin
        if ((index < lead) && (lane == int'(pass_start_r) + index)) begin
          chunk[index] = beat_r.bytes[lane];
        end
        if ((index >= tail_start) && (lane == int'(pass_start_r) + index - int'(insert_len))) begin
          chunk[index] = beat_r.bytes[lane];
        end
      end
    end
    chunk_count = CHUNK_COUNT_W'(span_r) + CHUNK_COUNT_W'(insert_len);
  end

  // A pass is taken only when the buffer has room for the largest chunk and
  // holds no flush, so the decision never waits on m_tready.
  assign take = beat_valid_r && !flush_r && (count_r <= BUFFER_COUNT_W'(TAKE_LIMIT));
  assign o_ready = i_rst_n && (!beat_valid_r || (take && pass_final));

  always_comb begin
    combined = buffer_r;
    combined_count = count_r;
    if (take) begin
      for (int index = 0; index < BUFFER_BYTES; index++) begin
        for (int offset = 0; offset < CHUNK_BYTES; offset++) begin
          if (index == int'(count_r) + offset) begin
            combined[index] = chunk[offset];
          end
        end
      end
      combined_count = count_r + BUFFER_COUNT_W'(chunk_count);
    end
    combined_flush   = flush_r || (take && pass_final && beat_r.flush);
    combined_session = take ? beat_r.session : buffer_session_r;
  end

  // Emission. A full buffer waits when the session's next beat holds only
  // old digits, because that beat may end the segment and a beat with no
  // bytes cannot carry tlast. A flush that finds the buffer empty follows a
  // beat that already ended the segment, so it sends nothing.
  assign out_free = !out_valid_r || m_tready;
  assign next_removed = take ? (pass_final && beat_r.next_removed) : next_removed_r;

  always_comb begin
    emit = 1'b0;
    emit_last = 1'b0;
    emit_count = '0;
    if (out_free) begin
      if (combined_count > BUFFER_COUNT_W'(KEEP_W)) begin
        emit = 1'b1;
        emit_count = LANE_COUNT_W'(KEEP_W);
      end else if (combined_count == BUFFER_COUNT_W'(KEEP_W)) begin
        emit = combined_flush || !next_removed;
        emit_last = combined_flush;
        emit_count = emit ? LANE_COUNT_W'(KEEP_W) : '0;
      end else if (combined_flush) begin
        emit = (combined_count != '0);
        emit_last = 1'b1;
        emit_count = LANE_COUNT_W'(combined_count);
      end
    end
  end

  // Held beat and the bounds of its next pass
  assign load = o_ready && i_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
      pass_start_r <= '0;
      current_r <= '0;
      following_r <= '0;
      pending_r <= '0;
      pass_end_r <= '0;
      lead_r <= '0;
      span_r <= '0;
    end else if (o_ready) begin
      beat_valid_r <= i_valid;
      pass_start_r <= '0;
      current_r <= load ? first_current : '0;
      following_r <= load ? first_following : '0;
      pending_r <= load ? (i_beat.anchor & ~first_current) : '0;
      pass_end_r <= load ? first_pass_end : '0;
      lead_r <= load ? first_insert_at : '0;
      span_r <= load ? first_pass_end : '0;
    end else if (take) begin
      pass_start_r <= pass_end_r;
      current_r <= following_r;
      following_r <= next_following;
      pending_r <= next_pending;
      pass_end_r <= next_pass_end;
      lead_r <= next_insert_at - pass_end_r;
      span_r <= next_pass_end - pass_end_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_removed_r <= 1'b0;
    end else if (take) begin
      next_removed_r <= pass_final && beat_r.next_removed;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_ready && i_valid) begin
      beat_r <= i_beat;
    end
  end

  // Buffer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      flush_r <= 1'b0;
      buffer_session_r <= '0;
    end else begin
      count_r <= combined_count - BUFFER_COUNT_W'(emit_count);
      flush_r <= combined_flush && !emit_last;
      buffer_session_r <= combined_session;
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit) begin
      buffer_r <= combined >> DATA_W;
    end else begin
      buffer_r <= combined;
    end
  end

  // Message starts. A message starts with the buffer empty, so the next beat
  // that leaves holds its first byte.
  logic start_taken;
  logic start_here;
  logic start_pending_r;
  logic start_renumber_r;
  logic out_start_r;

  assign start_taken = take && pass_final && beat_r.start;
  assign start_here  = start_pending_r || start_taken;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_pending_r  <= 1'b0;
      start_renumber_r <= 1'b0;
      out_start_r      <= 1'b0;
    end else begin
      if (out_free && emit) begin
        start_pending_r <= 1'b0;
        out_start_r     <= start_here && (start_taken ? beat_r.start_renumber : start_renumber_r);
      end else if (start_taken) begin
        start_pending_r <= 1'b1;
      end
      if (start_taken) start_renumber_r <= beat_r.start_renumber;
    end
  end

  assign o_start = m_tvalid && m_tready && out_start_r;

  // Output register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (out_free) begin
      out_valid_r <= emit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_free && emit) begin
      out_data_r <= combined[KEEP_W-1:0];
      out_keep_r <= KEEP_W'((1 << emit_count) - 1);
      out_last_r <= emit_last;
      out_user_r <= combined_session;
    end
  end

  assign m_tvalid = i_rst_n && out_valid_r;
  assign m_tdata  = out_data_r;
  assign m_tkeep  = out_keep_r;
  assign m_tlast  = out_last_r;
  assign m_tuser  = out_user_r;

`ifndef SYNTHESIS
  // AXI4-Stream output
  a_idle_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !m_tvalid)
  else $error("alb_editor_packer: tvalid in reset");

  a_hold_until_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      m_tvalid && !m_tready |=> m_tvalid && $stable(
      m_tdata
  ) && $stable(
      m_tkeep
  ) && $stable(
      m_tlast
  ) && $stable(
      m_tuser
  ))
  else $error("alb_editor_packer: output changed lead tready");

  a_keep_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) m_tvalid |-> (m_tkeep != '0))
  else $error("alb_editor_packer: beat with no bytes");

  a_partial_only_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) m_tvalid && !m_tlast |-> (m_tkeep == '1))
  else $error("alb_editor_packer: partial beat without tlast");

  a_keep_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      m_tvalid |-> ((m_tkeep & (m_tkeep + 1'b1)) == '0))
  else $error("alb_editor_packer: tkeep %b not contiguous from byte 0", m_tkeep);

  // Buffer never overflows, and holds one session
  a_buffer_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take |-> (int'(count_r) + int'(chunk_count) <= BUFFER_BYTES))
  else $error("alb_editor_packer: buffer overflow");

  a_start_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start_taken |-> (count_r == '0) && !start_pending_r)
  else $error("alb_editor_packer: message starts behind buffered bytes");

  a_chunk_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take |-> (chunk_count <= CHUNK_COUNT_W'(CHUNK_BYTES)) && (pass_end_r >= pass_start_r))
  else $error("alb_editor_packer: pass bounds out of order");

  a_one_session :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take && (count_r != '0) |-> (beat_r.session == buffer_session_r))
  else
    $error(
        "alb_editor_packer: session %0d joins a buffer of session %0d",
        beat_r.session,
        buffer_session_r
    );

  a_flush_has_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flush_r && (count_r == '0) |-> out_valid_r)
  else $error("alb_editor_packer: empty flush pending with a free output");

  // A flush is dropped only behind a beat that carried tlast
  logic ended_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ended_r <= 1'b1;
    end else if (out_free && emit) begin
      ended_r <= emit_last;
    end
  end

  a_drop_after_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_free && combined_flush && (combined_count == '0) |-> ended_r)
  else $error("alb_editor_packer: segment end lost with the buffer empty");
`endif

endmodule
