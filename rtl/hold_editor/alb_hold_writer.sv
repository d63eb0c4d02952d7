// Hold writer: packs each session's message bytes into 32-byte lines.
// Every message starts on a fresh page of its own, and its pages are linked
// in order, so freeing a message returns exactly its own chain. The open line
// of each session lives in a context RAM that is rewritten on every beat, so
// a one-entry bypass covers the read of a beat whose session was written the
// cycle before. When the pool is down to the in-flight margin and every held
// page belongs to an unfinished message, the biggest one is abandoned.
module alb_hold_writer
  import alb_ptr_pkg::*;
  import alb_hold_pkg::*;
#(
    parameter int unsigned SESSIONS = 64,
    parameter int unsigned MARGIN_PAGES = 32,
    parameter int unsigned DESC_DEPTH = 32,
    parameter int unsigned DESC_MARGIN = 8,
    parameter int unsigned WQ_DEPTH = 8,
    localparam int unsigned CTX_W = $clog2(SESSIONS),
    localparam int unsigned DESC_COUNT_W = $clog2(DESC_DEPTH + 1),
    localparam int unsigned DESC_PTR_W = $clog2(DESC_DEPTH),
    localparam int unsigned WQ_COUNT_W = $clog2(WQ_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Message bytes from the decoder
    input  logic                       i_hold_valid,
    input  hold_beat_t                 i_hold,
    input  logic                       i_flush_valid,
    input  logic       [SESSION_W-1:0] i_flush_session,
    output logic                       o_space_ok,

    // One flag per message end that is not garbled
    output logic o_msg_flag_valid,
    output logic o_msg_overflow,

    // Page pool
    input logic [PAGE_COUNT_W-1:0] i_free_count,
    input logic [1:0][PAGE_W-1:0] i_alloc_page,
    output logic [1:0] o_alloc_count,
    output logic o_link_we,
    output logic [PAGE_W-1:0] o_link_page,
    output logic [PAGE_W-1:0] o_link_next,
    output logic o_free_valid,
    output page_chain_t o_free,
    input logic i_done_valid,
    input logic [MSG_PAGES_W-1:0] i_done_pages,

    // Line writes toward the buffer RAM
    output logic o_wr_valid,
    input logic i_wr_ready,
    output logic [LINE_W-1:0] o_wr_line,
    output logic [LINE_BITS-1:0] o_wr_data,
    output logic o_wr_urgent,
    output logic [WMARK_W-1:0] o_wr_pushed,
    output logic [WQ_COUNT_W-1:0] o_wr_count,

    // Cycle count for deadlines
    input logic [TIME_W-1:0] i_now,

    // Session of the segment streaming in
    output logic o_stream_valid,
    output logic [SESSION_W-1:0] o_stream_session,

    // Descriptors in message-end order
    output logic o_desc_valid,
    output hold_desc_t o_desc,
    input logic i_desc_pop
);

  localparam int unsigned WQ_PTR_W = $clog2(WQ_DEPTH);
  localparam int unsigned SPARES = 4;
  localparam int unsigned SPARE_COUNT_W = 3;
  localparam logic [15:0] TAG8_TEXT = 16'h3D38;

  typedef struct packed {
    logic [LINE_W-1:0] line;
    logic [LINE_BITS-1:0] data;
  } line_write_t;

  // Per-session message state
  logic [SESSIONS-1:0] active_r;
  logic [SESSIONS-1:0] drop_r;
  logic [PAGE_W-1:0] first_page_r[SESSIONS];
  logic [PAGE_W-1:0] cur_page_r[SESSIONS];
  logic [MSG_LEN_W-1:0] nbytes_r[SESSIONS];
  logic [MSG_PAGES_W-1:0] pages_r[SESSIONS];

  // Stage 1 inputs
  logic beat_valid_r;
  hold_beat_t beat_r;
  logic flush_valid_r;
  logic [CTX_W-1:0] flush_session_r;
  logic flush2_valid_r;
  logic [CTX_W-1:0] flush2_session_r;
  logic flushed_now;

  // Open line bypass
  logic live_valid_r;
  logic [CTX_W-1:0] live_session_r;
  logic [LINE_BITS-1:0] live_line_r;
  logic [LINE_BITS-1:0] ctx_rdata;
  logic [LINE_BITS-1:0] base_line;
  logic [LINE_BITS-1:0] next_line;

  // Abandon candidate, two cycles old
  logic [MSG_LEN_W-1:0] unfinished_size[SESSIONS];
  logic cand_valid_r;
  logic [CTX_W-1:0] cand_r;
  logic [MSG_PAGES_W-1:0] held_add_r;
  logic [PAGE_COUNT_W-1:0] held_done_r;
  logic [1:0] recent_valid_r;
  logic [1:0][CTX_W-1:0] recent_session_r;
  logic cand_recent;
  logic [PAGE_COUNT_W-1:0] free_total;

  // Write queue and descriptor queue
  line_write_t wq_r[WQ_DEPTH];
  logic [WQ_PTR_W-1:0] wq_wr_ptr_r;
  logic [WQ_PTR_W-1:0] wq_rd_ptr_r;
  logic [WQ_COUNT_W-1:0] wq_count_r;
  logic [WMARK_W-1:0] wq_pushed_r;
  logic [DESC_COUNT_W-1:0] desc_count;
  logic desc_full;
  logic desc_empty;
  logic desc_push;
  logic desc_pop;
  logic [DESC_PTR_W-1:0] desc_wr_ptr_r;
  logic [DESC_PTR_W-1:0] desc_rd_ptr_r;
  logic [DESC_PTR_W-1:0] desc_head;
  logic [DESC_COUNT_W-1:0] desc_count_r;
  hold_desc_t desc_rdata;
  logic desc_bypass_r;
  hold_desc_t desc_bypass_data_r;
  hold_desc_t desc;

  logic stream_valid_r;
  logic [SESSION_W-1:0] stream_session_r;
  logic [PAGE_W-1:0] spare_r[SPARES];
  logic [PAGE_W-1:0] spare_next[SPARES];
  logic [PAGE_W-1:0] spare_shift[3][SPARES];
  logic [SPARE_COUNT_W-1:0] spare_count_r;
  logic [1:0] spare_taken;
  logic [1:0] refill_count;
  logic link_we_r;
  logic [PAGE_W-1:0] link_page_r;
  logic [PAGE_W-1:0] link_next_r;
  logic space_ok_r;
  logic flag_valid_r;
  logic flag_overflow_r;

  // Stage 1 decode
  logic [CTX_W-1:0] sess;
  logic st_active;
  logic st_drop;
  logic [PAGE_W-1:0] st_first;
  logic [PAGE_W-1:0] st_cur;
  logic [MSG_LEN_W-1:0] st_nbytes;
  logic [MSG_PAGES_W-1:0] st_pages;
  logic [KEEP_W-1:0] end_mask;
  logic [KEEP_W-1:0] start_mask;
  logic [KEEP_W-1:0] cont_mask;
  logic [KEEP_W-1:0] new_mask;
  logic [3:0] n_cont;
  logic [3:0] n_new;
  logic [4:0] offset;
  logic storing;
  logic too_long;
  logic need_page_a;
  logic need_page_b;
  logic grant_a;
  logic grant_b;
  logic [PAGE_W-1:0] page_a;
  logic [PAGE_W-1:0] page_b;
  logic drop_now;
  logic append;
  logic [PAGE_W-1:0] page_fill;
  logic [PAGE_W-1:0] page_after;
  logic crossing;
  logic [MSG_LEN_W-1:0] nbytes_after;
  logic [2*LINE_BITS-1:0] insert_data;
  logic [2*LINE_BITS-1:0] insert_mask;
  logic [2*LINE_BITS-1:0] window;
  logic [LINE_BITS-1:0] line_a;
  logic [1:0] wq_push_count;
  line_write_t write_full;
  line_write_t write_partial;
  logic push_full;
  logic push_partial;

  // Next state of the beat's session
  logic nx_active;
  logic nx_drop;
  logic [PAGE_W-1:0] nx_first;
  logic [PAGE_W-1:0] nx_cur;
  logic [MSG_LEN_W-1:0] nx_nbytes;
  logic [MSG_PAGES_W-1:0] nx_pages;

  // Flush and abandon
  logic fl_active;
  logic [PAGE_W-1:0] fl_first;
  logic [PAGE_W-1:0] fl_cur;
  logic [MSG_PAGES_W-1:0] fl_pages;
  logic abandon;
  logic free_valid;
  page_chain_t free_chain;
  logic free_valid_r;
  page_chain_t free_chain_r;

  // Stage 0: context read, stage 1 registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r     <= 1'b0;
      beat_r           <= '0;
      flush_valid_r    <= 1'b0;
      flush_session_r  <= '0;
      flush2_valid_r   <= 1'b0;
      flush2_session_r <= '0;
    end else begin
      beat_valid_r     <= i_hold_valid;
      beat_r           <= i_hold;
      flush_valid_r    <= i_flush_valid && (int'(i_flush_session) < SESSIONS);
      flush_session_r  <= CTX_W'(i_flush_session);
      flush2_valid_r   <= flush_valid_r;
      flush2_session_r <= flush_session_r;
    end
  end

  alb_ram_1r1w #(
      .DEPTH(SESSIONS),
      .WIDTH(LINE_BITS)
  ) u_open_lines (
      .i_clk  (i_clk),
      .i_re   (i_hold_valid),
      .i_raddr(CTX_W'(i_hold.session)),
      .o_rdata(ctx_rdata),
      .i_we   (beat_valid_r),
      .i_waddr(sess),
      .i_wdata(next_line)
  );

  // Session state
  assign flushed_now = flush2_valid_r && (flush2_session_r == sess);
  assign sess        = CTX_W'(beat_r.session);
  assign st_active   = active_r[sess] && !flushed_now;
  assign st_drop     = drop_r[sess] && !flushed_now;
  assign st_first    = first_page_r[sess];
  assign st_cur      = cur_page_r[sess];
  assign st_nbytes   = flushed_now ? '0 : nbytes_r[sess];
  assign st_pages    = flushed_now ? '0 : pages_r[sess];
  assign base_line   = (live_valid_r && live_session_r == sess) ? live_line_r : ctx_rdata;

  // Bytes of the open message and of a new one
  always_comb begin
    for (int i = 0; i < KEEP_W; i++) begin
      end_mask[i]   = (3'(i) <= beat_r.end_byte);
      start_mask[i] = (3'(i) >= beat_r.start_byte);
    end
    if (beat_r.msg_end) begin
      cont_mask = beat_r.store & end_mask;
    end else if (beat_r.msg_start) begin
      cont_mask = beat_r.store & ~start_mask;
    end else begin
      cont_mask = beat_r.store;
    end
    new_mask = beat_r.msg_start ? (beat_r.store & start_mask) : '0;
    n_cont   = 4'($countones(cont_mask));
    n_new    = 4'($countones(new_mask));
  end

  // Pages for the open message and for a new one
  assign offset = st_nbytes[4:0];
  assign storing = beat_valid_r && st_active && !st_drop;
  assign too_long = storing && ((st_nbytes + MSG_LEN_W'(n_cont)) > MSG_LEN_W'(MAX_MSG_BYTES));
  assign need_page_a = storing && !too_long && (n_cont != '0)
      && ((st_nbytes[5:0] == '0) || (st_nbytes[5] && ({1'b0, offset} + 6'(n_cont) > 6'(LINE_BYTES))));
  assign need_page_b = beat_valid_r && beat_r.msg_start && ((n_new != '0) || beat_r.start_tag8);
  assign grant_a = need_page_a && (spare_count_r != '0);
  assign grant_b = need_page_b && (spare_count_r > (grant_a ? SPARE_COUNT_W'(1) : '0));
  assign page_a = spare_r[0];
  assign page_b = grant_a ? spare_r[1] : spare_r[0];
  assign spare_taken = 2'(grant_a) + 2'(grant_b);

  // Spare pages taken from the pool ahead of need, so that the pool's pops
  // depend on registers only. A beat takes at most two, and two come back
  // each cycle.
  always_comb begin
    logic [SPARE_COUNT_W-1:0] room;
    room = SPARE_COUNT_W'(SPARES) - spare_count_r;
    refill_count = 2'd0;
    if (room >= SPARE_COUNT_W'(2) && i_free_count >= PAGE_COUNT_W'(2)) begin
      refill_count = 2'd2;
    end else if (room != '0 && i_free_count != '0) begin
      refill_count = 2'd1;
    end
  end
  assign o_alloc_count = refill_count;

  // The three ways the spares can shift are prepared from registers, and
  // the beat only picks one, because the pages taken arrive late
  always_comb begin
    logic [PAGE_W-1:0] spare_pad[2*SPARES];
    for (int i = 0; i < 2 * SPARES; i++) begin
      spare_pad[i] = (i < SPARES) ? spare_r[i%SPARES] : '0;
    end
    for (int taken = 0; taken < 3; taken++) begin
      for (int i = 0; i < SPARES; i++) begin
        if (int'(spare_count_r) - taken > i) begin
          spare_shift[taken][i] = spare_pad[i+taken];
        end else if (int'(spare_count_r) - taken == i) begin
          spare_shift[taken][i] = i_alloc_page[0];
        end else begin
          spare_shift[taken][i] = i_alloc_page[1];
        end
      end
    end
    for (int i = 0; i < SPARES; i++) begin
      case (spare_taken)
        2'd0:    spare_next[i] = spare_shift[0][i];
        2'd1:    spare_next[i] = spare_shift[1][i];
        default: spare_next[i] = spare_shift[2][i];
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spare_count_r <= '0;
      for (int i = 0; i < SPARES; i++) begin
        spare_r[i] <= '0;
      end
    end else begin
      spare_count_r <= spare_count_r - SPARE_COUNT_W'(spare_taken) + SPARE_COUNT_W'(refill_count);
      spare_r       <= spare_next;
    end
  end
  assign drop_now = storing && (too_long || (need_page_a && !grant_a));
  assign append = storing && !drop_now && (n_cont != '0);

  // Bytes placed into the open line, spilling into the next one
  assign page_fill = (st_nbytes[5:0] == '0) ? page_a : st_cur;
  assign crossing = append && (({1'b0, offset} + 6'(n_cont)) >= 6'(LINE_BYTES));
  assign page_after = (crossing && st_nbytes[5] && need_page_a) ? page_a : page_fill;
  assign nbytes_after = st_nbytes + MSG_LEN_W'(n_cont);

  always_comb begin
    insert_mask = (2 * LINE_BITS)'(byte_mask(cont_mask)) << (8 * offset);
    insert_data = (2 * LINE_BITS)'(beat_r.data) << (8 * offset);
    insert_data = insert_data & insert_mask;
    window = ({{LINE_BITS{1'b0}}, base_line} & ~insert_mask) | insert_data;
    line_a = crossing ? window[2*LINE_BITS-1:LINE_BITS] : window[LINE_BITS-1:0];
  end

  // Line writes: a filled line, then the last line of an ending message
  assign push_full = crossing;
  assign write_full.line = {page_fill, st_nbytes[5]};
  assign write_full.data = window[LINE_BITS-1:0];
  assign push_partial = append && beat_r.msg_end && (nbytes_after[4:0] != '0);
  assign write_partial.line = {page_after, nbytes_after[5]};
  assign write_partial.data = line_a;
  assign wq_push_count = 2'(push_full) + 2'(push_partial);

  // Link into a newly taken page, written a cycle later. Nothing follows the
  // link of an unfinished message before then.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_we_r <= 1'b0;
    end else begin
      link_we_r <= grant_a && (st_nbytes != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    link_page_r <= st_cur;
    link_next_r <= page_a;
  end

  assign o_link_we   = link_we_r;
  assign o_link_page = link_page_r;
  assign o_link_next = link_next_r;

  // New state of the session
  always_comb begin
    nx_active = st_active;
    nx_drop   = st_drop || drop_now;
    nx_first  = (grant_a && st_nbytes == '0) ? page_a : st_first;
    nx_cur    = append ? page_after : st_cur;
    nx_nbytes = append ? nbytes_after : st_nbytes;
    nx_pages  = st_pages + MSG_PAGES_W'(grant_a);
    next_line = append ? line_a : base_line;
    if (beat_r.msg_end) begin
      nx_active = 1'b0;
      nx_drop   = 1'b0;
    end
    if (beat_r.msg_start) begin
      nx_active = 1'b1;
      nx_drop   = !grant_b;
      nx_first  = page_b;
      nx_cur    = page_b;
      nx_nbytes = grant_b ? MSG_LEN_W'(n_new) : '0;
      nx_pages  = MSG_PAGES_W'(grant_b);
      next_line = LINE_BITS'(beat_r.data >> (8 * beat_r.start_byte));

      // A message restarted at a tag-8 field inside another also holds the
      // "8=" that the ending message stored in this or an earlier beat
      if (beat_r.start_tag8) begin
        nx_nbytes = grant_b ? MSG_LEN_W'(n_new) + MSG_LEN_W'(2) : '0;
        next_line = LINE_BITS'({beat_r.data >> (8 * beat_r.start_byte), TAG8_TEXT});
      end
    end
  end

  // Descriptor of an ending message
  always_comb begin
    desc            = '0;
    desc.session    = beat_r.session;
    desc.first_page = (grant_a && st_nbytes == '0) ? page_a : st_first;
    desc.last_page  = append ? page_after : st_cur;
    desc.length     = append ? nbytes_after : st_nbytes;
    desc.pages      = st_active ? st_pages + MSG_PAGES_W'(grant_a) : '0;
    desc.marks      = beat_r.marks;
    desc.garbled    = beat_r.msg_garbled;
    desc.overflow   = !st_active || st_drop || drop_now;
    desc.wmark      = wq_pushed_r + WMARK_W'(wq_push_count);
    desc.deadline   = i_now + TIME_W'(DEADLINE_AFTER_DESC);
  end
  assign desc_push = beat_valid_r && beat_r.msg_end;

  // A flush acts one cycle after the beat that came with it, on the state
  // that beat left. A beat of that session in the same cycle is already
  // newer than the flush, so it sees the session as flushed.
  assign fl_active = active_r[flush2_session_r];
  assign fl_first = first_page_r[flush2_session_r];
  assign fl_cur = cur_page_r[flush2_session_r];
  assign fl_pages = pages_r[flush2_session_r];

  // The spares are free pages that the writer holds ahead of need
  assign free_total = i_free_count + PAGE_COUNT_W'(spare_count_r);

  // The candidate is two cycles old, so it is skipped when a beat of its
  // session came since. That beat may have ended its message and started a
  // small one, which must not be taken for the largest.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recent_valid_r   <= '0;
      recent_session_r <= '0;
    end else begin
      recent_valid_r   <= {recent_valid_r[0], beat_valid_r};
      recent_session_r <= {recent_session_r[0], sess};
    end
  end

  assign cand_recent = (recent_valid_r[0] && recent_session_r[0] == cand_r)
      || (recent_valid_r[1] && recent_session_r[1] == cand_r);

  // Abandon only in a cycle without a beat or a flush
  assign abandon = !beat_valid_r && !flush_valid_r && !flush2_valid_r && cand_valid_r
      && !cand_recent && (free_total < PAGE_COUNT_W'(MARGIN_PAGES)) && (held_done_r == '0)
      && (held_add_r == '0) && active_r[cand_r] && !drop_r[cand_r] && (pages_r[cand_r] != '0);

  always_comb begin
    free_valid = 1'b0;
    free_chain = '0;
    if (flush2_valid_r && fl_active && fl_pages != '0) begin
      free_valid            = 1'b1;
      free_chain.first_page = fl_first;
      free_chain.last_page  = fl_cur;
      free_chain.pages      = fl_pages;
    end else if (abandon) begin
      free_valid            = 1'b1;
      free_chain.first_page = first_page_r[cand_r];
      free_chain.last_page  = cur_page_r[cand_r];
      free_chain.pages      = pages_r[cand_r];
    end
  end
  // Freed chains leave through a register to keep the pool's arbitration short
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_valid_r <= 1'b0;
      free_chain_r <= '0;
    end else begin
      free_valid_r <= free_valid;
      free_chain_r <= free_chain;
    end
  end

  assign o_free_valid = free_valid_r;
  assign o_free = free_chain_r;

  // Session state update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= '0;
      drop_r   <= '0;
      for (int s = 0; s < SESSIONS; s++) begin
        first_page_r[s] <= '0;
        cur_page_r[s]   <= '0;
        nbytes_r[s]     <= '0;
        pages_r[s]      <= '0;
      end
    end else begin
      if (flush2_valid_r) begin
        active_r[flush2_session_r] <= 1'b0;
        drop_r[flush2_session_r]   <= 1'b0;
        nbytes_r[flush2_session_r] <= '0;
        pages_r[flush2_session_r]  <= '0;
      end
      if (beat_valid_r) begin
        active_r[sess]     <= nx_active;
        drop_r[sess]       <= nx_drop;
        first_page_r[sess] <= nx_first;
        cur_page_r[sess]   <= nx_cur;
        nbytes_r[sess]     <= nx_nbytes;
        pages_r[sess]      <= nx_pages;
      end
      if (abandon) begin
        drop_r[cand_r]   <= 1'b1;
        nbytes_r[cand_r] <= '0;
        pages_r[cand_r]  <= '0;
      end
    end
  end

  // Open line of the last beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_valid_r   <= 1'b0;
      live_session_r <= '0;
    end else begin
      live_valid_r   <= beat_valid_r;
      live_session_r <= sess;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_valid_r) begin
      live_line_r <= next_line;
    end
  end

  // Largest unfinished message
  always_comb begin
    for (int s = 0; s < SESSIONS; s++) begin
      unfinished_size[s] = (active_r[s] && !drop_r[s]) ? nbytes_r[s] : '0;
    end
  end

  alb_hold_largest #(
      .ENTRIES(SESSIONS),
      .SIZE_W (MSG_LEN_W)
  ) u_largest (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_size (unfinished_size),
      .o_valid(cand_valid_r),
      .o_index(cand_r)
  );

  // Pages held by ended messages that the egress has not freed
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_add_r  <= '0;
      held_done_r <= '0;
    end else begin
      held_add_r <= desc_push ? desc.pages : '0;
      held_done_r <= held_done_r + PAGE_COUNT_W'(held_add_r)
          - (i_done_valid ? PAGE_COUNT_W'(i_done_pages) : '0);
    end
  end

  // Write queue, up to two pushes a cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wq_wr_ptr_r <= '0;
      wq_rd_ptr_r <= '0;
      wq_count_r  <= '0;
      wq_pushed_r <= '0;
    end else begin
      wq_wr_ptr_r <= wq_wr_ptr_r + WQ_PTR_W'(wq_push_count);
      wq_rd_ptr_r <= wq_rd_ptr_r + WQ_PTR_W'(o_wr_valid && i_wr_ready);
      wq_count_r <= wq_count_r + WQ_COUNT_W'(wq_push_count) - WQ_COUNT_W'(o_wr_valid && i_wr_ready);
      wq_pushed_r <= wq_pushed_r + WMARK_W'(wq_push_count);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push_full) begin
      wq_r[wq_wr_ptr_r] <= write_full;
    end
    if (push_partial) begin
      wq_r[wq_wr_ptr_r+WQ_PTR_W'(push_full)] <= write_partial;
    end
  end

  assign o_wr_valid = (wq_count_r != '0);
  assign o_wr_line = wq_r[wq_rd_ptr_r].line;
  assign o_wr_data = wq_r[wq_rd_ptr_r].data;
  assign o_wr_urgent = (wq_count_r >= WQ_COUNT_W'(WQ_DEPTH - 4));
  assign o_wr_pushed = wq_pushed_r;
  assign o_wr_count = wq_count_r;

  // Descriptor queue in RAM. The RAM is read at the slot that is the head
  // after this cycle's pop, on a pop and in the cycle after a push into the
  // head slot. It returns the old word when that slot is written in the same
  // cycle, so such a push is bypassed.
  assign desc_pop = i_desc_pop && !desc_empty;
  assign desc_head = (desc_pop && desc_rd_ptr_r == DESC_PTR_W'(DESC_DEPTH - 1)) ? '0 :
      desc_rd_ptr_r + DESC_PTR_W'(desc_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_wr_ptr_r <= '0;
      desc_rd_ptr_r <= '0;
      desc_count_r  <= '0;
      desc_bypass_r <= 1'b0;
    end else begin
      if (desc_push) begin
        desc_wr_ptr_r <= (desc_wr_ptr_r == DESC_PTR_W'(DESC_DEPTH - 1)) ? '0 : desc_wr_ptr_r + 1'b1;
      end
      desc_rd_ptr_r <= desc_head;
      desc_count_r  <= desc_count_r + DESC_COUNT_W'(desc_push) - DESC_COUNT_W'(desc_pop);
      desc_bypass_r <= desc_push && (desc_wr_ptr_r == desc_head);
    end
  end

  always_ff @(posedge i_clk) begin
    if (desc_push) begin
      desc_bypass_data_r <= desc;
    end
  end

  alb_ram_1r1w #(
      .DEPTH(DESC_DEPTH),
      .WIDTH($bits(hold_desc_t))
  ) u_desc_ram (
      .i_clk  (i_clk),
      .i_re   (desc_pop || desc_bypass_r),
      .i_raddr(desc_head),
      .o_rdata(desc_rdata),
      .i_we   (desc_push),
      .i_waddr(desc_wr_ptr_r),
      .i_wdata(desc)
  );

  assign desc_count   = desc_count_r;
  assign desc_empty   = (desc_count_r == '0);
  assign desc_full    = (desc_count_r == DESC_COUNT_W'(DESC_DEPTH));
  assign o_desc       = desc_bypass_r ? desc_bypass_data_r : desc_rdata;
  assign o_desc_valid = !desc_empty;

  // Flow control and flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      space_ok_r      <= 1'b0;
      flag_valid_r    <= 1'b0;
      flag_overflow_r <= 1'b0;
    end else begin
      space_ok_r <= (free_total >= PAGE_COUNT_W'(MARGIN_PAGES))
          && (desc_count <= DESC_COUNT_W'(DESC_DEPTH - DESC_MARGIN));
      flag_valid_r <= desc_push && !beat_r.msg_garbled;
      flag_overflow_r <= desc.overflow;
    end
  end

  // Segment in progress
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stream_valid_r   <= 1'b0;
      stream_session_r <= '0;
    end else if (beat_valid_r) begin
      stream_valid_r   <= !beat_r.seg_last;
      stream_session_r <= beat_r.session;
    end
  end

  assign o_stream_valid   = stream_valid_r;
  assign o_stream_session = stream_session_r;

  assign o_space_ok       = space_ok_r;
  assign o_msg_flag_valid = flag_valid_r;
  assign o_msg_overflow   = flag_overflow_r;

`ifndef SYNTHESIS
  a_session_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_hold_valid |-> (int'(i_hold.session) < SESSIONS))
  else $error("alb_hold_writer: session %0d out of range", i_hold.session);
  a_open_bytes_from_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_valid_r |-> (cont_mask == KEEP_W'((1 << n_cont) - 1)))
  else $error("alb_hold_writer: bytes of the open message do not start at byte 0");
  a_end_before_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (beat_valid_r && beat_r.msg_start && beat_r.msg_end) |-> (beat_r.end_byte < beat_r.start_byte))
  else $error("alb_hold_writer: a message starts and ends in one beat");
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (beat_valid_r && beat_r.msg_start && !beat_r.msg_end) |-> !st_active)
  else $error("alb_hold_writer: message start inside an open message of session %0d", sess);
  a_end_when_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (beat_valid_r && beat_r.msg_end) |-> st_active)
  else $error("alb_hold_writer: message end without an open message on session %0d", sess);
  a_pages_match_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_valid_r |-> (st_pages == pages_of(
      st_nbytes
  )))
  else $error("alb_hold_writer: page count of session %0d out of step", sess);
  a_write_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (WQ_COUNT_W'(wq_push_count) + wq_count_r) <= WQ_COUNT_W'(WQ_DEPTH))
  else $error("alb_hold_writer: write queue overflow");
  a_desc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) desc_push |-> !desc_full)
  else $error("alb_hold_writer: descriptor queue overflow");
  a_desc_pop_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_desc_pop |-> !desc_empty)
  else $error("alb_hold_writer: descriptor popped from an empty queue");
  // Sizes seen by the candidate tree are two cycles old, and in two cycles
  // the unfinished messages grow by two beats at most
  logic victim_near_largest;
  always_comb begin
    victim_near_largest = 1'b1;
    for (int s = 0; s < SESSIONS; s++) begin
      if (unfinished_size[s] > unfinished_size[cand_r] + MSG_LEN_W'(2 * KEEP_W)) begin
        victim_near_largest = 1'b0;
      end
    end
  end
  a_victim_largest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abandon |-> victim_near_largest)
  else
    $error(
        "alb_hold_writer: session %0d abandoned while a larger message is unfinished",
        $sampled(
            cand_r
        )
    );
  a_pages_for_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(need_page_a && !grant_a) && !(need_page_b && !grant_b))
  else $error("alb_hold_writer: pool empty, the in-flight margin is too small");
`endif

endmodule
