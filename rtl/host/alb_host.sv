// Host unit: the AXI4-Lite registers and command mailbox, the counters, the
// reject queue and report generator, the client-out merger, the admin queue
// and the host transmit queue. Rejects, forwarded execution reports and host
// messages for the client meet in the merger, whole messages at a time, ahead
// of the client-out editor.
module alb_host
  import alb_ptr_pkg::*;
  import alb_host_pkg::*;
#(
    parameter int unsigned SESSIONS = 64,
    parameter int unsigned ORDERS = 8192,
    parameter int unsigned INSTRUMENTS = 4096,
    parameter int unsigned PRICE_SCALE = 9,
    parameter int unsigned AXIL_ADDR_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,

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

    // Admin messages from the hold editors
    input  logic [1:0]             i_admin_valid,
    output logic [1:0]             o_admin_ready,
    input  logic [1:0][DATA_W-1:0] i_admin_data,
    input  logic [1:0][KEEP_W-1:0] i_admin_keep,
    input  logic [1:0]             i_admin_last,

    // Host messages for exchange out
    output logic       o_host_x_valid,
    input  logic       i_host_x_ready,
    output edit_beat_t o_host_x,

    // Client-out merger
    input  logic       i_egress_valid,
    output logic       o_egress_ready,
    input  edit_beat_t i_egress,
    output logic       o_merged_valid,
    input  logic       i_merged_ready,
    output edit_beat_t o_merged,

    // Reject records
    input  logic    i_rej_valid,
    input  reject_t i_rej,
    output logic    o_rej_credit_return,

    // Command broadcast
    output logic      o_cmd_valid,
    output host_cmd_t o_cmd,
    input  logic      i_rsp_valid,
    input  host_rsp_t i_rsp,

    // Session and account controls
    output logic [SESSIONS-1:0] o_session_kill,
    output logic [ACCOUNTS-1:0] o_account_kill,
    output logic o_release_valid,
    output logic [SESSION_W-1:0] o_release_session,
    input logic [SESSIONS-1:0] i_session_stopped,
    output logic o_flush_valid,
    output logic [SESSION_W-1:0] o_flush_session,

    input logic i_init_done,
    input logic [COUNTERS-1:0] i_cnt_inc,
    input logic [1:0][3:0] i_discard_bytes,

    output logic o_irq,
    output logic o_copy_enable
);

  localparam int unsigned COUNTER_INDEX_W = $clog2(COUNTERS);
  localparam int unsigned SRC_EGRESS = 0;
  localparam int unsigned SRC_REJECT = 1;
  localparam int unsigned SRC_HOST = 2;
  localparam int unsigned MERGE_SOURCES = 3;

  // Registers to the rest of the unit
  logic hash_valid;
  logic [1:0] hash_table;
  logic [KEY_W-1:0] hash_key;
  logic hash_done;
  logic hash_refused;
  logic [1:0][HASH_W-1:0] hash;
  logic comp_id_we;
  logic [SESSION_W-1:0] comp_id_session;
  logic [16*COMP_ID_CHARS-1:0] comp_id;
  logic [REASONS-1:0][7:0] reject_code;
  logic [TIME_WORDS*32-1:0] sending_time;
  logic [COUNTER_INDEX_W-1:0] counter_index;
  logic [COUNTER_W-1:0] counter_value;
  logic admin_not_empty;

  // Reports
  logic report_valid;
  logic report_take;
  report_t report;
  logic report_out_valid;
  logic report_out_ready;
  edit_beat_t report_out;
  logic report_sent;

  // Host messages for the client
  logic host_c_valid;
  logic host_c_ready;
  edit_beat_t host_c;

  // Merger
  logic [MERGE_SOURCES-1:0] merge_valid;
  logic [MERGE_SOURCES-1:0] merge_ready;
  edit_beat_t [MERGE_SOURCES-1:0] merge_beat;

  // Counters owned here
  logic admin_dropped;
  logic host_sent;
  logic host_dropped;
  logic [COUNTERS-1:0] cnt_inc;

  logic unused_prot;
  logic unused_time;
  assign unused_prot = ^{s_axil_awprot, s_axil_arprot};
  assign unused_time = ^sending_time[TIME_WORDS*32-1:8*TIME_CHARS];

  alb_host_regs #(
      .SESSIONS   (SESSIONS),
      .ORDERS     (ORDERS),
      .INSTRUMENTS(INSTRUMENTS),
      .PRICE_SCALE(PRICE_SCALE),
      .AXIL_ADDR_W(AXIL_ADDR_W)
  ) u_regs (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .o_cmd_valid      (o_cmd_valid),
      .o_cmd            (o_cmd),
      .i_rsp_valid      (i_rsp_valid),
      .i_rsp            (i_rsp),
      .o_hash_valid     (hash_valid),
      .o_hash_table     (hash_table),
      .o_hash_key       (hash_key),
      .i_hash_valid     (hash_done),
      .i_hash_refused   (hash_refused),
      .i_hash           (hash),
      .o_comp_id_we     (comp_id_we),
      .o_comp_id_session(comp_id_session),
      .o_comp_id        (comp_id),
      .o_session_kill   (o_session_kill),
      .o_account_kill   (o_account_kill),
      .o_release_valid  (o_release_valid),
      .o_release_session(o_release_session),
      .i_session_stopped(i_session_stopped),
      .o_flush_valid    (o_flush_valid),
      .o_flush_session  (o_flush_session),
      .o_reject_code    (reject_code),
      .o_sending_time   (sending_time),
      .o_counter_index  (counter_index),
      .i_counter_value  (counter_value),
      .i_init_done      (i_init_done),
      .i_admin_not_empty(admin_not_empty),
      .o_irq            (o_irq),
      .o_copy_enable    (o_copy_enable)
  );

  alb_host_hash u_hash (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (hash_valid),
      .i_table  (hash_table),
      .i_key    (hash_key),
      .o_valid  (hash_done),
      .o_refused(hash_refused),
      .o_hash   (hash)
  );

  // Counters
  always_comb begin
    cnt_inc = i_cnt_inc;
    cnt_inc[COUNTER_INDEX_W'(CNT_ADMIN_DROPPED)] = admin_dropped;
    cnt_inc[COUNTER_INDEX_W'(CNT_HOST_MESSAGES)] = host_sent;
    cnt_inc[COUNTER_INDEX_W'(CNT_HOST_DROPPED)] = host_dropped;
    cnt_inc[COUNTER_INDEX_W'(CNT_REJECTS_SENT)] = report_sent;
  end

  alb_host_counters u_counters (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_inc          (cnt_inc),
      .i_discard_bytes(i_discard_bytes),
      .i_read_index   (counter_index),
      .o_read_value   (counter_value)
  );

  // Reject reports
  alb_host_reject #(
      .SESSIONS(SESSIONS)
  ) u_reject (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rej_valid      (i_rej_valid),
      .i_rej            (i_rej),
      .i_credit_return  (report_sent),
      .i_reject_code    (reject_code),
      .i_sending_time   (sending_time[8*TIME_CHARS-1:0]),
      .i_comp_id_we     (comp_id_we),
      .i_comp_id_session(comp_id_session),
      .i_comp_id        (comp_id),
      .o_report_valid   (report_valid),
      .i_report_take    (report_take),
      .o_report         (report)
  );

  alb_host_report u_report (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_report_valid(report_valid),
      .o_report_take (report_take),
      .i_report      (report),
      .o_valid       (report_out_valid),
      .i_ready       (report_out_ready),
      .o_beat        (report_out),
      .o_sent        (report_sent)
  );

  assign o_rej_credit_return = report_sent;

  // Client-out merger
  assign merge_valid[SRC_EGRESS] = i_egress_valid;
  assign merge_beat[SRC_EGRESS] = i_egress;
  assign o_egress_ready = merge_ready[SRC_EGRESS];
  assign merge_valid[SRC_REJECT] = report_out_valid;
  assign merge_beat[SRC_REJECT] = report_out;
  assign report_out_ready = merge_ready[SRC_REJECT];
  assign merge_valid[SRC_HOST] = host_c_valid;
  assign merge_beat[SRC_HOST] = host_c;
  assign host_c_ready = merge_ready[SRC_HOST];

  alb_host_merger #(
      .SOURCES(MERGE_SOURCES)
  ) u_merger (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_src_valid(merge_valid),
      .o_src_ready(merge_ready),
      .i_src      (merge_beat),
      .o_valid    (o_merged_valid),
      .i_ready    (i_merged_ready),
      .o_beat     (o_merged)
  );

  // Admin queue
  alb_host_admin u_admin (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_enable   (i_init_done),
      .i_valid    (i_admin_valid),
      .o_ready    (o_admin_ready),
      .i_data     (i_admin_data),
      .i_keep     (i_admin_keep),
      .i_last     (i_admin_last),
      .m_tvalid   (m_admin_tvalid),
      .m_tready   (m_admin_tready),
      .m_tdata    (m_admin_tdata),
      .m_tkeep    (m_admin_tkeep),
      .m_tlast    (m_admin_tlast),
      .o_not_empty(admin_not_empty),
      .o_dropped  (admin_dropped)
  );

  // Host transmit queue
  alb_host_tx #(
      .SESSIONS(SESSIONS)
  ) u_tx (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_enable (i_init_done),
      .s_tvalid (s_host_tvalid),
      .s_tready (s_host_tready),
      .s_tdata  (s_host_tdata),
      .s_tkeep  (s_host_tkeep),
      .s_tlast  (s_host_tlast),
      .o_x_valid(o_host_x_valid),
      .i_x_ready(i_host_x_ready),
      .o_x      (o_host_x),
      .o_c_valid(host_c_valid),
      .i_c_ready(host_c_ready),
      .o_c      (host_c),
      .o_sent   (host_sent),
      .o_dropped(host_dropped)
  );

endmodule
