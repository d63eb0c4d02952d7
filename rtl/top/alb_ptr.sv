// Albireo-PTR: inline pre-trade risk gate for FIX 4.4 order flow.
// Each direction is framed, decoded and converted while it streams in, and
// stored whole in its hold buffer. One decision pipeline (lookup, risk) takes
// one op per completed message and tells the egress of that direction to
// forward, discard or copy the message; rejects are reported on client out.
module alb_ptr
  import alb_ptr_pkg::*;
#(
    parameter int unsigned SESSIONS = 64,
    parameter int unsigned ORDERS = 8192,
    parameter int unsigned INSTRUMENTS = 4096,
    parameter int unsigned PRICE_SCALE = 9,
    parameter int unsigned AXIL_ADDR_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Client in
    input  logic                 s_client_tvalid,
    output logic                 s_client_tready,
    input  logic [   DATA_W-1:0] s_client_tdata,
    input  logic [   KEEP_W-1:0] s_client_tkeep,
    input  logic                 s_client_tlast,
    input  logic [SESSION_W-1:0] s_client_tuser,

    // Exchange out
    output logic                 m_exchange_tvalid,
    input  logic                 m_exchange_tready,
    output logic [   DATA_W-1:0] m_exchange_tdata,
    output logic [   KEEP_W-1:0] m_exchange_tkeep,
    output logic                 m_exchange_tlast,
    output logic [SESSION_W-1:0] m_exchange_tuser,

    // Exchange in
    input  logic                 s_exchange_tvalid,
    output logic                 s_exchange_tready,
    input  logic [   DATA_W-1:0] s_exchange_tdata,
    input  logic [   KEEP_W-1:0] s_exchange_tkeep,
    input  logic                 s_exchange_tlast,
    input  logic [SESSION_W-1:0] s_exchange_tuser,

    // Client out
    output logic                 m_client_tvalid,
    input  logic                 m_client_tready,
    output logic [   DATA_W-1:0] m_client_tdata,
    output logic [   KEEP_W-1:0] m_client_tkeep,
    output logic                 m_client_tlast,
    output logic [SESSION_W-1:0] m_client_tuser,

    // Copy of client out to the host
    output logic                 m_copy_tvalid,
    input  logic                 m_copy_tready,
    output logic [   DATA_W-1:0] m_copy_tdata,
    output logic [   KEEP_W-1:0] m_copy_tkeep,
    output logic                 m_copy_tlast,
    output logic [SESSION_W-1:0] m_copy_tuser,

    // Admin queue to the host
    output logic              m_admin_tvalid,
    input  logic              m_admin_tready,
    output logic [DATA_W-1:0] m_admin_tdata,
    output logic [KEEP_W-1:0] m_admin_tkeep,
    output logic              m_admin_tlast,

    // Host transmit queue
    input  logic              s_host_tvalid,
    output logic              s_host_tready,
    input  logic [DATA_W-1:0] s_host_tdata,
    input  logic [KEEP_W-1:0] s_host_tkeep,
    input  logic              s_host_tlast,

    // Registers and tables
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [           31:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [           31:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    output logic o_irq
);

  localparam int unsigned DIRS = 2;

  // Front end, per direction
  logic [DIRS-1:0] in_tvalid;
  logic [DIRS-1:0] in_tready;
  logic [DIRS-1:0][DATA_W-1:0] in_tdata;
  logic [DIRS-1:0][KEEP_W-1:0] in_tkeep;
  logic [DIRS-1:0] in_tlast;
  logic [DIRS-1:0][SESSION_W-1:0] in_tuser;

  logic [DIRS-1:0] framed_valid;
  framed_beat_t [DIRS-1:0] framed;
  logic [DIRS-1:0] num_beat_valid;
  num_beat_t [DIRS-1:0] num_beat;
  logic [DIRS-1:0] hold_beat_valid;
  hold_beat_t [DIRS-1:0] hold_beat;
  logic [DIRS-1:0] op_valid;
  op_t [DIRS-1:0] op;
  ref_op_t [DIRS-1:0] ref_op;
  logic [DIRS-1:0] num_rec_valid;
  num_record_t [DIRS-1:0] num_rec;
  logic [DIRS-1:0][3:0] discard_bytes;

  // Flow control toward the inputs
  logic [DIRS-1:0] hold_space_ok;
  logic [DIRS-1:0] op_space_ok;
  logic init_done;

  // Decision pipeline
  logic [DIRS-1:0] msg_flag_valid;
  logic [DIRS-1:0] msg_overflow;
  logic [DIRS-1:0] dec_valid;
  decision_t [DIRS-1:0] dec;
  logic rej_valid;
  reject_t rej;
  logic rej_credit_return;
  logic issue_valid;
  issue_t issue;
  risk_feedback_t risk_feedback;
  logic place_next_valid;
  logic [PIPE_TAG_W-1:0] place_next_tag;
  logic place_found;
  order_loc_t place;

  // Host controls
  logic cmd_valid;
  host_cmd_t cmd;
  logic rsp_valid_lookup;
  host_rsp_t rsp_lookup;
  logic rsp_valid_risk;
  host_rsp_t rsp_risk;
  logic [DIRS-1:0] rsp_valid_hold;
  host_rsp_t [DIRS-1:0] rsp_hold;
  logic rsp_valid;
  host_rsp_t rsp;
  logic [SESSIONS-1:0] session_kill;
  logic [ACCOUNTS-1:0] account_kill;
  logic release_valid;
  logic [SESSION_W-1:0] release_session;
  logic [SESSIONS-1:0] session_stopped;
  logic flush_valid;
  logic [SESSION_W-1:0] flush_session;

  // Streams between the hold editors and the host unit
  logic [DIRS-1:0] admin_valid;
  logic [DIRS-1:0] admin_ready;
  logic [DIRS-1:0][DATA_W-1:0] admin_data;
  logic [DIRS-1:0][KEEP_W-1:0] admin_keep;
  logic [DIRS-1:0] admin_last;
  logic host_x_valid;
  logic host_x_ready;
  edit_beat_t host_x_beat;
  logic egress_valid;
  logic egress_ready;
  edit_beat_t egress_beat;
  logic merged_valid;
  logic merged_ready;
  edit_beat_t merged_beat;
  logic held_valid;
  hold_beat_t held_beat;
  logic forward_start;
  logic held_flush_valid;
  logic [SESSION_W-1:0] held_flush_session;

  // Numbers given on each output, and the RefSeqNum map
  logic [DIRS-1:0] sent_valid;
  logic [DIRS-1:0][SESSION_W-1:0] sent_session;
  logic [DIRS-1:0][SEQ_TEXT_W-1:0] sent_number;
  logic [DIRS-1:0] sent_client;
  logic [DIRS-1:0][SEQ_TEXT_W-1:0] sent_seq_text;
  logic [DIRS-1:0] sent_order;
  logic [DIRS-1:0][CLORDID_CHARS*8-1:0] sent_cl_ord_id;
  logic [DIRS-1:0][EPOCH_W-1:0] sent_epoch;
  logic ref_valid;
  ref_result_t ref_result;
  logic [COUNTERS-1:0] cnt_map;

  // Client out before the copy fork
  logic copy_enable;
  logic client_out_valid;
  logic client_out_ready;
  logic [DATA_W-1:0] client_out_data;
  logic [KEEP_W-1:0] client_out_keep;
  logic client_out_last;
  logic [SESSION_W-1:0] client_out_user;

  // Counters
  logic [DIRS-1:0][COUNTERS-1:0] cnt_framer;
  logic [DIRS-1:0][COUNTERS-1:0] cnt_decoder;
  logic [DIRS-1:0][COUNTERS-1:0] cnt_hold;
  logic [COUNTERS-1:0] cnt_lookup;
  logic [COUNTERS-1:0] cnt_risk;
  logic [COUNTERS-1:0] cnt_all;

  // Direction mapping of the stream ports
  assign in_tvalid[DIR_CLIENT]   = s_client_tvalid;
  assign in_tdata[DIR_CLIENT]    = s_client_tdata;
  assign in_tkeep[DIR_CLIENT]    = s_client_tkeep;
  assign in_tlast[DIR_CLIENT]    = s_client_tlast;
  assign in_tuser[DIR_CLIENT]    = s_client_tuser;
  assign s_client_tready         = in_tready[DIR_CLIENT];
  assign in_tvalid[DIR_EXCHANGE] = s_exchange_tvalid;
  assign in_tdata[DIR_EXCHANGE]  = s_exchange_tdata;
  assign in_tkeep[DIR_EXCHANGE]  = s_exchange_tkeep;
  assign in_tlast[DIR_EXCHANGE]  = s_exchange_tlast;
  assign in_tuser[DIR_EXCHANGE]  = s_exchange_tuser;
  assign s_exchange_tready       = in_tready[DIR_EXCHANGE];

  for (genvar dir = 0; dir < DIRS; dir++) begin : g_dir

    alb_framer #(
        .SESSIONS(SESSIONS),
        .DIR     (dir)
    ) u_framer (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_enable       (init_done),
        .i_space_ok     (hold_space_ok[dir] && op_space_ok[dir]),
        .s_tvalid       (in_tvalid[dir]),
        .s_tready       (in_tready[dir]),
        .s_tdata        (in_tdata[dir]),
        .s_tkeep        (in_tkeep[dir]),
        .s_tlast        (in_tlast[dir]),
        .s_tuser        (in_tuser[dir]),
        .i_flush_valid  (flush_valid),
        .i_flush_session(flush_session),
        .o_beat_valid   (framed_valid[dir]),
        .o_beat         (framed[dir]),
        .o_cnt_inc      (cnt_framer[dir])
    );

    alb_field_decoder #(
        .SESSIONS(SESSIONS),
        .DIR     (dir)
    ) u_decoder (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_beat_valid   (framed_valid[dir]),
        .i_beat         (framed[dir]),
        .i_flush_valid  (flush_valid),
        .i_flush_session(flush_session),
        .o_num_valid    (num_beat_valid[dir]),
        .o_num          (num_beat[dir]),
        .o_hold_valid   (hold_beat_valid[dir]),
        .o_hold         (hold_beat[dir]),
        .o_op_valid     (op_valid[dir]),
        .o_op           (op[dir]),
        .o_ref          (ref_op[dir]),
        .o_discard_bytes(discard_bytes[dir]),
        .o_cnt_inc      (cnt_decoder[dir])
    );

    alb_decimal #(
        .SESSIONS   (SESSIONS),
        .PRICE_SCALE(PRICE_SCALE)
    ) u_decimal (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_beat_valid   (num_beat_valid[dir]),
        .i_beat         (num_beat[dir]),
        .i_flush_valid  (flush_valid),
        .i_flush_session(flush_session),
        .o_rec_valid    (num_rec_valid[dir]),
        .o_rec          (num_rec[dir])
    );

  end : g_dir

  // Decision pipeline
  alb_lookup #(
      .SESSIONS   (SESSIONS),
      .ORDERS     (ORDERS),
      .INSTRUMENTS(INSTRUMENTS)
  ) u_lookup (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_op_valid         (op_valid),
      .i_op               (op),
      .o_op_space_ok      (op_space_ok),
      .i_ref_valid        (ref_valid),
      .i_ref              (ref_result),
      .i_rej_credit_return(rej_credit_return),
      .i_cmd_valid        (cmd_valid),
      .i_cmd              (cmd),
      .o_rsp_valid        (rsp_valid_lookup),
      .o_rsp              (rsp_lookup),
      .o_issue_valid      (issue_valid),
      .o_issue            (issue),
      .i_feedback         (risk_feedback),
      .i_place_next_valid (place_next_valid),
      .i_place_next_tag   (place_next_tag),
      .o_place_found      (place_found),
      .o_place            (place),
      .o_init_done        (init_done),
      .o_cnt_inc          (cnt_lookup)
  );

  alb_risk #(
      .SESSIONS   (SESSIONS),
      .ORDERS     (ORDERS),
      .INSTRUMENTS(INSTRUMENTS),
      .PRICE_SCALE(PRICE_SCALE)
  ) u_risk (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_issue_valid     (issue_valid),
      .i_issue           (issue),
      .o_feedback        (risk_feedback),
      .o_place_next_valid(place_next_valid),
      .o_place_next_tag  (place_next_tag),
      .i_place_found     (place_found),
      .i_place           (place),
      .i_num_valid       (num_rec_valid),
      .i_num             (num_rec),
      .i_msg_flag_valid  (msg_flag_valid),
      .i_msg_overflow    (msg_overflow),
      .i_session_kill    (session_kill),
      .i_account_kill    (account_kill),
      .i_release_valid   (release_valid),
      .i_release_session (release_session),
      .o_session_stopped (session_stopped),
      .i_cmd_valid       (cmd_valid),
      .i_cmd             (cmd),
      .o_rsp_valid       (rsp_valid_risk),
      .o_rsp             (rsp_risk),
      .o_dec_valid       (dec_valid),
      .o_dec             (dec),
      .o_rej_valid       (rej_valid),
      .o_rej             (rej),
      .o_cnt_inc         (cnt_risk)
  );

  // Hold buffers, egress and editors
  alb_hold_editor #(
      .SESSIONS(SESSIONS),
      .DIR     (DIR_CLIENT)
  ) u_hold_client (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_hold_valid    (hold_beat_valid[DIR_CLIENT]),
      .i_hold          (hold_beat[DIR_CLIENT]),
      .o_space_ok      (hold_space_ok[DIR_CLIENT]),
      .o_msg_flag_valid(msg_flag_valid[DIR_CLIENT]),
      .o_msg_overflow  (msg_overflow[DIR_CLIENT]),
      .i_dec_valid     (dec_valid[DIR_CLIENT]),
      .i_dec           (dec[DIR_CLIENT]),
      .i_src_valid     (host_x_valid),
      .o_src_ready     (host_x_ready),
      .i_src           (host_x_beat),
      .o_egress_valid  (),
      .i_egress_ready  (1'b0),
      .o_egress        (),
      .m_tvalid        (m_exchange_tvalid),
      .m_tready        (m_exchange_tready),
      .m_tdata         (m_exchange_tdata),
      .m_tkeep         (m_exchange_tkeep),
      .m_tlast         (m_exchange_tlast),
      .m_tuser         (m_exchange_tuser),
      .o_admin_valid   (admin_valid[DIR_CLIENT]),
      .i_admin_ready   (admin_ready[DIR_CLIENT]),
      .o_admin_data    (admin_data[DIR_CLIENT]),
      .o_admin_keep    (admin_keep[DIR_CLIENT]),
      .o_admin_last    (admin_last[DIR_CLIENT]),
      .i_flush_valid   (flush_valid),
      .i_flush_session (flush_session),
      .i_cmd_valid     (cmd_valid),
      .i_cmd           (cmd),
      .o_rsp_valid     (rsp_valid_hold[DIR_CLIENT]),
      .o_rsp           (rsp_hold[DIR_CLIENT]),
      .o_sent_valid    (sent_valid[DIR_CLIENT]),
      .o_sent_session  (sent_session[DIR_CLIENT]),
      .o_sent_number   (sent_number[DIR_CLIENT]),
      .o_sent_client   (sent_client[DIR_CLIENT]),
      .o_sent_seq_text (sent_seq_text[DIR_CLIENT]),
      .o_sent_order    (sent_order[DIR_CLIENT]),
      .o_sent_cl_ord_id(sent_cl_ord_id[DIR_CLIENT]),
      .o_sent_epoch    (sent_epoch[DIR_CLIENT]),
      .o_cnt_inc       (cnt_hold[DIR_CLIENT])
  );

  // The exchange direction sends its egress through the host unit's merger,
  // and edits what comes back, so one counter numbers all of client out. Its
  // message bytes and flushes come through the RefSeqNum map, a cycle late.
  alb_hold_editor #(
      .SESSIONS(SESSIONS),
      .DIR     (DIR_EXCHANGE)
  ) u_hold_exchange (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_hold_valid    (held_valid),
      .i_hold          (held_beat),
      .o_space_ok      (hold_space_ok[DIR_EXCHANGE]),
      .o_msg_flag_valid(msg_flag_valid[DIR_EXCHANGE]),
      .o_msg_overflow  (msg_overflow[DIR_EXCHANGE]),
      .i_dec_valid     (dec_valid[DIR_EXCHANGE]),
      .i_dec           (dec[DIR_EXCHANGE]),
      .i_src_valid     (merged_valid),
      .o_src_ready     (merged_ready),
      .i_src           (merged_beat),
      .o_egress_valid  (egress_valid),
      .i_egress_ready  (egress_ready),
      .o_egress        (egress_beat),
      .m_tvalid        (client_out_valid),
      .m_tready        (client_out_ready),
      .m_tdata         (client_out_data),
      .m_tkeep         (client_out_keep),
      .m_tlast         (client_out_last),
      .m_tuser         (client_out_user),
      .o_admin_valid   (admin_valid[DIR_EXCHANGE]),
      .i_admin_ready   (admin_ready[DIR_EXCHANGE]),
      .o_admin_data    (admin_data[DIR_EXCHANGE]),
      .o_admin_keep    (admin_keep[DIR_EXCHANGE]),
      .o_admin_last    (admin_last[DIR_EXCHANGE]),
      .i_flush_valid   (held_flush_valid),
      .i_flush_session (held_flush_session),
      .i_cmd_valid     (cmd_valid),
      .i_cmd           (cmd),
      .o_rsp_valid     (rsp_valid_hold[DIR_EXCHANGE]),
      .o_rsp           (rsp_hold[DIR_EXCHANGE]),
      .o_sent_valid    (sent_valid[DIR_EXCHANGE]),
      .o_sent_session  (sent_session[DIR_EXCHANGE]),
      .o_sent_number   (sent_number[DIR_EXCHANGE]),
      .o_sent_client   (sent_client[DIR_EXCHANGE]),
      .o_sent_seq_text (sent_seq_text[DIR_EXCHANGE]),
      .o_sent_order    (sent_order[DIR_EXCHANGE]),
      .o_sent_cl_ord_id(sent_cl_ord_id[DIR_EXCHANGE]),
      .o_sent_epoch    (sent_epoch[DIR_EXCHANGE]),
      .o_cnt_inc       (cnt_hold[DIR_EXCHANGE])
  );

  assign forward_start = egress_valid && egress_ready && egress_beat.first;

  // Exchange out writes the map, and exchange ops read it as they leave the
  // decoder. Exchange in's message ends reach the hold writer a cycle late
  // with the result, and issue gets a record of each looked-up refusal in that
  // same cycle, straight from the map's RAM.
  alb_refseq_map #(
      .SESSIONS(SESSIONS)
  ) u_refseq_map (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_sent_valid     (sent_valid[DIR_CLIENT]),
      .i_sent_session   (sent_session[DIR_CLIENT]),
      .i_sent_number    (sent_number[DIR_CLIENT]),
      .i_sent_client    (sent_client[DIR_CLIENT]),
      .i_sent_seq_text  (sent_seq_text[DIR_CLIENT]),
      .i_sent_order     (sent_order[DIR_CLIENT]),
      .i_sent_cl_ord_id (sent_cl_ord_id[DIR_CLIENT]),
      .i_sent_epoch     (sent_epoch[DIR_CLIENT]),
      .i_op_valid       (op_valid[DIR_EXCHANGE]),
      .i_op             (ref_op[DIR_EXCHANGE]),
      .i_hold_valid     (hold_beat_valid[DIR_EXCHANGE]),
      .i_hold           (hold_beat[DIR_EXCHANGE]),
      .o_hold_valid     (held_valid),
      .o_hold           (held_beat),
      .i_flush_valid    (flush_valid),
      .i_flush_session  (flush_session),
      .o_flush_valid    (held_flush_valid),
      .o_flush_session  (held_flush_session),
      .i_forward_start  (forward_start),
      .i_forward_refusal(egress_beat.desc.marks.refusal),
      .i_forward_found  (egress_beat.desc.marks.ref_found),
      .o_ref_valid      (ref_valid),
      .o_ref            (ref_result),
      .o_cnt_inc        (cnt_map)
  );

  // Client out numbers nothing for the map, and client ops look nothing up
  logic unused_refseq;
  assign unused_refseq = ^{sent_valid[DIR_EXCHANGE], sent_session[DIR_EXCHANGE],
                           sent_number[DIR_EXCHANGE], sent_client[DIR_EXCHANGE],
                           sent_seq_text[DIR_EXCHANGE], sent_order[DIR_EXCHANGE],
                           sent_cl_ord_id[DIR_EXCHANGE], sent_epoch[DIR_EXCHANGE],
                           ref_op[DIR_CLIENT]};

  // Client out and its copy leave together
  alb_host_copy u_copy (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_enable       (copy_enable),
      .s_tvalid       (client_out_valid),
      .s_tready       (client_out_ready),
      .s_tdata        (client_out_data),
      .s_tkeep        (client_out_keep),
      .s_tlast        (client_out_last),
      .s_tuser        (client_out_user),
      .m_client_tvalid(m_client_tvalid),
      .m_client_tready(m_client_tready),
      .m_client_tdata (m_client_tdata),
      .m_client_tkeep (m_client_tkeep),
      .m_client_tlast (m_client_tlast),
      .m_client_tuser (m_client_tuser),
      .m_copy_tvalid  (m_copy_tvalid),
      .m_copy_tready  (m_copy_tready),
      .m_copy_tdata   (m_copy_tdata),
      .m_copy_tkeep   (m_copy_tkeep),
      .m_copy_tlast   (m_copy_tlast),
      .m_copy_tuser   (m_copy_tuser)
  );

  // Host port, registers, reject generator and client-out merger
  alb_host #(
      .SESSIONS   (SESSIONS),
      .ORDERS     (ORDERS),
      .INSTRUMENTS(INSTRUMENTS),
      .PRICE_SCALE(PRICE_SCALE),
      .AXIL_ADDR_W(AXIL_ADDR_W)
  ) u_host (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .s_axil_awvalid     (s_axil_awvalid),
      .s_axil_awready     (s_axil_awready),
      .s_axil_awaddr      (s_axil_awaddr),
      .s_axil_awprot      (s_axil_awprot),
      .s_axil_wvalid      (s_axil_wvalid),
      .s_axil_wready      (s_axil_wready),
      .s_axil_wdata       (s_axil_wdata),
      .s_axil_wstrb       (s_axil_wstrb),
      .s_axil_bvalid      (s_axil_bvalid),
      .s_axil_bready      (s_axil_bready),
      .s_axil_bresp       (s_axil_bresp),
      .s_axil_arvalid     (s_axil_arvalid),
      .s_axil_arready     (s_axil_arready),
      .s_axil_araddr      (s_axil_araddr),
      .s_axil_arprot      (s_axil_arprot),
      .s_axil_rvalid      (s_axil_rvalid),
      .s_axil_rready      (s_axil_rready),
      .s_axil_rdata       (s_axil_rdata),
      .s_axil_rresp       (s_axil_rresp),
      .m_admin_tvalid     (m_admin_tvalid),
      .m_admin_tready     (m_admin_tready),
      .m_admin_tdata      (m_admin_tdata),
      .m_admin_tkeep      (m_admin_tkeep),
      .m_admin_tlast      (m_admin_tlast),
      .s_host_tvalid      (s_host_tvalid),
      .s_host_tready      (s_host_tready),
      .s_host_tdata       (s_host_tdata),
      .s_host_tkeep       (s_host_tkeep),
      .s_host_tlast       (s_host_tlast),
      .i_admin_valid      (admin_valid),
      .o_admin_ready      (admin_ready),
      .i_admin_data       (admin_data),
      .i_admin_keep       (admin_keep),
      .i_admin_last       (admin_last),
      .o_host_x_valid     (host_x_valid),
      .i_host_x_ready     (host_x_ready),
      .o_host_x           (host_x_beat),
      .i_egress_valid     (egress_valid),
      .o_egress_ready     (egress_ready),
      .i_egress           (egress_beat),
      .o_merged_valid     (merged_valid),
      .i_merged_ready     (merged_ready),
      .o_merged           (merged_beat),
      .i_rej_valid        (rej_valid),
      .i_rej              (rej),
      .o_rej_credit_return(rej_credit_return),
      .o_cmd_valid        (cmd_valid),
      .o_cmd              (cmd),
      .i_rsp_valid        (rsp_valid),
      .i_rsp              (rsp),
      .o_session_kill     (session_kill),
      .o_account_kill     (account_kill),
      .o_release_valid    (release_valid),
      .o_release_session  (release_session),
      .i_session_stopped  (session_stopped),
      .o_flush_valid      (flush_valid),
      .o_flush_session    (flush_session),
      .i_init_done        (init_done),
      .i_cnt_inc          (cnt_all),
      .i_discard_bytes    (discard_bytes),
      .o_irq              (o_irq),
      .o_copy_enable      (copy_enable)
  );

  // Exactly one unit answers each command
  always_comb begin
    rsp_valid = rsp_valid_lookup || rsp_valid_risk || (|rsp_valid_hold);
    rsp = '0;
    if (rsp_valid_lookup) rsp = rsp_lookup;
    if (rsp_valid_risk) rsp = rsp_risk;
    for (int dir = 0; dir < DIRS; dir++) begin
      if (rsp_valid_hold[dir]) rsp = rsp_hold[dir];
    end
  end

  // Each counter has one owner, so the event vectors are merged by OR
  always_comb begin
    cnt_all = cnt_lookup | cnt_risk | cnt_map;
    for (int dir = 0; dir < DIRS; dir++) begin
      cnt_all = cnt_all | cnt_framer[dir] | cnt_decoder[dir] | cnt_hold[dir];
    end
  end

`ifndef SYNTHESIS
  // One response per command
  a_one_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {rsp_valid_lookup, rsp_valid_risk, rsp_valid_hold}
  ))
  else $error("alb_ptr: two units answered one command");
`endif

endmodule
