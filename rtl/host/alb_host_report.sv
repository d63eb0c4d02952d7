// Reject report emitter. A prepared report is sent as a list of pieces, each a
// fixed prefix followed by one variable part, at most one piece a cycle. A
// packer joins the pieces into 64-bit beats. The CheckSum is summed over the
// pieces as the packer takes them, so the trailer piece waits until every
// earlier piece has been taken.
module alb_host_report
  import alb_ptr_pkg::*;
  import alb_host_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic    i_report_valid,
    output logic    o_report_take,
    input  report_t i_report,

    output logic       o_valid,
    input  logic       i_ready,
    output edit_beat_t o_beat,

    output logic o_sent
);

  localparam int unsigned PART_BYTES = 21;
  localparam int unsigned BUFFER_BYTES = PIECE_BYTES + KEEP_W;
  localparam int unsigned FILL_W = $clog2(BUFFER_BYTES + 1);

  typedef struct packed {
    logic [8*PIECE_BYTES-1:0] bytes;
    logic [PIECE_LEN_W-1:0] length;
    logic first;
    logic last;
  } piece_t;

  // Piece builder
  logic busy_r;
  report_t report_r;
  logic [PIECE_INDEX_W-1:0] index_r;
  piece_def_t def;
  logic [8*PART_BYTES-1:0] part_bytes;
  logic [4:0] part_len;
  logic [7:0] checksum_r;
  logic [11:0] checksum_bcd;
  piece_t piece_next;
  logic piece_valid_r;
  piece_t piece_r;
  logic piece_take;
  logic piece_make;
  logic [7:0] piece_sum;

  // Packer
  logic [8*BUFFER_BYTES-1:0] buffer_r;
  logic [FILL_W-1:0] fill_r;
  logic end_r;
  logic first_r;
  edit_desc_t desc_r;
  logic out_valid_r;
  edit_beat_t out_beat_r;
  logic out_free;
  logic emit;
  logic [FILL_W-1:0] emit_bytes;
  logic [FILL_W-1:0] remain;
  logic [8*BUFFER_BYTES-1:0] shifted;
  logic [KEEP_W-1:0] emit_keep;
  logic sent_r;

  // Next piece of the report
  assign def = piece_def(report_r.kind, index_r);
  assign checksum_bcd = bcd_of_byte(checksum_r + SOH);

  always_comb begin
    reason_text_t text;
    text = reason_text(report_r.reason);
    part_bytes = '0;
    part_len = '0;
    case (def.part)
      V_BODY: begin
        part_bytes = (8 * PART_BYTES)'(report_r.body);
        part_len   = 5'(report_r.body_len);
      end
      V_SENDER: begin
        part_bytes = (8 * PART_BYTES)'(report_r.sender);
        part_len   = report_r.sender_len;
      end
      V_TARGET: begin
        part_bytes = (8 * PART_BYTES)'(report_r.target);
        part_len   = report_r.target_len;
      end
      V_TIME: begin
        part_bytes = (8 * PART_BYTES)'(report_r.sending_time);
        part_len   = 5'(TIME_CHARS);
      end
      V_CL_ORD_ID: begin
        part_bytes = (8 * PART_BYTES)'(report_r.cl_ord_id);
        part_len   = report_r.cl_ord_id_len;
      end
      V_ORIG: begin
        part_bytes = (8 * PART_BYTES)'(report_r.orig);
        part_len   = report_r.orig_len;
      end
      V_EXEC_ID: begin
        part_bytes = (8 * PART_BYTES)'(report_r.exec_id);
        part_len   = report_r.exec_id_len;
      end
      V_SYMBOL: begin
        part_bytes = (8 * PART_BYTES)'(report_r.symbol);
        part_len   = report_r.symbol_len;
      end
      V_SIDE: begin
        part_bytes = (8 * PART_BYTES)'(report_r.side);
        part_len   = 5'(report_r.side_len);
      end
      V_CODE: begin
        part_bytes = (8 * PART_BYTES)'(report_r.code);
        part_len   = 5'(report_r.code_len);
      end
      V_TEXT: begin
        part_bytes = (8 * PART_BYTES)'(text.chars);
        part_len   = text.length;
      end
      V_REF_SEQ: begin
        part_bytes = (8 * PART_BYTES)'(report_r.ref_seq);
        part_len   = 5'(report_r.ref_seq_len);
      end
      V_REF_TYPE: begin
        part_bytes = (8 * PART_BYTES)'(report_r.ref_type);
        part_len   = 5'(report_r.ref_type_len);
      end
      V_CXL_REJ: begin
        part_bytes = (8 * PART_BYTES)'(report_r.cxl_rej);
        part_len   = 5'd1;
      end
      V_CHECKSUM: begin
        part_bytes = (8 * PART_BYTES)'({
          SOH, 4'h3, checksum_bcd[3:0], 4'h3, checksum_bcd[7:4], 4'h3, checksum_bcd[11:8]
        });
        part_len = 5'd4;
      end
      default: begin
        part_bytes = '0;
        part_len   = '0;
      end
    endcase

    piece_next.bytes = (8 * PIECE_BYTES)'(def.prefix) |
        ((8 * PIECE_BYTES)'(part_bytes) << (8 * def.prefix_len));
    piece_next.length = PIECE_LEN_W'(def.prefix_len) + PIECE_LEN_W'(part_len);
    piece_next.first = (index_r == '0);
    piece_next.last = def.last;
  end

  // The trailer needs the sum of every earlier piece
  assign piece_make = busy_r && (!piece_valid_r || (piece_take && !def.last));
  assign o_report_take = !busy_r && i_report_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      index_r <= '0;
      piece_valid_r <= 1'b0;
    end else begin
      if (o_report_take) begin
        busy_r  <= 1'b1;
        index_r <= '0;
      end else if (piece_make) begin
        index_r <= index_r + 1'b1;
        if (def.last) busy_r <= 1'b0;
      end

      if (piece_make) begin
        piece_valid_r <= 1'b1;
      end else if (piece_take) begin
        piece_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_report_take) report_r <= i_report;
    if (piece_make) piece_r <= piece_next;
  end

  // CheckSum over the pieces taken, up to the trailer
  always_comb begin
    piece_sum = '0;
    for (int i = 0; i < PIECE_BYTES; i++) begin
      piece_sum = piece_sum + piece_r.bytes[8*i+:8];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checksum_r <= '0;
    end else if (piece_take) begin
      checksum_r <= piece_r.last ? 8'd0 : checksum_r + piece_sum;
    end
  end

  // Packer
  assign out_free = !out_valid_r || i_ready;
  assign emit = out_free && (fill_r != '0) && ((fill_r >= FILL_W'(KEEP_W)) || end_r);
  assign emit_bytes = emit ? ((fill_r >= FILL_W'(KEEP_W)) ? FILL_W'(KEEP_W) : fill_r) : '0;
  assign remain = fill_r - emit_bytes;
  assign piece_take = piece_valid_r && (!end_r || remain == '0) && (remain <= FILL_W'(KEEP_W));
  assign shifted = buffer_r >> (8 * emit_bytes);

  always_comb begin
    emit_keep = '0;
    for (int j = 0; j < KEEP_W; j++) begin
      emit_keep[j] = (FILL_W'(j) < emit_bytes);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buffer_r <= '0;
      fill_r <= '0;
      end_r <= 1'b0;
      first_r <= 1'b0;
      desc_r <= '0;
    end else begin
      if (piece_take) begin
        buffer_r <= shifted | ((8 * BUFFER_BYTES)'(piece_r.bytes) << (8 * remain));
        fill_r   <= remain + FILL_W'(piece_r.length);
        end_r    <= piece_r.last;
      end else begin
        buffer_r <= shifted;
        fill_r   <= remain;
        if (emit && remain == '0) end_r <= 1'b0;
      end

      if (piece_take && piece_r.first) begin
        first_r <= 1'b1;
        desc_r.session <= report_r.session;
        desc_r.renumber <= 1'b1;
        desc_r.marks <= report_r.marks;
      end else if (emit) begin
        first_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_beat_r <= '0;
      sent_r <= 1'b0;
    end else begin
      sent_r <= out_valid_r && i_ready && out_beat_r.last;
      if (out_free) begin
        out_valid_r <= emit;
        if (emit) begin
          out_beat_r.data <= buffer_r[DATA_W-1:0] & {
            {8{emit_keep[7]}},
            {8{emit_keep[6]}},
            {8{emit_keep[5]}},
            {8{emit_keep[4]}},
            {8{emit_keep[3]}},
            {8{emit_keep[2]}},
            {8{emit_keep[1]}},
            {8{emit_keep[0]}}
          };
          out_beat_r.keep <= emit_keep;
          out_beat_r.first <= first_r;
          out_beat_r.last <= end_r && (remain == '0);
          out_beat_r.seg_end <= end_r && (remain == '0);
          out_beat_r.desc <= desc_r;
        end
      end
    end
  end

  assign o_valid = out_valid_r;
  assign o_beat  = out_beat_r;
  assign o_sent  = sent_r;

`ifndef SYNTHESIS
  // Packer invariants
  a_fill_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(fill_r) <= BUFFER_BYTES)
  else $error("alb_host_report: packer overfilled");
  a_piece_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    piece_valid_r |-> (32'(piece_r.length) <= PIECE_BYTES))
  else $error("alb_host_report: piece longer than %0d bytes", PIECE_BYTES);
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_valid && !i_ready) |=> (o_valid && $stable(
      o_beat
  )))
  else $error("alb_host_report: output beat changed while stalled");
`endif

endmodule
