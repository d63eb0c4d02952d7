// Egress scheduler: emits decided messages, and host messages when
// INTERLEAVE is set, in quanta of one 32-byte line (four beats). A newly
// decided message takes the next quantum and the rest of it stays open in a
// context of its session. Open messages are served with the host message
// first, then those with a message of their session waiting, then the one
// streaming in, then the oldest. Without INTERLEAVE messages leave whole.
module alb_hold_sched
  import alb_ptr_pkg::*;
  import alb_hold_pkg::*;
#(
    parameter int unsigned SESSIONS = 64,
    parameter bit INTERLEAVE = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Decided message with its first line, and the sessions with an open message
    output logic [SESSIONS-1:0] o_busy,
    input logic [SESSIONS-1:0] i_wanted,
    input logic i_stream_valid,
    input logic [SESSION_W-1:0] i_stream_session,
    input logic i_new_valid,
    output logic o_new_ready,
    input hold_desc_t i_new_desc,
    input logic [LINE_BITS-1:0] i_new_line,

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
    output edit_beat_t o_beat
);

  localparam int unsigned CTX_W = $clog2(SESSIONS);
  localparam int unsigned AGE_W = 10;

  typedef struct packed {
    logic host;
    logic [SESSION_W-1:0] session;
    logic [LINE_BITS-1:0] line;
    logic [1:0] index;
    logic [MSG_LEN_W-1:0] remaining;
    logic first;
    edit_marks_t marks;
  } quantum_t;

  typedef enum logic [2:0] {
    PICK_NONE,
    PICK_NEW_LINE,
    PICK_NEW_HOST,
    PICK_HOST,
    PICK_OPEN_LINE
  } pick_e;

  typedef enum logic [1:0] {
    BUF_EMPTY,
    BUF_PENDING,
    BUF_FULL
  } buf_e;

  // Open message of each session: next line to read, bytes not yet emitted
  logic [SESSIONS-1:0] open_r;
  logic [PAGE_W-1:0] open_page_r[SESSIONS];
  logic [SESSIONS-1:0] open_line_bit_r;
  logic [MSG_LEN_W-1:0] open_remaining_r[SESSIONS];
  logic [PAGE_W-1:0] open_first_r[SESSIONS];
  logic [PAGE_W-1:0] open_last_r[SESSIONS];
  logic [MSG_PAGES_W-1:0] open_pages_r[SESSIONS];

  // Host message in progress
  logic [SESSIONS-1:0] readable;
  logic [SESSIONS-1:0] closing_r;
  logic cons_valid_r;
  logic cons_finish_r;
  logic [CTX_W-1:0] cons_session_r;
  logic pend_valid_r;
  logic [CTX_W-1:0] pend_session_r;
  logic [MSG_LEN_W-1:0] pend_remaining_r;
  logic [PAGE_W-1:0] pend_first_r;
  logic [PAGE_W-1:0] pend_last_r;
  logic [MSG_PAGES_W-1:0] pend_pages_r;
  logic host_open_r;
  logic [CTX_W-1:0] host_session_r;

  // Line of the open message chosen next
  buf_e buf_state_r;
  logic [CTX_W-1:0] buf_session_r;
  logic [LINE_BITS-1:0] buf_line_r;
  logic rd_req_r;
  logic [CTX_W-1:0] target_r;
  logic [CTX_W-1:0] last_served_r;
  logic [AGE_W-1:0] open_count_r;
  logic [AGE_W-1:0] open_stamp_r[SESSIONS];
  logic [AGE_W:0] age_r[SESSIONS];
  logic oldest_valid;
  logic [CTX_W-1:0] oldest;

  // Quantum in progress and output register
  logic q_active_r;
  quantum_t q_r;
  logic out_valid_r;
  edit_beat_t out_r;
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
  logic new_continues;
  logic open_finishes;
  logic [CTX_W-1:0] new_session;
  logic [CTX_W-1:0] buf_session;
  logic target_valid;
  logic [CTX_W-1:0] target;
  logic read_want;
  logic read_go;
  logic [WMARK_W+1:0] unused_desc_bits;

  assign unused_desc_bits = {i_new_desc.garbled, i_new_desc.overflow, i_new_desc.wmark};
  assign new_session = CTX_W'(i_new_desc.session);
  assign buf_session = buf_session_r;

  always_comb begin
    busy = open_r;
    if (host_open_r) busy[host_session_r] = 1'b1;
    if (pend_valid_r) busy[pend_session_r] = 1'b1;
  end
  assign o_busy = busy;

  assign can_load = !out_valid_r || i_ready;
  assign free_pending = free_new_r || (cons_valid_r && cons_finish_r);
  assign free_slot_ok = !free_pending && (!free_valid_r || i_free_ready);
  assign host_ending = q_active_r && q_r.host && i_src_valid && i_src.last && can_load;

  // Candidates for the next quantum
  // The egress offers only messages of sessions that are not busy, so that
  // lookup stays off the pick path
  assign new_ok = i_new_valid
      && (free_slot_ok || (i_new_desc.length > MSG_LEN_W'(LINE_BYTES)))
      && (INTERLEAVE || ((open_r == '0) && !pend_valid_r));
  assign host_new_ok = INTERLEAVE && i_src_valid && i_src.first && !host_open_r
      && !busy[CTX_W'(i_src.desc.session)];
  assign host_ok = INTERLEAVE && host_open_r && !host_ending;
  assign open_line_ok = (buf_state_r == BUF_FULL)
      && (free_slot_ok || (open_remaining_r[buf_session] > MSG_LEN_W'(LINE_BYTES)));

  always_comb begin
    pick = PICK_NONE;
    if (INTERLEAVE) begin
      if (new_ok) pick = PICK_NEW_LINE;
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
        picked.session   = i_new_desc.session;
        picked.line      = i_new_line;
        picked.remaining = i_new_desc.length;
        picked.first     = 1'b1;
        picked.marks     = i_new_desc.marks;
      end
      PICK_NEW_HOST: begin
        picked.host    = 1'b1;
        picked.session = i_src.desc.session;
      end
      PICK_HOST: begin
        picked.host    = 1'b1;
        picked.session = SESSION_W'(host_session_r);
      end
      PICK_OPEN_LINE: begin
        picked.session   = SESSION_W'(buf_session);
        picked.line      = buf_line_r;
        picked.remaining = open_remaining_r[buf_session];
      end
      default: ;
    endcase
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

  assign emit = can_load && cur_valid && (!cur.host || i_src_valid);
  assign beat_last = beat.last;
  assign quantum_end = emit && (beat_last || (cur.index == 2'(BEATS_PER_LINE - 1)));
  assign o_src_ready = emit && cur.host;

  // A pick is taken when idle, or at the end of the quantum in progress
  assign choosing = can_load && (pick != PICK_NONE) && (!q_active_r || quantum_end);
  assign o_new_ready = choosing && (pick == PICK_NEW_LINE);
  assign new_continues = (pick == PICK_NEW_LINE) && (i_new_desc.length > MSG_LEN_W'(LINE_BYTES));
  assign open_finishes = (pick == PICK_OPEN_LINE)
      && (open_remaining_r[buf_session] <= MSG_LEN_W'(LINE_BYTES));

  // Open messages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r          <= '0;
      open_line_bit_r <= '0;
      for (int s = 0; s < SESSIONS; s++) begin
        open_page_r[s]      <= '0;
        open_remaining_r[s] <= '0;
        open_first_r[s]     <= '0;
        open_last_r[s]      <= '0;
        open_pages_r[s]     <= '0;
      end
    end else begin
      if (pend_valid_r) begin
        open_r[pend_session_r]           <= 1'b1;
        open_page_r[pend_session_r]      <= pend_first_r;
        open_line_bit_r[pend_session_r]  <= 1'b1;
        open_remaining_r[pend_session_r] <= pend_remaining_r;
        open_first_r[pend_session_r]     <= pend_first_r;
        open_last_r[pend_session_r]      <= pend_last_r;
        open_pages_r[pend_session_r]     <= pend_pages_r;
      end
      if (cons_valid_r) begin
        if (cons_finish_r) begin
          open_r[cons_session_r] <= 1'b0;
        end else begin
          open_remaining_r[cons_session_r] <= open_remaining_r[cons_session_r] - MSG_LEN_W'(LINE_BYTES);
        end
      end
      if (read_go) begin
        open_line_bit_r[target_r] <= !open_line_bit_r[target_r];
        if (open_line_bit_r[target_r]) begin
          open_page_r[target_r] <= i_link_next;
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
    end else begin
      cons_valid_r   <= choosing && pick == PICK_OPEN_LINE;
      cons_finish_r  <= open_finishes;
      cons_session_r <= buf_session;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r   <= 1'b0;
      pend_session_r <= '0;
    end else begin
      pend_valid_r   <= choosing && new_continues;
      pend_session_r <= new_session;
    end
  end

  always_ff @(posedge i_clk) begin
    pend_remaining_r <= i_new_desc.length - MSG_LEN_W'(LINE_BYTES);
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
  // cycle, and is not read again. It is enough to mark each session whose
  // last line sat in the buffer a cycle ago, because no read starts while
  // the buffer is full.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      closing_r <= '0;
    end else begin
      for (int s = 0; s < SESSIONS; s++) begin
        closing_r[s] <= (buf_state_r == BUF_FULL) && (buf_session_r == CTX_W'(s))
            && (open_remaining_r[buf_session_r] <= MSG_LEN_W'(LINE_BYTES));
      end
    end
  end

  assign readable = open_r & ~closing_r;

  // Which open message to read next: one with a message waiting behind it,
  // else the one of the session streaming in, else the oldest. The oldest is
  // three cycles old, so the one served last, or the next open session after
  // it, stands in when it has closed.
  always_comb begin
    logic [SESSIONS-1:0] wanted_open;
    logic [SESSIONS-1:0] after_last;
    wanted_open  = i_wanted & readable;
    after_last   = '0;
    target_valid = (readable != '0);
    target       = last_served_r;
    if (!readable[last_served_r]) begin
      for (int s = 0; s < SESSIONS; s++) begin
        after_last[s] = readable[s] && (CTX_W'(s) > last_served_r);
      end
      for (int s = SESSIONS - 1; s >= 0; s--) begin
        if (readable[s]) target = CTX_W'(s);
      end
      for (int s = SESSIONS - 1; s >= 0; s--) begin
        if (after_last[s]) target = CTX_W'(s);
      end
    end
    if (oldest_valid && readable[oldest]) target = oldest;
    if (i_stream_valid && int'(i_stream_session) < SESSIONS && readable[CTX_W'(i_stream_session)]) begin
      target = CTX_W'(i_stream_session);
    end
    for (int s = SESSIONS - 1; s >= 0; s--) begin
      if (wanted_open[s]) target = CTX_W'(s);
    end
  end

  // Oldest open message, three cycles old. Ages count openings modulo
  // 2^AGE_W, which only blurs the order of a message left open that long.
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < SESSIONS; s++) begin
        age_r[s] <= '0;
      end
    end else begin
      for (int s = 0; s < SESSIONS; s++) begin
        age_r[s] <= open_r[s] ? {1'b0, open_count_r - open_stamp_r[s]} + (AGE_W + 1)'(1) : '0;
      end
    end
  end

  alb_hold_largest #(
      .ENTRIES(SESSIONS),
      .SIZE_W (AGE_W + 1)
  ) u_oldest (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_size (age_r),
      .o_valid(oldest_valid),
      .o_index(oldest)
  );

  // The read leaves from a register. An open message only closes after its
  // buffered line is used, so the target stays open while its read waits.
  assign read_want = target_valid && !rd_req_r && (buf_state_r == BUF_EMPTY);
  assign read_go = rd_req_r && i_rd_grant;
  assign o_rd_req = rd_req_r;
  assign o_rd_line = {open_page_r[target_r], open_line_bit_r[target_r]};
  assign o_link_page = open_page_r[target_r];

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
      end else if (read_go) begin
        rd_req_r <= 1'b0;
      end
    end
  end

  // Line buffer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_state_r   <= BUF_EMPTY;
      buf_session_r <= '0;
    end else begin
      case (buf_state_r)
        BUF_EMPTY: begin
          if (read_go) begin
            buf_state_r   <= BUF_PENDING;
            buf_session_r <= target_r;
          end
        end
        BUF_PENDING: buf_state_r <= BUF_FULL;
        default: if (choosing && pick == PICK_OPEN_LINE) buf_state_r <= BUF_EMPTY;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (buf_state_r == BUF_PENDING) begin
      buf_line_r <= i_rd_data;
    end
  end

  // Quantum register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_active_r <= 1'b0;
      q_r        <= '0;
    end else if (q_active_r) begin
      if (quantum_end) begin
        q_active_r <= choosing;
        q_r        <= picked;
      end else if (emit) begin
        q_r.index     <= q_r.index + 2'd1;
        q_r.remaining <= q_r.remaining - MSG_LEN_W'(KEEP_W);
        q_r.first     <= 1'b0;
      end
    end else if (choosing) begin
      q_active_r <= !quantum_end;
      q_r        <= picked;
      if (emit) begin
        q_r.index     <= 2'd1;
        q_r.remaining <= picked.remaining - MSG_LEN_W'(KEEP_W);
        q_r.first     <= 1'b0;
      end
    end
  end

  // Output register; a segment ends where the next quantum is another session
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_r       <= '0;
    end else if (can_load) begin
      out_valid_r <= emit;
      if (emit) begin
        out_r <= beat;
        out_r.seg_end <= beat_last || (INTERLEAVE && quantum_end
            && !(q_active_r && choosing && picked.session == cur.session));
      end
    end
  end

  assign o_valid = out_valid_r;
  assign o_beat  = out_r;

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
  a_read_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_req_r |-> open_r[target_r])
  else $error("alb_hold_sched: line read for session %0d with nothing open", target_r);
  a_buffer_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (buf_state_r != BUF_EMPTY) |-> open_r[buf_session_r])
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
  if (INTERLEAVE) begin : g_interleave_checks
    a_host_session_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) host_open_r |-> !open_r[host_session_r])
    else $error("alb_hold_sched: host message and open message on session %0d", host_session_r);
  end else begin : g_whole_checks
    a_whole_messages :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(open_r))
    else $error("alb_hold_sched: two open messages without interleaving");
  end
`endif

endmodule
