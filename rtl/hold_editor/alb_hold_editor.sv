// Hold buffer of one direction: writer, page pool, egress, scheduler and the
// field editor in front of the output port. In the client direction the
// scheduler interleaves decided and host messages toward exchange out. In the
// exchange direction forwarded messages leave whole toward the host unit's
// merger, and the merged stream comes back through this unit's editor.
module alb_hold_editor
  import alb_ptr_pkg::*;
  import alb_hold_pkg::*;
#(
    parameter int unsigned SESSIONS = 64,
    parameter dir_e DIR = DIR_CLIENT,
    parameter int unsigned MARGIN_PAGES = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // Message bytes from the decoder
    input  logic       i_hold_valid,
    input  hold_beat_t i_hold,
    output logic       o_space_ok,

    // Overflow flag of each message end that is not garbled
    output logic o_msg_flag_valid,
    output logic o_msg_overflow,

    // Decisions
    input logic      i_dec_valid,
    input decision_t i_dec,

    // Host messages (client direction) or the merged stream (exchange direction)
    input  logic       i_src_valid,
    output logic       o_src_ready,
    input  edit_beat_t i_src,

    // Forwarded messages toward the merger (exchange direction)
    output logic       o_egress_valid,
    input  logic       i_egress_ready,
    output edit_beat_t o_egress,

    // Output port
    output logic                 m_tvalid,
    input  logic                 m_tready,
    output logic [   DATA_W-1:0] m_tdata,
    output logic [   KEEP_W-1:0] m_tkeep,
    output logic                 m_tlast,
    output logic [SESSION_W-1:0] m_tuser,

    // Admin copies
    output logic              o_admin_valid,
    input  logic              i_admin_ready,
    output logic [DATA_W-1:0] o_admin_data,
    output logic [KEEP_W-1:0] o_admin_keep,
    output logic              o_admin_last,

    // Session flush
    input logic                 i_flush_valid,
    input logic [SESSION_W-1:0] i_flush_session,

    // Host commands, answered by the editor
    input  logic      i_cmd_valid,
    input  host_cmd_t i_cmd,
    output logic      o_rsp_valid,
    output host_rsp_t o_rsp,

    // Numbers given on the output, for the RefSeqNum map
    output logic                       o_sent_valid,
    output logic [      SESSION_W-1:0] o_sent_session,
    output logic [     SEQ_TEXT_W-1:0] o_sent_number,
    output logic                       o_sent_client,
    output logic [     SEQ_TEXT_W-1:0] o_sent_seq_text,
    output logic                       o_sent_order,
    output logic [CLORDID_CHARS*8-1:0] o_sent_cl_ord_id,
    output logic [        EPOCH_W-1:0] o_sent_epoch,
    output logic [       COUNTERS-1:0] o_cnt_inc
);

  localparam int unsigned WQ_DEPTH = 8;
  localparam int unsigned WQ_COUNT_W = $clog2(WQ_DEPTH + 1);
  localparam bit INTERLEAVE = (DIR == DIR_CLIENT);

  // Page pool
  logic [PAGE_COUNT_W-1:0] free_count;
  logic [1:0][PAGE_W-1:0] alloc_page;
  logic [1:0] alloc_count;
  logic link_we;
  logic [PAGE_W-1:0] link_page;
  logic [PAGE_W-1:0] link_next;
  logic wfree_valid;
  page_chain_t wfree;
  logic efree_valid;
  logic efree_ready;
  page_chain_t efree;
  logic [1:0][PAGE_W-1:0] read_page;
  logic [1:0][PAGE_W-1:0] read_next;

  // Writes and descriptors
  logic wr_valid;
  logic wr_ready;
  logic [LINE_W-1:0] wr_line;
  logic [LINE_BITS-1:0] wr_data;
  logic wr_urgent;
  logic [WMARK_W-1:0] wr_pushed;
  logic [WQ_COUNT_W-1:0] wr_count;
  logic desc_valid;
  hold_desc_t desc;
  logic desc_pop;

  // Reads
  logic sched_rd_req;
  logic [LINE_W-1:0] sched_rd_line;
  logic sched_rd_grant;
  logic egress_rd_req;
  logic [LINE_W-1:0] egress_rd_line;
  logic egress_rd_grant;
  logic [LINE_BITS-1:0] rd_data;
  logic ram_en;
  logic ram_we;
  logic [LINE_W-1:0] ram_addr;

  // Cycle count for deadlines
  logic [TIME_W-1:0] now_r;

  // Beats as stored
  hold_beat_t hold_in;

  // Egress to scheduler
  logic [SESSIONS-1:0] busy;
  logic [SESSIONS-1:0] freeing;
  logic [SESSIONS-1:0] wanted;
  logic [SESSIONS-1:0] follow_valid;
  logic [TIME_W-1:0] follow_deadline[SESSIONS];
  logic stream_valid;
  logic [SESSION_W-1:0] stream_session;
  logic new_valid;
  logic new_ready;
  logic offer_keep;
  hold_desc_t new_desc;
  logic [LINE_BITS-1:0] new_line;
  logic new_has_follower;
  logic [TIME_W-1:0] new_deadline;
  logic [alb_editor_pkg::SEQ_LEN_W-1:0] seq_digits[SESSIONS];
  logic sched_free_valid;
  logic sched_free_ready;
  page_chain_t sched_free;
  logic egress_free_valid;
  logic egress_free_ready;
  page_chain_t egress_free;
  logic sched_src_valid;
  logic sched_src_ready;
  logic sched_valid;
  logic sched_ready;
  edit_beat_t sched_beat;
  logic [SESSION_W-1:0] sched_next_session;

  // Editor input
  logic edit_valid;
  logic edit_ready;
  edit_beat_t edit_beat;
  logic [SESSION_W-1:0] edit_next_session;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
    end else begin
      now_r <= now_r + TIME_W'(1);
    end
  end

  // Only orders toward the exchange take their ClOrdID to the RefSeqNum map.
  // The exchange direction clears it and the order mark at the input, so that
  // synthesis drops those bits from every record stored below.
  always_comb begin
    hold_in = i_hold;
    if (DIR != DIR_CLIENT) begin
      hold_in.marks.order     = 1'b0;
      hold_in.marks.cl_ord_id = '0;
    end
  end

  alb_hold_pages u_pages (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_free_count (free_count),
      .o_alloc_page (alloc_page),
      .i_alloc_count(alloc_count),
      .i_link_we    (link_we),
      .i_link_page  (link_page),
      .i_link_next  (link_next),
      .i_wfree_valid(wfree_valid),
      .i_wfree      (wfree),
      .i_efree_valid(efree_valid),
      .o_efree_ready(efree_ready),
      .i_efree      (efree),
      .i_read_page  (read_page),
      .o_read_next  (read_next)
  );

  alb_hold_writer #(
      .SESSIONS    (SESSIONS),
      .MARGIN_PAGES(MARGIN_PAGES),
      .WQ_DEPTH    (WQ_DEPTH)
  ) u_writer (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_hold_valid    (i_hold_valid),
      .i_hold          (hold_in),
      .i_flush_valid   (i_flush_valid),
      .i_flush_session (i_flush_session),
      .o_space_ok      (o_space_ok),
      .o_msg_flag_valid(o_msg_flag_valid),
      .o_msg_overflow  (o_msg_overflow),
      .i_free_count    (free_count),
      .i_alloc_page    (alloc_page),
      .o_alloc_count   (alloc_count),
      .o_link_we       (link_we),
      .o_link_page     (link_page),
      .o_link_next     (link_next),
      .o_free_valid    (wfree_valid),
      .o_free          (wfree),
      .i_done_valid    (efree_valid && efree_ready),
      .i_done_pages    (efree.pages),
      .o_wr_valid      (wr_valid),
      .i_wr_ready      (wr_ready),
      .o_wr_line       (wr_line),
      .o_wr_data       (wr_data),
      .o_wr_urgent     (wr_urgent),
      .o_wr_pushed     (wr_pushed),
      .o_wr_count      (wr_count),
      .i_now           (now_r),
      .o_stream_valid  (stream_valid),
      .o_stream_session(stream_session),
      .o_desc_valid    (desc_valid),
      .o_desc          (desc),
      .i_desc_pop      (desc_pop)
  );

  // Buffer port: urgent writes, then the scheduler, the egress, other writes
  always_comb begin
    sched_rd_grant  = 1'b0;
    egress_rd_grant = 1'b0;
    wr_ready        = 1'b0;
    if (wr_valid && wr_urgent) begin
      wr_ready = 1'b1;
    end else if (sched_rd_req) begin
      sched_rd_grant = 1'b1;
    end else if (egress_rd_req) begin
      egress_rd_grant = 1'b1;
    end else begin
      wr_ready = wr_valid;
    end
    ram_en   = wr_ready || sched_rd_grant || egress_rd_grant;
    ram_we   = wr_ready;
    ram_addr = wr_ready ? wr_line : (sched_rd_grant ? sched_rd_line : egress_rd_line);
  end

  alb_ram_1rw #(
      .DEPTH(LINES),
      .WIDTH(LINE_BITS)
  ) u_buffer (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(wr_data),
      .o_rdata(rd_data)
  );

  alb_hold_egress #(
      .SESSIONS  (SESSIONS),
      .DIR       (DIR),
      .WQ_COUNT_W(WQ_COUNT_W)
  ) u_egress (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_desc_valid      (desc_valid),
      .i_desc            (desc),
      .o_desc_pop        (desc_pop),
      .i_wr_pushed       (wr_pushed),
      .i_wr_count        (wr_count),
      .i_dec_valid       (i_dec_valid),
      .i_dec             (i_dec),
      .o_rd_req          (egress_rd_req),
      .o_rd_line         (egress_rd_line),
      .i_rd_grant        (egress_rd_grant),
      .i_rd_data         (rd_data),
      .o_link_page       (read_page[1]),
      .i_link_next       (read_next[1]),
      .i_busy            (busy),
      .i_freeing         (freeing),
      .o_wanted          (wanted),
      .o_follow_valid    (follow_valid),
      .o_follow_deadline (follow_deadline),
      .o_new_valid       (new_valid),
      .i_new_ready       (new_ready),
      .i_offer_keep      (offer_keep),
      .o_new_desc        (new_desc),
      .o_new_line        (new_line),
      .o_new_has_follower(new_has_follower),
      .o_new_deadline    (new_deadline),
      .o_free_valid      (egress_free_valid),
      .i_free_ready      (egress_free_ready),
      .o_free            (egress_free),
      .o_admin_valid     (o_admin_valid),
      .i_admin_ready     (i_admin_ready),
      .o_admin_data      (o_admin_data),
      .o_admin_keep      (o_admin_keep),
      .o_admin_last      (o_admin_last)
  );

  alb_hold_sched #(
      .SESSIONS  (SESSIONS),
      .INTERLEAVE(INTERLEAVE)
  ) u_sched (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .o_busy            (busy),
      .o_freeing         (freeing),
      .i_wanted          (wanted),
      .i_stream_valid    (stream_valid),
      .i_stream_session  (stream_session),
      .i_new_valid       (new_valid),
      .o_new_ready       (new_ready),
      .o_offer_keep      (offer_keep),
      .i_new_desc        (new_desc),
      .i_new_line        (new_line),
      .i_new_has_follower(new_has_follower),
      .i_new_deadline    (new_deadline),
      .i_seq_digits      (seq_digits),
      .i_now             (now_r),
      .i_follow_valid    (follow_valid),
      .i_follow_deadline (follow_deadline),
      .i_src_valid       (sched_src_valid),
      .o_src_ready       (sched_src_ready),
      .i_src             (i_src),
      .o_rd_req          (sched_rd_req),
      .o_rd_line         (sched_rd_line),
      .i_rd_grant        (sched_rd_grant),
      .i_rd_data         (rd_data),
      .o_link_page       (read_page[0]),
      .i_link_next       (read_next[0]),
      .o_free_valid      (sched_free_valid),
      .i_free_ready      (sched_free_ready),
      .o_free            (sched_free),
      .o_valid           (sched_valid),
      .i_ready           (sched_ready),
      .o_beat            (sched_beat),
      .o_next_session    (sched_next_session)
  );

  // Freed chains: the scheduler first
  assign efree_valid       = sched_free_valid || egress_free_valid;
  assign efree             = sched_free_valid ? sched_free : egress_free;
  assign sched_free_ready  = efree_ready;
  assign egress_free_ready = efree_ready && !sched_free_valid;

  // Stream routing by direction
  if (INTERLEAVE) begin : g_client
    assign sched_src_valid   = i_src_valid;
    assign o_src_ready       = sched_src_ready;
    assign edit_valid        = sched_valid;
    assign sched_ready       = edit_ready;
    assign edit_beat         = sched_beat;
    assign edit_next_session = sched_next_session;
    assign o_egress_valid    = 1'b0;
    assign o_egress          = '0;
  end else begin : g_exchange
    logic unused_src_ready;
    logic [SESSION_W-1:0] unused_next_session;
    logic [SESSION_W-1:0] offered_session_r;

    // The merger passes whole messages, so a beat that is not a first one
    // belongs to the session of the beat before it. A first beat needs no
    // stored context, so its session is not known ahead.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        offered_session_r <= '0;
      end else if (i_src_valid) begin
        offered_session_r <= i_src.desc.session;
      end
    end

    assign edit_next_session   = i_src_valid ? i_src.desc.session : offered_session_r;
    assign unused_next_session = sched_next_session;
    assign unused_src_ready    = sched_src_ready;
    assign sched_src_valid     = 1'b0;
    assign o_src_ready         = edit_ready;
    assign edit_valid          = i_src_valid;
    assign edit_beat           = i_src;
    assign o_egress_valid      = sched_valid;
    assign sched_ready         = i_egress_ready;
    assign o_egress            = sched_beat;
  end

  alb_editor #(
      .SESSIONS(SESSIONS),
      .OUTPUT  ((DIR == DIR_CLIENT) ? 0 : 1)
  ) u_editor (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_valid         (edit_valid),
      .o_ready         (edit_ready),
      .i_beat          (edit_beat),
      .i_next_session  (edit_next_session),
      .m_tvalid        (m_tvalid),
      .m_tready        (m_tready),
      .m_tdata         (m_tdata),
      .m_tkeep         (m_tkeep),
      .m_tlast         (m_tlast),
      .m_tuser         (m_tuser),
      .i_cmd_valid     (i_cmd_valid),
      .i_cmd           (i_cmd),
      .o_rsp_valid     (o_rsp_valid),
      .o_rsp           (o_rsp),
      .o_sent_valid    (o_sent_valid),
      .o_sent_session  (o_sent_session),
      .o_sent_number   (o_sent_number),
      .o_sent_client   (o_sent_client),
      .o_sent_seq_text (o_sent_seq_text),
      .o_sent_order    (o_sent_order),
      .o_sent_cl_ord_id(o_sent_cl_ord_id),
      .o_sent_epoch    (o_sent_epoch),
      .o_seq_digits    (seq_digits)
  );

  assign o_cnt_inc = '0;

`ifndef SYNTHESIS
  // Handshakes
  a_src_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_src_valid && !o_src_ready) |=> i_src_valid)
  else $error("alb_hold_editor: source beat withdrawn");
  a_egress_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_egress_valid && !i_egress_ready) |=> (o_egress_valid && $stable(
      o_egress
  )))
  else $error("alb_hold_editor: egress beat changed while stalled");
  a_one_ram_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {wr_ready, sched_rd_grant, egress_rd_grant}
  ))
  else $error("alb_hold_editor: two buffer accesses in one cycle");
`endif

endmodule
