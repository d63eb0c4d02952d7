// Decimal converter: turns the numeric field pieces of every beat into the
// number record of each message. Four stages: digit trees (S0), fold into the
// open field in carry-save form (S1), scale alignment (S2), and the one add,
// range checks and record merge (S3). Each session keeps its open field and
// its partly built record in two context RAMs, read when a segment starts and
// written when it ends, and a starting segment takes the newest write-back
// still in flight over the RAM. A flush marks its session, and the next beat
// of that session starts from an empty field and record.
module alb_decimal
  import alb_ptr_pkg::*;
  import alb_decimal_pkg::*;
#(
    parameter int unsigned SESSIONS = 64,
    parameter int unsigned PRICE_SCALE = 9
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic      i_beat_valid,
    input num_beat_t i_beat,

    input logic                 i_flush_valid,
    input logic [SESSION_W-1:0] i_flush_session,

    output logic        o_rec_valid,
    output num_record_t o_rec
);

  localparam int unsigned SESSION_ADDR_W = (SESSIONS > 1) ? $clog2(SESSIONS) : 1;
  localparam int unsigned LANE_STATE_W = $bits(lane_state_t);
  localparam int unsigned NUMBERS_W = $bits(numbers_t);

  // Sessions flushed since their last beat
  logic [SESSIONS-1:0] flushed_r;
  logic in_flushed;

  // S0
  piece_t [LANES-1:0] piece;
  logic lane_re;
  logic [SESSION_ADDR_W-1:0] lane_raddr;
  logic [SESSIONS-1:0] lane_init_r;
  logic [SESSIONS-1:0] record_init_r;

  // S1
  logic s1_valid_r;
  logic s1_fresh_r;
  logic [SESSION_W-1:0] s1_session_r;
  logic s1_seg_first_r;
  logic s1_seg_last_r;
  logic s1_msg_start_r;
  logic s1_msg_end_r;
  logic s1_msg_drop_r;
  num_lane_t [LANES-1:0] s1_lane_r;
  piece_t [LANES-1:0] s1_piece_r;
  logic s1_lane_init_r;
  logic lane_hit1;
  logic lane_hit2;
  logic s1_lane_hit1_r;
  logic s1_lane_hit2_r;
  logic [LANE_STATE_W-1:0] lane_rdata;
  lane_state_t lane_context;
  lane_state_t carried;
  lane_state_t [LANES-1:0] lane_in;
  lane_state_t [LANES-1:0] lane_out;
  field_end_t [LANES-1:0] field_end;
  lane_state_t lane_nxt;
  lane_state_t lane_r;
  logic [SESSION_W-1:0] lane_session_r;
  logic segment_open_r;

  // Lane write-backs in flight, newest first
  logic lane_wb1_valid_r;
  logic [SESSION_W-1:0] lane_wb1_session_r;
  lane_state_t lane_wb1_state_r;
  lane_state_t lane_wb2_state_r;

  // S2
  logic s2_valid_r;
  logic s2_fresh_r;
  logic [SESSION_W-1:0] s2_session_r;
  logic s2_seg_first_r;
  logic s2_seg_last_r;
  logic s2_msg_start_r;
  logic s2_msg_end_r;
  logic s2_msg_drop_r;
  field_end_t [LANES-1:0] s2_end_r;
  field_scaled_t [LANES-1:0] scaled;
  logic record_re;

  // S3
  logic s3_valid_r;
  logic s3_fresh_r;
  logic [SESSION_W-1:0] s3_session_r;
  logic s3_seg_first_r;
  logic s3_seg_last_r;
  logic s3_msg_start_r;
  logic s3_msg_end_r;
  logic s3_msg_drop_r;
  field_scaled_t [LANES-1:0] s3_scaled_r;
  logic s3_record_init_r;
  field_result_t [LANES-1:0] result;
  logic [NUMBERS_W-1:0] record_rdata;
  numbers_t record_context;
  numbers_t record_base;
  numbers_t record_merged;
  numbers_t record_nxt;
  numbers_t record_r;

  // Record write-backs in flight, newest first
  logic record_wb1_valid_r;
  logic [SESSION_W-1:0] record_wb1_session_r;
  numbers_t record_wb1_numbers_r;
  logic record_wb2_valid_r;
  logic [SESSION_W-1:0] record_wb2_session_r;
  numbers_t record_wb2_numbers_r;

  // Output
  logic record_valid_r;
  num_record_t record_out_r;

  // A flush applies after the beat of its own cycle. The session's next beat
  // carries the mark down the stages and ignores every older context, so
  // write-backs still in flight for the session need no cancelling.
  assign in_flushed = flushed_r[SESSION_ADDR_W'(i_beat.session)];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flushed_r <= '0;
    end else begin
      if (i_beat_valid) begin
        flushed_r[SESSION_ADDR_W'(i_beat.session)] <= 1'b0;
      end
      if (i_flush_valid && (32'(i_flush_session) < SESSIONS)) begin
        flushed_r[SESSION_ADDR_W'(i_flush_session)] <= 1'b1;
      end
    end
  end

  // S0: digit trees
  for (genvar l = 0; l < LANES; l++) begin : g_digits
    alb_decimal_digits #(
        .PRICE_SCALE(PRICE_SCALE)
    ) u_digits (
        .i_data (i_beat.data),
        .i_bytes(i_beat.lane[l].bytes),
        .o_piece(piece[l])
    );
  end

  // S0: open field of a starting segment
  assign lane_re = i_beat_valid && i_beat.seg_first;
  assign lane_raddr = SESSION_ADDR_W'(i_beat.session);

  alb_ram_1r1w #(
      .DEPTH(SESSIONS),
      .WIDTH(LANE_STATE_W)
  ) u_lane_ram (
      .i_clk  (i_clk),
      .i_re   (lane_re),
      .i_raddr(lane_raddr),
      .o_rdata(lane_rdata),
      .i_we   (lane_wb1_valid_r),
      .i_waddr(SESSION_ADDR_W'(lane_wb1_session_r)),
      .i_wdata(lane_wb1_state_r)
  );

  // A context word counts only once written, so nothing depends on what the
  // RAMs hold after reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_init_r   <= '0;
      record_init_r <= '0;
    end else begin
      if (lane_wb1_valid_r) begin
        lane_init_r[SESSION_ADDR_W'(lane_wb1_session_r)] <= 1'b1;
      end
      if (record_wb1_valid_r) begin
        record_init_r[SESSION_ADDR_W'(record_wb1_session_r)] <= 1'b1;
      end
    end
  end

  // S0: match against the write-backs that will be in flight next cycle, so
  // the fold loop only sees a registered select
  assign lane_hit1 = s1_valid_r && s1_seg_last_r && (s1_session_r == i_beat.session);
  assign lane_hit2 = lane_wb1_valid_r && (lane_wb1_session_r == i_beat.session);

  // S0 to S1
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_beat_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_session_r   <= i_beat.session;
    s1_fresh_r     <= in_flushed;
    s1_seg_first_r <= i_beat.seg_first;
    s1_seg_last_r  <= i_beat.seg_last;
    s1_msg_start_r <= i_beat.msg_start;
    s1_msg_end_r   <= i_beat.msg_end;
    s1_msg_drop_r  <= i_beat.msg_drop;
    s1_lane_r      <= i_beat.lane;
    s1_piece_r     <= piece;
    s1_lane_init_r <= lane_init_r[lane_raddr];
    s1_lane_hit1_r <= lane_hit1;
    s1_lane_hit2_r <= lane_hit2;
  end

  // S1: open field, from the newest write-back in flight, the RAM, or the segment
  always_comb begin
    if (s1_fresh_r) begin
      lane_context = '0;
    end else if (s1_lane_hit1_r) begin
      lane_context = lane_wb1_state_r;
    end else if (s1_lane_hit2_r) begin
      lane_context = lane_wb2_state_r;
    end else if (s1_lane_init_r) begin
      lane_context = lane_state_t'(lane_rdata);
    end else begin
      lane_context = '0;
    end
  end

  // A flushed session takes its empty context through the segment-start
  // select, so the fold loop keeps a single two-way mux
  assign carried = (s1_seg_first_r || s1_fresh_r) ? lane_context : lane_r;

  // S1: fold. A continuing field is always the first piece of a beat, so lane
  // 1 only ever starts a field.
  assign lane_in[0] = carried;
  assign lane_in[1] = '0;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    alb_decimal_lane u_lane (
        .i_lane (s1_lane_r[l]),
        .i_piece(s1_piece_r[l]),
        .i_state(lane_in[l]),
        .o_state(lane_out[l]),
        .o_end  (field_end[l])
    );
  end

  // No field is open where a message starts
  always_comb begin
    lane_nxt = s1_lane_r[1].start ? lane_out[1] : lane_out[0];
    if (s1_msg_start_r) begin
      lane_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_r <= '0;
      lane_session_r <= '0;
      segment_open_r <= 1'b0;
    end else if (s1_valid_r) begin
      lane_r <= lane_nxt;
      lane_session_r <= s1_session_r;
      segment_open_r <= !s1_seg_last_r;
    end
  end

  // S1: lane write-back
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_wb1_valid_r <= 1'b0;
    end else begin
      lane_wb1_valid_r <= s1_valid_r && s1_seg_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    lane_wb1_session_r <= s1_session_r;
    lane_wb1_state_r   <= lane_nxt;
    lane_wb2_state_r   <= lane_wb1_state_r;
  end

  // S1 to S2
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_session_r   <= s1_session_r;
    s2_fresh_r     <= s1_fresh_r;
    s2_seg_first_r <= s1_seg_first_r;
    s2_seg_last_r  <= s1_seg_last_r;
    s2_msg_start_r <= s1_msg_start_r;
    s2_msg_end_r   <= s1_msg_end_r;
    s2_msg_drop_r  <= s1_msg_drop_r;
    s2_end_r       <= field_end;
  end

  // S2: scale alignment
  for (genvar l = 0; l < LANES; l++) begin : g_finish
    alb_decimal_finish #(
        .PRICE_SCALE(PRICE_SCALE)
    ) u_finish (
        .i_end   (s2_end_r[l]),
        .o_scaled(scaled[l])
    );
  end

  // S2: record of a starting segment
  assign record_re = s2_valid_r && s2_seg_first_r;

  alb_ram_1r1w #(
      .DEPTH(SESSIONS),
      .WIDTH(NUMBERS_W)
  ) u_record_ram (
      .i_clk  (i_clk),
      .i_re   (record_re),
      .i_raddr(SESSION_ADDR_W'(s2_session_r)),
      .o_rdata(record_rdata),
      .i_we   (record_wb1_valid_r),
      .i_waddr(SESSION_ADDR_W'(record_wb1_session_r)),
      .i_wdata(record_wb1_numbers_r)
  );

  // S2 to S3
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_session_r     <= s2_session_r;
    s3_fresh_r       <= s2_fresh_r;
    s3_seg_first_r   <= s2_seg_first_r;
    s3_seg_last_r    <= s2_seg_last_r;
    s3_msg_start_r   <= s2_msg_start_r;
    s3_msg_end_r     <= s2_msg_end_r;
    s3_msg_drop_r    <= s2_msg_drop_r;
    s3_scaled_r      <= scaled;
    s3_record_init_r <= record_init_r[SESSION_ADDR_W'(s2_session_r)];
  end

  // S3: final add and range checks
  for (genvar l = 0; l < LANES; l++) begin : g_resolve
    alb_decimal_resolve u_resolve (
        .i_scaled(s3_scaled_r[l]),
        .o_result(result[l])
    );
  end

  // S3: record, from the newest write-back in flight, the RAM, or the segment
  always_comb begin
    if (s3_fresh_r) begin
      record_context = '0;
    end else if (record_wb1_valid_r && (record_wb1_session_r == s3_session_r)) begin
      record_context = record_wb1_numbers_r;
    end else if (record_wb2_valid_r && (record_wb2_session_r == s3_session_r)) begin
      record_context = record_wb2_numbers_r;
    end else if (s3_record_init_r) begin
      record_context = numbers_t'(record_rdata);
    end else begin
      record_context = '0;
    end
  end

  // Lane 1 is later in the message, so it wins over lane 0
  assign record_base = (s3_seg_first_r || s3_fresh_r) ? record_context : record_r;
  assign record_merged = apply_result(apply_result(record_base, result[0]), result[1]);
  assign record_nxt = s3_msg_start_r ? '0 : record_merged;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      record_r <= '0;
    end else if (s3_valid_r) begin
      record_r <= record_nxt;
    end
  end

  // S3: record write-back
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      record_wb1_valid_r <= 1'b0;
      record_wb2_valid_r <= 1'b0;
    end else begin
      record_wb1_valid_r <= s3_valid_r && s3_seg_last_r;
      record_wb2_valid_r <= record_wb1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    record_wb1_session_r <= s3_session_r;
    record_wb1_numbers_r <= record_nxt;
    record_wb2_session_r <= record_wb1_session_r;
    record_wb2_numbers_r <= record_wb1_numbers_r;
  end

  // Output
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      record_valid_r <= 1'b0;
    end else begin
      record_valid_r <= s3_valid_r && s3_msg_end_r && !s3_msg_drop_r;
    end
  end

  always_ff @(posedge i_clk) begin
    record_out_r.session    <= s3_session_r;
    record_out_r.seq        <= record_merged.seq;
    record_out_r.new_seq    <= record_merged.new_seq;
    record_out_r.price      <= record_merged.price;
    record_out_r.order_qty  <= record_merged.order_qty;
    record_out_r.last_px    <= record_merged.last_px;
    record_out_r.last_qty   <= record_merged.last_qty;
    record_out_r.leaves_qty <= record_merged.leaves_qty;
    record_out_r.status     <= record_merged.status;
  end

  assign o_rec_valid = record_valid_r;
  assign o_rec = record_out_r;

`ifndef SYNTHESIS
  // Input beats
  a_session_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_valid |-> (32'(i_beat.session) < SESSIONS))
  else $error("alb_decimal: session %0d out of range", i_beat.session);

  a_lane1_starts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_beat_valid && (i_beat.lane[1].finish || (i_beat.lane[1].bytes != '0))) |->
      i_beat.lane[1].start)
  else $error("alb_decimal: lane 1 continues a field");

  a_lanes_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_beat_valid |-> ((i_beat.lane[0].bytes & i_beat.lane[1].bytes) == '0))
  else $error("alb_decimal: lanes share a byte");

  // A segment is one session from its first beat to its last
  a_segment_session :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s1_valid_r && !s1_seg_first_r) |-> (segment_open_r && (s1_session_r == lane_session_r)))
  else $error("alb_decimal: beat of session %0d outside its segment", s1_session_r);

  // A beat after a flush of its session starts empty
  a_flush_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_flush_valid && (32'(i_flush_session) < SESSIONS)) ##1
      (i_beat_valid && (i_beat.session == $past(
      i_flush_session
  ))) |=> s1_fresh_r)
  else $error("alb_decimal: beat after a flush kept its old context");

  // The room left for fraction digits never passes the scale
  a_room_in_scale :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s1_valid_r && lane_nxt.open) |->
      (lane_nxt.room <= field_scale(
      lane_nxt.field, FRAC_W'(PRICE_SCALE)
  )))
  else $error("alb_decimal: fraction room above the scale");

  // A record leaves exactly four cycles after its message end
  a_record_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_beat_valid && i_beat.msg_end && !i_beat.msg_drop) |-> ##4 o_rec_valid)
  else $error("alb_decimal: record late");
`endif

endmodule
