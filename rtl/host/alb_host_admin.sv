// Admin queue: messages from both hold editors for the host, in a 4 KiB RAM.
// One input is taken for a whole message at a time. The header beat says how
// long the message is, so we decide there whether it fits, and a message that
// does not is taken and thrown away whole. A stored message becomes visible
// to the reader only once its last beat is written. Only data is stored, and
// tkeep and tlast are rebuilt from the header as the beats are read.
module alb_host_admin
  import alb_ptr_pkg::*;
#(
    parameter int unsigned INPUTS = 2,
    parameter int unsigned DEPTH  = 512
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,

    input  logic [INPUTS-1:0]             i_valid,
    output logic [INPUTS-1:0]             o_ready,
    input  logic [INPUTS-1:0][DATA_W-1:0] i_data,
    input  logic [INPUTS-1:0][KEEP_W-1:0] i_keep,
    input  logic [INPUTS-1:0]             i_last,

    output logic              m_tvalid,
    input  logic              m_tready,
    output logic [DATA_W-1:0] m_tdata,
    output logic [KEEP_W-1:0] m_tkeep,
    output logic              m_tlast,

    output logic o_not_empty,
    output logic o_dropped
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = ADDR_W + 1;
  localparam int unsigned ENTRY_W = DATA_W + KEEP_W + 1;
  localparam int unsigned BEATS_W = MSG_LEN_W - 2;
  localparam int unsigned INPUT_W = (INPUTS > 1) ? $clog2(INPUTS) : 1;
  localparam int unsigned LENGTH_LSB = 32;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned MSG_COUNT_W = PTR_W;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic last;
  } entry_t;

  // Writer
  logic busy_r;
  logic storing_r;
  logic [INPUT_W-1:0] current_r;
  logic [INPUT_W-1:0] last_served_r;
  logic grant_valid;
  logic [INPUT_W-1:0] grant;
  logic [INPUT_W-1:0] source;
  logic take;
  logic header;
  logic [MSG_LEN_W-1:0] header_length;
  logic [PTR_W-1:0] header_beats;
  logic [PTR_W-1:0] used;
  logic fits;
  logic store;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] commit_ptr_r;
  logic dropped_r;
  logic [BEATS_W-1:0] in_beats_r;
  logic [MSG_LEN_W-1:0] length_r;
  logic [KEEP_W-1:0] keep_of_tail;

  // Reader
  logic [PTR_W-1:0] rd_ptr_r;
  logic read_issue;
  logic read_pending_r;
  logic [DATA_W-1:0] rd_data;
  entry_t rd_entry;
  entry_t out_entry;
  logic expect_header_r;
  logic [BEATS_W-1:0] remaining_r;
  logic [2:0] tail_r;
  logic [MSG_LEN_W-1:0] rd_length;
  logic out_empty;
  logic out_full;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;
  logic out_pop;
  logic [MSG_COUNT_W-1:0] msg_count_r;
  logic msg_commit;
  logic msg_leave;

  // Input choice, round robin between messages
  always_comb begin
    int unsigned candidate;
    grant_valid = 1'b0;
    grant = '0;
    for (int step = INPUTS; step >= 1; step--) begin
      candidate = 32'(last_served_r) + 32'(step);
      if (candidate >= INPUTS) candidate = candidate - INPUTS;
      for (int k = 0; k < INPUTS; k++) begin
        if (candidate == k && i_valid[k]) begin
          grant_valid = 1'b1;
          grant = INPUT_W'(k);
        end
      end
    end
  end

  assign source = busy_r ? current_r : grant;

  always_comb begin
    o_ready = '0;
    o_ready[source] = i_rst_n && i_enable && (busy_r || grant_valid);
  end

  assign take = i_rst_n && i_enable && (busy_r || grant_valid) && i_valid[source];
  assign header = take && !busy_r;

  // Room check on the header beat
  assign header_length = i_data[source][LENGTH_LSB+:MSG_LEN_W];
  assign header_beats = PTR_W'(1) + PTR_W'((32'(header_length) + 7) >> 3);
  assign used = wr_ptr_r - rd_ptr_r;
  assign fits = (32'(header_beats) <= DEPTH - 32'(used));
  assign store = header ? fits : (take && storing_r);

  assign msg_commit = store && i_last[source];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      storing_r <= 1'b0;
      current_r <= '0;
      last_served_r <= INPUT_W'(INPUTS - 1);
      wr_ptr_r <= '0;
      commit_ptr_r <= '0;
      dropped_r <= 1'b0;
      in_beats_r <= '0;
      length_r <= '0;
    end else begin
      dropped_r <= 1'b0;
      if (header) begin
        busy_r <= 1'b1;
        current_r <= source;
        last_served_r <= source;
        storing_r <= fits;
      end
      if (take && !header && i_last[source]) begin
        busy_r <= 1'b0;
        dropped_r <= !storing_r;
      end
      if (store) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (header) begin
        in_beats_r <= '0;
        length_r   <= header_length;
      end else if (take) begin
        in_beats_r <= in_beats_r + 1'b1;
      end
      if (msg_commit) begin
        commit_ptr_r <= wr_ptr_r + 1'b1;
      end
    end
  end

  alb_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(DATA_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (read_issue),
      .i_raddr(rd_ptr_r[ADDR_W-1:0]),
      .o_rdata(rd_data),
      .i_we   (store),
      .i_waddr(wr_ptr_r[ADDR_W-1:0]),
      .i_wdata(i_data[source])
  );

  // Reader, with a small output FIFO that covers the RAM latency
  assign read_issue = (rd_ptr_r != commit_ptr_r) &&
      (32'(out_count) + 32'(read_pending_r) < OUT_DEPTH - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      read_pending_r <= 1'b0;
    end else begin
      read_pending_r <= read_issue;
      if (read_issue) rd_ptr_r <= rd_ptr_r + 1'b1;
    end
  end

  always_comb begin
    for (int j = 0; j < KEEP_W; j++) begin
      keep_of_tail[j] = (length_r[2:0] == 3'd0) || (3'(j) < length_r[2:0]);
    end
  end

  // Framing rebuilt from the header: every beat is full but the last
  assign rd_length = rd_data[LENGTH_LSB+:MSG_LEN_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_header_r <= 1'b1;
      remaining_r <= '0;
      tail_r <= '0;
    end else if (read_pending_r) begin
      if (expect_header_r) begin
        expect_header_r <= 1'b0;
        remaining_r <= BEATS_W'((32'(rd_length) + 7) >> 3);
        tail_r <= rd_length[2:0];
      end else begin
        remaining_r <= remaining_r - 1'b1;
        if (remaining_r == BEATS_W'(1)) expect_header_r <= 1'b1;
      end
    end
  end

  always_comb begin
    rd_entry.data = rd_data;
    rd_entry.keep = '1;
    rd_entry.last = 1'b0;
    if (!expect_header_r && remaining_r == BEATS_W'(1)) begin
      rd_entry.last = 1'b1;
      for (int j = 0; j < KEEP_W; j++) begin
        rd_entry.keep[j] = (tail_r == 3'd0) || (3'(j) < tail_r);
      end
    end
  end

  alb_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (read_pending_r),
      .i_data (rd_entry),
      .o_full (out_full),
      .i_pop  (out_pop),
      .o_data (out_entry),
      .o_empty(out_empty),
      .o_count(out_count)
  );

  assign out_pop   = m_tvalid && m_tready;
  assign m_tvalid  = i_rst_n && !out_empty;
  assign m_tdata   = out_entry.data;
  assign m_tkeep   = out_entry.keep;
  assign m_tlast   = out_entry.last;

  // Whole messages held
  assign msg_leave = out_pop && out_entry.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      msg_count_r <= '0;
    end else begin
      msg_count_r <= msg_count_r + MSG_COUNT_W'(msg_commit) - MSG_COUNT_W'(msg_leave);
    end
  end

  assign o_not_empty = (msg_count_r != '0);
  assign o_dropped   = dropped_r;

`ifndef SYNTHESIS
  // Queue invariants
  a_no_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) store |-> (used < PTR_W'(DEPTH)))
  else $error("alb_host_admin: write into unread space");
  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_pending_r |-> !out_full)
  else $error("alb_host_admin: output FIFO overrun");
  a_length_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (take && !header && i_last[source]) |->
      (32'(in_beats_r) + 1 == (32'(length_r) + 7) >> 3) && (i_keep[source] == keep_of_tail))
  else $error("alb_host_admin: message beats differ from the header length");
  a_full_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (take && !i_last[source]) |-> (i_keep[source] == '1))
  else $error("alb_host_admin: partial beat before the last");
  a_header_not_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) header |-> !i_last[source])
  else $error("alb_host_admin: header beat with tlast");
  for (genvar k = 0; k < INPUTS; k++) begin : g_input_checks
    a_input_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_valid[k] && !o_ready[k]) |=> (i_valid[k] && $stable(
        i_data[k]
    ) && $stable(
        i_last[k]
    )))
    else $error("alb_host_admin: input %0d changed a beat before it was taken", k);
  end
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (m_tvalid && !m_tready) |=> (m_tvalid && $stable(
      m_tdata
  ) && $stable(
      m_tlast
  )))
  else $error("alb_host_admin: output beat changed while stalled");
  a_idle_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !m_tvalid)
  else $error("alb_host_admin: tvalid in reset");
`endif

endmodule
