// Egress scheduler: emits decided messages, and host messages when
// INTERLEAVE is set, in quanta of one 32-byte line (four beats). With
// INTERLEAVE a newly decided message takes the next quantum, otherwise the
// oldest open message is served, and every open message keeps its place in a
// list of open messages with its read position. Without INTERLEAVE messages
// leave whole, one after another. The next line of the oldest open message
// is read while the current quantum drains.
module alb_hold_sched
  import alb_ptr_pkg::*;
  import alb_hold_pkg::*;
#(
    parameter int unsigned SESSIONS = 64,
    parameter bit INTERLEAVE = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Decided message with its first line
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

  localparam int unsigned OPEN_DEPTH = INTERLEAVE ? SESSIONS + 1 : 1;
  localparam int unsigned OPEN_PTR_W = (OPEN_DEPTH > 1) ? $clog2(OPEN_DEPTH) : 1;
  localparam int unsigned OPEN_COUNT_W = $clog2(OPEN_DEPTH + 1);
  localparam int unsigned CTX_W = $clog2(SESSIONS);

  typedef struct packed {
    logic host;
    logic [SESSION_W-1:0] session;
    logic [PAGE_W-1:0] page;
    logic line_bit;
    logic [MSG_LEN_W-1:0] remaining;
    logic [PAGE_W-1:0] first_page;
    logic [PAGE_W-1:0] last_page;
    logic [MSG_PAGES_W-1:0] pages;
  } open_t;

  typedef struct packed {
    logic host;
    logic push_host;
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
    PICK_HEAD_LINE,
    PICK_HEAD_HOST
  } pick_e;

  typedef enum logic [1:0] {
    BUF_EMPTY,
    BUF_PENDING,
    BUF_FULL
  } buf_e;

  // Open messages, oldest at the read pointer
  open_t open_r[OPEN_DEPTH];
  logic [OPEN_PTR_W-1:0] open_rd_r;
  logic [OPEN_PTR_W-1:0] open_wr_r;
  logic [OPEN_COUNT_W-1:0] open_count_r;
  logic [SESSIONS-1:0] busy_r;
  logic host_open_r;

  // Line of the oldest open message
  buf_e buf_state_r;
  logic [LINE_BITS-1:0] buf_line_r;

  // Quantum in progress and output register
  logic q_active_r;
  quantum_t q_r;
  logic out_valid_r;
  edit_beat_t out_r;
  logic free_valid_r;
  page_chain_t free_r;

  logic head_valid;
  open_t head;
  logic can_load;
  logic free_slot_ok;
  logic new_ok;
  logic host_ok;
  logic head_line_ok;
  logic head_host_ok;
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
  logic head_finishes;
  logic host_unfinished;
  logic pop;
  logic [1:0] push_count;
  open_t push_first;
  open_t push_second;
  logic [1:0] push_count_r;
  open_t push_first_r;
  open_t push_second_r;
  open_t new_entry;
  open_t host_entry;
  logic read_go;
  logic read_want;
  logic rd_req_r;
  logic [LINE_W-1:0] rd_line_r;
  logic host_ending;
  logic [WMARK_W+1:0] unused_desc_bits;

  assign unused_desc_bits = {i_new_desc.garbled, i_new_desc.overflow, i_new_desc.wmark};
  assign head_valid = (open_count_r != '0);
  assign host_ending = q_active_r && q_r.host && i_src_valid && i_src.last && can_load;
  // The list is not a power of two deep, so its head is picked by compare
  always_comb begin
    head = '0;
    for (int i = 0; i < OPEN_DEPTH; i++) begin
      if (open_rd_r == OPEN_PTR_W'(i)) head = open_r[i];
    end
  end
  assign can_load = !out_valid_r || i_ready;
  assign free_slot_ok = !free_valid_r || i_free_ready;

  // Candidates for the next quantum
  assign new_ok = i_new_valid && !busy_r[CTX_W'(i_new_desc.session)]
      && (free_slot_ok || (i_new_desc.length > MSG_LEN_W'(LINE_BYTES)))
      && (INTERLEAVE || !head_valid);
  assign host_ok = INTERLEAVE && i_src_valid && i_src.first && !host_open_r
      && !busy_r[CTX_W'(i_src.desc.session)];
  assign head_line_ok = head_valid && !head.host && (buf_state_r == BUF_FULL)
      && (free_slot_ok || (head.remaining > MSG_LEN_W'(LINE_BYTES)));
  assign head_host_ok = head_valid && head.host && !host_ending;

  always_comb begin
    pick = PICK_NONE;
    if (INTERLEAVE) begin
      if (new_ok) pick = PICK_NEW_LINE;
      else if (host_ok) pick = PICK_NEW_HOST;
      else if (head_line_ok) pick = PICK_HEAD_LINE;
      else if (head_host_ok) pick = PICK_HEAD_HOST;
    end else begin
      if (head_line_ok) pick = PICK_HEAD_LINE;
      else if (new_ok) pick = PICK_NEW_LINE;
    end
  end

  always_comb begin
    picked           = '0;
    picked.host      = (pick == PICK_NEW_HOST) || (pick == PICK_HEAD_HOST);
    picked.push_host = (pick == PICK_NEW_HOST);
    case (pick)
      PICK_NEW_LINE: begin
        picked.session   = i_new_desc.session;
        picked.line      = i_new_line;
        picked.remaining = i_new_desc.length;
        picked.first     = 1'b1;
        picked.marks     = i_new_desc.marks;
      end
      PICK_NEW_HOST:  picked.session = i_src.desc.session;
      PICK_HEAD_LINE: begin
        picked.session   = head.session;
        picked.line      = buf_line_r;
        picked.remaining = head.remaining;
      end
      PICK_HEAD_HOST: picked.session = head.session;
      default:        ;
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

  // Effects of the pick
  assign new_continues = (pick == PICK_NEW_LINE) && (i_new_desc.length > MSG_LEN_W'(LINE_BYTES));
  assign head_finishes = (pick == PICK_HEAD_LINE) && (head.remaining <= MSG_LEN_W'(LINE_BYTES));
  assign host_unfinished = quantum_end && cur.host && cur.push_host && !beat_last;
  assign o_new_ready = choosing && (pick == PICK_NEW_LINE);

  always_comb begin
    new_entry            = '0;
    new_entry.session    = i_new_desc.session;
    new_entry.page       = i_new_desc.first_page;
    new_entry.line_bit   = 1'b1;
    new_entry.remaining  = i_new_desc.length - MSG_LEN_W'(LINE_BYTES);
    new_entry.first_page = i_new_desc.first_page;
    new_entry.last_page  = i_new_desc.last_page;
    new_entry.pages      = i_new_desc.pages;
    host_entry           = '0;
    host_entry.host      = 1'b1;
    host_entry.session   = cur.session;
  end

  // An unfinished host message joins the list before a message picked in
  // the same cycle, because it started first
  always_comb begin
    push_count  = 2'(host_unfinished) + 2'(choosing && new_continues);
    push_first  = host_unfinished ? host_entry : new_entry;
    push_second = new_entry;
  end

  // New entries join the list a cycle after their pick, which keeps the pick
  // out of the list's write decode
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_count_r <= '0;
    end else begin
      push_count_r <= push_count;
    end
  end

  always_ff @(posedge i_clk) begin
    push_first_r  <= push_first;
    push_second_r <= push_second;
  end

  assign pop = (choosing && head_finishes) || (emit && cur.host && beat_last && !cur.push_host);

  // Line reads for the oldest open message leave from a register, asked for
  // as the buffer is emptied. The head cannot change while its read waits,
  // because a line message is only popped after its buffer is used.
  assign read_want = head_valid && !head.host && !pop && !rd_req_r
      && (((buf_state_r == BUF_EMPTY) && (head.remaining != '0))
          || (choosing && pick == PICK_HEAD_LINE));
  assign read_go = rd_req_r && i_rd_grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_req_r <= 1'b0;
    end else if (read_want) begin
      rd_req_r <= 1'b1;
    end else if (read_go) begin
      rd_req_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_want) begin
      rd_line_r <= {head.page, head.line_bit};
    end
  end

  assign o_rd_req = rd_req_r;
  assign o_rd_line = rd_line_r;
  assign o_link_page = head.page;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_rd_r    <= '0;
      open_wr_r    <= '0;
      open_count_r <= '0;
    end else begin
      open_rd_r    <= pop ? ptr_add(open_rd_r, 1) : open_rd_r;
      open_wr_r    <= ptr_add(open_wr_r, push_count_r);
      open_count_r <= open_count_r + OPEN_COUNT_W'(push_count_r) - OPEN_COUNT_W'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push_count_r != '0) begin
      open_r[open_wr_r] <= push_first_r;
    end
    if (push_count_r == 2'd2) begin
      open_r[ptr_add(open_wr_r, 1)] <= push_second_r;
    end
    if (choosing && pick == PICK_HEAD_LINE && !head_finishes) begin
      open_r[open_rd_r].remaining <= head.remaining - MSG_LEN_W'(LINE_BYTES);
    end
    if (read_go) begin
      open_r[open_rd_r].line_bit <= !head.line_bit;
      if (head.line_bit) begin
        open_r[open_rd_r].page <= i_link_next;
      end
    end
  end

  function automatic logic [OPEN_PTR_W-1:0] ptr_add(input logic [OPEN_PTR_W-1:0] ptr,
                                                    input logic [1:0] count);
    logic [OPEN_PTR_W:0] sum;
    sum = {1'b0, ptr} + (OPEN_PTR_W + 1)'(count);
    if (sum >= (OPEN_PTR_W + 1)'(OPEN_DEPTH)) sum = sum - (OPEN_PTR_W + 1)'(OPEN_DEPTH);
    return sum[OPEN_PTR_W-1:0];
  endfunction

  // Head line buffer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_state_r <= BUF_EMPTY;
    end else begin
      case (buf_state_r)
        BUF_EMPTY:   if (read_go) buf_state_r <= BUF_PENDING;
        BUF_PENDING: buf_state_r <= BUF_FULL;
        default:     if (choosing && pick == PICK_HEAD_LINE) buf_state_r <= BUF_EMPTY;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (buf_state_r == BUF_PENDING) begin
      buf_line_r <= i_rd_data;
    end
  end

  // Sessions with an open message, and the host stream
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r      <= '0;
      host_open_r <= 1'b0;
    end else begin
      if (choosing && new_continues) begin
        busy_r[CTX_W'(i_new_desc.session)] <= 1'b1;
      end
      if (choosing && head_finishes) begin
        busy_r[CTX_W'(head.session)] <= 1'b0;
      end
      if (choosing && pick == PICK_NEW_HOST) begin
        busy_r[CTX_W'(i_src.desc.session)] <= 1'b1;
        host_open_r <= 1'b1;
      end
      if (emit && cur.host && beat_last) begin
        busy_r[CTX_W'(cur.session)] <= 1'b0;
        host_open_r <= 1'b0;
      end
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

  // Pages of a message whose last quantum has been taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_valid_r <= 1'b0;
      free_r       <= '0;
    end else begin
      if (free_valid_r && i_free_ready) begin
        free_valid_r <= 1'b0;
      end
      if (choosing && pick == PICK_NEW_LINE && !new_continues) begin
        free_valid_r      <= 1'b1;
        free_r.first_page <= i_new_desc.first_page;
        free_r.last_page  <= i_new_desc.last_page;
        free_r.pages      <= i_new_desc.pages;
      end else if (choosing && head_finishes) begin
        free_valid_r      <= 1'b1;
        free_r.first_page <= head.first_page;
        free_r.last_page  <= head.last_page;
        free_r.pages      <= head.pages;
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
  a_open_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'(open_count_r) + int'(push_count_r)) <= OPEN_DEPTH)
  else $error("alb_hold_sched: open list overflow");
  a_read_same_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    read_go |-> (head_valid && !head.host && o_rd_line == {head.page, head.line_bit}))
  else $error("alb_hold_sched: line read for a head that moved");
  a_host_session :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (emit && cur.host) |-> (i_src.desc.session == cur.session))
  else $error("alb_hold_sched: host message changed session");
  a_new_message_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_new_valid |-> (i_new_desc.length != '0))
  else $error("alb_hold_sched: empty message");
`endif

endmodule
