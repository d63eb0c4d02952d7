// Egress scheduler: emits decided messages, and host messages when
// INTERLEAVE is set, in quanta of one 32-byte line (four beats), by deadline.
// A message whose session has a later message waiting is urgent and, once
// served, runs to its end, broken only by single first beats of new messages
// that cut in when waiting would break their deadline. Other open messages
// take the spare quanta, oldest first. Without INTERLEAVE messages leave
// whole.
module alb_hold_sched
  import alb_ptr_pkg::*;
  import alb_hold_pkg::*;
#(
    parameter int unsigned SESSIONS = 64,
    parameter bit INTERLEAVE = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Cycle count, and the deadline of each session's oldest waiting message
    input logic [  TIME_W-1:0] i_now,
    input logic [SESSIONS-1:0] i_follow_valid,
    input logic [  TIME_W-1:0] i_follow_deadline[SESSIONS],

    // Decided message with its first line, and the sessions with an open message
    output logic [SESSIONS-1:0] o_busy,
    input logic [SESSIONS-1:0] i_wanted,
    input logic i_stream_valid,
    input logic [SESSION_W-1:0] i_stream_session,
    input logic i_new_valid,
    output logic o_new_ready,
    input hold_desc_t i_new_desc,
    input logic [LINE_BITS-1:0] i_new_line,
    input logic i_new_has_follower,
    input logic [TIME_W-1:0] i_new_deadline,

    // Host messages, whole, used only with INTERLEAVE
    input logic i_src_valid,
    output logic o_src_ready,
    input edit_beat_t i_src,

    // Line reads
    output logic o_rd_req,
    output logic [LINE_W-1:0] o_rd_line,
    input logic i_rd_grant,
    input logic [LINE_BITS-1:0] i_rd_data,
    output logic [PAGE_W-1:0] o_link_page,
    input logic [PAGE_W-1:0] i_link_next,

    // Pages of a finished message
    output logic o_free_valid,
    input logic i_free_ready,
    output page_chain_t o_free,

    // Beats toward the editor or the merger
    output logic o_valid,
    input logic i_ready,
    output edit_beat_t o_beat,

    // Session of the beat loaded into the output register this cycle
    output logic [SESSION_W-1:0] o_next_session
);

  localparam int unsigned CTX_W = $clog2(SESSIONS);
  localparam int unsigned AGE_W = TIME_W;
  localparam int unsigned RANK_W = TIME_W + 3;
  localparam int unsigned BEAT_W = $clog2(BEATS_PER_LINE);
  localparam int unsigned MSG_BEATS_W = MSG_LEN_W - 3;

  localparam int unsigned GROW_W = 3;

  // Every beat that the editor adds to a segment, where 9 or 34 gains
  // digits, holds the scheduler for a cycle when the segment ends. A 34 of
  // one digit can gain nine and 9 one more, which is two beats, and a 34 of
  // two digits only when 9 gains one too.
  function automatic logic [GROW_W-1:0] grown_beats(input logic [FIELD_LEN_W-1:0] seq_len,
                                                    input logic [MSG_LEN_W-1:0] body_length,
                                                    input logic [FIELD_LEN_W-1:0] body_length_len);
    logic body_carry;
    case (body_length_len)
      FIELD_LEN_W'(1): body_carry = (body_length + MSG_LEN_W'(8) >= MSG_LEN_W'(10));
      FIELD_LEN_W'(2): body_carry = (body_length + MSG_LEN_W'(8) >= MSG_LEN_W'(100));
      FIELD_LEN_W'(3): body_carry = (body_length + MSG_LEN_W'(8) >= MSG_LEN_W'(1000));
      default:         body_carry = 1'b0;
    endcase
    if ((seq_len <= FIELD_LEN_W'(1)) || ((seq_len == FIELD_LEN_W'(2)) && body_carry)) begin
      return GROW_W'(2);
    end
    return GROW_W'(1);
  endfunction

  typedef struct packed {
    logic host;
    logic [SESSION_W-1:0] session;
    logic [LINE_BITS-1:0] line;
    logic [BEAT_W-1:0] index;
    logic [MSG_LEN_W-1:0] remaining;
    logic first;
    logic [GROW_W-1:0] grow;
    edit_marks_t marks;
  } quantum_t;

  typedef enum logic [2:0] {
    PICK_NONE,
    PICK_NEW_LINE,
    PICK_NEW_HOST,
    PICK_HOST,
    PICK_OPEN_LINE,
    PICK_HELD
  } pick_e;

  typedef enum logic [1:0] {
    BUF_EMPTY,
    BUF_PENDING,
    BUF_FULL
  } buf_e;

  // Open message of each session: next line to read, its first beat, bytes
  // not yet emitted
  logic [SESSIONS-1:0] open_r;
  logic [PAGE_W-1:0] open_page_r[SESSIONS];
  logic [SESSIONS-1:0] open_line_bit_r;
  logic [BEAT_W-1:0] open_beat_r[SESSIONS];
  logic [MSG_LEN_W-1:0] open_remaining_r[SESSIONS];
  logic [PAGE_W-1:0] open_first_r[SESSIONS];
  logic [PAGE_W-1:0] open_last_r[SESSIONS];
  logic [MSG_PAGES_W-1:0] open_pages_r[SESSIONS];

  // Openings in flight, and the host message in progress
  logic [SESSIONS-1:0] readable;
  logic cons_valid_r;
  logic cons_finish_r;
  logic [CTX_W-1:0] cons_session_r;
  logic [MSG_LEN_W-1:0] cons_used_r;
  logic pend_valid_r;
  logic pend_cut_r;
  logic [CTX_W-1:0] pend_session_r;
  logic [MSG_LEN_W-1:0] pend_remaining_r;
  logic [PAGE_W-1:0] pend_first_r;
  logic [PAGE_W-1:0] pend_last_r;
  logic [MSG_PAGES_W-1:0] pend_pages_r;
  logic host_open_r;
  logic [CTX_W-1:0] host_session_r;

  // Keys and the comparison tree
  logic [AGE_W-1:0] open_count_r;
  logic [AGE_W-1:0] open_stamp_r[SESSIONS];
  logic [SESSIONS-1:0] urgent;
  logic [SESSIONS-1:0] streaming;
  logic [SESSIONS-1:0] target_open;
  logic buf_taken;
  logic current_valid_r;
  logic run_closing;
  logic buf_last_r;
  logic [CTX_W-1:0] fallback;
  logic [CTX_W-1:0] fallback_r;
  logic [CTX_W-1:0] current_r;
  logic current_open;
  logic tree_urgent;
  logic link_forward;
  logic [TIME_W-1:0] latest[SESSIONS];
  logic [TIME_W-1:0] slack[SESSIONS];
  logic [RANK_W-1:0] key[SESSIONS];
  logic [RANK_W-1:0] key_r[SESSIONS];
  logic tree_valid;
  logic [CTX_W-1:0] tree_index;

  // Urgent message that runs to its end
  logic run_valid_r;
  logic [CTX_W-1:0] run_session_r;
  logic run_start;
  logic run_end;

  // Line of the open message chosen next
  buf_e buf_state_r;
  logic [CTX_W-1:0] buf_session_r;
  logic [LINE_BITS-1:0] buf_line_r;
  logic [BEAT_W-1:0] buf_beat_r;
  logic buf_urgent_r;
  logic buf_drop;
  logic rd_req_r;
  logic [CTX_W-1:0] target_r;
  logic [CTX_W-1:0] last_served_r;

  // Quantum in progress and output register
  logic q_active_r;
  quantum_t q_r;
  logic out_valid_r;
  edit_beat_t out_r;
  logic stalled_r;
  logic free_new_r;
  logic free_pending;
  logic free_valid_r;
  page_chain_t free_r;

  logic [SESSIONS-1:0] busy;
  logic can_load;
  logic free_slot_ok;
  logic new_ok;
  logic host_new_ok;
  logic host_ok;
  logic open_line_ok;
  logic host_ending;
  pick_e pick;
  logic choosing;
  quantum_t picked;
  quantum_t cur;
  logic cur_valid;
  logic emit;
  logic beat_last;
  logic quantum_end;
  edit_beat_t beat;
  edit_beat_t cut_beat;
  logic new_continues;
  logic open_finishes;
  logic [MSG_LEN_W-1:0] buf_bytes;
  logic [MSG_LEN_W-1:0] buf_remaining;
  logic [CTX_W-1:0] new_session;
  logic [CTX_W-1:0] buf_session;
  logic target_valid;
  logic [CTX_W-1:0] target;
  logic read_want;
  logic read_go;
  logic [WMARK_W+1:0] unused_desc_bits;
  logic [GROW_W-1:0] unused_grow;

  // Beats the editor may still add: to the segment being loaded, to the
  // segments that ended in the last two cycles, and to those it flushes now
  logic [GROW_W-1:0] seg_grow_r;
  logic [GROW_W-1:0] ended_grow_r[2];
  logic [GROW_W-1:0] owed_r;
  logic [GROW_W-1:0] seg_grow_next;
  logic [GROW_W-1:0] ended_grow;
  logic seg_ends;
  logic [GROW_W-1:0] buf_grow_r;
  logic [TIME_W:0] grow_wait;

  // Cut-in
  logic [BEAT_W:0] quantum_left;
  logic [TIME_W:0] wait_cycles;
  logic [TIME_W-1:0] new_slack;
  logic [TIME_W-1:0] own_slack;
  logic new_late;
  logic own_late;
  logic patch_needed;
  logic cut_want;
  logic cut_now;
  logic cut_load;
  logic cut_hold;
  logic cut_line_r;
  logic held_valid_r;
  quantum_t held_r;

  assign unused_desc_bits = {i_new_desc.garbled, i_new_desc.overflow, i_new_desc.wmark};
  assign unused_grow = cur.grow;
  assign new_session = CTX_W'(i_new_desc.session);
  assign buf_session = buf_session_r;

  always_comb begin
    busy = open_r;
    if (host_open_r) busy[host_session_r] = 1'b1;
    if (pend_valid_r) busy[pend_session_r] = 1'b1;
    if (held_valid_r) busy[CTX_W'(held_r.session)] = 1'b1;
  end
  assign o_busy = busy;

  assign can_load = !out_valid_r || i_ready;
  assign free_pending = free_new_r || (cons_valid_r && cons_finish_r);
  assign free_slot_ok = !free_pending && (!free_valid_r || i_free_ready);
  assign host_ending = q_active_r && q_r.host && i_src_valid && i_src.last && can_load;

  // Bytes of the buffered line that belong to its message, and the bytes
  // left of it. A line put in the buffer by a cut-in comes a cycle before its
  // context.
  assign buf_bytes = MSG_LEN_W'(LINE_BYTES) - MSG_LEN_W'({buf_beat_r, 3'b000});
  assign buf_remaining = (pend_valid_r && pend_session_r == buf_session) ? pend_remaining_r :
      open_remaining_r[buf_session];

  // Candidates for the next quantum. The egress offers only messages of
  // sessions that are not busy, so that lookup stays off the pick path.
  assign new_ok = i_new_valid
      && (free_slot_ok || (i_new_desc.length > MSG_LEN_W'(LINE_BYTES)))
      && (INTERLEAVE || ((open_r == '0) && !pend_valid_r));
  assign host_new_ok = INTERLEAVE && i_src_valid && i_src.first && !host_open_r
      && !busy[CTX_W'(i_src.desc.session)];
  assign host_ok = INTERLEAVE && host_open_r && !host_ending;
  assign open_line_ok = (buf_state_r == BUF_FULL) && (free_slot_ok || !buf_last_r);

  // While a run is on, only its own lines are picked, and a new message
  // waits for its cut-in
  always_comb begin
    pick = PICK_NONE;
    if (INTERLEAVE) begin
      if (run_valid_r) begin
        if (open_line_ok && buf_session == run_session_r) pick = PICK_OPEN_LINE;
      end else if (cut_line_r && open_line_ok) pick = PICK_OPEN_LINE;
      else if (held_valid_r) pick = PICK_HELD;
      else if (new_ok) pick = PICK_NEW_LINE;
      else if (open_line_ok && buf_urgent_r) pick = PICK_OPEN_LINE;
      else if (host_new_ok) pick = PICK_NEW_HOST;
      else if (host_ok) pick = PICK_HOST;
      else if (open_line_ok) pick = PICK_OPEN_LINE;
    end else begin
      if (open_line_ok) pick = PICK_OPEN_LINE;
      else if (new_ok) pick = PICK_NEW_LINE;
    end
  end

  always_comb begin
    picked = '0;
    case (pick)
      PICK_NEW_LINE: begin
        picked.session = i_new_desc.session;
        picked.line = i_new_line;
        picked.remaining = i_new_desc.length;
        picked.first = 1'b1;
        picked.grow = grown_beats(i_new_desc.marks.seq_len, i_new_desc.marks.body_length,
                                  i_new_desc.marks.body_length_len);
        picked.marks = i_new_desc.marks;
      end
      PICK_NEW_HOST: begin
        picked.host = 1'b1;
        picked.grow = grown_beats(i_src.desc.marks.seq_len, i_src.desc.marks.body_length,
                                  i_src.desc.marks.body_length_len);
        picked.session = i_src.desc.session;
      end
      PICK_HOST: begin
        picked.host    = 1'b1;
        picked.session = SESSION_W'(host_session_r);
      end
      PICK_HELD: picked = held_r;
      PICK_OPEN_LINE: begin
        picked.session   = SESSION_W'(buf_session);
        picked.line      = buf_line_r;
        picked.index     = buf_beat_r;
        picked.remaining = buf_remaining;
        picked.grow      = buf_grow_r;
      end
      default:   ;
    endcase
  end

  // Cut-in. Waiting for the end of the current quantum costs the beats it
  // has left, the beats the editor may still add, and a whole quantum plus
  // one when a run waits for its next line. The first beat then goes in this
  // cycle, and the beat now in the output register ends its segment. A
  // stalled beat is never changed, so a cut that would have to change one
  // waits a cycle. The last quantum of a message no longer counts as busy,
  // so its session's next message must not cut into it.
  assign grow_wait = (TIME_W + 1)'(seg_grow_r) + (TIME_W + 1)'(ended_grow_r[0])
      + (TIME_W + 1)'(ended_grow_r[1]) + (TIME_W + 1)'(owed_r);

  always_comb begin
    logic [MSG_BEATS_W-1:0] message_left;
    message_left = beats_of_length(q_r.remaining);
    quantum_left = (BEAT_W + 1)'(BEATS_PER_LINE) - (BEAT_W + 1)'(q_r.index);
    if (!q_r.host && (MSG_BEATS_W'(quantum_left) > message_left)) begin
      quantum_left = (BEAT_W + 1)'(message_left);
    end
    if (q_active_r) begin
      wait_cycles = (TIME_W + 1)'(quantum_left) + grow_wait;
    end else begin
      wait_cycles = (TIME_W + 1)'(BEATS_PER_LINE + 1) + grow_wait;
    end
  end

  // The offer's deadline takes a waiting follower into account. A message
  // already past it cuts in only when waiting would also miss its own
  // deadline, which it can still meet, and no run is on. Otherwise cutting in
  // would only split the quantum in progress, or take a beat from the run
  // while the rest of the line waits for it, so it waits for the quantum's
  // end.
  assign new_slack = i_new_deadline - i_now;
  assign own_slack = i_new_desc.deadline - i_now;
  assign new_late = new_slack[TIME_W-1] || ({1'b0, new_slack} < wait_cycles);
  assign own_late = !run_valid_r && !own_slack[TIME_W-1] && ({1'b0, own_slack} < wait_cycles);
  assign patch_needed = out_valid_r && !out_r.seg_end;
  assign cut_want = INTERLEAVE && i_new_valid && (i_new_desc.length > MSG_LEN_W'(KEEP_W))
      && (q_active_r || run_valid_r) && ((new_late && !new_slack[TIME_W-1]) || own_late)
      && !(patch_needed && stalled_r)
      && !(q_active_r && CTX_W'(q_r.session) == new_session);
  assign cut_now = cut_want && can_load;

  always_comb begin
    cut_beat = '0;
    cut_beat.data = i_new_line[DATA_W-1:0];
    cut_beat.keep = '1;
    cut_beat.first = 1'b1;
    cut_beat.seg_end = 1'b1;
    cut_beat.desc.session = i_new_desc.session;
    cut_beat.desc.renumber = 1'b1;
    cut_beat.desc.marks = i_new_desc.marks;
  end

  // Quantum to emit from: the one in progress, or a new pick when idle
  assign cur_valid = q_active_r || (pick != PICK_NONE);
  assign cur = q_active_r ? q_r : picked;

  always_comb begin
    beat = '0;
    if (cur.host) begin
      beat = i_src;
      beat.desc.session = cur.session;
    end else begin
      beat.data         = cur.line[DATA_W*cur.index+:DATA_W];
      beat.keep         = keep_of(cur.remaining);
      beat.first        = cur.first && (cur.index == '0);
      beat.last         = (cur.remaining <= MSG_LEN_W'(KEEP_W));
      beat.desc.session = cur.session;
      if (beat.first) begin
        beat.desc.renumber = 1'b1;
        beat.desc.marks    = cur.marks;
      end
    end
  end

  assign emit = can_load && !cut_now && cur_valid && (!cur.host || i_src_valid);
  assign beat_last = beat.last;
  assign quantum_end = emit && (beat_last || (cur.index == BEAT_W'(BEATS_PER_LINE - 1)));
  assign seg_ends = emit && (beat_last || (INTERLEAVE && quantum_end
      && !(q_active_r && choosing && picked.session == cur.session)));
  assign o_src_ready = emit && cur.host;

  // A pick is taken when idle, or at the end of the quantum in progress
  assign choosing = can_load && !cut_now && (pick != PICK_NONE) && (!q_active_r || quantum_end);
  assign o_new_ready = (choosing && (pick == PICK_NEW_LINE)) || cut_now;
  assign new_continues = (pick == PICK_NEW_LINE) && (i_new_desc.length > MSG_LEN_W'(LINE_BYTES));
  assign open_finishes = (pick == PICK_OPEN_LINE) && buf_last_r;

  // Runs: a new message with a follower, whether picked or cut in, or an
  // urgent buffered line, starts one when none is on, and it ends with the
  // message's last line
  assign run_start = INTERLEAVE && !run_valid_r
      && ((cut_now && i_new_has_follower)
      || (choosing && (pick == PICK_NEW_LINE) && new_continues && i_new_has_follower)
      || (choosing && (pick == PICK_OPEN_LINE) && buf_urgent_r && !open_finishes));
  assign run_end = run_valid_r && ((choosing && (pick == PICK_OPEN_LINE) && open_finishes)
      || !busy[run_session_r]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_valid_r   <= 1'b0;
      run_session_r <= '0;
    end else begin
      if (run_end) run_valid_r <= 1'b0;
      if (run_start) begin
        run_valid_r   <= 1'b1;
        run_session_r <= (cut_now || pick == PICK_NEW_LINE) ? new_session : buf_session;
      end
    end
  end

  // Open messages. A line's context advances when the line is used rather
  // than when it is read, so a buffered line can be dropped for a run.
  assign o_link_page = open_page_r[cons_session_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r          <= '0;
      open_line_bit_r <= '0;
      for (int s = 0; s < SESSIONS; s++) begin
        open_page_r[s]      <= '0;
        open_beat_r[s]      <= '0;
        open_remaining_r[s] <= '0;
        open_first_r[s]     <= '0;
        open_last_r[s]      <= '0;
        open_pages_r[s]     <= '0;
      end
    end else begin
      if (pend_valid_r) begin
        open_r[pend_session_r]           <= 1'b1;
        open_page_r[pend_session_r]      <= pend_first_r;
        open_line_bit_r[pend_session_r]  <= !pend_cut_r;
        open_beat_r[pend_session_r]      <= pend_cut_r ? BEAT_W'(1) : '0;
        open_remaining_r[pend_session_r] <= pend_remaining_r;
        open_first_r[pend_session_r]     <= pend_first_r;
        open_last_r[pend_session_r]      <= pend_last_r;
        open_pages_r[pend_session_r]     <= pend_pages_r;
      end
      if (cons_valid_r) begin
        if (cons_finish_r) begin
          open_r[cons_session_r] <= 1'b0;
        end else begin
          open_remaining_r[cons_session_r] <= open_remaining_r[cons_session_r] - cons_used_r;
          open_beat_r[cons_session_r] <= '0;
          open_line_bit_r[cons_session_r] <= !open_line_bit_r[cons_session_r];
          if (open_line_bit_r[cons_session_r]) begin
            open_page_r[cons_session_r] <= i_link_next;
          end
        end
      end
    end
  end

  // A newly opened message enters its context a cycle after its pick, and a
  // used line leaves it a cycle after its pick, which keeps the pick out of
  // the context write decode. The new message counts as busy from its pick
  // on.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cons_valid_r   <= 1'b0;
      cons_finish_r  <= 1'b0;
      cons_session_r <= '0;
      cons_used_r    <= '0;
    end else begin
      cons_valid_r   <= choosing && pick == PICK_OPEN_LINE;
      cons_finish_r  <= open_finishes;
      cons_session_r <= buf_session;
      cons_used_r    <= buf_bytes;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r   <= 1'b0;
      pend_cut_r     <= 1'b0;
      pend_session_r <= '0;
    end else begin
      pend_valid_r   <= (choosing && new_continues) || cut_now;
      pend_cut_r     <= cut_now;
      pend_session_r <= new_session;
    end
  end

  always_ff @(posedge i_clk) begin
    pend_remaining_r <= i_new_desc.length - MSG_LEN_W'(cut_now ? KEEP_W : LINE_BYTES);
    pend_first_r     <= i_new_desc.first_page;
    pend_last_r      <= i_new_desc.last_page;
    pend_pages_r     <= i_new_desc.pages;
  end

  // Host message
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_open_r    <= 1'b0;
      host_session_r <= '0;
    end else begin
      if (choosing && pick == PICK_NEW_HOST) begin
        host_open_r    <= 1'b1;
        host_session_r <= CTX_W'(i_src.desc.session);
      end
      if (emit && cur.host && beat_last) begin
        host_open_r <= 1'b0;
      end
    end
  end

  // A message whose last line was just used is still in its context for a
  // cycle, and is not read again
  always_comb begin
    readable = open_r;
    if (cons_valid_r && cons_finish_r) readable[cons_session_r] = 1'b0;
  end

  // Keys: an urgent message by its follower's deadline less its own beats
  // and a cycle for the hand-over, the earliest first, then the message of
  // the session streaming in, which is the likeliest to get a follower soon,
  // then the others by age, the oldest first
  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      latest[s] = i_follow_deadline[s] - TIME_W'(beats_of_length(open_remaining_r[s])) - TIME_W'(1);
      slack[s] = latest[s] - i_now;
      urgent[s] = readable[s] && i_follow_valid[s];
      streaming[s] = i_stream_valid && (i_stream_session == SESSION_W'(s));
      key[s] = {
        readable[s],
        urgent[s],
        streaming[s],
        urgent[s] ? {slack[s][TIME_W-1], ~slack[s][TIME_W-2:0]} : open_count_r - open_stamp_r[s]
      };
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < SESSIONS; s++) begin
        key_r[s] <= '0;
      end
    end else begin
      key_r <= key;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_count_r <= '0;
      for (int s = 0; s < SESSIONS; s++) begin
        open_stamp_r[s] <= '0;
      end
    end else if (pend_valid_r) begin
      open_count_r                 <= open_count_r + AGE_W'(1);
      open_stamp_r[pend_session_r] <= open_count_r;
    end
  end

  alb_hold_largest #(
      .ENTRIES(SESSIONS),
      .SIZE_W (RANK_W)
  ) u_tree (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_size (key_r),
      .o_valid(tree_valid),
      .o_index(tree_index)
  );

  // The message started last goes on among those without a follower, because
  // its session is the likeliest to end another message soon
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      current_valid_r <= 1'b0;
      current_r       <= '0;
    end else if (cut_now || (choosing && pick == PICK_NEW_LINE && new_continues)) begin
      current_valid_r <= 1'b1;
      current_r       <= new_session;
    end else if (buf_taken && open_finishes && buf_session == current_r) begin
      current_valid_r <= 1'b0;
    end
  end

  assign current_open = current_valid_r && target_open[current_r];
  assign tree_urgent = tree_valid && urgent[tree_index] && target_open[tree_index];

  // Which open message to read next: the run, else the tree's choice, which
  // is three cycles old, or the message started last. When these have
  // closed, the stand-in below is read. The read may go in the cycle that
  // takes or drops the buffered line, so a message whose last line is
  // buffered counts as closed already. The choice depends on registers
  // only, and the pick only enables it. A message just opened can be chosen
  // a cycle before its context is written, because the read leaves a cycle
  // later.
  assign buf_taken = choosing && (pick == PICK_OPEN_LINE);

  assign run_closing = (buf_state_r == BUF_FULL) && buf_last_r && (buf_session == run_session_r);

  always_comb begin
    target_open = readable;
    if (pend_valid_r) target_open[pend_session_r] = 1'b1;
    if ((buf_state_r == BUF_FULL) && buf_last_r) target_open[buf_session] = 1'b0;
  end

  // Stand-in choice, a cycle old: a session with a message waiting, the one
  // streaming in, the one served last, or the next open one after it
  always_comb begin
    logic [SESSIONS-1:0] after_last;
    after_last = '0;
    fallback   = last_served_r;
    if (!readable[last_served_r]) begin
      for (int s = 0; s < SESSIONS; s++) begin
        after_last[s] = readable[s] && (CTX_W'(s) > last_served_r);
      end
      for (int s = SESSIONS - 1; s >= 0; s--) begin
        if (readable[s]) fallback = CTX_W'(s);
      end
      for (int s = SESSIONS - 1; s >= 0; s--) begin
        if (after_last[s]) fallback = CTX_W'(s);
      end
    end
    if (i_stream_valid && int'(i_stream_session) < SESSIONS
        && readable[CTX_W'(i_stream_session)]) begin
      fallback = CTX_W'(i_stream_session);
    end
    for (int s = SESSIONS - 1; s >= 0; s--) begin
      if (i_wanted[s] && readable[s]) fallback = CTX_W'(s);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fallback_r <= '0;
    end else begin
      fallback_r <= fallback;
    end
  end

  always_comb begin
    target = fallback_r;
    if (tree_valid && target_open[tree_index]) target = tree_index;
    if (!tree_urgent && current_open) target = current_r;
    if (run_valid_r && !run_closing) target = run_session_r;
    target_valid = target_open[target];
  end

  // The read leaves from a register. An open message only closes after its
  // buffered line is used, so the target stays open while its read waits.
  // A read of the session whose line was taken a cycle ago comes before
  // that line's context update, so it takes the next line's address from
  // the update.
  assign read_want = target_valid && !rd_req_r && !cut_load
      && ((buf_state_r == BUF_EMPTY) || buf_taken || buf_drop);
  assign read_go = rd_req_r && i_rd_grant;
  assign o_rd_req = rd_req_r;
  assign link_forward = cons_valid_r && !cons_finish_r && (cons_session_r == target_r);

  always_comb begin
    o_rd_line = {open_page_r[target_r], open_line_bit_r[target_r]};
    if (link_forward) begin
      o_rd_line = {
        open_line_bit_r[target_r] ? i_link_next : open_page_r[target_r], !open_line_bit_r[target_r]
      };
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_req_r      <= 1'b0;
      target_r      <= '0;
      last_served_r <= '0;
    end else begin
      if (read_want) begin
        rd_req_r      <= 1'b1;
        target_r      <= target;
        last_served_r <= target;
      end else if (read_go || cut_load) begin
        rd_req_r <= 1'b0;
      end
    end
  end

  // A buffered line of another session gives way to the run, and a line
  // without a follower to an urgent one
  assign buf_drop = (buf_state_r == BUF_FULL) && !(choosing && pick == PICK_OPEN_LINE)
      && ((run_valid_r && buf_session != run_session_r) || (!run_valid_r && !buf_urgent_r
      && ((tree_urgent && tree_index != buf_session) || (!tree_urgent && current_open
      && current_r != buf_session))));

  // Line buffer. A cut-in leaves the rest of its first line here, in place
  // of whatever was buffered or being read, so it follows without a read,
  // unless a run of another session holds the buffer.
  assign cut_load = cut_now && (!run_valid_r || run_start);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_state_r   <= BUF_EMPTY;
      buf_session_r <= '0;
      buf_beat_r    <= '0;
      buf_urgent_r  <= 1'b0;
      buf_last_r    <= 1'b0;
      buf_grow_r    <= '0;
    end else if (cut_load) begin
      buf_state_r <= BUF_FULL;
      buf_session_r <= new_session;
      buf_beat_r <= BEAT_W'(1);
      buf_urgent_r <= i_new_has_follower;
      buf_last_r <= (i_new_desc.length <= MSG_LEN_W'(LINE_BYTES));
      buf_grow_r <= grown_beats(
          i_new_desc.marks.seq_len, i_new_desc.marks.body_length, i_new_desc.marks.body_length_len
      );
    end else begin
      case (buf_state_r)
        BUF_EMPTY: begin
          if (read_go) begin
            buf_state_r   <= BUF_PENDING;
            buf_session_r <= target_r;
            buf_beat_r    <= link_forward ? '0 : open_beat_r[target_r];
            // Only the rest of a cut-in's first line starts past its first
            // beat. Its marks are gone by now, so it counts the most.
            buf_grow_r    <= (!link_forward && open_beat_r[target_r] != '0) ? GROW_W'(2) : '0;
          end
        end
        BUF_PENDING: begin
          buf_state_r  <= BUF_FULL;
          buf_urgent_r <= urgent[buf_session];
          buf_last_r   <= (buf_remaining <= buf_bytes);
        end
        default: begin
          if ((choosing && pick == PICK_OPEN_LINE) || buf_drop) buf_state_r <= BUF_EMPTY;
          else buf_urgent_r <= urgent[buf_session];
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (cut_load) begin
      buf_line_r <= i_new_line;
    end else if (buf_state_r == BUF_PENDING) begin
      buf_line_r <= i_rd_data;
    end
  end

  // A cut-in puts the line quantum it cut aside, so the rest of its first
  // line, or the run that it starts, follows its first beat at once. The
  // quantum resumes after that line, or when the run ends, and its session
  // counts as busy until then, because its last line may have closed the
  // session's context already. A cut into a run's own quantum does not hold
  // it.
  assign cut_hold = cut_now && q_active_r && !q_r.host && !held_valid_r
      && (!run_valid_r || run_start);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cut_line_r <= 1'b0;
    end else if (cut_load) begin
      cut_line_r <= 1'b1;
    end else if (buf_taken || buf_drop) begin
      cut_line_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_valid_r <= 1'b0;
      held_r       <= '0;
    end else if (cut_hold) begin
      held_valid_r <= 1'b1;
      held_r       <= q_r;
    end else if (choosing && pick == PICK_HELD) begin
      held_valid_r <= 1'b0;
    end
  end

  // Quantum register; any other cut-in leaves it as it is
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_active_r <= 1'b0;
      q_r        <= '0;
    end else if (cut_hold) begin
      q_active_r <= 1'b0;
    end else if (q_active_r) begin
      if (quantum_end) begin
        q_active_r <= choosing;
        q_r        <= picked;
      end else if (emit) begin
        q_r.index     <= q_r.index + BEAT_W'(1);
        q_r.remaining <= q_r.remaining - MSG_LEN_W'(KEEP_W);
        q_r.first     <= 1'b0;
      end
    end else if (choosing) begin
      q_active_r <= !quantum_end;
      q_r        <= picked;
      if (emit) begin
        q_r.index     <= picked.index + BEAT_W'(1);
        q_r.remaining <= picked.remaining - MSG_LEN_W'(KEEP_W);
        q_r.first     <= 1'b0;
      end
    end
  end

  // Editor growth. A quantum's beats count for its segment, and when the
  // segment ends the editor adds them in consecutive cycles about three
  // cycles later, holding the scheduler if it has a beat. So the count runs
  // down by one a cycle from then on. A cut ends the segment in the output
  // register, and the cut beat itself holds no edit.
  function automatic logic [GROW_W-1:0] grow_sum(input logic [GROW_W-1:0] a,
                                                 input logic [GROW_W-1:0] b);
    logic [GROW_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[GROW_W] ? '1 : sum[GROW_W-1:0];
  endfunction

  always_comb begin
    logic [GROW_W-1:0] current;
    logic [GROW_W-1:0] picked_grow;
    picked_grow = choosing ? picked.grow : '0;
    current = q_active_r ? seg_grow_r : grow_sum(seg_grow_r, picked_grow);
    seg_grow_next = seg_grow_r;
    ended_grow = '0;
    if (cut_now) begin
      ended_grow    = seg_grow_r;
      seg_grow_next = '0;
    end else if (seg_ends) begin
      ended_grow    = current;
      seg_grow_next = q_active_r ? picked_grow : '0;
    end else if (emit) begin
      seg_grow_next = q_active_r ? grow_sum(current, picked_grow) : current;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seg_grow_r      <= '0;
      ended_grow_r[0] <= '0;
      ended_grow_r[1] <= '0;
      owed_r          <= '0;
    end else begin
      seg_grow_r <= seg_grow_next;
      ended_grow_r[0] <= ended_grow;
      ended_grow_r[1] <= ended_grow_r[0];
      owed_r <= grow_sum(owed_r - GROW_W'(owed_r != '0), ended_grow_r[1]);
    end
  end

  // Output register; a segment ends where the next quantum is another
  // session, and before and after a cut-in
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_r       <= '0;
      stalled_r   <= 1'b0;
    end else begin
      stalled_r <= out_valid_r && !i_ready;
      if (can_load) begin
        out_valid_r <= emit || cut_now;
        if (cut_now) begin
          out_r <= cut_beat;
        end else if (emit) begin
          out_r <= beat;
          out_r.seg_end <= seg_ends;
        end
      end else if (cut_want) begin
        out_r.seg_end <= 1'b1;
      end
    end
  end

  assign o_valid = out_valid_r;
  assign o_next_session = cut_now ? i_new_desc.session : cur.session;

  always_comb begin
    o_beat = out_r;
    if (cut_want) o_beat.seg_end = 1'b1;
  end

  // Pages of a message whose last quantum has been taken. They leave a cycle
  // after the pick, from the copy of the offer and the closing context, which
  // keeps the pick off the free register's inputs.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_new_r <= 1'b0;
    end else begin
      free_new_r <= choosing && pick == PICK_NEW_LINE && !new_continues;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_valid_r <= 1'b0;
      free_r       <= '0;
    end else begin
      if (free_valid_r && i_free_ready) begin
        free_valid_r <= 1'b0;
      end
      if (free_new_r) begin
        free_valid_r      <= 1'b1;
        free_r.first_page <= pend_first_r;
        free_r.last_page  <= pend_last_r;
        free_r.pages      <= pend_pages_r;
      end else if (cons_valid_r && cons_finish_r) begin
        free_valid_r      <= 1'b1;
        free_r.first_page <= open_first_r[cons_session_r];
        free_r.last_page  <= open_last_r[cons_session_r];
        free_r.pages      <= open_pages_r[cons_session_r];
      end
    end
  end

  assign o_free_valid = free_valid_r;
  assign o_free = free_r;

`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && !i_ready) |=> (o_valid && $stable(
      o_beat
  )))
  else $error("alb_hold_sched: output changed while stalled");
  a_next_session :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (emit || cut_now) |=> (o_valid && (o_beat.desc.session == $past(
      o_next_session
  ))))
  else $error("alb_hold_sched: beat loaded for another session than announced");
  a_read_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_req_r |-> open_r[target_r])
  else $error("alb_hold_sched: line read for session %0d with nothing open", target_r);
  a_buffer_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (buf_state_r != BUF_EMPTY) |-> busy[buf_session_r])
  else $error("alb_hold_sched: buffered line of session %0d with nothing open", buf_session_r);
  a_new_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_new_valid |-> !busy[new_session])
  else $error("alb_hold_sched: message offered for busy session %0d", new_session);
  a_free_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (free_new_r || (cons_valid_r && cons_finish_r)) |-> (!free_valid_r || i_free_ready))
  else $error("alb_hold_sched: freed chain with the free register full");
  a_host_session :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (emit && cur.host) |-> (i_src.desc.session == cur.session))
  else $error("alb_hold_sched: host message changed session");
  a_one_line_message_or_more :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_new_valid |-> (i_new_desc.length != '0))
  else $error("alb_hold_sched: empty message");
  a_buffer_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (buf_state_r == BUF_FULL) |-> (buf_last_r == (buf_remaining <= buf_bytes)))
  else $error("alb_hold_sched: last-line flag of the buffered line of session %0d", buf_session_r);
  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(cut_now && (emit || choosing)))
  else $error("alb_hold_sched: cut-in and quantum in one cycle");
  if (INTERLEAVE) begin : g_interleave_checks
    a_host_session_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) host_open_r |-> !open_r[host_session_r])
    else $error("alb_hold_sched: host message and open message on session %0d", host_session_r);
    a_run_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) run_valid_r |-> busy[run_session_r])
    else $error("alb_hold_sched: run on session %0d with nothing open", run_session_r);
  end else begin : g_whole_checks
    a_whole_messages :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(open_r))
    else $error("alb_hold_sched: two open messages without interleaving");
    a_no_cut :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !cut_want && !run_valid_r)
    else $error("alb_hold_sched: cut-in or run without interleaving");
  end
`endif

endmodule
