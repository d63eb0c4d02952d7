// Field editor for 34, 9 and 10, and a translated 45, on one output stream.
// The first stage takes the session's message context, drops the old digits
// of the rewritten values, squeezes the beat and adds its bytes to the running
// checksum. On a message's first beat it also takes the session's BCD counter,
// and a two-cycle side pipeline prepares the new digits of 34, 45 and 9 before
// any beat needs them. The packer inserts the digits and packs beats.
// Contexts and digits sit in register files read a cycle ahead, at the session
// that the source names for its next beat, and the last writes are forwarded.
module alb_editor
  import alb_ptr_pkg::*;
  import alb_editor_pkg::*;
#(
    parameter int unsigned SESSIONS = 64,
    parameter bit OUTPUT = 0
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_valid,
    output logic       o_ready,
    input  edit_beat_t i_beat,

    // Session of the beat offered after the current one
    input logic [SESSION_W-1:0] i_next_session,

    output logic             m_tvalid,
    input  logic             m_tready,
    output logic      [63:0] m_tdata,
    output logic      [ 7:0] m_tkeep,
    output logic             m_tlast,
    output logic      [ 5:0] m_tuser,
    input  logic             i_cmd_valid,
    input  host_cmd_t        i_cmd,
    output logic             o_rsp_valid,
    output host_rsp_t        o_rsp,

    // Number given to each renumbered message, for the RefSeqNum map
    output logic                       o_sent_valid,
    output logic [      SESSION_W-1:0] o_sent_session,
    output logic [     SEQ_TEXT_W-1:0] o_sent_number,
    output logic                       o_sent_client,
    output logic [     SEQ_TEXT_W-1:0] o_sent_seq_text,
    output logic                       o_sent_order,
    output logic [CLORDID_CHARS*8-1:0] o_sent_cl_ord_id,
    output logic [        EPOCH_W-1:0] o_sent_epoch,

    // Digits of every session's next outbound 34
    output logic [SEQ_LEN_W-1:0] o_seq_digits[SESSIONS]
);

  localparam int unsigned SESSION_INDEX_W = (SESSIONS > 1) ? $clog2(SESSIONS) : 1;
  localparam logic [7:0] CHECKSUM_TAG_SUM = 8'h9E;

  // Message context between two beats of a session. The fields that only
  // client out uses come first, so exchange out stores a shorter word.
  typedef struct packed {
    logic [POS_W-1:0] ref_start;
    logic [POS_W-1:0] ref_end;
    logic [KEEP_W-1:0] ref_anchor;
    logic renumber;
    logic [BEAT_INDEX_W-1:0] beat_index;
    logic [POS_W-1:0] body_start;
    logic [POS_W-1:0] body_end;
    logic [POS_W-1:0] seq_start;
    logic [POS_W-1:0] seq_end;
    logic [POS_W-1:0] checksum_start;
    logic [POS_W-1:0] checksum_end;
    logic [KEEP_W-1:0] removed;
    logic [KEEP_W-1:0] summed;
    logic [KEEP_W-1:0] body_anchor;
    logic [KEEP_W-1:0] seq_anchor;
    logic [KEEP_W-1:0] checksum_anchor;
    logic [CHECKSUM_DIGITS-1:0] checksum_digits;
    logic [7:0] running;
  } context_t;

  // New digits of a session's current message and their checksum
  typedef struct packed {
    logic [SEQ_BCD_W-1:0] ref_digits;
    logic [SEQ_LEN_W-1:0] ref_len;
    logic [SEQ_BCD_W-1:0] seq_digits;
    logic [SEQ_LEN_W-1:0] seq_len;
    logic [BODY_BCD_W-1:0] body_digits;
    logic [BODY_LEN_W-1:0] body_len;
    logic [7:0] digit_sum;
  } digits_t;

  localparam int unsigned CONTEXT_BITS = $bits(context_t);
  localparam int unsigned CONTEXT_W = $bits(context_t) - (OUTPUT ? 0 : 2 * POS_W + KEEP_W);
  localparam int unsigned DIGITS_W = $bits(digits_t) - (OUTPUT ? 0 : SEQ_BCD_W + SEQ_LEN_W);

  // Register file reads, a cycle ahead of the beat
  logic [SESSION_INDEX_W-1:0] read_session;
  logic [SESSION_INDEX_W-1:0] read_session_r;
  logic [CONTEXT_W-1:0] context_word;
  logic [DIGITS_W-1:0] digits_word;
  context_t stored_context;
  digits_t stored_digits;

  // Context write-back, a cycle after the beat, and its forwarding
  logic write_valid_r;
  logic [SESSION_INDEX_W-1:0] write_session_r;
  context_t write_context_r;
  context_t next_context;
  logic near_hit;
  logic far_hit;
  logic far_valid_r;
  logic [SESSION_INDEX_W-1:0] far_session_r;
  context_t far_context_r;
  context_t beat_context;

  // Digit write and its forwarding
  digits_t prep2_digits;
  logic digits_late_r;
  logic [SESSION_INDEX_W-1:0] digits_late_session_r;
  logic digits_hit;
  digits_t digits_bypass_r;
  digits_t beat_digits;

  // Flags read only by the checks
  logic [SESSIONS-1:0] active_r;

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

  // Register file reads. A stalled beat is offered again, so its own session
  // is read. Otherwise the source names the session of its next beat.
  assign read_session = (i_valid && !o_ready) ? session : i_next_session[SESSION_INDEX_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_session_r <= '0;
    end else begin
      read_session_r <= read_session;
    end
  end

  logic unused_next_session;
  assign unused_next_session = ^i_next_session;

  alb_ram_1r1w #(
      .DEPTH(SESSIONS),
      .WIDTH(CONTEXT_W)
  ) u_contexts (
      .i_clk  (i_clk),
      .i_re   (i_rst_n),
      .i_raddr(read_session),
      .o_rdata(context_word),
      .i_we   (write_valid_r),
      .i_waddr(write_session_r),
      .i_wdata(write_context_r[CONTEXT_W-1:0])
  );

  assign stored_context = context_t'(($bits(context_t))'(context_word));

  // Forwarding. The beat of the cycle before is still in the write-back
  // register, and the one before that was written while this beat's read
  // went out, which returns the old word. Both are matched against the
  // session read, which is a register, so the source's late choice of its
  // next beat drives no compare.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      far_valid_r <= 1'b0;
    end else begin
      far_valid_r <= write_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    far_session_r <= write_session_r;
    far_context_r <= write_context_r;
  end

  assign near_hit = write_valid_r && (write_session_r == read_session_r);
  assign far_hit = far_valid_r && (far_session_r == read_session_r);

  assign beat_context = ({CONTEXT_BITS{near_hit}} & write_context_r) |
      ({CONTEXT_BITS{far_hit && !near_hit}} & far_context_r) |
      ({CONTEXT_BITS{!far_hit && !near_hit}} & stored_context);

  // Context of this beat
  always_comb begin
    if (i_beat.first) begin
      renumber = i_beat.desc.renumber;
      beat_index = '0;
      positions = positions_from_marks(marks);
      running = '0;
    end else begin
      renumber = beat_context.renumber;
      beat_index = beat_context.beat_index;
      positions.body_start = beat_context.body_start;
      positions.body_end = beat_context.body_end;
      positions.seq_start = beat_context.seq_start;
      positions.seq_end = beat_context.seq_end;
      positions.ref_start = beat_context.ref_start;
      positions.ref_end = beat_context.ref_end;
      positions.checksum_start = beat_context.checksum_start;
      positions.checksum_end = beat_context.checksum_end;
      running = beat_context.running;
    end
    // Exchange out keeps no 45, so synthesis drops its stored range
    if (!OUTPUT) begin
      positions.ref_start = '0;
      positions.ref_end   = '0;
    end
  end

  // Lane classes. Those of a session's next beat are worked out while the
  // current one passes and stored with the context, so this stage needs no
  // compare on the beat path. The first beat of a message never holds a
  // rewritten value.
  always_comb begin
    next_classes = classify(positions, beat_index + 1'b1, renumber);
    classes.removed = beat_context.removed & ~{KEEP_W{i_beat.first}};
    classes.summed = beat_context.summed | {KEEP_W{i_beat.first}};
    classes.anchor[EDIT_BODY_LENGTH] = beat_context.body_anchor & ~{KEEP_W{i_beat.first}};
    classes.anchor[EDIT_SEQ] = beat_context.seq_anchor & ~{KEEP_W{i_beat.first}};
    classes.anchor[EDIT_REF] = OUTPUT ? beat_context.ref_anchor & ~{KEEP_W{i_beat.first}} : '0;
    classes.anchor[EDIT_CHECKSUM] = beat_context.checksum_anchor & ~{KEEP_W{i_beat.first}};
    classes.checksum_digits = beat_context.checksum_digits & ~{CHECKSUM_DIGITS{i_beat.first}};
    kept = i_beat.keep & ~classes.removed;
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
    checksum_base = running + beat_digits.digit_sum;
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
    compact.checksum_digits = classes.checksum_digits;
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
  always_comb begin
    next_context = '0;
    next_context.renumber = renumber;
    next_context.beat_index = beat_index + 1'b1;
    next_context.body_start = positions.body_start;
    next_context.body_end = positions.body_end;
    next_context.seq_start = positions.seq_start;
    next_context.seq_end = positions.seq_end;
    next_context.ref_start = positions.ref_start;
    next_context.ref_end = positions.ref_end;
    next_context.checksum_start = positions.checksum_start;
    next_context.checksum_end = positions.checksum_end;
    next_context.removed = next_classes.removed;
    next_context.summed = next_classes.summed;
    next_context.body_anchor = next_classes.anchor[EDIT_BODY_LENGTH];
    next_context.seq_anchor = next_classes.anchor[EDIT_SEQ];
    next_context.ref_anchor = next_classes.anchor[EDIT_REF];
    next_context.checksum_anchor = next_classes.anchor[EDIT_CHECKSUM];
    next_context.checksum_digits = next_classes.checksum_digits;
    next_context.running = running_next;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= '0;
      write_valid_r <= 1'b0;
    end else begin
      write_valid_r <= accept;
      if (accept) begin
        active_r[session] <= !i_beat.last;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      write_session_r <= session;
      write_context_r <= next_context;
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
      .o_rsp         (o_rsp),
      .o_digits      (o_seq_digits)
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
    logic order;
    logic [CLORDID_CHARS*8-1:0] cl_ord_id;
    logic [EPOCH_W-1:0] epoch;
  } sent_t;

  localparam int unsigned SENT_DEPTH = 4;

  sent_t sent_in;
  sent_t sent_head;
  logic sent_full;
  logic sent_empty;
  logic [$clog2(SENT_DEPTH+1)-1:0] sent_count;
  logic port_start;

  // Client out writes no map entry, so its order bits are tied off
  assign sent_in.session   = i_beat.desc.session;
  assign sent_in.number    = counter_value;
  assign sent_in.client    = i_beat.desc.marks.from_client;
  assign sent_in.seq_text  = i_beat.desc.marks.seq_text;
  assign sent_in.order     = !OUTPUT && i_beat.desc.marks.order;
  assign sent_in.cl_ord_id = OUTPUT ? '0 : i_beat.desc.marks.cl_ord_id;
  assign sent_in.epoch     = OUTPUT ? '0 : i_beat.desc.marks.epoch;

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

  assign o_sent_valid     = port_start;
  assign o_sent_session   = sent_head.session;
  assign o_sent_number    = sent_head.number;
  assign o_sent_client    = sent_head.client;
  assign o_sent_seq_text  = sent_head.seq_text;
  assign o_sent_order     = sent_head.order;
  assign o_sent_cl_ord_id = sent_head.cl_ord_id;
  assign o_sent_epoch     = sent_head.epoch;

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

  // The running sum also covers the "10=" before the checksum digits, so
  // their sum (0x9E) is taken off here in advance
  always_comb begin
    logic [7:0] digit_count;
    digit_count = 8'(prep2_seq_len_r) + 8'(prep2_body_len_r) + 8'(prep2_ref_len_r);
    prep2_digit_sum = bcd_digit_sum(prep2_seq_r) + bcd_digit_sum(SEQ_BCD_W'(prep2_body_r)) +
        bcd_digit_sum(prep2_ref_r) + (digit_count << 5) + (digit_count << 4) - CHECKSUM_TAG_SUM;
  end

  always_comb begin
    prep2_digits = '0;
    prep2_digits.ref_digits = prep2_ref_r;
    prep2_digits.ref_len = prep2_ref_len_r;
    prep2_digits.seq_digits = prep2_seq_r;
    prep2_digits.seq_len = prep2_seq_len_r;
    prep2_digits.body_digits = prep2_body_r;
    prep2_digits.body_len = prep2_body_len_r;
    prep2_digits.digit_sum = prep2_digit_sum;
  end

  alb_ram_1r1w #(
      .DEPTH(SESSIONS),
      .WIDTH(DIGITS_W)
  ) u_digits (
      .i_clk  (i_clk),
      .i_re   (i_rst_n),
      .i_raddr(read_session),
      .o_rdata(digits_word),
      .i_we   (prep2_valid_r),
      .i_waddr(prep2_session_r),
      .i_wdata(prep2_digits[DIGITS_W-1:0])
  );

  assign stored_digits = digits_t'(($bits(digits_t))'(digits_word));

  // A digit write in the cycle of the read is forwarded
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      digits_late_r <= 1'b0;
    end else begin
      digits_late_r <= prep2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    digits_late_session_r <= prep2_session_r;
    digits_bypass_r <= prep2_digits;
  end

  assign digits_hit  = digits_late_r && (digits_late_session_r == read_session_r);
  assign beat_digits = digits_hit ? digits_bypass_r : stored_digits;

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
        packer_seq_digits_r <= beat_digits.seq_digits;
        packer_seq_len_r <= beat_digits.seq_len;
        packer_body_digits_r <= beat_digits.body_digits;
        packer_body_len_r <= beat_digits.body_len;
        packer_ref_digits_r <= beat_digits.ref_digits;
        packer_ref_len_r <= beat_digits.ref_len;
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

  // Register files against copies written the cycle of the beat, which is
  // what a flip-flop context would hold
  context_t shadow_context[SESSIONS];
  digits_t shadow_digits[SESSIONS];
  logic prep_forwarded;

  always_ff @(posedge i_clk) begin
    if (accept) shadow_context[session] <= next_context;
    if (prep2_valid_r) shadow_digits[prep2_session_r] <= prep2_digits;
  end

  assign prep_forwarded = (prep1_valid_r && (prep1_session_r == session)) ||
      (prep2_valid_r && (prep2_session_r == session));

  a_next_session :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && !i_beat.first |-> (read_session_r == session))
  else $error("alb_editor: beat of session %0d where %0d was read", session, read_session_r);

  a_context_forwarded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && !i_beat.first |->
      (beat_context[CONTEXT_W-1:0] == shadow_context[session][CONTEXT_W-1:0]))
  else $error("alb_editor: context of session %0d differs from the last write", session);

  a_digits_forwarded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && !i_beat.first && renumber && !prep_forwarded |->
      (beat_digits[DIGITS_W-1:0] == shadow_digits[session][DIGITS_W-1:0]))
  else $error("alb_editor: digits of session %0d differ from the last write", session);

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
