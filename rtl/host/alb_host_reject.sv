// Reject queue and report preparation. Records from the risk engine wait in
// a 16-entry RAM. We take one at a time, look up the session's CompIDs, turn
// every number into decimal text and work out the BodyLength and the edit
// marks, so the report is ready before the previous one has left. The
// RefSeqNum conversion takes eight cycles, four bits a cycle.
module alb_host_reject
  import alb_ptr_pkg::*;
  import alb_host_pkg::*;
#(
    parameter int unsigned SESSIONS = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic    i_rej_valid,
    input reject_t i_rej,
    input logic    i_credit_return,

    input logic [REASONS-1:0][7:0] i_reject_code,
    input logic [8*TIME_CHARS-1:0] i_sending_time,

    input logic                        i_comp_id_we,
    input logic [       SESSION_W-1:0] i_comp_id_session,
    input logic [16*COMP_ID_CHARS-1:0] i_comp_id,

    output logic    o_report_valid,
    input  logic    i_report_take,
    output report_t o_report
);

  localparam int unsigned QUEUE_PTR_W = $clog2(REJECT_CREDITS) + 1;
  localparam int unsigned SESSION_ADDR_W = (SESSIONS > 1) ? $clog2(SESSIONS) : 1;
  localparam int unsigned SEQ_BITS = 32;
  localparam int unsigned CONVERT_STEPS_PER_CYCLE = 4;
  localparam int unsigned CONVERT_CYCLES = SEQ_BITS / CONVERT_STEPS_PER_CYCLE;
  localparam logic [8*PIECE_BYTES-1:0] DEFAULT_SENDER = fix_text("GATE", 4);
  localparam logic [8*PIECE_BYTES-1:0] DEFAULT_TARGET = fix_text("CLIENT", 6);
  localparam int unsigned BODY_W = 10;

  // A queued record keeps only what its report kind sends: ClOrdID or
  // RefSeqNum in the first string, Symbol or OrigClOrdID in the second
  typedef struct packed {
    logic [SESSION_W-1:0] session;
    reject_kind_e kind;
    reason_e reason;
    logic [15:0] ref_msg_type;
    logic [7:0] side;
    logic [8*CLORDID_CHARS-1:0] first;
    logic [8*CLORDID_CHARS-1:0] second;
  } slot_t;

  function automatic slot_t slot_of(input reject_t rej);
    slot_of.session = rej.session;
    slot_of.kind = rej.kind;
    slot_of.reason = rej.reason;
    slot_of.ref_msg_type = rej.ref_msg_type;
    slot_of.side = rej.side;
    case (rej.kind)
      REJ_EXEC_REPORT: begin
        slot_of.first  = rej.cl_ord_id;
        slot_of.second = (8 * CLORDID_CHARS)'(rej.symbol);
      end
      REJ_CANCEL_REJ: begin
        slot_of.first  = rej.cl_ord_id;
        slot_of.second = rej.orig_cl_ord_id;
      end
      default: begin
        slot_of.first  = (8 * CLORDID_CHARS)'(rej.ref_seq);
        slot_of.second = '0;
      end
    endcase
  endfunction

  function automatic reject_t record_of(input slot_t slot);
    record_of.session = slot.session;
    record_of.kind = slot.kind;
    record_of.reason = slot.reason;
    record_of.ref_msg_type = slot.ref_msg_type;
    record_of.side = slot.side;
    record_of.cl_ord_id = slot.first;
    record_of.orig_cl_ord_id = slot.second;
    record_of.symbol = slot.second[8*SYMBOL_CHARS-1:0];
    record_of.ref_seq = slot.first[SEQ_W-1:0];
  endfunction

  typedef enum logic [2:0] {
    PR_IDLE,
    PR_RECORD,
    PR_STRINGS,
    PR_CONVERT,
    PR_BODY,
    PR_DIGITS
  } prepare_state_e;

  // Queue
  logic [QUEUE_PTR_W-1:0] wr_ptr_r;
  logic [QUEUE_PTR_W-1:0] rd_ptr_r;
  logic [QUEUE_PTR_W-1:0] queued;
  logic queue_read;
  slot_t queue_slot;
  reject_t queue_head;
  logic [QUEUE_PTR_W:0] outstanding_r;

  // CompIDs
  logic [SESSIONS-1:0] comp_id_written_r;
  logic [16*COMP_ID_CHARS-1:0] comp_id_rdata;

  // Preparation
  prepare_state_e state_r;
  reject_t rec_r;
  report_t report_r;
  logic report_valid_r;
  logic [4*SEQ_DIGITS+SEQ_BITS-1:0] convert_r;
  logic [$clog2(CONVERT_CYCLES+1)-1:0] convert_count_r;
  logic [4*EXEC_ID_DIGITS-1:0] exec_id_r;
  logic [4*EXEC_ID_DIGITS-1:0] exec_id_next;
  logic [BODY_W-1:0] body_r;
  logic [BODY_W-1:0] body_sum;
  decimal_text_t exec_id_text;
  decimal_text_t code_text;
  decimal_text_t ref_seq_text;
  decimal_text_t body_text;
  logic [1:0] body_digits;
  logic [15:0][4:0] part_len;
  reason_text_t text;
  logic unused_bits;
  logic [MSG_LEN_W-1:0] msg_len;

  // Queue
  assign queued = wr_ptr_r - rd_ptr_r;
  assign queue_read = (state_r == PR_IDLE) && !report_valid_r && (queued != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      outstanding_r <= '0;
    end else begin
      if (i_rej_valid) wr_ptr_r <= wr_ptr_r + 1'b1;
      if (queue_read) rd_ptr_r <= rd_ptr_r + 1'b1;
      outstanding_r <= outstanding_r + (QUEUE_PTR_W + 1)'(i_rej_valid) -
          (QUEUE_PTR_W + 1)'(i_credit_return);
    end
  end

  alb_ram_1r1w #(
      .DEPTH(REJECT_CREDITS),
      .WIDTH($bits(slot_t))
  ) u_queue (
      .i_clk  (i_clk),
      .i_re   (queue_read),
      .i_raddr(rd_ptr_r[QUEUE_PTR_W-2:0]),
      .o_rdata(queue_slot),
      .i_we   (i_rej_valid),
      .i_waddr(wr_ptr_r[QUEUE_PTR_W-2:0]),
      .i_wdata(slot_of(i_rej))
  );

  assign queue_head = record_of(queue_slot);

  // CompIDs, GATE and CLIENT until the host writes them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      comp_id_written_r <= '0;
    end else if (i_comp_id_we) begin
      comp_id_written_r[i_comp_id_session[SESSION_ADDR_W-1:0]] <= 1'b1;
    end
  end

  alb_ram_1r1w #(
      .DEPTH(SESSIONS),
      .WIDTH(16 * COMP_ID_CHARS)
  ) u_comp_id (
      .i_clk  (i_clk),
      .i_re   (state_r == PR_RECORD),
      .i_raddr(queue_head.session[SESSION_ADDR_W-1:0]),
      .o_rdata(comp_id_rdata),
      .i_we   (i_comp_id_we),
      .i_waddr(i_comp_id_session[SESSION_ADDR_W-1:0]),
      .i_wdata(i_comp_id)
  );

  assign text = reason_text(report_r.reason);
  assign unused_bits = ^{text.chars, rec_r.ref_seq, body_text.length, ref_seq_text.chars[8*EXEC_ID_DIGITS-1:8*SEQ_DIGITS],
                         code_text.chars[8*EXEC_ID_DIGITS-1:24], code_text.length[4:2],
                         ref_seq_text.length[4], body_text.chars[8*EXEC_ID_DIGITS-1:24], i_comp_id_session};

  // Decimal texts
  assign exec_id_next = bcd_increment(exec_id_r);
  assign exec_id_text = decimal_text(exec_id_r);
  assign code_text = decimal_text(
      (4 * EXEC_ID_DIGITS)'(bcd_of_byte(
          (32'(rec_r.reason) < REASONS) ? i_reject_code[rec_r.reason] : 8'd0))
  );
  assign ref_seq_text = decimal_text((4 * EXEC_ID_DIGITS)'(convert_r[SEQ_BITS+:4*SEQ_DIGITS]));
  assign body_text = decimal_text((4 * EXEC_ID_DIGITS)'(bcd_of_short(body_r)));
  assign body_digits = (body_r >= BODY_W'(100)) ? 2'd3 : 2'd2;

  // Length of every variable part
  always_comb begin
    part_len = '0;
    part_len[V_SENDER] = report_r.sender_len;
    part_len[V_TARGET] = report_r.target_len;
    part_len[V_TIME] = 5'(TIME_CHARS);
    part_len[V_CL_ORD_ID] = report_r.cl_ord_id_len;
    part_len[V_ORIG] = report_r.orig_len;
    part_len[V_EXEC_ID] = report_r.exec_id_len;
    part_len[V_SYMBOL] = report_r.symbol_len;
    part_len[V_SIDE] = 5'(report_r.side_len);
    part_len[V_CODE] = 5'(report_r.code_len);
    part_len[V_TEXT] = text.length;
    part_len[V_REF_SEQ] = 5'(report_r.ref_seq_len);
    part_len[V_REF_TYPE] = 5'(report_r.ref_type_len);
    part_len[V_CXL_REJ] = 5'd1;
  end

  // BodyLength is every piece between the 9 field and the trailer. Only the
  // lengths of the layout are needed here, not its prefix bytes.
  // verilator lint_off UNUSEDSIGNAL
  always_comb begin
    piece_def_t piece;
    logic done;
    body_sum = '0;
    done = 1'b0;
    for (int p = 1; p < PIECES_MAX; p++) begin
      piece = piece_def(report_r.kind, PIECE_INDEX_W'(p));
      if (piece.last) done = 1'b1;
      if (!done) begin
        body_sum = body_sum + BODY_W'(piece.prefix_len) + BODY_W'(part_len[piece.part]);
      end
    end
  end
  // verilator lint_on UNUSEDSIGNAL

  assign msg_len = MSG_LEN_W'(BODY_LENGTH_OFFSET) + MSG_LEN_W'(body_digits) + MSG_LEN_W'(body_r) +
      MSG_LEN_W'(TRAILER_BYTES);

  // Preparation steps
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= PR_IDLE;
      report_valid_r <= 1'b0;
      exec_id_r <= '0;
      convert_count_r <= '0;
    end else begin
      case (state_r)
        PR_IDLE: begin
          if (queue_read) state_r <= PR_RECORD;
        end
        PR_RECORD: begin
          state_r <= PR_STRINGS;
          convert_count_r <= '0;
        end
        PR_STRINGS: begin
          state_r <= PR_CONVERT;
          convert_count_r <= convert_count_r + 1'b1;
          if (rec_r.kind == REJ_EXEC_REPORT) exec_id_r <= exec_id_next;
        end
        PR_CONVERT: begin
          if (32'(convert_count_r) == CONVERT_CYCLES) begin
            state_r <= PR_BODY;
          end else begin
            convert_count_r <= convert_count_r + 1'b1;
          end
        end
        PR_BODY: begin
          state_r <= PR_DIGITS;
        end
        PR_DIGITS: begin
          state_r <= PR_IDLE;
          report_valid_r <= 1'b1;
        end
        default: state_r <= PR_IDLE;
      endcase
      if (report_valid_r && i_report_take) report_valid_r <= 1'b0;
    end
  end

  // RefSeqNum to BCD by shift and add 3
  always_ff @(posedge i_clk) begin
    logic [4*SEQ_DIGITS+SEQ_BITS-1:0] work;
    if (state_r == PR_RECORD) begin
      convert_r <= (4 * SEQ_DIGITS + SEQ_BITS)'(queue_head.ref_seq);
    end else if (state_r == PR_STRINGS || state_r == PR_CONVERT) begin
      work = convert_r;
      for (int step = 0; step < CONVERT_STEPS_PER_CYCLE; step++) begin
        for (int d = 0; d < SEQ_DIGITS; d++) begin
          if (work[SEQ_BITS+4*d+:4] >= 4'd5) work[SEQ_BITS+4*d+:4] = work[SEQ_BITS+4*d+:4] + 4'd3;
        end
        work = work << 1;
      end
      if (32'(convert_count_r) < CONVERT_CYCLES) convert_r <= work;
    end
  end

  // Report fields
  always_ff @(posedge i_clk) begin
    if (state_r == PR_RECORD) begin
      rec_r <= queue_head;
    end

    if (state_r == PR_STRINGS) begin
      report_r.kind <= rec_r.kind;
      report_r.session <= rec_r.session;
      report_r.reason <= rec_r.reason;
      if (comp_id_written_r[rec_r.session[SESSION_ADDR_W-1:0]]) begin
        report_r.sender <= comp_id_rdata[0+:8*COMP_ID_CHARS];
        report_r.target <= comp_id_rdata[8*COMP_ID_CHARS+:8*COMP_ID_CHARS];
        report_r.sender_len <= string_length(
            (8 * CLORDID_CHARS)'(comp_id_rdata[0+:8*COMP_ID_CHARS])
        );
        report_r.target_len <= string_length(
            (8 * CLORDID_CHARS)'(comp_id_rdata[8*COMP_ID_CHARS+:8*COMP_ID_CHARS])
        );
      end else begin
        report_r.sender <= DEFAULT_SENDER[0+:8*COMP_ID_CHARS];
        report_r.target <= DEFAULT_TARGET[0+:8*COMP_ID_CHARS];
        report_r.sender_len <= 5'd4;
        report_r.target_len <= 5'd6;
      end
      report_r.sending_time <= i_sending_time;
      report_r.cl_ord_id <= rec_r.cl_ord_id;
      report_r.cl_ord_id_len <= string_length(rec_r.cl_ord_id);
      report_r.orig <= rec_r.orig_cl_ord_id;
      report_r.orig_len <= string_length(rec_r.orig_cl_ord_id);
      report_r.symbol <= rec_r.symbol;
      report_r.symbol_len <= string_length((8 * CLORDID_CHARS)'(rec_r.symbol));
      report_r.side <= rec_r.side;
      report_r.side_len <= (rec_r.side != 8'd0);
      report_r.code <= code_text.chars[0+:24];
      report_r.code_len <= 2'(code_text.length);
      report_r.ref_type <= rec_r.ref_msg_type;
      report_r.ref_type_len <= (rec_r.ref_msg_type[7:0] == 8'd0) ? 2'd0 :
          (rec_r.ref_msg_type[15:8] == 8'd0) ? 2'd1 : 2'd2;
      report_r.cxl_rej <= (rec_r.ref_msg_type == 16'(8'h47)) ? "2" : "1";
    end

    if (state_r == PR_CONVERT && 32'(convert_count_r) == CONVERT_CYCLES) begin
      report_r.ref_seq <= ref_seq_text.chars[0+:8*SEQ_DIGITS];
      report_r.ref_seq_len <= 4'(ref_seq_text.length);
      report_r.exec_id <= exec_id_text.chars;
      report_r.exec_id_len <= exec_id_text.length;
    end

    if (state_r == PR_BODY) begin
      body_r <= body_sum;
    end

    if (state_r == PR_DIGITS) begin
      report_r.body <= body_text.chars[0+:24];
      report_r.body_len <= body_digits;
      report_r.marks.body_length <= MSG_LEN_W'(body_r);
      report_r.marks.body_length_offset <= OFFSET_W'(BODY_LENGTH_OFFSET);
      report_r.marks.body_length_len <= FIELD_LEN_W'(body_digits);
      report_r.marks.seq_offset <= OFFSET_W'(BODY_LENGTH_OFFSET) + OFFSET_W'(body_digits) +
          OFFSET_W'(SEQ_AFTER_BODY_LENGTH);
      report_r.marks.seq_len <= FIELD_LEN_W'(1);
      report_r.marks.checksum_offset <= OFFSET_W'(msg_len - MSG_LEN_W'(CHECKSUM_FROM_END));
      report_r.marks.msg_len <= msg_len;
      report_r.marks.from_client <= 1'b0;
      report_r.marks.seq_text <= '0;
      report_r.marks.refusal <= 1'b0;
      report_r.marks.ref_offset <= '0;
      report_r.marks.ref_len <= '0;
      report_r.marks.ref_found <= 1'b0;
      report_r.marks.ref_text <= '0;
      report_r.marks.order <= 1'b0;
      report_r.marks.cl_ord_id <= '0;
      report_r.marks.epoch <= '0;
    end
  end

  assign o_report_valid = report_valid_r;
  assign o_report = report_r;

`ifndef SYNTHESIS
  // The issue stage holds a credit for every record
  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rej_valid |-> (32'(queued) < REJECT_CREDITS))
  else $error("alb_host_reject: reject queue overflow");
  a_credits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(outstanding_r) <= REJECT_CREDITS)
  else $error("alb_host_reject: more reports in flight than credits");
  a_credit_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_credit_return |-> (outstanding_r != '0))
  else $error("alb_host_reject: credit returned with no report in flight");
  a_body_digits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == PR_DIGITS) |-> (body_r >= BODY_W'(10)) && (body_r < BODY_W'(1000)))
  else $error("alb_host_reject: BodyLength %0d does not have two or three digits", body_r);
`endif

endmodule
