// Egress scheduler: emits decided messages, and host messages when
// INTERLEAVE is set, in quanta of one 32-byte line (four beats), by deadline.
// A message whose session has a later message waiting is urgent and, once
// served, runs to its end, broken only by single first beats of new messages
// that cut in when waiting would break their deadline. Other open messages
// take the spare quanta, oldest first. Without INTERLEAVE messages leave
// whole.
module alb_hold_sched
  import alb_ptr_pkg::*;
  import alb_editor_pkg::*;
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
    output logic [SESSIONS-1:0] o_freeing,
    input logic [SESSIONS-1:0] i_wanted,
    input logic i_stream_valid,
    input logic [SESSION_W-1:0] i_stream_session,
    input logic i_new_valid,
    output logic o_new_ready,
    output logic o_offer_keep,
    input hold_desc_t i_new_desc,
    input logic [LINE_BITS-1:0] i_new_line,
    input logic i_new_has_follower,
    input logic [TIME_W-1:0] i_new_deadline,

    // Digits of every session's next outbound 34
    input logic [SEQ_LEN_W-1:0] i_seq_digits[SESSIONS],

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
  localparam int unsigned BEAT_W = $clog2(BEATS_PER_LINE);
  localparam int unsigned MSG_BEATS_W = MSG_LEN_W - 3;
  localparam int unsigned HOST_WAIT_W = 9;

  typedef struct packed {
    logic host;
    logic [SESSION_W-1:0] session;
    logic [LINE_BITS-1:0] line;
    logic [BEAT_W-1:0] index;
    logic [MSG_LEN_W-1:0] remaining;
    logic first;
    line_grow_t grow;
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

  logic host_open_r;
  logic [CTX_W-1:0] host_session_r;


  // Urgent message that runs to its end
  logic run_valid_r;
  logic [CTX_W-1:0] run_session_r;
  logic run_start;
  logic run_end;
  logic run_new;

  // Session whose message just ended, with the deadline of its next one
  logic handover_valid_r;
  logic [CTX_W-1:0] handover_session_r;
  logic [TIME_W-1:0] handover_due_r;
  logic [TIME_W-1:0] handover_gap;
  logic handover_first;
  logic [TIME_W-1:0] handover_wait;
  logic handover_late;
  logic deferred_valid_r;
  logic [CTX_W-1:0] deferred_session_r;

  // Urgent open messages of other sessions than the run's that are due
  // before the offered message: the line buffered or being read, and the
  // tree's choice
  logic lead_urgent;
  logic [TIME_W-1:0] lead_latest;
  logic [CTX_W-1:0] lead_session;
  logic first_urgent;
  logic [TIME_W-1:0] first_latest;
  logic [CTX_W-1:0] first_session;
  logic lead_waits;
  logic first_waits;
  logic [TIME_W-1:0] lead_gap;
  logic [TIME_W-1:0] first_gap;
  logic [TIME_W-1:0] buf_gap;
  logic line_ahead;
  logic buf_behind;
  logic new_long;
  logic new_yields;
  logic handover_own;
  logic cut_no_run_r;


  // Quantum in progress and output register
  logic q_active_r;
  quantum_t q_r;
  logic out_valid_r;
  edit_beat_t out_r;
  logic stalled_r;
  logic cut_owed_r;

  logic [SESSIONS-1:0] busy;
  logic can_load;
  logic free_slot_ok;
  logic new_ok;
  logic host_new_ok;
  logic host_waiting;
  logic host_streaming;
  logic host_behind_r;
  logic host_aged_r;
  logic host_overdue_r;
  logic new_held;
  logic [2:0] host_quiet_r;
  logic [HOST_WAIT_W-1:0] host_wait_r;
  logic [HOST_WAIT_W-1:0] host_behind_wait_r;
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
  logic tail_beat;
  logic tail_hold;
  logic tail_wait;
  logic tail_cut;
  logic tail_read;
  logic tail_open;
  logic quantum_end;
  edit_beat_t beat;
  edit_beat_t cut_beat;
  logic new_continues;
  logic open_finishes;
  logic [CTX_W-1:0] new_session;
  logic [CTX_W-1:0] buf_session;
  logic buf_full;
  logic buf_pending;
  logic [LINE_BITS-1:0] buf_line;
  logic [BEAT_W-1:0] buf_beat;
  logic [MSG_LEN_W-1:0] buf_remaining;
  logic buf_last;
  logic buf_urgent;
  line_grow_t buf_grow;
  logic cut_line;
  logic [SESSIONS-1:0] open_sessions;
  logic [SESSIONS-1:0] closing;
  logic pend_valid;
  logic [CTX_W-1:0] pend_session;
  logic [WMARK_W+1:0] unused_desc_bits;

  // Beats the editor may still add: to the segment being loaded, to the
  // segments that ended in the last two cycles, and to those it flushes now
  edit_fields_t new_fields;
  line_grow_t new_grow;
  edit_fields_t host_fields;
  edit_fields_t host_fields_r;
  logic [LINE_INDEX_W-1:0] host_line_r;
  grow_t quantum_grow;
  grow_t seg_grow_r;
  grow_t seg_grow_next;
  logic [ADDED_W-1:0] ended_grow_r[2];
  logic [ADDED_W-1:0] owed_r;
  logic [ADDED_W-1:0] ended_grow;
  logic guard_valid_r;
  logic guard_started_r;
  logic [1:0] guard_count_r;
  logic [CTX_W-1:0] guard_session_r;
  logic seg_ends;
  logic [TIME_W:0] grow_wait;

  // Cut-in
  logic [BEAT_W:0] quantum_left;
  logic [TIME_W:0] wait_cycles;
  logic [TIME_W-1:0] new_slack;
  logic [TIME_W-1:0] own_slack;
  logic new_late;
  logic own_late;
  logic patch_needed;
  logic seg_patch;
  logic cut_ask;
  logic cut_want;
  logic cut_now;
  logic cut_alone;
  logic cut_load;
  logic cut_hold;
  logic held_valid_r;
  quantum_t held_r;

  assign unused_desc_bits = {i_new_desc.garbled, i_new_desc.overflow, i_new_desc.wmark};
  assign new_fields = edit_fields(i_new_desc.marks, 1'b1, i_seq_digits[new_session]);
  assign new_grow = line_grow(new_fields, '0);
  assign host_fields = edit_fields(
      i_src.desc.marks, i_src.desc.renumber, i_seq_digits[CTX_W'(i_src.desc.session)]
  );
  assign new_session = CTX_W'(i_new_desc.session);

  always_comb begin
    busy = open_sessions;
    if (host_open_r) busy[host_session_r] = 1'b1;
    if (pend_valid) busy[pend_session] = 1'b1;
    if (held_valid_r) busy[CTX_W'(held_r.session)] = 1'b1;
    if (guard_valid_r) busy[guard_session_r] = 1'b1;
  end

  // A message of one line frees its session at its pick, before the editor
  // has advanced the session's counter. The session stays busy until three
  // cycles after the editor takes the first beat, when the counter's digits
  // have been registered again, so the next message is counted from them.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      guard_valid_r   <= 1'b0;
      guard_started_r <= 1'b0;
      guard_count_r   <= '0;
      guard_session_r <= '0;
    end else if (choosing && pick == PICK_NEW_LINE && !new_continues) begin
      guard_valid_r   <= 1'b1;
      guard_started_r <= 1'b0;
      guard_count_r   <= 2'd3;
      guard_session_r <= new_session;
    end else if (guard_valid_r) begin
      if (guard_started_r) begin
        guard_count_r <= guard_count_r - 2'd1;
        if (guard_count_r == 2'd1) guard_valid_r <= 1'b0;
      end else if (o_valid && i_ready && o_beat.first
          && CTX_W'(o_beat.desc.session) == guard_session_r) begin
        guard_started_r <= 1'b1;
      end
    end
  end
  assign o_busy = busy;

  // Sessions whose busy ends with this cycle, from registers only
  always_comb begin
    o_freeing = closing;
    if (guard_valid_r && guard_started_r && guard_count_r == 2'd1) o_freeing[guard_session_r] = 1'b1;
  end

  assign can_load = !out_valid_r || i_ready;
  assign host_ending = q_active_r && q_r.host && i_src_valid && i_src.last && can_load;

  // Candidates for the next quantum. The egress offers only messages of
  // sessions that are not busy, so that lookup stays off the pick path.
  assign new_ok = i_new_valid && !new_held
      && (free_slot_ok || (i_new_desc.length > MSG_LEN_W'(LINE_BYTES)))
      && (INTERLEAVE || ((open_sessions == '0) && !pend_valid));
  assign host_new_ok = host_waiting && !busy[CTX_W'(i_src.desc.session)]
      && (!host_behind_r || host_overdue_r);
  assign host_ok = INTERLEAVE && host_open_r && !host_ending;
  assign open_line_ok = buf_full && (free_slot_ok || !buf_last);

  // The rest of a cut-in's first line goes first, and nothing else is picked
  // while it waits, because the cut beat may have left without tlast. While
  // a run is on, only its own lines are picked, after the rest of a quantum
  // that its cut-in set aside. A new message that would start a run yields
  // to an urgent open message that is due before it, buffered or not. A
  // buffered line takes the quantum without a run, and the offer is
  // compared again at the next boundary with the keys, which have grown by
  // the beats sent.
  always_comb begin
    pick = PICK_NONE;
    if (INTERLEAVE) begin
      if (cut_line) begin
        if (open_line_ok) pick = PICK_OPEN_LINE;
      end else if (run_valid_r) begin
        if (held_valid_r) pick = PICK_HELD;
        else if (open_line_ok && buf_session == run_session_r) pick = PICK_OPEN_LINE;
      end else if (held_valid_r) pick = PICK_HELD;
      else if (open_line_ok && deferred_valid_r && !handover_valid_r
          && buf_session == deferred_session_r)
        pick = PICK_OPEN_LINE;
      else if (host_aged_r && host_new_ok) pick = PICK_NEW_HOST;
      else if (host_aged_r && host_ok) pick = PICK_HOST;
      else if (new_ok && !new_yields) pick = PICK_NEW_LINE;
      else if (open_line_ok && (buf_urgent || new_yields)) pick = PICK_OPEN_LINE;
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
        picked.grow = new_grow;
        picked.marks = i_new_desc.marks;
      end
      PICK_NEW_HOST: begin
        picked.host = 1'b1;
        picked.grow = line_grow(host_fields, '0);
        picked.session = i_src.desc.session;
      end
      PICK_HOST: begin
        picked.host    = 1'b1;
        picked.grow    = line_grow(host_fields_r, host_line_r);
        picked.session = SESSION_W'(host_session_r);
      end
      PICK_HELD: picked = held_r;
      PICK_OPEN_LINE: begin
        picked.session   = SESSION_W'(buf_session);
        picked.line      = buf_line;
        picked.index     = buf_beat;
        picked.remaining = buf_remaining;
        picked.grow      = buf_grow;
      end
      default:   ;
    endcase
  end

  // Cut-in. Waiting for the end of the current quantum costs the beats it
  // has left, the beats the editor may still add, and a whole quantum plus
  // one when a run waits for its next line. The first beat then goes in this
  // cycle, and the beat now in the output register ends its segment. The cut
  // beat itself ends a segment only when another session's beats follow it.
  // A stalled beat is never changed, so a cut that would have to change one
  // waits a cycle. A beat that has already left without tlast cannot be
  // changed either, so while the rest of its quantum or of a cut's first
  // line waits the cut waits too. A stalled beat that took tlast for a cut
  // keeps the cut wanted, also when the new message has meanwhile passed its
  // deadline, and the egress keeps offering that message until the beat
  // leaves, so the cut always follows the segment end it caused. The last
  // quantum of a message no longer counts as busy, so its session's next
  // message must not cut into it. Nor does a cut set aside a message whose
  // first beat has not left yet, because that one was picked by deadline.
  always_comb begin
    quantum_grow = seg_grow_r;
    if (q_active_r) begin
      for (int position = 0; position < BEATS_PER_LINE; position++) begin
        if (BEAT_W'(position) >= q_r.index) quantum_grow = quantum_grow + q_r.grow[position];
      end
    end
  end

  assign grow_wait = (TIME_W + 1)'(added_beats(
      quantum_grow, 5'(KEEP_W)
  )) + (TIME_W + 1)'(ended_grow_r[0]) + (TIME_W + 1)'(ended_grow_r[1]) + (TIME_W + 1)'(owed_r);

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
  // end. A message with a follower does not cut in ahead of a started
  // urgent message of another session than the run's that is due before
  // it, because once started its own key would pass that message's.
  assign new_slack = i_new_deadline - i_now;
  assign own_slack = i_new_desc.deadline - i_now;
  assign new_late = new_slack[TIME_W-1] || ({1'b0, new_slack} < wait_cycles);
  assign own_late = !run_valid_r && !own_slack[TIME_W-1] && ({1'b0, own_slack} < wait_cycles);
  assign patch_needed = out_valid_r && !out_r.seg_end;
  assign cut_ask = INTERLEAVE && i_new_valid && (!new_held || cut_owed_r)
      && (i_new_desc.length > MSG_LEN_W'(KEEP_W))
      && (q_active_r || run_valid_r || cut_owed_r)
      && ((((new_late && !new_slack[TIME_W-1]) || own_late) && !(i_new_has_follower && line_ahead))
      || cut_owed_r)
      && !(patch_needed && stalled_r)
      && !(q_active_r && (CTX_W'(q_r.session) == new_session || q_r.first))
      && (new_grow[0] == '0);
  assign cut_want = cut_ask && !((q_active_r || cut_line) && !out_valid_r && !out_r.seg_end);
  assign cut_alone = run_valid_r || (q_active_r && (q_r.host || held_valid_r));
  assign cut_now = cut_want && can_load;
  assign seg_patch = cut_want && patch_needed;

  always_comb begin
    cut_beat = '0;
    cut_beat.data = i_new_line[DATA_W-1:0];
    cut_beat.keep = '1;
    cut_beat.first = 1'b1;
    cut_beat.seg_end = cut_alone;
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

  // The last beat of a quantum waits while nothing is picked after it, so
  // that its segment ends only where the output switches sessions. The
  // message's next line may not have been read yet. The test reads the
  // quantum register alone, to keep it off the pick path. A cut-in releases
  // the beat with tlast and is then owed, so it follows in the next cycle
  // even with no quantum in progress.
  //
  // When the line being read is the message's own next line, the beat leaves
  // without tlast and that line is picked first in the next cycle, as the
  // rest of a cut's line is. Waiting for it instead would cost a cycle at
  // every read that a write delays, which loses line rate.
  assign tail_read = buf_pending && (buf_session == CTX_W'(q_r.session));
  assign tail_beat = INTERLEAVE && q_active_r && (q_r.index == BEAT_W'(BEATS_PER_LINE - 1))
      && (q_r.host || (q_r.remaining > MSG_LEN_W'(KEEP_W)));
  assign tail_hold = tail_beat && (q_r.host ? !i_src.last : !tail_read) && (pick == PICK_NONE);
  assign tail_open = tail_beat && emit && !q_r.host && !choosing && tail_read;
  assign tail_wait = tail_hold && !cut_ask;
  assign tail_cut = tail_hold && cut_ask && emit;
  assign emit = can_load && !cut_now && cur_valid && (!cur.host || i_src_valid) && !tail_wait;
  assign beat_last = beat.last;
  assign quantum_end = emit && (beat_last || (cur.index == BEAT_W'(BEATS_PER_LINE - 1)));
  assign seg_ends = emit && (beat_last || (INTERLEAVE && quantum_end && !tail_open
      && !(q_active_r && choosing && picked.session == cur.session)));
  assign o_src_ready = emit && cur.host;

  // A pick is taken when idle, or at the end of the quantum in progress
  assign choosing = can_load && !cut_now && (pick != PICK_NONE) && (!q_active_r || quantum_end);
  assign o_new_ready = (choosing && (pick == PICK_NEW_LINE)) || cut_now;
  assign new_long = i_new_desc.length > MSG_LEN_W'(LINE_BYTES);
  assign new_continues = (pick == PICK_NEW_LINE) && new_long;
  assign open_finishes = (pick == PICK_OPEN_LINE) && buf_last;

  // Runs: a new message with a follower, whether picked or cut in, or an
  // urgent buffered line, starts one when none is on, and it ends with the
  // message's last line. A new message starts none while an urgent message
  // due before it is open, and a buffered line none while the tree's choice
  // is due before it.
  assign run_start = INTERLEAVE && !run_valid_r
      && ((cut_now && run_new)
      || (choosing && (pick == PICK_NEW_LINE) && new_continues && run_new)
      || (choosing && (pick == PICK_OPEN_LINE) && buf_urgent && !open_finishes
      && !handover_late && !new_yields && !cut_no_run_r && !buf_behind));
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

  // A cut-in that was denied its run does not start one with the rest of its
  // first line either, although that line is urgent
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cut_no_run_r <= 1'b0;
    end else if (cut_load) begin
      cut_no_run_r <= !run_new;
    end else if (choosing && pick == PICK_OPEN_LINE) begin
      cut_no_run_r <= 1'b0;
    end
  end

  // Hand-over. When a message ends, its session's next message is offered
  // only some cycles later, once the session is free. A new message of
  // another session picked meanwhile starts no run if that next message is
  // due first, and an open message starts none once it is past due, so that
  // it gets the next quantum rather than waiting for the whole run. The
  // message denied its run goes first among open and new messages when the
  // hand-over is done, and starts its run then.
  assign handover_gap = handover_due_r - i_new_desc.deadline;
  assign handover_first = handover_valid_r && handover_gap[TIME_W-1];
  assign handover_wait = handover_due_r - i_now;
  assign handover_late = handover_valid_r && handover_wait[TIME_W-1];
  // An urgent message is ahead of the offer when its key is earlier than
  // the offer's own deadline, the deadline by which the ideal schedule ranks
  // a message that has not started. The run's message is left out, since
  // it is being served. The hand-over's own follower never yields, so it
  // still gets the next quantum.
  assign lead_waits = lead_urgent && !(run_valid_r && lead_session == run_session_r);
  assign first_waits = first_urgent && !(run_valid_r && first_session == run_session_r);
  assign lead_gap = lead_latest - i_new_desc.deadline;
  assign first_gap = first_latest - i_new_desc.deadline;
  assign line_ahead = (lead_waits && lead_gap[TIME_W-1]) || (first_waits && first_gap[TIME_W-1]);
  assign handover_own = handover_valid_r && (new_session == handover_session_r);
  assign run_new = i_new_has_follower && !handover_first && (!line_ahead || handover_own);
  assign new_yields = i_new_valid && new_long && i_new_has_follower && line_ahead
      && !handover_own;

  // The buffered line's key is the lead key while the line sits in the buffer
  assign buf_gap = first_latest - lead_latest;
  assign buf_behind = first_urgent && first_session != buf_session
      && lead_session == buf_session && buf_gap[TIME_W-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      handover_valid_r   <= 1'b0;
      handover_session_r <= '0;
      handover_due_r     <= '0;
    end else if (choosing && open_finishes && i_follow_valid[buf_session]) begin
      handover_valid_r   <= 1'b1;
      handover_session_r <= buf_session;
      handover_due_r     <= i_follow_deadline[buf_session];
    end else if (!i_follow_valid[handover_session_r]
        || (o_new_ready && new_session == handover_session_r)) begin
      handover_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deferred_valid_r   <= 1'b0;
      deferred_session_r <= '0;
    end else if ((cut_now || (choosing && pick == PICK_NEW_LINE && new_continues))
        && i_new_has_follower && handover_first) begin
      deferred_valid_r   <= 1'b1;
      deferred_session_r <= new_session;
    end else if ((run_start && pick == PICK_OPEN_LINE && buf_session == deferred_session_r)
        || !busy[deferred_session_r]) begin
      deferred_valid_r <= 1'b0;
    end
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

  // A host message waits while a message of its session sits in the slots,
  // decided or not, because that message completed first and the ideal
  // schedule sends it first. A message reaches its slot some cycles after
  // its last beat was written, so the host message also waits while its
  // session streams in and for 7 cycles after. Once it has waited 511 cycles
  // at the head it is aged, and its quanta go ahead of new messages. Once it
  // has waited 511 cycles for its session's messages it is overdue: it
  // waits only for its session to be free, and no new message of its session
  // starts. So no flow of messages holds it for good.
  assign host_waiting = INTERLEAVE && i_src_valid && i_src.first && !host_open_r;
  assign host_streaming = i_stream_valid && (i_stream_session == i_src.desc.session);
  assign new_held = host_overdue_r && host_waiting && (new_session == CTX_W'(i_src.desc.session));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_behind_r <= 1'b1;
      host_aged_r        <= 1'b0;
      host_overdue_r     <= 1'b0;
      host_quiet_r       <= '0;
      host_wait_r        <= '0;
      host_behind_wait_r <= '0;
    end else begin
      host_behind_r <= !host_waiting || i_wanted[CTX_W'(i_src.desc.session)] || host_streaming
          || !(&host_quiet_r);
      if (!host_waiting || host_streaming) begin
        host_quiet_r <= '0;
      end else if (!(&host_quiet_r)) begin
        host_quiet_r <= host_quiet_r + 1'b1;
      end
      if (!host_waiting || (choosing && pick == PICK_NEW_HOST)) begin
        host_wait_r        <= '0;
        host_behind_wait_r <= '0;
      end else begin
        if (!(&host_wait_r)) host_wait_r <= host_wait_r + 1'b1;
        if (host_behind_r && !(&host_behind_wait_r)) host_behind_wait_r <= host_behind_wait_r + 1'b1;
      end
      if (emit && cur.host && beat_last) begin
        host_aged_r    <= 1'b0;
        host_overdue_r <= 1'b0;
      end else if (host_waiting) begin
        if (&host_wait_r) host_aged_r <= 1'b1;
        if (&host_behind_wait_r) host_overdue_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (choosing && pick == PICK_NEW_HOST) begin
      host_fields_r <= host_fields;
      host_line_r   <= LINE_INDEX_W'(1);
    end else if (choosing && pick == PICK_HOST) begin
      host_line_r <= host_line_r + LINE_INDEX_W'(1);
    end
  end

  // Open messages, keys and the line buffer. A cut-in leaves the rest of its
  // first line in the buffer unless a run of another session holds it.
  assign cut_load = cut_now && !run_valid_r;

  alb_hold_sched_open #(
      .SESSIONS(SESSIONS)
  ) u_open (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_now             (i_now),
      .i_follow_valid    (i_follow_valid),
      .i_follow_deadline (i_follow_deadline),
      .i_wanted          (i_wanted),
      .i_stream_valid    (i_stream_valid),
      .i_stream_session  (i_stream_session),
      .i_new_desc        (i_new_desc),
      .i_new_line        (i_new_line),
      .i_new_has_follower(i_new_has_follower),
      .i_new_fields      (new_fields),
      .i_open_new        ((choosing && new_continues) || cut_now),
      .i_cut             (cut_now),
      .i_cut_load        (cut_load),
      .i_free_new        (choosing && (pick == PICK_NEW_LINE) && !new_continues),
      .i_line_taken      (choosing && (pick == PICK_OPEN_LINE)),
      .i_tail_open       (tail_open),
      .o_buf_full        (buf_full),
      .o_buf_pending     (buf_pending),
      .o_buf_session     (buf_session),
      .o_buf_line        (buf_line),
      .o_buf_beat        (buf_beat),
      .o_buf_remaining   (buf_remaining),
      .o_buf_last        (buf_last),
      .o_buf_urgent      (buf_urgent),
      .o_buf_grow        (buf_grow),
      .o_cut_line        (cut_line),
      .o_lead_urgent     (lead_urgent),
      .o_lead_latest     (lead_latest),
      .o_lead_session    (lead_session),
      .o_first_urgent    (first_urgent),
      .o_first_latest    (first_latest),
      .o_first_session   (first_session),
      .i_run_valid       (run_valid_r),
      .i_run_session     (run_session_r),
      .o_open            (open_sessions),
      .o_closing         (closing),
      .o_pend_valid      (pend_valid),
      .o_pend_session    (pend_session),
      .o_rd_req          (o_rd_req),
      .o_rd_line         (o_rd_line),
      .i_rd_grant        (i_rd_grant),
      .i_rd_data         (i_rd_data),
      .o_link_page       (o_link_page),
      .i_link_next       (i_link_next),
      .o_free_slot_ok    (free_slot_ok),
      .o_free_valid      (o_free_valid),
      .i_free_ready      (i_free_ready),
      .o_free            (o_free)
  );

  // A cut-in puts the line quantum it cut aside, so the rest of its first
  // line follows its first beat at once. The quantum resumes after that
  // line, also when the cut started a run, and its session counts as busy
  // until then, because its last line may have closed the session's context
  // already. A cut into a run's own quantum does not hold it.
  assign cut_hold = cut_now && !run_valid_r && q_active_r && !q_r.host && !held_valid_r;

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

  // Editor growth. Every beat adds its own bytes to its segment, and when
  // the segment ends the editor adds its beats in consecutive cycles about
  // three cycles later, holding the scheduler if it has a beat. So the count
  // runs down by one a cycle from then on. A cut ends the segment in the
  // output register, also when the output stalls and the cut waits, and the
  // cut beat itself holds no edit.
  function automatic logic [ADDED_W-1:0] added_sum(input logic [ADDED_W-1:0] a,
                                                   input logic [ADDED_W-1:0] b);
    logic [ADDED_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[ADDED_W] ? '1 : sum[ADDED_W-1:0];
  endfunction

  always_comb begin
    grow_t current;
    current = seg_grow_r + cur.grow[cur.index];
    seg_grow_next = seg_grow_r;
    ended_grow = '0;
    if (seg_patch) begin
      ended_grow    = added_beats(seg_grow_r, 5'(KEEP_W));
      seg_grow_next = '0;
    end else if (seg_ends) begin
      ended_grow    = added_beats(current, 5'($countones(beat.keep)));
      seg_grow_next = '0;
    end else if (emit) begin
      seg_grow_next = current;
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
      owed_r <= added_sum(owed_r - ADDED_W'(owed_r != '0), ended_grow_r[1]);
    end
  end

  // Output register; a segment ends where the next quantum is another
  // session, and before a cut-in
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_r       <= '0;
      stalled_r   <= 1'b0;
      cut_owed_r  <= 1'b0;
    end else begin
      stalled_r <= out_valid_r && !i_ready;
      if (can_load) begin
        out_valid_r <= emit || cut_now;
        cut_owed_r  <= tail_cut;
        if (cut_now) begin
          out_r <= cut_beat;
        end else if (emit) begin
          out_r <= beat;
          out_r.seg_end <= seg_ends;
        end
      end else if (cut_want) begin
        out_r.seg_end <= 1'b1;
        cut_owed_r    <= 1'b1;
      end
    end
  end

  assign o_valid = out_valid_r;
  assign o_offer_keep = cut_owed_r;
  assign o_next_session = cut_now ? i_new_desc.session : cur.session;

  always_comb begin
    o_beat = out_r;
    if (cut_want) o_beat.seg_end = 1'b1;
  end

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
  a_new_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_new_valid |-> !busy[new_session])
  else $error("alb_hold_sched: message offered for busy session %0d", new_session);
  a_host_session :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (emit && cur.host) |-> (i_src.desc.session == cur.session))
  else $error("alb_hold_sched: host message changed session");
  a_one_line_message_or_more :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_new_valid |-> (i_new_desc.length != '0))
  else $error("alb_hold_sched: empty message");
  a_cut_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cut_owed_r |-> cut_want)
  else $error("alb_hold_sched: stalled beat ended its segment for a cut that did not follow");
  a_tail_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tail_open |=> (buf_full && cut_line && (buf_session == $past(CTX_W'(q_r.session)))))
  else $error("alb_hold_sched: last beat of a quantum left open without its next line");
  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(cut_now && (emit || choosing)))
  else $error("alb_hold_sched: cut-in and quantum in one cycle");
  if (INTERLEAVE) begin : g_interleave_checks
    a_host_session_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) host_open_r |-> !open_sessions[host_session_r])
    else $error("alb_hold_sched: host message and open message on session %0d", host_session_r);
    a_run_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) run_valid_r |-> busy[run_session_r])
    else $error("alb_hold_sched: run on session %0d with nothing open", run_session_r);
  end else begin : g_whole_checks
    a_whole_messages :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(open_sessions))
    else $error("alb_hold_sched: two open messages without interleaving");
    a_no_cut :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !cut_want && !run_valid_r)
    else $error("alb_hold_sched: cut-in or run without interleaving");
  end
`endif

endmodule
