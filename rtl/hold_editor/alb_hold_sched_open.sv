// Open messages of the exchange-out scheduler: their line contexts, the keys
// and comparison tree that choose which one is read next, the line buffer
// that holds the read line until it is picked, and the pages of finished
// messages.
module alb_hold_sched_open
  import alb_ptr_pkg::*;
  import alb_hold_pkg::*;
#(
    parameter int unsigned SESSIONS = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    // Cycle count, followers and the sessions streaming in or wanted
    input logic [TIME_W-1:0] i_now,
    input logic [SESSIONS-1:0] i_follow_valid,
    input logic [TIME_W-1:0] i_follow_deadline[SESSIONS],
    input logic [SESSIONS-1:0] i_wanted,
    input logic i_stream_valid,
    input logic [SESSION_W-1:0] i_stream_session,

    // Offered message, and what the scheduler did with it
    input hold_desc_t i_new_desc,
    input logic [LINE_BITS-1:0] i_new_line,
    input logic i_new_has_follower,
    input edit_fields_t i_new_fields,
    input logic i_open_new,
    input logic i_cut,
    input logic i_cut_load,
    input logic i_free_new,

    // Buffered line, and whether it was taken this cycle
    input logic i_line_taken,
    input logic i_tail_open,
    output logic o_buf_full,
    output logic o_buf_pending,
    output logic [$clog2(SESSIONS)-1:0] o_buf_session,
    output logic [LINE_BITS-1:0] o_buf_line,
    output logic [$clog2(BEATS_PER_LINE)-1:0] o_buf_beat,
    output logic [MSG_LEN_W-1:0] o_buf_remaining,
    output logic o_buf_last,
    output logic o_buf_urgent,
    output line_grow_t o_buf_grow,
    output logic o_cut_line,

    // Keys of the line buffered or being read and of the tree's choice,
    // when urgent
    output logic o_lead_urgent,
    output logic [TIME_W-1:0] o_lead_latest,
    output logic [$clog2(SESSIONS)-1:0] o_lead_session,
    output logic o_first_urgent,
    output logic [TIME_W-1:0] o_first_latest,
    output logic [$clog2(SESSIONS)-1:0] o_first_session,

    // Run in progress in the scheduler
    input logic i_run_valid,
    input logic [$clog2(SESSIONS)-1:0] i_run_session,

    // Sessions with an open message or one opening
    output logic [SESSIONS-1:0] o_open,
    output logic [SESSIONS-1:0] o_closing,
    output logic o_pend_valid,
    output logic [$clog2(SESSIONS)-1:0] o_pend_session,

    // Line reads
    output logic o_rd_req,
    output logic [LINE_W-1:0] o_rd_line,
    input logic i_rd_grant,
    input logic [LINE_BITS-1:0] i_rd_data,
    output logic [PAGE_W-1:0] o_link_page,
    input logic [PAGE_W-1:0] i_link_next,

    // Pages of a finished message
    output logic o_free_slot_ok,
    output logic o_free_valid,
    input logic i_free_ready,
    output page_chain_t o_free
);

  localparam int unsigned CTX_W = $clog2(SESSIONS);
  localparam int unsigned AGE_W = TIME_W;
  localparam int unsigned RANK_W = TIME_W + 3;
  localparam int unsigned BEAT_W = $clog2(BEATS_PER_LINE);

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
  logic [LINE_INDEX_W-1:0] open_line_r[SESSIONS];
  edit_fields_t open_fields_r[SESSIONS];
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
  edit_fields_t pend_fields_r;
  logic [CTX_W-1:0] pend_session_r;
  logic [MSG_LEN_W-1:0] pend_remaining_r;
  logic [PAGE_W-1:0] pend_first_r;
  logic [PAGE_W-1:0] pend_last_r;
  logic [MSG_PAGES_W-1:0] pend_pages_r;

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
  line_grow_t buf_grow_r;
  logic [LINE_INDEX_W-1:0] buf_line_index_r;
  logic [MSG_LEN_W-1:0] buf_bytes;
  logic [MSG_LEN_W-1:0] buf_remaining;
  logic [MSG_LEN_W-1:0] buf_remaining_r;
  logic [CTX_W-1:0] buf_session;
  logic [CTX_W-1:0] new_session;
  logic target_valid;
  logic [CTX_W-1:0] target;
  logic read_want;
  logic read_early;
  logic read_go;
  logic read_opening;
  logic cut_line_r;
  logic lead_urgent_r;
  logic [TIME_W-1:0] lead_latest_r;
  logic [CTX_W-1:0] lead_session;
  logic [CTX_W-1:0] lead_held;
  logic [CTX_W-1:0] lead_session_r;
  logic first_urgent_r;
  logic [TIME_W-1:0] first_latest_r;
  logic [CTX_W-1:0] first_session_r;
  logic read_issue;
  logic [$bits(edit_marks_t)+WMARK_W+TIME_W+1:0] unused_desc_bits;

  // Pages to free
  logic free_new_r;
  logic free_pending;
  logic free_valid_r;
  page_chain_t free_r;

  assign unused_desc_bits = {
    i_new_desc.marks, i_new_desc.garbled, i_new_desc.overflow, i_new_desc.wmark, i_new_desc.deadline
  };
  assign new_session = CTX_W'(i_new_desc.session);
  assign buf_session = buf_session_r;

  // Bytes of the buffered line that belong to its message, and the bytes
  // left of it. A line put in the buffer by a cut-in comes a cycle before its
  // context.
  assign buf_bytes = MSG_LEN_W'(LINE_BYTES) - MSG_LEN_W'({buf_beat_r, 3'b000});
  assign buf_remaining = (pend_valid_r && pend_session_r == buf_session) ? pend_remaining_r :
      open_remaining_r[buf_session];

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
        open_line_r[s]      <= '0;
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
        open_line_r[pend_session_r]      <= pend_cut_r ? '0 : LINE_INDEX_W'(1);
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
          open_line_r[cons_session_r] <= open_line_r[cons_session_r] + LINE_INDEX_W'(1);
          open_line_bit_r[cons_session_r] <= !open_line_bit_r[cons_session_r];
          if (open_line_bit_r[cons_session_r]) begin
            open_page_r[cons_session_r] <= i_link_next;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pend_valid_r) open_fields_r[pend_session_r] <= pend_fields_r;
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
      cons_valid_r   <= i_line_taken;
      cons_finish_r  <= buf_last_r;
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
      pend_valid_r   <= i_open_new;
      pend_cut_r     <= i_cut;
      pend_session_r <= new_session;
    end
  end

  always_ff @(posedge i_clk) begin
    pend_remaining_r <= i_new_desc.length - MSG_LEN_W'(i_cut ? KEEP_W : LINE_BYTES);
    pend_first_r     <= i_new_desc.first_page;
    pend_fields_r    <= i_new_fields;
    pend_last_r      <= i_new_desc.last_page;
    pend_pages_r     <= i_new_desc.pages;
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
  // then the others by age, the oldest first. The run's own message is read
  // by the run rule, so the tree leaves it out and names the most urgent
  // message that waits behind it.
  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      logic in_run;
      in_run = i_run_valid && (i_run_session == CTX_W'(s));
      latest[s] = i_follow_deadline[s] - TIME_W'(beats_of_length(open_remaining_r[s])) - TIME_W'(1);
      slack[s] = latest[s] - i_now;
      urgent[s] = readable[s] && i_follow_valid[s];
      streaming[s] = i_stream_valid && (i_stream_session == SESSION_W'(s));
      key[s] = in_run ? '0 : {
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
    end else if (i_open_new) begin
      current_valid_r <= 1'b1;
      current_r       <= new_session;
    end else if (buf_taken && buf_last_r && buf_session == current_r) begin
      current_valid_r <= 1'b0;
    end
  end

  assign current_open = current_valid_r && target_open[current_r];
  assign tree_urgent = tree_valid && urgent[tree_index] && target_open[tree_index];

  // The tree's choice with its key of this cycle. The choice is three
  // cycles old, so a message that became urgent since, or whose key has
  // passed another's since, is not seen for those cycles.

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_urgent_r  <= 1'b0;
      first_latest_r  <= '0;
      first_session_r <= '0;
    end else begin
      first_urgent_r  <= tree_urgent;
      first_latest_r  <= latest[tree_index];
      first_session_r <= tree_index;
    end
  end

  // Which open message to read next: the run, else the tree's choice, which
  // is three cycles old, or the message started last. When these have
  // closed, the stand-in below is read. The read may go in the cycle that
  // takes or drops the buffered line, so a message whose last line is
  // buffered counts as closed already. The choice depends on registers
  // only, and the pick only enables it. A message just opened can be chosen
  // a cycle before its context is written, because the read leaves a cycle
  // later.
  assign buf_taken = i_line_taken;

  assign run_closing = (buf_state_r == BUF_FULL) && buf_last_r && (buf_session == i_run_session);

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
    if (i_run_valid && !run_closing) target = i_run_session;
    target_valid = target_open[target];
  end

  // The read leaves from a register. An open message only closes after its
  // buffered line is used, so the target stays open while its read waits.
  // A read of the session whose line was taken a cycle ago comes before
  // that line's context update, so it takes the next line's address from
  // the update. A message picked from an idle buffer reads its second line
  // at once, from the offer, so that the line is there when its first
  // quantum ends.
  assign read_want = target_valid && !rd_req_r && !i_cut_load
      && ((buf_state_r == BUF_EMPTY) || buf_taken || buf_drop);
  assign read_early = i_open_new && !i_cut && !tree_urgent && !rd_req_r
      && (buf_state_r == BUF_EMPTY);
  assign read_go = rd_req_r && i_rd_grant;
  assign o_rd_req = rd_req_r;
  assign link_forward = cons_valid_r && !cons_finish_r && (cons_session_r == target_r);
  assign read_opening = pend_valid_r && !pend_cut_r && (pend_session_r == target_r);

  always_comb begin
    o_rd_line = {open_page_r[target_r], open_line_bit_r[target_r]};
    if (read_opening) begin
      o_rd_line = {pend_first_r, 1'b1};
    end else if (link_forward) begin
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
      if (read_early) begin
        rd_req_r      <= 1'b1;
        target_r      <= new_session;
        last_served_r <= new_session;
      end else if (read_want) begin
        rd_req_r      <= 1'b1;
        target_r      <= target;
        last_served_r <= target;
      end else if (read_go || i_cut_load) begin
        rd_req_r <= 1'b0;
      end
    end
  end

  // A buffered line of another session gives way to the run, and a line
  // without a follower to an urgent one. The rest of a cut's first line
  // stays, since its first beat may have left without tlast.
  assign buf_drop = (buf_state_r == BUF_FULL) && !buf_taken && !cut_line_r
      && ((i_run_valid && buf_session != i_run_session) || (!i_run_valid && !buf_urgent_r
      && ((tree_urgent && tree_index != buf_session) || (!tree_urgent && current_open
      && current_r != buf_session))));

  // Line buffer. A cut-in leaves the rest of its first line here, in place
  // of whatever was buffered or being read, so it follows without a read,
  // unless a run of another session holds the buffer.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_state_r      <= BUF_EMPTY;
      buf_session_r    <= '0;
      buf_beat_r       <= '0;
      buf_urgent_r     <= 1'b0;
      buf_last_r       <= 1'b0;
      buf_grow_r       <= '0;
      buf_line_index_r <= '0;
    end else if (i_cut_load) begin
      buf_state_r <= BUF_FULL;
      buf_session_r <= new_session;
      buf_beat_r <= BEAT_W'(1);
      buf_urgent_r <= i_new_has_follower;
      buf_last_r <= (i_new_desc.length <= MSG_LEN_W'(LINE_BYTES));
      buf_grow_r <= line_grow(i_new_fields, '0);
    end else begin
      case (buf_state_r)
        BUF_EMPTY: begin
          if (read_go) begin
            buf_state_r <= BUF_PENDING;
            buf_session_r <= target_r;
            buf_beat_r <= (link_forward || read_opening) ? '0 : open_beat_r[target_r];
            buf_line_index_r <= read_opening ? LINE_INDEX_W'(1) :
                open_line_r[target_r] + LINE_INDEX_W'(link_forward);
          end
        end
        BUF_PENDING: begin
          buf_state_r  <= BUF_FULL;
          buf_grow_r   <= line_grow(open_fields_r[buf_session], buf_line_index_r);
          buf_urgent_r <= urgent[buf_session];
          buf_last_r   <= (buf_remaining <= buf_bytes);
        end
        default: begin
          if (buf_taken || buf_drop) buf_state_r <= BUF_EMPTY;
          else buf_urgent_r <= urgent[buf_session];
        end
      endcase
    end
  end

  // The bytes left are registered with the line, which keeps the context
  // lookup off the pick
  always_ff @(posedge i_clk) begin
    if (i_cut_load) begin
      buf_line_r      <= i_new_line;
      buf_remaining_r <= i_new_desc.length - MSG_LEN_W'(KEEP_W);
    end else if (buf_state_r == BUF_PENDING) begin
      buf_line_r      <= i_rd_data;
      buf_remaining_r <= buf_remaining;
    end
  end

  // Key of the line in the buffer or on its way. It is taken from the read's
  // own target in the cycle the read is issued, so that a pick in the first
  // full cycle already sees it, and refreshed every cycle after that. The
  // pick decides read_issue late in the cycle, so it selects between the
  // two keys rather than the session they are looked up by.
  assign read_issue = read_want && !read_early;
  assign lead_held = (buf_state_r == BUF_EMPTY) ? target_r : buf_session;
  assign lead_session = read_issue ? target : lead_held;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lead_urgent_r  <= 1'b0;
      lead_latest_r  <= '0;
      lead_session_r <= '0;
    end else begin
      lead_session_r <= lead_session;
      lead_urgent_r <= (read_issue ? urgent[target] : urgent[lead_held]) && !read_early
          && !i_cut_load && (read_issue
          || (!buf_taken && !buf_drop && (rd_req_r || buf_state_r != BUF_EMPTY)));
      lead_latest_r <= read_issue ? latest[target] : latest[lead_held];
    end
  end

  // Rest of a cut-in's first line, or the next line of a message whose last
  // beat of a quantum left while the line was read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cut_line_r <= 1'b0;
    end else if (i_cut_load || i_tail_open) begin
      cut_line_r <= 1'b1;
    end else if (buf_taken || buf_drop) begin
      cut_line_r <= 1'b0;
    end
  end

  // Pages of a message whose last quantum has been taken. They leave a cycle
  // after the pick, from the copy of the offer and the closing context, which
  // keeps the pick off the free register's inputs.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_new_r <= 1'b0;
    end else begin
      free_new_r <= i_free_new;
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

  // Buffered line and openings toward the scheduler
  assign o_buf_full = (buf_state_r == BUF_FULL);
  assign o_buf_pending = (buf_state_r == BUF_PENDING);
  assign o_buf_session = buf_session_r;
  assign o_buf_line = buf_line_r;
  assign o_buf_beat = buf_beat_r;
  assign o_buf_remaining = buf_remaining_r;
  assign o_buf_last = buf_last_r;
  assign o_buf_urgent = buf_urgent_r;
  assign o_buf_grow = buf_grow_r;
  assign o_cut_line = cut_line_r;
  assign o_lead_urgent = lead_urgent_r;
  assign o_lead_latest = lead_latest_r;
  assign o_lead_session = lead_session_r;
  assign o_first_urgent = first_urgent_r;
  assign o_first_latest = first_latest_r;
  assign o_first_session = first_session_r;
  assign o_open = open_r;

  // Open messages that close at this edge
  always_comb begin
    o_closing = '0;
    if (cons_valid_r && cons_finish_r) o_closing[cons_session_r] = 1'b1;
  end

  assign o_pend_valid = pend_valid_r;
  assign o_pend_session = pend_session_r;
  assign o_free_slot_ok = !free_pending && (!free_valid_r || i_free_ready);
  assign free_pending = free_new_r || (cons_valid_r && cons_finish_r);

`ifndef SYNTHESIS
  a_read_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_req_r |-> (open_r[target_r] || read_opening))
  else $error("alb_hold_sched_open: line read for session %0d with nothing open", target_r);
  a_free_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (free_new_r || (cons_valid_r && cons_finish_r)) |-> (!free_valid_r || i_free_ready))
  else $error("alb_hold_sched_open: freed chain with the free register full");
  a_buffer_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (buf_state_r != BUF_EMPTY)
        |-> (open_r[buf_session_r] || (pend_valid_r && pend_session_r == buf_session_r)))
  else $error("alb_hold_sched_open: buffered line of session %0d with nothing open", buf_session_r);
  a_buffer_remaining :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (buf_state_r == BUF_FULL) |-> (buf_remaining_r == buf_remaining))
  else $error("alb_hold_sched_open: bytes left of the buffered line of session %0d", buf_session_r);
  a_buffer_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (buf_state_r == BUF_FULL) |-> (buf_last_r == (buf_remaining <= buf_bytes)))
  else
    $error(
        "alb_hold_sched_open: last-line flag of the buffered line of session %0d", buf_session_r
    );
`endif

endmodule
