// Host unit testbench: registers, mailbox, counters, reject reports, merger,
// admin queue and host transmit queue, each against a model written here
/* verilator lint_off BLKSEQ */
/* verilator lint_off MULTIDRIVENPROC */
/* verilator lint_off UNUSEDSIGNAL */

module tb_host;
  import alb_ptr_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  parameter int unsigned SESSIONS = 64;
  localparam int unsigned ORDERS = 8192;
  localparam int unsigned INSTRUMENTS = 4096;
  localparam int unsigned PRICE_SCALE = 9;
  localparam int unsigned ADDR_W = 16;

  // Register map, as the interface specification gives it
  localparam logic [15:0] A_ID = 16'h0000;
  localparam logic [15:0] A_BUILD = 16'h0004;
  localparam logic [15:0] A_CONTROL = 16'h0008;
  localparam logic [15:0] A_STATUS = 16'h000C;
  localparam logic [15:0] A_CMD = 16'h0010;
  localparam logic [15:0] A_CMD_INDEX = 16'h0014;
  localparam logic [15:0] A_CMD_RESULT = 16'h0018;
  localparam logic [15:0] A_CMD_DATA = 16'h0040;
  localparam logic [15:0] A_CMD_RDATA = 16'h0080;
  localparam logic [15:0] A_SESSION_KILL = 16'h0100;
  localparam logic [15:0] A_SESSION_STOPPED = 16'h0108;
  localparam logic [15:0] A_SESSION_RELEASE = 16'h0110;
  localparam logic [15:0] A_SESSION_FLUSH = 16'h0114;
  localparam logic [15:0] A_ACCOUNT_KILL = 16'h0120;
  localparam logic [15:0] A_REJECT_CODE = 16'h0200;
  localparam logic [15:0] A_SENDING_TIME = 16'h0300;
  localparam logic [15:0] A_COUNTER = 16'h0400;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [CMD_DATA_W-1:0] ANSWER_MASK = {16{32'hA5C3_0F96}};
  localparam int unsigned ADMIN_BEATS = 512;

  typedef byte unsigned bytes_t[$];

  // Clock, reset and check counts
  logic clk;
  logic rst_n;
  int unsigned passed;
  int unsigned failed;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    passed = 0;
    failed = 0;
    cycle = 0;
  end
  always #1.28ns clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endfunction

  // Invariants watched every cycle count only their failures
  function automatic void watch(input bit ok, input string what);
    if (!ok) begin
      failed++;
      $error("%s", what);
    end
  endfunction

  function automatic void note(input string what);
    $display("[%0d] %s", cycle, what);
  endfunction

  // Device under test
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [ADDR_W-1:0] s_axil_awaddr;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [ADDR_W-1:0] s_axil_araddr;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic m_admin_tvalid;
  logic m_admin_tready;
  logic [DATA_W-1:0] m_admin_tdata;
  logic [KEEP_W-1:0] m_admin_tkeep;
  logic m_admin_tlast;
  logic s_host_tvalid;
  logic s_host_tready;
  logic [DATA_W-1:0] s_host_tdata;
  logic [KEEP_W-1:0] s_host_tkeep;
  logic s_host_tlast;
  logic [1:0] admin_valid;
  logic [1:0] admin_ready;
  logic [1:0][DATA_W-1:0] admin_data;
  logic [1:0][KEEP_W-1:0] admin_keep;
  logic [1:0] admin_last;
  logic host_x_valid;
  logic host_x_ready;
  edit_beat_t host_x;
  logic egress_valid;
  logic egress_ready;
  edit_beat_t egress;
  logic merged_valid;
  logic merged_ready;
  edit_beat_t merged;
  logic rej_valid;
  reject_t rej;
  logic rej_credit_return;
  logic cmd_valid;
  host_cmd_t cmd;
  logic rsp_valid;
  host_rsp_t rsp;
  logic [SESSIONS-1:0] session_kill;
  logic [ACCOUNTS-1:0] account_kill;
  logic release_valid;
  logic [SESSION_W-1:0] release_session;
  logic [SESSIONS-1:0] session_stopped;
  logic flush_valid;
  logic [SESSION_W-1:0] flush_session;
  logic init_done;
  logic [COUNTERS-1:0] cnt_inc;
  logic [1:0][3:0] discard_bytes;
  logic irq;
  logic copy_enable;

  alb_host #(
      .SESSIONS   (SESSIONS),
      .ORDERS     (ORDERS),
      .INSTRUMENTS(INSTRUMENTS),
      .PRICE_SCALE(PRICE_SCALE),
      .AXIL_ADDR_W(ADDR_W)
  ) dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .s_axil_awvalid     (s_axil_awvalid),
      .s_axil_awready     (s_axil_awready),
      .s_axil_awaddr      (s_axil_awaddr),
      .s_axil_awprot      (3'd0),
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
      .s_axil_arprot      (3'd0),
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
      .o_host_x           (host_x),
      .i_egress_valid     (egress_valid),
      .o_egress_ready     (egress_ready),
      .i_egress           (egress),
      .o_merged_valid     (merged_valid),
      .i_merged_ready     (merged_ready),
      .o_merged           (merged),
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
      .i_cnt_inc          (cnt_inc),
      .i_discard_bytes    (discard_bytes),
      .o_irq              (irq),
      .o_copy_enable      (copy_enable)
  );

  // ---------------------------------------------------------------------------
  // Helpers

  function automatic bytes_t bytes_of(input string text);
    bytes_t out;
    for (int i = 0; i < text.len(); i++) begin
      out.push_back((text[i] == "|") ? 8'h01 : text[i]);
    end
    return out;
  endfunction

  function automatic string show(input bytes_t data);
    string text;
    text = "";
    foreach (data[i]) text = $sformatf("%s%c", text, (data[i] == 8'h01) ? 8'h7C : data[i]);
    return text;
  endfunction

  function automatic int find(input bytes_t data, input string pattern, input int from);
    bytes_t needle;
    needle = bytes_of(pattern);
    for (int i = from; i + needle.size() <= data.size(); i++) begin
      bit hit;
      hit = 1'b1;
      foreach (needle[k]) if (data[i+k] != needle[k]) hit = 1'b0;
      if (hit) return i;
    end
    return -1;
  endfunction

  // FIX framing: 9 over the body and 10 over everything before it
  function automatic bytes_t frame(input string body);
    bytes_t out;
    int unsigned sum;
    out = bytes_of($sformatf("8=FIX.4.4|9=%0d|%s", body.len(), body));
    sum = 0;
    foreach (out[i]) sum += out[i];
    out = {out, bytes_of($sformatf("10=%03d|", sum % 256))};
    return out;
  endfunction

  function automatic string random_chars(input int length);
    string text;
    string alphabet;
    alphabet = "ABCDEFGHIJKLMNOPQRSTUVWXYZ0123456789-.";
    text = "";
    for (int i = 0; i < length; i++) begin
      text = $sformatf("%s%c", text, alphabet[$urandom_range(alphabet.len()-1)]);
    end
    return text;
  endfunction

  function automatic logic [8*CLORDID_CHARS-1:0] left_aligned(input string text);
    logic [8*CLORDID_CHARS-1:0] value;
    value = '0;
    for (int i = 0; i < text.len() && i < CLORDID_CHARS; i++) value[8*i+:8] = text[i];
    return value;
  endfunction

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // AXI4-Lite master; order 0 sends address and data together, 1 address
  // first, 2 data first

  task automatic axi_write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           input int order, output logic [1:0] resp);
    fork
      begin
        if (order == 2) wait_cycles(3);
        s_axil_awvalid <= 1'b1;
        s_axil_awaddr  <= addr;
        do @(posedge clk); while (!s_axil_awready);
        s_axil_awvalid <= 1'b0;
      end
      begin
        if (order == 1) wait_cycles(3);
        s_axil_wvalid <= 1'b1;
        s_axil_wdata  <= data;
        s_axil_wstrb  <= strb;
        do @(posedge clk); while (!s_axil_wready);
        s_axil_wvalid <= 1'b0;
      end
    join
    s_axil_bready <= 1'b1;
    do @(posedge clk); while (!s_axil_bvalid);
    resp = s_axil_bresp;
    s_axil_bready <= 1'b0;
  endtask

  task automatic axi_read(input logic [15:0] addr, output logic [31:0] data);
    s_axil_arvalid <= 1'b1;
    s_axil_araddr  <= addr;
    do @(posedge clk); while (!s_axil_arready);
    s_axil_arvalid <= 1'b0;
    s_axil_rready  <= 1'b1;
    do @(posedge clk); while (!s_axil_rvalid);
    check(s_axil_rresp == OKAY, $sformatf("read of %04h answered %0d", addr, s_axil_rresp));
    data = s_axil_rdata;
    s_axil_rready <= 1'b0;
  endtask

  task automatic write_reg(input logic [15:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    axi_write(addr, data, 4'hF, $urandom_range(2), resp);
    check(resp == OKAY, $sformatf("write of %04h answered %0d", addr, resp));
  endtask

  task automatic expect_reg(input logic [15:0] addr, input logic [31:0] expected,
                            input string what);
    logic [31:0] data;
    axi_read(addr, data);
    check(data == expected, $sformatf(
          "%s: %04h reads %08h, expected %08h", what, addr, data, expected));
  endtask

  // Runs one mailbox command to the end and returns its result
  task automatic run_command(input cmd_e op, input logic [15:0] index,
                             input logic [CMD_DATA_W-1:0] data, output logic [31:0] result);
    logic [31:0] word;
    write_reg(A_CMD_INDEX, 32'(index));
    for (int k = 0; k < CMD_WORDS; k++) write_reg(A_CMD_DATA + 16'(4 * k), data[32*k+:32]);
    write_reg(A_CMD, 32'(op));
    do axi_read(A_CMD_RESULT, word); while (word[0]);
    result = word;
  endtask

  // ---------------------------------------------------------------------------
  // Command responder: answers every broadcast after a random delay with the
  // status in index[1:0] and the data inverted by a mask

  int unsigned broadcasts;
  host_cmd_t   last_broadcast;

  initial begin
    rsp_valid = 1'b0;
    rsp = '0;
    broadcasts = 0;
    forever begin
      @(posedge clk);
      rsp_valid <= 1'b0;
      if (rst_n && cmd_valid) begin
        host_cmd_t seen;
        int delay;
        seen = cmd;
        last_broadcast = cmd;
        broadcasts++;
        check(
            !(seen.op inside {CMD_NOP, CMD_HASH_PROBE, CMD_COMP_ID_WRITE}) && (seen.op <= CMD_OUT_SEQ_READ),
            $sformatf("command %0d broadcast, the host unit must answer it", seen.op));
        delay = $urandom_range(12);
        for (int i = 0; i < delay && rst_n; i++) begin
          @(posedge clk);
          watch(cmd == seen, "broadcast command changed before its answer");
          watch(!cmd_valid, "second command pulse before the answer");
        end
        if (rst_n) begin
          rsp_valid  <= 1'b1;
          rsp.status <= cmd_status_e'(seen.index[1:0]);
          rsp.data   <= seen.data ^ ANSWER_MASK;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Counter model: every pulse of i_cnt_inc except the counters owned by the
  // host unit, and the byte counts of the two discard counters

  longint unsigned count_model[COUNTERS];
  bit count_drive;
  bit host_owned[COUNTERS];

  initial begin
    foreach (host_owned[c]) host_owned[c] = 1'b0;
    host_owned[CNT_ADMIN_DROPPED] = 1'b1;
    host_owned[CNT_HOST_MESSAGES] = 1'b1;
    host_owned[CNT_HOST_DROPPED] = 1'b1;
    host_owned[CNT_REJECTS_SENT] = 1'b1;
    host_owned[CNT_C_DISCARD_BYTES] = 1'b1;
    host_owned[CNT_X_DISCARD_BYTES] = 1'b1;
    foreach (count_model[c]) count_model[c] = 0;
    count_drive = 1'b0;
    cnt_inc = '0;
    discard_bytes = '0;
    forever begin
      @(posedge clk);
      if (rst_n) begin
        for (int c = 0; c < COUNTERS; c++) begin
          if (cnt_inc[c] && !host_owned[c]) count_model[c]++;
        end
        count_model[CNT_C_DISCARD_BYTES] += discard_bytes[0];
        count_model[CNT_X_DISCARD_BYTES] += discard_bytes[1];
      end
      if (count_drive) begin
        cnt_inc <= {$urandom, $urandom};
        discard_bytes[0] <= 4'($urandom_range(8));
        discard_bytes[1] <= 4'($urandom_range(8));
      end
    end
  end

  // Host-owned counters are modelled from the traffic the tests send
  int unsigned model_admin_dropped;
  int unsigned model_host_sent;
  int unsigned model_host_dropped;
  int unsigned model_rejects_sent;

  function automatic longint unsigned counter_expected(input int c);
    case (c)
      CNT_ADMIN_DROPPED: return model_admin_dropped;
      CNT_HOST_MESSAGES: return model_host_sent;
      CNT_HOST_DROPPED:  return model_host_dropped;
      CNT_REJECTS_SENT:  return model_rejects_sent;
      default:           return count_model[c];
    endcase
  endfunction

  task automatic check_counters(input string what);
    logic [31:0] low;
    logic [31:0] high;
    longint unsigned value;
    wait_cycles(4);
    for (int c = 0; c < COUNTERS; c++) begin
      axi_read(A_COUNTER + 16'(8 * c), low);
      axi_read(A_COUNTER + 16'(8 * c + 4), high);
      value = {high[15:0], low};
      check(value == counter_expected(c), $sformatf(
            "%s: counter %0d is %0d, expected %0d", what, c, value, counter_expected(c)));
      check(high[31:16] == 16'd0, "counter high word above bit 47");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reject report model

  string sender_of[SESSIONS];
  string target_of[SESSIONS];
  string sending_time;
  int unsigned reject_code_of[REASONS];
  longint unsigned exec_id_model;

  function automatic string reason_text(input int reason);
    string texts[REASONS];
    texts = '{
        "",
        "SESSION STOPPED",
        "SESSION KILLED",
        "ACCOUNT KILLED",
        "MALFORMED",
        "UNSUPPORTED ORDTYPE",
        "UNKNOWN SYMBOL",
        "UNKNOWN ACCOUNT",
        "DUPLICATE CLORDID",
        "UNKNOWN ORDER",
        "OFF TICK",
        "OFF LOT",
        "MAX QTY",
        "PRICE COLLAR",
        "POSITION LIMIT",
        "OPEN NOTIONAL LIMIT",
        "GROSS NOTIONAL LIMIT",
        "TABLE FULL",
        "THROTTLED",
        "UNSUPPORTED MSGTYPE",
        "BUFFER OVERFLOW"
    };
    return texts[reason];
  endfunction

  function automatic int reset_code(input int reason);
    int codes[REASONS];
    codes = '{0, 2, 2, 2, 0, 11, 1, 15, 6, 5, 99, 99, 3, 99, 3, 3, 3, 99, 99, 0, 99};
    return codes[reason];
  endfunction

  function automatic string string_of(input logic [8*CLORDID_CHARS-1:0] value);
    string text;
    text = "";
    for (int i = 0; i < CLORDID_CHARS && value[8*i+:8] != 0; i++)
    text = $sformatf("%s%c", text, value[8*i+:8]);
    return text;
  endfunction

  function automatic bytes_t report_of(input reject_t r);
    string body;
    string common;
    string side;
    string ref_type;
    common = $sformatf("34=1|49=%s|56=%s|52=%s|", sender_of[r.session], target_of[r.session],
                       sending_time);
    side = (r.side == 0) ? "" : $sformatf("%c", r.side);
    ref_type = string_of((8 * CLORDID_CHARS)'(r.ref_msg_type));
    case (r.kind)
      REJ_EXEC_REPORT: begin
        exec_id_model++;
        body = $sformatf(
            "35=8|%s37=NONE|11=%s|17=%0d|150=8|39=8|55=%s|54=%s|151=0|14=0|6=0|103=%0d|58=%s|",
            common,
            string_of(
                r.cl_ord_id
            ),
            exec_id_model,
            string_of(
                (8 * CLORDID_CHARS)'(r.symbol)
            ),
            side,
            reject_code_of[r.reason],
            reason_text(
                r.reason
            )
        );
      end
      REJ_CANCEL_REJ: begin
        body = $sformatf(
            "35=9|%s37=NONE|11=%s|41=%s|39=8|434=%s|102=%0d|58=%s|",
            common,
            string_of(
                r.cl_ord_id
            ),
            string_of(
                r.orig_cl_ord_id
            ),
            (ref_type == "G") ? "2" : "1",
            reject_code_of[r.reason],
            reason_text(
                r.reason
            )
        );
      end
      default: begin
        body = $sformatf("35=j|%s45=%0d|372=%s|380=3|58=%s|", common, r.ref_seq, ref_type,
                         reason_text(r.reason));
      end
    endcase
    return frame(body);
  endfunction

  // Edit marks expected for a message, found by searching its text
  function automatic edit_marks_t marks_of(input bytes_t data);
    edit_marks_t marks;
    int start_9;
    int end_9;
    int start_34;
    int end_34;
    int mark_10;
    marks = '0;
    start_9 = find(data, "|9=", 0) + 3;
    end_9 = find(data, "|", start_9);
    start_34 = find(data, "|34=", 0) + 4;
    end_34 = find(data, "|", start_34);
    mark_10 = find(data, "|10=", 0) + 1;
    marks.body_length_offset = OFFSET_W'(start_9);
    marks.body_length_len = FIELD_LEN_W'(end_9 - start_9);
    marks.body_length = 0;
    for (int i = start_9; i < end_9; i++)
    marks.body_length = marks.body_length * 10 + (data[i] - 8'h30);
    marks.seq_offset = OFFSET_W'(start_34);
    marks.seq_len = FIELD_LEN_W'(end_34 - start_34);
    marks.checksum_offset = OFFSET_W'(mark_10);
    marks.msg_len = MSG_LEN_W'(data.size());
    return marks;
  endfunction

  // ---------------------------------------------------------------------------
  // Client-out monitor: every message leaving the merger must be the next
  // message of exactly one source

  typedef struct {
    bytes_t data;
    logic [SESSION_W-1:0] session;
    logic renumber;
    bit check_marks;
    edit_marks_t marks;
  } expected_t;

  expected_t expect_egress[$];
  expected_t expect_reject[$];
  expected_t expect_host_c[$];
  expected_t expect_host_x[$];
  int unsigned merged_messages;
  int unsigned merged_stall_percent;
  int unsigned host_x_stall_percent;

  function automatic bit head_matches(ref expected_t queue[$], input bytes_t data);
    return queue.size() != 0 && queue[0].data == data;
  endfunction

  function automatic void check_desc(input string where, input bytes_t data, input edit_desc_t desc,
                                     input expected_t head);
    check(desc.session == head.session, $sformatf(
          "%s: session %0d, expected %0d", where, desc.session, head.session));
    check(desc.renumber == head.renumber, $sformatf("%s: renumber bit %0d", where, desc.renumber));
    if (head.check_marks) begin
      check(desc.marks == head.marks, $sformatf(
            "%s: marks %p, expected %p for %s", where, desc.marks, head.marks, show(data)));
    end else begin
      check(desc.marks.msg_len == head.marks.msg_len, $sformatf(
            "%s: length %0d, expected %0d", where, desc.marks.msg_len, head.marks.msg_len));
    end
  endfunction

  function automatic void match_client(input bytes_t data, input edit_desc_t desc);
    if (head_matches(expect_reject, data)) begin
      check_desc("reject report", data, desc, expect_reject.pop_front());
    end else if (head_matches(expect_egress, data)) begin
      check_desc("forwarded report", data, desc, expect_egress.pop_front());
    end else if (head_matches(expect_host_c, data)) begin
      check_desc("host message to client", data, desc, expect_host_c.pop_front());
    end else begin
      check(1'b0, $sformatf(
            "client out: unexpected message %s; next reject %s",
            show(
                data
            ),
            (expect_reject.size() != 0) ? show(
                expect_reject[0].data
            ) : "none"
            ));
    end
  endfunction

  function automatic void match_exchange(input bytes_t data, input edit_desc_t desc);
    if (head_matches(expect_host_x, data)) begin
      check_desc("host message to exchange", data, desc, expect_host_x.pop_front());
    end else begin
      check(1'b0, $sformatf("host to exchange: unexpected message %s", show(data)));
    end
  endfunction

  // Collects beats of one stream into messages, checking the beat flags
  task automatic collect(input string where, input logic valid, input logic ready,
                         input edit_beat_t beat, ref bytes_t partial, ref bit in_msg,
                         output bit done);
    done = 1'b0;
    if (valid && ready) begin
      watch(beat.first == !in_msg, $sformatf(
            "%s: first flag %0d inside a message %0d", where, beat.first, in_msg));
      watch(beat.seg_end == beat.last, $sformatf("%s: seg_end differs from last", where));
      watch(beat.last || beat.keep == 8'hFF, $sformatf("%s: partial beat before the last", where));
      watch(beat.keep != 0 && ((beat.keep & (beat.keep + 1'b1)) == 0), $sformatf(
            "%s: keep %02h", where, beat.keep));
      for (int j = 0; j < KEEP_W; j++) if (beat.keep[j]) partial.push_back(beat.data[8*j+:8]);
      in_msg = !beat.last;
      done   = beat.last;
    end
  endtask

  bytes_t merged_partial;
  bit merged_inside;
  bytes_t host_x_partial;
  bit host_x_inside;
  edit_desc_t merged_desc;
  edit_desc_t host_x_desc;

  initial begin
    merged_ready = 1'b0;
    host_x_ready = 1'b0;
    merged_inside = 1'b0;
    host_x_inside = 1'b0;
    merged_messages = 0;
    merged_stall_percent = 0;
    host_x_stall_percent = 0;
    forever begin
      bit done;
      @(posedge clk);
      if (!rst_n) begin
        merged_partial = {};
        merged_inside  = 1'b0;
        host_x_partial = {};
        host_x_inside  = 1'b0;
      end else begin
        if (merged_valid && merged_ready && merged.first) merged_desc = merged.desc;
        collect("client out", merged_valid, merged_ready, merged, merged_partial, merged_inside,
                done);
        if (done) begin
          match_client(merged_partial, merged_desc);
          merged_partial = {};
          merged_messages++;
        end
        if (host_x_valid && host_x_ready && host_x.first) host_x_desc = host_x.desc;
        collect("host to exchange", host_x_valid, host_x_ready, host_x, host_x_partial,
                host_x_inside, done);
        if (done) begin
          match_exchange(host_x_partial, host_x_desc);
          host_x_partial = {};
        end
      end
      merged_ready <= ($urandom_range(99) >= merged_stall_percent);
      host_x_ready <= ($urandom_range(99) >= host_x_stall_percent);
    end
  end

  // Merger fairness: while a source waits with a first beat, no other source
  // may start two messages
  int unsigned passed_by[3][3];

  initial begin
    foreach (passed_by[s, o]) passed_by[s][o] = 0;
    forever begin
      @(posedge clk);
      if (rst_n) begin
        for (int o = 0; o < 3; o++) begin
          if (dut.merge_valid[o] && dut.merge_ready[o] && dut.merge_beat[o].first) begin
            for (int s = 0; s < 3; s++) begin
              if (s == o) begin
                passed_by[s] = '{0, 0, 0};
              end else if (dut.merge_valid[s] && dut.merge_beat[s].first) begin
                passed_by[s][o]++;
                watch(passed_by[s][o] <= 1, $sformatf(
                      "merger: source %0d waited for two messages of source %0d", s, o));
              end
            end
          end
        end
      end else begin
        foreach (passed_by[s, o]) passed_by[s][o] = 0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stream drivers

  // Each stream is driven by one process from a queue of beats, so a valid
  // is written once a cycle; a random gap may come before any beat
  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic last;
  } axis_beat_t;

  edit_beat_t egress_beats[$];
  axis_beat_t host_beats  [$];
  axis_beat_t admin_beats [2] [$];

  initial begin
    bit egress_shown;
    bit host_shown;
    bit admin_shown  [2];
    egress_shown = 1'b0;
    host_shown   = 1'b0;
    admin_shown  = '{0, 0};
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        egress_beats = {};
        host_beats = {};
        admin_beats[0] = {};
        admin_beats[1] = {};
        egress_shown = 1'b0;
        host_shown = 1'b0;
        admin_shown = '{0, 0};
        egress_valid  <= 1'b0;
        s_host_tvalid <= 1'b0;
        admin_valid   <= '0;
      end else begin
        if (egress_shown && egress_ready) begin
          void'(egress_beats.pop_front());
          egress_shown = 1'b0;
        end
        if (!egress_shown) begin
          if (egress_beats.size() != 0 && $urandom_range(3) != 0) begin
            egress_valid <= 1'b1;
            egress <= egress_beats[0];
            egress_shown = 1'b1;
          end else begin
            egress_valid <= 1'b0;
          end
        end

        if (host_shown && s_host_tready) begin
          void'(host_beats.pop_front());
          host_shown = 1'b0;
        end
        if (!host_shown) begin
          if (host_beats.size() != 0 && $urandom_range(4) != 0) begin
            s_host_tvalid <= 1'b1;
            s_host_tdata  <= host_beats[0].data;
            s_host_tkeep  <= host_beats[0].keep;
            s_host_tlast  <= host_beats[0].last;
            host_shown = 1'b1;
          end else begin
            s_host_tvalid <= 1'b0;
          end
        end

        for (int which = 0; which < 2; which++) begin
          if (admin_shown[which] && admin_ready[which]) begin
            void'(admin_beats[which].pop_front());
            admin_shown[which] = 1'b0;
          end
          if (!admin_shown[which]) begin
            if (admin_beats[which].size() != 0) begin
              admin_valid[which] <= 1'b1;
              admin_data[which]  <= admin_beats[which][0].data;
              admin_keep[which]  <= admin_beats[which][0].keep;
              admin_last[which]  <= admin_beats[which][0].last;
              admin_shown[which] = 1'b1;
            end else begin
              admin_valid[which] <= 1'b0;
            end
          end
        end
      end
    end
  end

  task automatic send_egress(input bytes_t data, input logic [SESSION_W-1:0] session);
    int beats;
    beats = (data.size() + 7) / 8;
    for (int b = 0; b < beats; b++) begin
      edit_beat_t beat;
      beat = '0;
      for (int j = 0; j < KEEP_W; j++) begin
        if (8 * b + j < data.size()) begin
          beat.data[8*j+:8] = data[8*b+j];
          beat.keep[j] = 1'b1;
        end
      end
      beat.first = (b == 0);
      beat.last = (b == beats - 1);
      beat.seg_end = beat.last;
      beat.desc.session = session;
      beat.desc.renumber = 1'b1;
      beat.desc.marks = marks_of(data);
      egress_beats.push_back(beat);
    end
    while (egress_beats.size() > 64) @(posedge clk);
  endtask

  task automatic send_host(input bytes_t data, input logic exchange,
                           input logic [SESSION_W-1:0] session, input logic renumber,
                           input bit bad_keep);
    int beats;
    axis_beat_t beat;
    beats = (data.size() + 7) / 8;
    beat.data = 64'(exchange) | (64'(session) << 8) | (64'(renumber) << 16);
    beat.keep = 8'hFF;
    beat.last = 1'b0;
    host_beats.push_back(beat);
    for (int b = 0; b < beats; b++) begin
      beat.data = '0;
      beat.keep = '0;
      for (int j = 0; j < KEEP_W; j++) begin
        if (8 * b + j < data.size()) begin
          beat.data[8*j+:8] = data[8*b+j];
          beat.keep[j] = 1'b1;
        end
      end
      if (bad_keep && b == 0) beat.keep = 8'h7F;
      beat.last = (b == beats - 1);
      host_beats.push_back(beat);
    end
    while (host_beats.size() > 1024) @(posedge clk);
  endtask

  // Issue-stage model: one record a cycle while it holds a credit
  int unsigned credits;
  reject_t rej_pending[$];

  initial begin
    credits = REJECT_CREDITS;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        credits = REJECT_CREDITS;
        rej_pending = {};
        rej_valid <= 1'b0;
      end else begin
        if (rej_credit_return) credits++;
        if (rej_pending.size() != 0 && credits != 0) begin
          credits--;
          rej_valid <= 1'b1;
          rej <= rej_pending.pop_front();
        end else begin
          rej_valid <= 1'b0;
        end
      end
    end
  end

  task automatic send_reject(input reject_t record);
    rej_pending.push_back(record);
    @(posedge clk);
  endtask

  function automatic reject_t random_reject();
    reject_t r;
    string   type_char;
    r = '0;
    r.session = SESSION_W'($urandom_range(SESSIONS - 1));
    r.reason = reason_e'($urandom_range(1, REASONS - 1));
    case ($urandom_range(
        2
    ))
      0: begin
        r.kind = REJ_EXEC_REPORT;
        r.ref_msg_type = 16'h44;
      end
      1: begin
        r.kind = REJ_CANCEL_REJ;
        r.ref_msg_type = $urandom_range(1) ? 16'h47 : 16'h46;
      end
      default: begin
        r.kind = REJ_BUSINESS_REJ;
        r.reason = RSN_UNSUPPORTED_MSG;
        type_char = random_chars(1);
        r.ref_msg_type = $urandom_range(1) ? 16'(type_char[0]) : {8'h42, 8'h41};
      end
    endcase
    r.cl_ord_id = left_aligned(random_chars($urandom_range(CLORDID_CHARS)));
    r.orig_cl_ord_id = left_aligned(random_chars($urandom_range(CLORDID_CHARS)));
    r.symbol = (8 * SYMBOL_CHARS)'(left_aligned(random_chars($urandom_range(SYMBOL_CHARS))));
    r.side = ($urandom_range(4) == 0) ? 8'd0 : 8'h31 + 8'($urandom_range(1));
    case ($urandom_range(
        3
    ))
      0: r.ref_seq = 32'd0;
      1: r.ref_seq = 32'hFFFF_FFFF;
      default: r.ref_seq = 32'($urandom_range(99_999)) * (($urandom_range(1) == 0) ? 1 : 40_000);
    endcase
    return r;
  endfunction

  task automatic queue_reject(input reject_t r);
    expected_t e;
    e.data = report_of(r);
    e.session = r.session;
    e.renumber = 1'b1;
    e.check_marks = 1'b1;
    e.marks = marks_of(e.data);
    expect_reject.push_back(e);
    model_rejects_sent++;
    send_reject(r);
  endtask

  // A FIX message for the host queue or the egress, with random tags
  function automatic bytes_t random_message(input int target_len);
    string body;
    body = $sformatf(
        "35=%s|34=%0d|49=%s|56=%s|",
        random_chars(
            1
        ),
        $urandom_range(
            1, 99_999_999
        ),
        random_chars(
            4
        ),
        random_chars(
            5
        )
    );
    while (body.len() < target_len) begin
      body = $sformatf("%s%0d=%s|", body, $urandom_range(11, 9999),
                       random_chars($urandom_range(1, 30)));
    end
    return frame(body);
  endfunction

  task automatic wait_drained(input string what);
    int guard;
    guard = 0;
    while ((expect_reject.size() + expect_egress.size() + expect_host_c.size() + expect_host_x.size() != 0 ||
            egress_beats.size() + host_beats.size() != 0 ||
            credits != REJECT_CREDITS || rej_pending.size() != 0) && guard < 200_000) begin
      @(posedge clk);
      guard++;
    end
    check(guard < 200_000, $sformatf(
          "%s: traffic did not drain (%0d rejects, %0d egress, %0d host client, %0d host exchange, %0d credits)",
          what,
          expect_reject.size(),
          expect_egress.size(),
          expect_host_c.size(),
          expect_host_x.size(),
          credits
          ));
  endtask

  // ---------------------------------------------------------------------------
  // Reset and model state

  task automatic reset_models();
    foreach (sender_of[s]) begin
      sender_of[s] = "GATE";
      target_of[s] = "CLIENT";
    end
    sending_time = "19700101-00:00:00.000";
    for (int r = 0; r < REASONS; r++) reject_code_of[r] = reset_code(r);
    exec_id_model = 0;
    foreach (count_model[c]) count_model[c] = 0;
    model_admin_dropped = 0;
    model_host_sent = 0;
    model_host_dropped = 0;
    model_rejects_sent = 0;
    expect_egress = {};
    expect_reject = {};
    expect_host_c = {};
    expect_host_x = {};
  endtask

  task automatic idle_inputs();
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
    s_axil_bready  <= 1'b0;
    s_axil_arvalid <= 1'b0;
    s_axil_rready  <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Tests

  // An access in the first cycle after reset
  task automatic test_first_cycle();
    logic [31:0] data;
    bit took;
    rst_n <= 1'b0;
    init_done <= 1'b0;
    idle_inputs();
    s_axil_awaddr <= '0;
    s_axil_araddr <= '0;
    s_axil_wdata  <= '0;
    s_axil_wstrb  <= '0;
    wait_cycles(4);
    reset_models();
    s_axil_arvalid <= 1'b1;
    s_axil_araddr  <= A_ID;
    @(posedge clk);
    check(!s_axil_arready && !s_axil_awready && !s_axil_wready, "register port ready during reset");
    check(!s_host_tready && admin_ready == 2'b00, "streams ready during reset");
    rst_n <= 1'b1;
    @(posedge clk);
    took = s_axil_arready;
    check(took, "read not taken in the first cycle after reset");
    s_axil_arvalid <= 1'b0;
    s_axil_rready  <= 1'b1;
    do @(posedge clk); while (!s_axil_rvalid);
    check(s_axil_rdata == 32'h414C_4231, $sformatf(
          "ID read in the first cycle reads %08h", s_axil_rdata));
    s_axil_rready <= 1'b0;
    wait_cycles(3);
  endtask

  task automatic test_registers();
    logic [31:0] data;
    logic [1:0] resp;
    logic [31:0] shadow[int];
    logic [15:0] rw[$];

    // Read-only and reset values
    expect_reg(A_ID, 32'h414C_4231, "ID");
    expect_reg(
        A_BUILD, {
        4'd0, 4'($clog2(INSTRUMENTS)), 4'd0, 4'($clog2(ORDERS)), 4'd0, 4'(PRICE_SCALE), 8'(SESSIONS)
        }, "BUILD");
    expect_reg(A_CONTROL, 32'h2, "CONTROL after reset");
    check(copy_enable, "copy switched off after reset");
    expect_reg(A_STATUS, 0, "STATUS before init done");
    expect_reg(A_CMD_RESULT, 0, "CMD_RESULT after reset");
    for (int r = 0; r < REASONS; r++) begin
      expect_reg(A_REJECT_CODE + 16'(4 * r), 32'(reset_code(r)), $sformatf(
                 "REJECT_CODE[%0d] after reset", r));
    end
    begin
      bytes_t time_bytes;
      time_bytes = bytes_of("19700101-00:00:00.000");
      for (int k = 0; k < 6; k++) begin
        logic [31:0] word;
        word = '0;
        for (int b = 0; b < 4; b++) if (4 * k + b < 21) word[8*b+:8] = time_bytes[4*k+b];
        expect_reg(A_SENDING_TIME + 16'(4 * k), word, "SENDING_TIME after reset");
      end
    end

    // Unmapped reads are zero, writes to read-only and unmapped are ignored
    for (int i = 0; i < 6; i++) begin
      logic [15:0] addr;
      addr = (i == 0) ? 16'h001C : (i == 1) ? 16'h00C0 : (i == 2) ? 16'h0260 : (i == 3) ? 16'h0318 :
          (i == 4) ? 16'h0600 : 16'hFFFC;
      axi_write(addr, 32'hFFFF_FFFF, 4'hF, i % 3, resp);
      check(resp == OKAY, "unmapped write not answered OKAY");
      expect_reg(addr, 0, "unmapped");
    end
    axi_write(A_ID, 32'h0, 4'hF, 0, resp);
    check(resp == OKAY, "write to ID not answered OKAY");
    expect_reg(A_ID, 32'h414C_4231, "ID after a write");
    axi_write(A_CMD_RESULT, 32'hFFFF_FFFF, 4'hF, 1, resp);
    expect_reg(A_CMD_RESULT, 0, "CMD_RESULT after a write");
    axi_write(A_CMD_RDATA, 32'hFFFF_FFFF, 4'hF, 2, resp);
    expect_reg(A_CMD_RDATA, 0, "CMD_RDATA after a write");
    axi_write(A_COUNTER, 32'hFFFF_FFFF, 4'hF, 0, resp);
    expect_reg(A_COUNTER, 0, "COUNTER after a write");

    // Every read-write register with random data and strobes, in every order
    rw.push_back(A_CONTROL);
    rw.push_back(A_CMD_INDEX);
    for (int k = 0; k < CMD_WORDS; k++) rw.push_back(A_CMD_DATA + 16'(4 * k));
    rw.push_back(A_SESSION_KILL);
    rw.push_back(A_SESSION_KILL + 16'd4);
    for (int k = 0; k < 8; k++) rw.push_back(A_ACCOUNT_KILL + 16'(4 * k));
    for (int r = 0; r < REASONS; r++) rw.push_back(A_REJECT_CODE + 16'(4 * r));
    for (int k = 0; k < 6; k++) rw.push_back(A_SENDING_TIME + 16'(4 * k));
    foreach (rw[i]) begin
      axi_read(rw[i], data);
      shadow[rw[i]] = data;
    end
    for (int round = 0; round < 3; round++) begin
      foreach (rw[i]) begin
        logic [31:0] value;
        logic [ 3:0] strb;
        logic [31:0] mask;
        logic [31:0] field;
        value = $urandom;
        strb  = (round == 0) ? 4'hF : 4'($urandom);
        mask  = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
        axi_write(rw[i], value, strb, round, resp);
        check(resp == OKAY, "register write not answered OKAY");
        field = 32'hFFFF_FFFF;
        if (rw[i] == A_CONTROL) field = 32'h3;
        if (rw[i] == A_CMD_INDEX) field = 32'hFFFF;
        if (rw[i] >= A_REJECT_CODE && rw[i] < A_REJECT_CODE + 16'(4 * REASONS)) field = 32'hFF;
        if (rw[i] == A_SESSION_KILL)
          field = (SESSIONS >= 32) ? 32'hFFFF_FFFF : 32'((64'd1 << SESSIONS) - 1);
        if (rw[i] == A_SESSION_KILL + 16'd4)
          field = (SESSIONS > 32) ? 32'((64'd1 << (SESSIONS - 32)) - 1) : 32'd0;
        shadow[rw[i]] = ((shadow[rw[i]] & ~mask) | (value & mask)) & field;
      end
      foreach (rw[i]) expect_reg(rw[i], shadow[rw[i]], $sformatf("read back, round %0d", round));
    end

    // Register outputs follow the registers
    for (int k = 0; k < 8; k++) begin
      check(account_kill[32*k+:32] == shadow[A_ACCOUNT_KILL+16'(4*k)],
            "o_account_kill differs from ACCOUNT_KILL");
    end
    check(64'(session_kill) == {shadow[A_SESSION_KILL+16'd4], shadow[A_SESSION_KILL]},
          "o_session_kill differs from SESSION_KILL");
    for (int r = 0; r < REASONS; r++) reject_code_of[r] = shadow[A_REJECT_CODE+16'(4*r)] & 32'hFF;
    sending_time = "";
    for (int k = 0; k < 21; k++) begin
      byte unsigned c;
      c = 8'(shadow[A_SENDING_TIME+16'(4*(k/4))] >> (8 * (k % 4)));
      sending_time = $sformatf("%s%c", sending_time, c);
    end

    // Stopped bits
    session_stopped <= SESSIONS'({$urandom, $urandom});
    @(posedge clk);
    expect_reg(A_SESSION_STOPPED, 32'(64'(session_stopped)), "SESSION_STOPPED low word");
    expect_reg(A_SESSION_STOPPED + 16'd4, 32'(64'(session_stopped) >> 32),
               "SESSION_STOPPED high word");
  endtask

  // Time and codes the reject test uses, set to values that exercise every
  // digit count
  task automatic set_report_settings();
    int codes[4];
    codes = '{0, 7, 99, 255};
    for (int r = 0; r < REASONS; r++) begin
      reject_code_of[r] = ($urandom_range(1) == 0) ? codes[$urandom_range(3)] : $urandom_range(255);
      write_reg(A_REJECT_CODE + 16'(4 * r), 32'(reject_code_of[r]));
    end
    sending_time = $sformatf(
        "2026%02d%02d-%02d:%02d:%02d.%03d",
        $urandom_range(
            1, 12
        ),
        $urandom_range(
            1, 28
        ),
        $urandom_range(
            23
        ),
        $urandom_range(
            59
        ),
        $urandom_range(
            59
        ),
        $urandom_range(
            999
        )
    );
    for (int k = 0; k < 6; k++) begin
      logic [31:0] word;
      word = '0;
      for (int b = 0; b < 4; b++) if (4 * k + b < 21) word[8*b+:8] = sending_time[4*k+b];
      write_reg(A_SENDING_TIME + 16'(4 * k), word);
    end
  endtask

  task automatic test_release_flush();
    logic [1:0] resp;
    int unsigned releases;
    int unsigned flushes;
    int session;
    longint unsigned pulsed;
    longint unsigned answered;
    // Before init done the write waits, and nothing is pulsed
    releases = 0;
    fork
      begin
        axi_write(A_SESSION_RELEASE, 32'd3, 4'hF, 0, resp);
        check(init_done, "release answered before init done");
      end
      begin
        repeat (30) begin
          @(posedge clk);
          watch(!release_valid, "release pulsed before init done");
        end
        init_done <= 1'b1;
      end
    join
    for (int i = 0; i < 12; i++) begin
      logic [15:0] addr;
      bit release_op;
      release_op = (i % 2 == 0);
      session = (i < 10 || SESSIONS == 64) ? $urandom_range(SESSIONS - 1) :
          $urandom_range(SESSIONS, 63);
      addr = release_op ? A_SESSION_RELEASE : A_SESSION_FLUSH;
      fork
        begin
          axi_write(addr, 32'(session), 4'hF, i % 3, resp);
          answered = cycle;
        end
        begin
          int seen;
          seen = 0;
          repeat (12) begin
            @(posedge clk);
            if (release_op && release_valid) begin
              pulsed = cycle;
              seen++;
              check(release_session == SESSION_W'(session), "release of the wrong session");
            end
            if (!release_op && flush_valid) begin
              seen++;
              check(flush_session == SESSION_W'(session), "flush of the wrong session");
            end
            check(!(release_op ? flush_valid : release_valid), "pulse on the other control");
          end
          check(seen == ((session < SESSIONS) ? 1 : 0), $sformatf(
                "%0d pulses for session %0d", seen, session));
        end
      join
      check(resp == OKAY, "release or flush not answered OKAY");
      // The risk engine shows a release in SESSION_STOPPED 16 cycles after its pulse
      if (release_op && session < SESSIONS) begin
        check(answered >= pulsed + 16, $sformatf(
              "release answered %0d cycles after its pulse", answered - pulsed));
      end
    end
    wait_cycles(4);
    expect_reg(A_STATUS, 32'd1, "STATUS after init done");
  endtask

  task automatic test_mailbox();
    logic [31:0] result;
    logic [31:0] word;
    logic [1:0] resp;
    int unsigned sent_before;

    // A command written before init done waits for it
    rst_n <= 1'b0;
    init_done <= 1'b0;
    wait_cycles(2);
    rst_n <= 1'b1;
    reset_models();
    @(posedge clk);
    sent_before = broadcasts;
    write_reg(A_CMD_INDEX, 32'd2);
    write_reg(A_CMD, 32'(CMD_INSTR_READ));
    axi_read(A_CMD_RESULT, word);
    check(word[0], "command not busy while waiting for init done");
    axi_read(A_STATUS, word);
    check(word == 32'b010, $sformatf("STATUS while a command waits reads %0h", word));
    axi_write(A_CMD, 32'(CMD_INSTR_READ), 4'hF, 0, resp);
    check(resp == SLVERR, "command written while busy not answered SLVERR");
    wait_cycles(20);
    check(broadcasts == sent_before, "command broadcast sent_before init done");
    init_done <= 1'b1;
    do axi_read(A_CMD_RESULT, word); while (word[0]);
    check(broadcasts == sent_before + 1, "command not broadcast exactly once after init done");
    check(word[2:1] == 2'd2, $sformatf("status %0d, expected 2", word[2:1]));

    // Random broadcast commands against the responder
    for (int i = 0; i < 24; i++) begin
      logic [CMD_DATA_W-1:0] data;
      logic [15:0] index;
      cmd_e op;
      for (int k = 0; k < CMD_WORDS; k++) data[32*k+:32] = $urandom;
      index = 16'($urandom);
      do op = cmd_e'($urandom_range(1, 19)); while (op inside {CMD_HASH_PROBE, CMD_COMP_ID_WRITE});
      sent_before = broadcasts;
      run_command(op, index, data, result);
      check(broadcasts == sent_before + 1, "broadcast command not sent exactly once");
      check(last_broadcast.op == op && last_broadcast.index == index && last_broadcast.data == data,
            "broadcast differs from CMD, CMD_INDEX and CMD_DATA");
      check(result[2:1] == index[1:0], $sformatf("status %0d, expected %0d", result[2:1], index[1:0]
            ));
      for (int k = 0; k < CMD_WORDS; k++) begin
        expect_reg(A_CMD_RDATA + 16'(4 * k), data[32*k+:32] ^ ANSWER_MASK[32*k+:32], "CMD_RDATA");
      end
    end

    // Hash probe, against the package's hash function
    for (int i = 0; i < 12; i++) begin
      logic [CMD_DATA_W-1:0] data;
      logic [KEY_W-1:0] key;
      logic [1:0] table_id;
      for (int k = 0; k < CMD_WORDS; k++) data[32*k+:32] = $urandom;
      table_id = 2'(i % 4);
      data[31:0] = 32'(table_id) | (32'($urandom) << 2);
      key = data[32+:KEY_W];
      sent_before = broadcasts;
      run_command(CMD_HASH_PROBE, 16'($urandom), data, result);
      check(broadcasts == sent_before, "hash probe broadcast");
      if (table_id == 2'd3) begin
        check(result[2:1] == CST_REFUSED, "hash probe of table 3 not refused");
      end else begin
        check(result[2:1] == CST_OK, "hash probe not answered OK");
        expect_reg(A_CMD_RDATA, 32'(h3_hash(hash_table_e'(table_id), 1'b0, key)), "hash of way 0");
        expect_reg(A_CMD_RDATA + 16'd4, 32'(h3_hash(hash_table_e'(table_id), 1'b1, key)),
                   "hash of way 1");
      end
    end

    // CompID write, answered here; the reports check the strings
    for (int s = 0; s < SESSIONS; s++) begin
      if ($urandom_range(2) == 0 || s == 0) begin
        logic [CMD_DATA_W-1:0] data;
        string sender;
        string target;
        sender = random_chars($urandom_range(16));
        target = random_chars((s == 0) ? 16 : $urandom_range(16));
        data = '0;
        data[0+:128] = 128'(left_aligned(sender));
        data[128+:128] = 128'(left_aligned(target));
        sent_before = broadcasts;
        run_command(CMD_COMP_ID_WRITE, 16'(s), data, result);
        check(broadcasts == sent_before, "CompID write broadcast");
        check(result[2:1] == CST_OK, "CompID write not answered OK");
        sender_of[s] = sender;
        target_of[s] = target;
      end
    end
    run_command(CMD_COMP_ID_WRITE, 16'(SESSIONS), '1, result);
    check(result[2:1] == CST_REFUSED, "CompID write out of range not refused");

    // A CMD write without its low byte starts nothing
    sent_before = broadcasts;
    axi_write(A_CMD, 32'(CMD_INSTR_READ), 4'b1110, 0, resp);
    check(resp == OKAY, "CMD write without byte 0 not answered OKAY");
    wait_cycles(20);
    axi_read(A_CMD_RESULT, word);
    check(!word[0] && broadcasts == sent_before, "CMD write without byte 0 started a command");

    // NOP and unknown codes are answered here
    sent_before = broadcasts;
    run_command(CMD_NOP, 0, '0, result);
    check(result[2:1] == CST_OK, "NOP not answered OK");
    run_command(cmd_e'(5'd25), 0, '0, result);
    check(result[2:1] == CST_REFUSED, "unknown command not refused");
    check(broadcasts == sent_before, "NOP or unknown command broadcast");
  endtask

  task automatic test_counters();
    logic [31:0] low;
    logic [31:0] high;
    check_counters("after reset");
    count_drive = 1'b1;
    wait_cycles(3000);
    count_drive = 1'b0;
    @(posedge clk);
    cnt_inc <= '0;
    discard_bytes <= '0;
    check_counters("after random events");

    // A low-then-high read pair stays consistent while the high word moves.
    // The counter is preset near 2^32 so that the carry happens between them.
    @(negedge clk);
    force dut.u_counters.count_r[CNT_C_BAD_BEATS] = 48'h0000_FFFF_FFF0;
    @(negedge clk);
    release dut.u_counters.count_r[CNT_C_BAD_BEATS];
    count_model[CNT_C_BAD_BEATS] = 48'h0000_FFFF_FFF0;
    axi_read(A_COUNTER + 16'(8 * CNT_C_BAD_BEATS), low);
    for (int i = 0; i < 40; i++) begin
      cnt_inc[CNT_C_BAD_BEATS] <= 1'b1;
      @(posedge clk);
    end
    cnt_inc <= '0;
    wait_cycles(4);
    axi_read(A_COUNTER + 16'(8 * CNT_C_BAD_BEATS + 4), high);
    check(low == 32'hFFFF_FFF0 && high == 32'd0, $sformatf("latched pair %04h_%08h", high, low));
    axi_read(A_COUNTER + 16'(8 * CNT_C_BAD_BEATS), low);
    axi_read(A_COUNTER + 16'(8 * CNT_C_BAD_BEATS + 4), high);
    check({high[15:0], low} == 48'(count_model[CNT_C_BAD_BEATS]), $sformatf(
          "pair after the carry %04h_%08h, expected %012h", high, low, count_model[CNT_C_BAD_BEATS]
          ));
    check(high == 32'd1, "high word did not carry");
  endtask

  task automatic test_rejects(input int count, input int stall);
    merged_stall_percent = stall;
    for (int i = 0; i < count; i++) begin
      queue_reject(random_reject());
      if ($urandom_range(3) == 0) wait_cycles($urandom_range(30));
    end
    wait_drained("rejects");
    merged_stall_percent = 0;
  endtask

  // Back-to-back reports on a free output: beats sent over cycles taken
  task automatic test_reject_rate(input int count);
    longint unsigned start;
    longint unsigned beats;
    longint unsigned bytes;
    for (int i = 0; i < count; i++) begin
      reject_t r;
      r = random_reject();
      queue_reject(r);
      bytes += expect_reject[$].data.size();
    end
    beats = 0;
    start = cycle;
    while (expect_reject.size() != 0 && cycle < start + 100_000) begin
      @(posedge clk);
      if (merged_valid && merged_ready) beats++;
    end
    note($sformatf(
         "reject reports: %0d reports, %0d bytes, %0d beats in %0d cycles",
         count,
         bytes,
         beats,
         cycle - start
         ));
    check(beats * 100 >= (cycle - start) * 80, "reject reports use less than 80% of client out");
    wait_drained("reject rate");
  endtask

  // Longest and shortest fields, and each kind with every reason
  task automatic test_reject_edges();
    reject_t r;
    for (int kind = 0; kind < 3; kind++) begin
      for (int reason = 1; reason < REASONS; reason++) begin
        r = random_reject();
        r.kind = reject_kind_e'(kind);
        r.reason = reason_e'(reason);
        r.ref_msg_type = (kind == 1) ? 16'h47 : 16'h44;
        queue_reject(r);
      end
    end
    r = '0;
    r.kind = REJ_BUSINESS_REJ;
    r.reason = RSN_UNSUPPORTED_MSG;
    r.ref_msg_type = 16'h5A;
    r.session = 1;
    queue_reject(r);
    r.kind   = REJ_EXEC_REPORT;
    r.reason = RSN_MALFORMED;
    queue_reject(r);
    r.kind = REJ_CANCEL_REJ;
    queue_reject(r);
    r = '0;
    r.kind = REJ_EXEC_REPORT;
    r.reason = RSN_GROSS_NOTIONAL;
    r.session = 0;
    r.cl_ord_id = left_aligned(random_chars(20));
    r.symbol = (8 * SYMBOL_CHARS)'(left_aligned(random_chars(16)));
    r.side = 8'h32;
    queue_reject(r);
    wait_drained("reject edges");
  endtask

  // Sources of client out at once, with backpressure
  task automatic test_merger(input int messages);
    merged_stall_percent = 40;
    fork
      for (int i = 0; i < messages; i++) begin
        expected_t e;
        e.data = random_message($urandom_range(40, 400));
        e.session = SESSION_W'($urandom_range(SESSIONS - 1));
        e.renumber = 1'b1;
        e.check_marks = 1'b1;
        e.marks = marks_of(e.data);
        expect_egress.push_back(e);
        send_egress(e.data, e.session);
      end
      for (int i = 0; i < messages; i++) begin
        queue_reject(random_reject());
      end
      for (int i = 0; i < messages / 2; i++) begin
        expected_t e;
        e.data = random_message($urandom_range(40, 400));
        e.session = SESSION_W'($urandom_range(SESSIONS - 1));
        e.renumber = 1'($urandom_range(1));
        e.check_marks = e.renumber;
        e.marks = marks_of(e.data);
        expect_host_c.push_back(e);
        model_host_sent++;
        send_host(e.data, 1'b0, e.session, e.renumber, 1'b0);
      end
    join
    wait_drained("merger");
    merged_stall_percent = 0;
  endtask

  // Host transmit queue, with every drop rule
  task automatic test_host_tx(input int messages);
    host_x_stall_percent = 30;
    merged_stall_percent = 20;
    for (int i = 0; i < messages; i++) begin
      expected_t e;
      bytes_t data;
      logic exchange;
      logic renumber;
      logic [SESSION_W-1:0] session;
      bit drop;
      bit bad_keep;
      int variant;
      variant = $urandom_range(9);
      data = random_message((variant == 0) ? $urandom_range(900, 1100) : $urandom_range(20, 300));
      exchange = 1'($urandom_range(1));
      renumber = 1'($urandom_range(1));
      session = SESSION_W'($urandom_range(SESSIONS - 1));
      bad_keep = 1'b0;
      drop = (data.size() > MAX_MSG_BYTES);
      case (variant)
        1: begin
          // No 34: a renumbered message is dropped
          int at;
          at = find(data, "|34=", 0);
          data[at+1] = "7";
          drop = drop || renumber;
        end
        2: begin
          // The session must exist
          if (SESSIONS < 64) begin
            session = SESSION_W'($urandom_range(SESSIONS, 63));
            drop = 1'b1;
          end
        end
        3: begin
          bad_keep = 1'b1;
          drop = 1'b1;
        end
        5: begin
          // The received BodyLength is carried even when it is wrong
          data = frame_with_body_length(data, body_length_of(data) + 3);
        end
        6: begin
          // A BodyLength of five digits, or not all digits, counts as missing
          data = ($urandom_range(1) == 0) ? frame_with_body_length(
              data, 10000 + $urandom_range(999)) : replace_body_length(data, "1x3");
          drop = drop || renumber;
        end
        4: begin
          // Exactly the largest message
          data = frame_to_length(MAX_MSG_BYTES + $urandom_range(1));
          drop = (data.size() > MAX_MSG_BYTES);
        end
        default: ;
      endcase
      if (drop) begin
        model_host_dropped++;
      end else begin
        e.data = data;
        e.session = session;
        e.renumber = renumber;
        e.check_marks = renumber;
        e.marks = marks_of(data);
        if (exchange) expect_host_x.push_back(e);
        else expect_host_c.push_back(e);
        model_host_sent++;
      end
      send_host(data, exchange, session, renumber, bad_keep);
    end
    wait_drained("host transmit");
    host_x_stall_percent = 0;
    merged_stall_percent = 0;
  endtask

  // Exchange out stopped: the queue fills, pushes back, and loses nothing
  task automatic test_host_tx_full();
    int held;
    host_x_stall_percent = 100;
    for (int i = 0; i < 6; i++) begin
      expected_t e;
      e.data = frame_to_length(1000 + i);
      e.session = SESSION_W'(i);
      e.renumber = 1'b1;
      e.check_marks = 1'b1;
      e.marks = marks_of(e.data);
      expect_host_x.push_back(e);
      model_host_sent++;
      send_host(e.data, 1'b1, e.session, e.renumber, 1'b0);
    end
    held = 0;
    for (int i = 0; i < 2000; i++) begin
      @(posedge clk);
      if (s_host_tvalid && !s_host_tready) held++;
    end
    check(held > 1000, $sformatf(
          "host queue took more than it holds (%0d cycles of push-back)", held));
    check(expect_host_x.size() == 6, "host message left while exchange out was stopped");
    host_x_stall_percent = 0;
    wait_drained("host queue full");
  endtask

  // ---------------------------------------------------------------------------
  // Admin queue: both inputs, whole messages, header bits 42:32 the length.
  // A message must be stored when it fits beside the beats not yet read
  // out, and may be dropped only when it does not fit; the queue may have
  // moved up to four beats into its output stage.

  localparam int unsigned ADMIN_SLACK = 4;

  bit admin_stall;
  bytes_t admin_partial;
  bytes_t admin_taken[$];
  bit admin_taken_dropped[$];
  bytes_t admin_pending_message[2][$];
  bit admin_inside[2];
  int admin_occupancy;

  task automatic send_admin(input int which, input bytes_t message, input logic [7:0] cause);
    admin_pending_message[which].push_back(message);
    queue_admin(which, message, cause);
    while (admin_beats[which].size() != 0) @(posedge clk);
  endtask

  // Queues the beats of one admin message without waiting for them
  task automatic queue_admin(input int which, input bytes_t message, input logic [7:0] cause);
    int beats;
    axis_beat_t beat;
    beats = (message.size() + 7) / 8;
    beat.data = 64'(cause) | (64'(which) << 8) | (64'($urandom_range(SESSIONS - 1)) << 16) |
        (64'(message.size()) << 32);
    beat.keep = 8'hFF;
    beat.last = 1'b0;
    admin_beats[which].push_back(beat);
    for (int b = 0; b < beats; b++) begin
      beat.data = '0;
      beat.keep = '0;
      for (int j = 0; j < KEEP_W; j++) begin
        if (8 * b + j < message.size()) begin
          beat.data[8*j+:8] = message[8*b+j];
          beat.keep[j] = 1'b1;
        end
      end
      beat.last = (b == beats - 1);
      admin_beats[which].push_back(beat);
    end
  endtask

  function automatic bytes_t admin_image(input logic [DATA_W-1:0] header, input bytes_t message);
    bytes_t out;
    for (int j = 0; j < KEEP_W; j++) out.push_back(header[8*j+:8]);
    return {out, message};
  endfunction

  // Output side
  initial begin
    admin_stall = 1'b0;
    m_admin_tready = 1'b0;
    admin_occupancy = 0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        admin_partial = {};
        admin_occupancy = 0;
        admin_taken = {};
        admin_taken_dropped = {};
        admin_inside = '{0, 0};
        admin_pending_message[0] = {};
        admin_pending_message[1] = {};
      end else begin
        if (m_admin_tvalid && m_admin_tready) begin
          admin_occupancy--;
          for (int j = 0; j < KEEP_W; j++)
          if (m_admin_tkeep[j]) admin_partial.push_back(m_admin_tdata[8*j+:8]);
          if (m_admin_tlast) begin
            while (admin_taken.size() != 0 && admin_taken_dropped[0]) begin
              void'(admin_taken.pop_front());
              void'(admin_taken_dropped.pop_front());
            end
            check(admin_taken.size() != 0 && admin_taken[0] == admin_partial, $sformatf(
                  "admin queue: unexpected message of %0d bytes", admin_partial.size()));
            if (admin_taken.size() != 0) begin
              void'(admin_taken.pop_front());
              void'(admin_taken_dropped.pop_front());
            end
            admin_partial = {};
          end
        end

        // Input side: headers in the order taken, and the room rule
        for (int which = 0; which < 2; which++) begin
          if (admin_valid[which] && admin_ready[which]) begin
            if (!admin_inside[which]) begin
              bytes_t message;
              int need;
              bit dropped;
              message = admin_pending_message[which].pop_front();
              check(int'(admin_data[which][32+:MSG_LEN_W]) == message.size(),
                    "admin test: header length");
              need = 1 + (message.size() + 7) / 8;
              dropped = !dut.u_admin.fits;
              if (dropped) begin
                check(need + admin_occupancy > ADMIN_BEATS, $sformatf(
                      "admin message of %0d beats dropped with %0d of %0d beats held",
                      need,
                      admin_occupancy,
                      ADMIN_BEATS
                      ));
                model_admin_dropped++;
              end else begin
                check(need + admin_occupancy <= ADMIN_BEATS + ADMIN_SLACK, $sformatf(
                      "admin message of %0d beats stored with %0d of %0d beats held",
                      need,
                      admin_occupancy,
                      ADMIN_BEATS
                      ));
                admin_occupancy += need;
              end
              admin_taken.push_back(admin_image(admin_data[which], message));
              admin_taken_dropped.push_back(dropped);
            end
            admin_inside[which] = !admin_last[which];
          end
          watch(!(admin_ready[0] && admin_ready[1]), "admin queue ready on both inputs");
        end
      end
      m_admin_tready <= !admin_stall && ($urandom_range(3) != 0);
    end
  end

  // Every stored message has left; what remains was dropped
  task automatic admin_wait_drained();
    int guard;
    guard = 0;
    while (admin_taken_dropped.sum() with (int'(!item)) != 0 && guard < 100_000) begin
      @(posedge clk);
      guard++;
    end
    check(guard < 100_000, "admin queue did not drain");
    admin_taken = {};
    admin_taken_dropped = {};
  endtask

  function automatic int body_length_of(input bytes_t data);
    int start;
    int value;
    start = find(data, "|9=", 0) + 3;
    value = 0;
    for (int i = start; data[i] != 8'h01; i++) value = value * 10 + (data[i] - 8'h30);
    return value;
  endfunction

  // The same message with another value in 9; 10 is recomputed
  function automatic bytes_t replace_body_length(input bytes_t data, input string value);
    bytes_t out;
    int start;
    int stop;
    int mark_10;
    int unsigned sum;
    start = find(data, "|9=", 0) + 3;
    stop = find(data, "|", start);
    mark_10 = find(data, "|10=", 0) + 1;
    out = {data[0:start-1], bytes_of(value), data[stop:mark_10-1]};
    sum = 0;
    foreach (out[i]) sum += out[i];
    return {out, bytes_of($sformatf("10=%03d|", sum % 256))};
  endfunction

  function automatic bytes_t frame_with_body_length(input bytes_t data, input int value);
    return replace_body_length(data, $sformatf("%0d", value));
  endfunction

  // A message of exactly the given length
  function automatic bytes_t frame_to_length(input int length);
    string  filler;
    bytes_t data;
    filler = "";
    do begin
      data   = frame({"35=A|34=1|58=", filler, "|"});
      filler = {filler, "X"};
    end while (data.size() < length);
    return data;
  endfunction

  task automatic test_admin();
    logic [31:0] word;
    int unsigned dropped_before;
    // Fill with the output stopped: four messages of 126 beats and one of 8
    // fill 512 beats, then one of 126 and one of 6 do not fit
    admin_stall = 1'b1;
    write_reg(A_CONTROL, 32'd1);
    dropped_before = model_admin_dropped;
    for (int i = 0; i < 4; i++) send_admin(i % 2, frame_to_length(1000), 8'd1);
    send_admin(0, frame_to_length(56), 8'd2);
    send_admin(1, frame_to_length(1000), 8'd3);
    send_admin(0, frame_to_length(40), 8'd3);
    wait_cycles(10);
    check(model_admin_dropped == dropped_before + 2,
          "admin fill: not exactly the last two messages dropped");
    check(
        admin_taken_dropped.size() == 7 && !admin_taken_dropped[4] && admin_taken_dropped[5] &&
          admin_taken_dropped[6],
        "admin fill: wrong messages dropped");
    check(irq, "interrupt low with messages queued and CONTROL[0] set");
    axi_read(A_STATUS, word);
    check(word[2], "STATUS[2] clear with messages queued");
    admin_stall = 1'b0;
    admin_wait_drained();
    wait_cycles(10);
    check(!irq, "interrupt high with the admin queue empty");
    axi_read(A_STATUS, word);
    check(!word[2], "STATUS[2] set with the admin queue empty");
    write_reg(A_CONTROL, 32'd0);

    // Both inputs at once with a stalling output
    fork
      for (int i = 0; i < 40; i++) send_admin(0, random_message($urandom_range(20, 600)), 8'd1);
      for (int i = 0; i < 40; i++) send_admin(1, random_message($urandom_range(20, 600)), 8'd2);
      repeat (20) begin
        admin_stall = 1'b1;
        wait_cycles($urandom_range(300));
        admin_stall = 1'b0;
        wait_cycles($urandom_range(150));
      end
    join
    admin_stall = 1'b0;
    admin_wait_drained();
    check(admin_occupancy == 0, "admin queue: beats left over");
  endtask

  // Reset with traffic in flight, then the first cycle after it
  task automatic test_reset_in_traffic();
    logic [31:0] word;
    merged_stall_percent = 50;
    host_x_stall_percent = 50;
    admin_stall = 1'b1;
    for (int i = 0; i < 6; i++) send_reject(random_reject());
    for (int i = 0; i < 3; i++) send_host(random_message(300), 1'(i % 2), 6'(i), 1'b1, 1'b0);
    for (int i = 0; i < 4; i++) begin
      admin_pending_message[i%2].push_back(random_message(200));
      queue_admin(i % 2, admin_pending_message[i%2][$], 8'd1);
    end
    wait_cycles(40);
    check(
        egress_beats.size() + host_beats.size() + admin_beats[0].size() + admin_beats[1].size() != 0
          || merged_valid || m_admin_tvalid,
        "reset test: no traffic in flight");

    // A write of CONTROL[0] and a read left unanswered, so that both
    // responses and the interrupt are on offer when the reset comes
    s_axil_awvalid <= 1'b1;
    s_axil_awaddr  <= A_CONTROL;
    s_axil_wvalid  <= 1'b1;
    s_axil_wdata   <= 32'd1;
    s_axil_wstrb   <= 4'hF;
    s_axil_arvalid <= 1'b1;
    s_axil_araddr  <= A_ID;
    fork
      begin
        do @(posedge clk); while (!s_axil_awready);
        s_axil_awvalid <= 1'b0;
      end
      begin
        do @(posedge clk); while (!s_axil_wready);
        s_axil_wvalid <= 1'b0;
      end
      begin
        do @(posedge clk); while (!s_axil_arready);
        s_axil_arvalid <= 1'b0;
      end
    join
    do @(posedge clk); while (!(s_axil_bvalid && s_axil_rvalid && irq));
    check(m_admin_tvalid, "reset test: admin queue idle before the reset");

    // First cycle of the reset: nothing offered and nothing taken
    rst_n <= 1'b0;
    idle_inputs();
    @(negedge clk);
    check(!m_admin_tvalid && !s_axil_bvalid && !s_axil_rvalid && !irq,
          "output valid in the first cycle of reset");
    check(!s_host_tready && admin_ready == 2'b00 && !s_axil_awready && !s_axil_wready &&
            !s_axil_arready, "input ready in the first cycle of reset");
    @(posedge clk);
    @(posedge clk);
    check(!merged_valid && !host_x_valid && !m_admin_tvalid, "outputs valid during reset");
    check(!s_host_tready && admin_ready == 2'b00, "streams ready during reset");
    admin_stall = 1'b0;
    host_x_stall_percent = 0;
    check(!s_axil_awready && !s_axil_arready, "register port ready during reset");
    reset_models();
    init_done <= 1'b0;
    s_axil_awvalid <= 1'b1;
    s_axil_awaddr <= A_CONTROL;
    s_axil_wvalid <= 1'b1;
    s_axil_wdata <= 32'd1;
    s_axil_wstrb <= 4'hF;
    rst_n <= 1'b1;
    @(posedge clk);
    check(s_axil_awready && s_axil_wready, "write not taken in the first cycle after reset");
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
    s_axil_bready  <= 1'b1;
    do @(posedge clk); while (!s_axil_bvalid);
    s_axil_bready <= 1'b0;
    expect_reg(A_CONTROL, 32'd1, "CONTROL written in the first cycle after reset");
    check(!s_host_tready && admin_ready == 2'b00, "streams ready before init done");
    check(!merged_valid, "client out valid after reset");
    merged_stall_percent = 0;
    init_done <= 1'b1;
    wait_cycles(2);
    check_counters("after a reset in traffic");
    write_reg(A_CONTROL, 32'd0);
  endtask

  // ---------------------------------------------------------------------------
  // Client-out copy fork

  typedef struct packed {
    logic [DATA_W-1:0]    data;
    logic [KEEP_W-1:0]    keep;
    logic                 last;
    logic [SESSION_W-1:0] user;
  } copy_beat_t;

  logic copy_src_valid;
  logic copy_src_ready;
  copy_beat_t copy_src;
  logic fork_client_valid;
  logic fork_client_ready;
  copy_beat_t fork_client;
  logic fork_copy_valid;
  logic fork_copy_ready;
  copy_beat_t fork_copy;
  int copy_client_ready_percent;
  int copy_copy_ready_percent;
  copy_beat_t copy_sent[$];
  copy_beat_t copy_expected[$];
  copy_beat_t copy_seen_client[$];
  copy_beat_t copy_seen_copy[$];
  int copy_client_ready_percent_list[4] = '{100, 50, 20, 90};
  int copy_copy_ready_percent_list[4] = '{50, 100, 70, 15};

  alb_host_copy u_copy (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_enable       (copy_enable),
      .s_tvalid       (copy_src_valid),
      .s_tready       (copy_src_ready),
      .s_tdata        (copy_src.data),
      .s_tkeep        (copy_src.keep),
      .s_tlast        (copy_src.last),
      .s_tuser        (copy_src.user),
      .m_client_tvalid(fork_client_valid),
      .m_client_tready(fork_client_ready),
      .m_client_tdata (fork_client.data),
      .m_client_tkeep (fork_client.keep),
      .m_client_tlast (fork_client.last),
      .m_client_tuser (fork_client.user),
      .m_copy_tvalid  (fork_copy_valid),
      .m_copy_tready  (fork_copy_ready),
      .m_copy_tdata   (fork_copy.data),
      .m_copy_tkeep   (fork_copy.keep),
      .m_copy_tlast   (fork_copy.last),
      .m_copy_tuser   (fork_copy.user)
  );

  // The fork's outputs are combinational, so its stimulus changes on the
  // falling edge and its handshakes are sampled before the rising edge, to
  // avoid a race with the fork's own registers.
  localparam realtime COPY_SAMPLE = 0.6ns;

  // Sinks with their own random ready
  initial begin
    fork_client_ready = 1'b0;
    fork_copy_ready = 1'b0;
    copy_client_ready_percent = 100;
    copy_copy_ready_percent = 100;
    forever begin
      @(negedge clk);
      fork_client_ready = $urandom_range(99) < copy_client_ready_percent;
      fork_copy_ready = $urandom_range(99) < copy_copy_ready_percent;
    end
  end

  // Copy enable as the host last wrote it, from the cycle its write is answered
  bit copy_write_pending = 1'b0;
  bit copy_write_value;
  bit copy_model_enable = 1'b1;
  bit copy_model_in_message = 1'b0;
  bit copy_model_on = 1'b1;
  bit copy_beat_recorded = 1'b0;
  bit copy_host_partial = 1'b0;
  bit copy_host_stopped = 1'b0;
  int copy_skipped = 0;
  int copy_switches_in_message = 0;

  // Each port is a plain AXI4-Stream master: a beat is taken on valid and ready
  copy_beat_t fork_client_held;
  copy_beat_t fork_copy_held;
  bit fork_client_waiting;
  bit fork_copy_waiting;
  initial begin
    fork_client_waiting = 1'b0;
    fork_copy_waiting = 1'b0;
    forever begin
      @(negedge clk);
      #(COPY_SAMPLE);
      if (!rst_n) begin
        copy_model_enable = 1'b1;
        copy_model_in_message = 1'b0;
        copy_beat_recorded = 1'b0;
        copy_host_partial = 1'b0;
      end else begin
        // Whether each beat is copied, decided at the first beat of its message
        if (copy_write_pending && s_axil_bvalid) begin
          if (copy_model_in_message && copy_write_value != copy_model_on)
            copy_switches_in_message++;
          copy_model_enable = copy_write_value;
        end
        if (copy_src_valid && !copy_beat_recorded) begin
          if (!copy_model_in_message) copy_model_on = copy_model_enable;
          copy_model_in_message = 1'b1;
          copy_beat_recorded = 1'b1;
          if (copy_model_on) copy_expected.push_back(copy_src);
          else copy_skipped++;
        end

        if (fork_client_waiting)
          watch(fork_client_valid && fork_client == fork_client_held,
                "copy fork: client-out beat dropped or changed before it was taken");
        if (fork_copy_waiting)
          watch(fork_copy_valid && fork_copy == fork_copy_held,
                "copy fork: copy beat dropped or changed before it was taken");
        if (copy_host_stopped)
          watch(!fork_copy_valid, "copy fork: copy offered a beat after the host stopped reading");
        if (copy_src_valid && !copy_model_on && fork_client_valid && fork_client_ready)
          watch(copy_src_ready, "copy fork: client out waited for the copy while it was off");

        if (fork_client_valid && fork_client_ready) copy_seen_client.push_back(fork_client);
        if (fork_copy_valid && fork_copy_ready) begin
          copy_seen_copy.push_back(fork_copy);
          copy_host_partial = !fork_copy.last;
        end
        watch(copy_seen_client.size() <= copy_seen_copy.size() + copy_skipped + 1,
              "copy fork: client out ran more than one beat ahead of the copy");
        watch(copy_seen_copy.size() + copy_skipped <= copy_seen_client.size() + 1,
              "copy fork: copy ran more than one beat ahead of client out");
        fork_client_waiting = fork_client_valid && !fork_client_ready;
        fork_client_held = fork_client;
        fork_copy_waiting = fork_copy_valid && !fork_copy_ready;
        fork_copy_held = fork_copy;

        if (copy_src_valid && copy_src_ready) begin
          copy_beat_recorded = 1'b0;
          if (copy_src.last) copy_model_in_message = 1'b0;
        end
      end
    end
  end

  // Source that holds every beat until it is taken
  task automatic send_copy_beats(input int count, input int gap_percent);
    for (int i = 0; i < count; i++) begin
      copy_beat_t beat;
      int length;
      bit taken;
      @(negedge clk);
      while ($urandom_range(99) < gap_percent) begin
        copy_src_valid = 1'b0;
        @(negedge clk);
      end
      beat.data = {$urandom, $urandom};
      beat.last = ($urandom_range(3) == 0) || (i == count - 1);
      length = beat.last ? $urandom_range(1, KEEP_W) : KEEP_W;
      beat.keep = KEEP_W'((1 << length) - 1);
      beat.user = SESSION_W'($urandom_range(SESSIONS - 1));
      copy_src_valid = 1'b1;
      copy_src = beat;
      copy_sent.push_back(beat);
      #(COPY_SAMPLE);
      taken = copy_src_ready;
      while (!taken) begin
        @(negedge clk);
        #(COPY_SAMPLE);
        taken = copy_src_ready;
      end
    end
    @(negedge clk);
    copy_src_valid = 1'b0;
  endtask

  task automatic copy_wait_drained(input string what);
    int guard;
    guard = 0;
    while ((copy_seen_client.size() < copy_sent.size() ||
            copy_seen_copy.size() < copy_expected.size()) && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    check(copy_seen_client.size() == copy_sent.size(), $sformatf(
          "copy fork %s: client out took %0d of %0d beats", what, copy_seen_client.size(),
          copy_sent.size()));
    check(copy_expected.size() + copy_skipped == copy_sent.size(), $sformatf(
          "copy fork %s: %0d beats copied and %0d not, of %0d sent", what, copy_expected.size(),
          copy_skipped, copy_sent.size()));
    check(copy_seen_copy.size() == copy_expected.size(), $sformatf(
          "copy fork %s: copy took %0d of %0d beats", what, copy_seen_copy.size(),
          copy_expected.size()));
    for (int i = 0; i < copy_sent.size() && i < copy_seen_client.size(); i++)
      watch(copy_seen_client[i] == copy_sent[i], $sformatf(
            "copy fork %s: client-out beat %0d differs", what, i));
    for (int i = 0; i < copy_expected.size() && i < copy_seen_copy.size(); i++)
      watch(copy_seen_copy[i] == copy_expected[i], $sformatf(
            "copy fork %s: copy beat %0d differs", what, i));
    copy_sent.delete();
    copy_expected.delete();
    copy_seen_client.delete();
    copy_seen_copy.delete();
    copy_skipped = 0;
  endtask

  task automatic set_copy_enable(input bit enable);
    copy_write_value   = enable;
    copy_write_pending = 1'b1;
    write_reg(A_CONTROL, {30'd0, enable, 1'b0});
    copy_write_pending = 1'b0;
  endtask

  task automatic test_copy_fork();
    set_copy_enable(1'b1);

    // Both ready: every beat leaves on both ports in the cycle it is offered
    copy_client_ready_percent = 100;
    copy_copy_ready_percent = 100;
    wait_cycles(2);
    for (int i = 0; i < 40; i++) begin
      copy_beat_t beat;
      beat = '{data: {$urandom, $urandom}, keep: 8'hFF, last: (i % 5 == 4), user: 6'(i % 7)};
      @(negedge clk);
      copy_src_valid = 1'b1;
      copy_src = beat;
      copy_sent.push_back(beat);
      #(COPY_SAMPLE);
      check(copy_src_ready && fork_client_valid && fork_copy_valid, $sformatf(
            "copy fork: beat %0d not taken by both ports in one cycle with both ready", i));
    end
    @(negedge clk);
    copy_src_valid = 1'b0;
    copy_wait_drained("with both ready");

    // Independent random readies on the two ports
    foreach (copy_client_ready_percent_list[k]) begin
      copy_client_ready_percent = copy_client_ready_percent_list[k];
      copy_copy_ready_percent = copy_copy_ready_percent_list[k];
      send_copy_beats(300, 30);
      copy_wait_drained($sformatf("with ready %0d%% and %0d%%", copy_client_ready_percent,
                                  copy_copy_ready_percent));
    end

    // A host that never reads the copy stalls client out after one beat
    copy_client_ready_percent = 100;
    copy_copy_ready_percent = 0;
    wait_cycles(2);
    fork
      send_copy_beats(5, 0);
    join_none
    wait_cycles(100);
    check(copy_seen_client.size() == 1 && copy_seen_copy.size() == 0, $sformatf(
          "copy fork: copy never read, client out took %0d beats, copy %0d",
          copy_seen_client.size(), copy_seen_copy.size()));
    copy_copy_ready_percent = 100;
    wait fork;
    copy_wait_drained("after a stalled copy");
  endtask

  // The host reads on until it holds no partial message and nothing is offered,
  // then stops reading. Sampled just after the fork monitor, so that its lists
  // hold this cycle's beats.
  task automatic copy_host_stop();
    do begin
      @(negedge clk);
      #(COPY_SAMPLE + 0.1ns);
    end while (fork_copy_valid || copy_host_partial);
    copy_copy_ready_percent = 0;
    copy_host_stopped = 1'b1;
  endtask

  // Copy switched off and on under client-out traffic, with the host either
  // reading on or stopping while it is off
  task automatic test_copy_enable(input int rounds);
    bit source_done;
    int client_before;
    int skipped_total;
    set_copy_enable(1'b1);
    copy_switches_in_message = 0;
    copy_client_ready_percent = 70;
    copy_copy_ready_percent = 60;
    source_done = 1'b0;
    skipped_total = 0;
    fork
      begin
        send_copy_beats(120 * rounds, 20);
        source_done = 1'b1;
      end
      begin
        for (int round = 0; round < rounds && !source_done; round++) begin
          wait_cycles($urandom_range(5, 40));
          set_copy_enable(1'b0);
          if (round % 2 == 0) begin
            wait_cycles($urandom_range(8));
          end else begin
            copy_host_stop();
            client_before = copy_seen_client.size();
            wait_cycles(150);
            check(source_done || copy_seen_client.size() > client_before + 20, $sformatf(
                  "copy off: client out took %0d beats in 150 cycles with the copy not read",
                  copy_seen_client.size() - client_before));
            copy_host_stopped = 1'b0;
            copy_copy_ready_percent = 60;
          end
          set_copy_enable(1'b1);
        end
        check(!source_done, "copy enable: traffic ended before the last switch");
      end
    join
    skipped_total = copy_skipped;
    copy_wait_drained("with the copy switched");
    check(skipped_total > 0, "copy enable: no beat was left out of the copy");
    check(copy_switches_in_message > 0, "copy enable: no switch landed inside a message");
    copy_copy_ready_percent = 100;
    copy_client_ready_percent = 100;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence

  initial begin
    session_stopped = '0;
    rst_n = 1'b0;
    init_done = 1'b0;
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    s_axil_bready = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_rready = 1'b0;
    s_host_tvalid = 1'b0;
    admin_valid = '0;
    egress_valid = 1'b0;
    rej_valid = 1'b0;
    rej = '0;
    egress = '0;
    admin_data = '0;
    admin_keep = '0;
    admin_last = '0;
    s_host_tdata = '0;
    s_host_tkeep = '0;
    s_host_tlast = 1'b0;
    copy_src_valid = 1'b0;
    copy_src = '0;

    note("test_first_cycle()");
    test_first_cycle();
    note("test_registers()");
    test_registers();
    note("test_release_flush()");
    test_release_flush();
    note("test_mailbox()");
    test_mailbox();
    note("test_counters()");
    test_counters();
    note("set_report_settings()");
    set_report_settings();
    note("test_reject_edges()");
    test_reject_edges();
    note("test_rejects(150, 0)");
    test_rejects(150, 0);
    note("test_rejects(150, 60)");
    test_rejects(150, 60);
    note("test_reject_rate(200)");
    test_reject_rate(200);
    note("test_merger(60)");
    test_merger(60);
    note("test_host_tx(80)");
    test_host_tx(80);
    note("test_host_tx_full()");
    test_host_tx_full();
    note("test_admin()");
    test_admin();
    note("counters after traffic");
    check_counters("after traffic");
    note("test_reset_in_traffic()");
    test_reset_in_traffic();
    note("test_rejects(20, 30)");
    test_rejects(20, 30);
    note("test_copy_fork()");
    test_copy_fork();
    note("test_copy_enable(20)");
    test_copy_enable(20);
    note("counters at the end");
    check_counters("at the end");

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Guard against a hang
  initial begin
    #2ms;
    $error(
        "testbench timed out: admin taken %0d pending %0d/%0d occupancy %0d, queues %0d %0d %0d %0d",
        admin_taken.size(), admin_pending_message[0].size(), admin_pending_message[1].size(),
        admin_occupancy, expect_reject.size(), expect_egress.size(), expect_host_c.size(),
        expect_host_x.size());
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
