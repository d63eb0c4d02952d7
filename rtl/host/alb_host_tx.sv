// Host transmit queue. Each message is stored whole in a 2 KiB ring while a
// scanner finds the fields 9, 34 and 10 that the editor needs, and keeps the
// digits of 9. The scanner looks at each beat together with the first two
// bytes of the next one, both from registers, so it runs two beats behind the
// input. Value lengths are worked out once the message is in, so a message
// takes four more cycles after tlast. A
// complete message is queued with its edit marks and sent on to exchange out
// or to the client-out merger; a message that breaks a rule is rewound.
module alb_host_tx
  import alb_ptr_pkg::*;
  import alb_host_pkg::*;
#(
    parameter int unsigned SESSIONS = 64,
    parameter int unsigned DEPTH = 256
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,

    input  logic              s_tvalid,
    output logic              s_tready,
    input  logic [DATA_W-1:0] s_tdata,
    input  logic [KEEP_W-1:0] s_tkeep,
    input  logic              s_tlast,

    output logic       o_x_valid,
    input  logic       i_x_ready,
    output edit_beat_t o_x,

    output logic       o_c_valid,
    input  logic       i_c_ready,
    output edit_beat_t o_c,

    output logic o_sent,
    output logic o_dropped
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = ADDR_W + 1;
  localparam int unsigned MAX_BEATS = MAX_MSG_BYTES / KEEP_W;
  localparam int unsigned BEAT_W = $clog2(MAX_BEATS + 1);
  localparam int unsigned POS_W = MSG_LEN_W + 1;
  localparam int unsigned WINDOW = KEEP_W + 2;
  localparam int unsigned DESC_DEPTH = 2;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned BODY_DIGITS = 4;

  typedef enum logic [2:0] {
    TX_HEADER,
    TX_BODY,
    TX_FLUSH,
    TX_FLUSH_LAST,
    TX_LENGTHS,
    TX_FINISH
  } tx_state_e;

  typedef struct packed {
    logic [PTR_W-1:0] start;
    logic [BEAT_W-1:0] beats;
    logic exchange;
    edit_desc_t desc;
  } msg_desc_t;

  typedef struct packed {
    logic exchange;
    edit_beat_t beat;
  } out_entry_t;

  // Input side
  tx_state_e state_r;
  logic header_take;
  logic body_take;
  logic exchange_r;
  logic [SESSION_W-1:0] session_r;
  logic renumber_r;
  logic session_bad_r;
  logic keep_bad_r;
  logic oversize_r;
  logic [PTR_W-1:0] start_ptr_r;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [BEAT_W-1:0] beats_r;
  logic [POS_W-1:0] bytes_r;
  logic [PTR_W-1:0] used;
  logic room;
  logic [3:0] keep_bytes;
  logic keep_ok;
  logic write_beat;

  // Scanner
  logic next_valid_r;
  logic [DATA_W-1:0] next_data_r;
  logic [KEEP_W-1:0] next_keep_r;
  logic [POS_W-1:0] next_base_r;
  logic stage_fresh_r;
  logic [DATA_W-1:0] stage_data_r;
  logic [KEEP_W-1:0] stage_keep_r;
  logic [POS_W-1:0] stage_base_r;
  logic prev_soh_r;
  logic scan_fire;
  logic [WINDOW-1:0][7:0] window;
  logic [KEEP_W-1:0] field_start;
  logic [KEEP_W-1:0] soh_at;
  logic [KEEP_W-1:0] match_9;
  logic [KEEP_W-1:0] match_34;
  logic [KEEP_W-1:0] match_10;
  logic found_9_r;
  logic found_34_r;
  logic found_10_r;
  logic end_9_r;
  logic end_34_r;
  logic [POS_W-1:0] start_9_r;
  logic [POS_W-1:0] start_34_r;
  logic [POS_W-1:0] mark_10_r;
  logic [POS_W-1:0] len_9_r;
  logic [POS_W-1:0] len_34_r;
  logic [POS_W-1:0] start_9;
  logic [POS_W-1:0] start_34;
  logic [KEEP_W-1:0] end_9_at;
  logic [KEEP_W-1:0] end_34_at;
  logic [KEEP_W-1:0] digit_at;
  logic [3:0] start_9_here;
  logic [3:0] start_34_here;
  logic [KEEP_W-1:0] in_9;
  logic [KEEP_W-1:0] in_34;
  logic [POS_W-1:0] stop_9_r;
  logic [POS_W-1:0] stop_34_r;
  logic [KEEP_W-1:0][POS_W-1:0] digit_slot;
  logic [BODY_DIGITS-1:0][3:0] digit_r;
  logic [BODY_DIGITS-1:0] digit_ok_r;
  logic body_length_ok;
  logic [MSG_LEN_W+3:0] body_length;

  // Queue of complete messages
  logic finish_ok;
  logic desc_push;
  logic desc_pop;
  logic desc_full;
  logic desc_empty;
  msg_desc_t desc_in;
  msg_desc_t desc_head;
  logic [$clog2(DESC_DEPTH+1)-1:0] desc_count;

  // Reader
  logic reading_r;
  msg_desc_t reading_desc_r;
  logic [BEAT_W-1:0] read_index_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic read_issue;
  logic read_pending_r;
  logic read_first_r;
  logic read_last_r;
  logic [DATA_W-1:0] rd_data;
  logic [2:0] tail;
  out_entry_t out_in;
  out_entry_t out_head;
  logic out_empty;
  logic out_full;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;
  logic out_pop;
  logic unused_bits;

  function automatic logic [2:0] first_of(input logic [KEEP_W-1:0] bits);
    first_of = '0;
    for (int j = KEEP_W - 1; j >= 0; j--) begin
      if (bits[j]) first_of = 3'(j);
    end
  endfunction

  // Input handshake
  assign used = wr_ptr_r - rd_ptr_r;
  assign room = (32'(used) + MAX_BEATS <= DEPTH) && !desc_full;
  assign s_tready = i_rst_n && i_enable && ((state_r == TX_HEADER && room) || (state_r == TX_BODY));
  assign header_take = s_tvalid && s_tready && (state_r == TX_HEADER);
  assign body_take = s_tvalid && s_tready && (state_r == TX_BODY);

  always_comb begin
    keep_bytes = '0;
    for (int j = 0; j < KEEP_W; j++) begin
      keep_bytes = keep_bytes + 4'(s_tkeep[j]);
    end
  end

  // Contiguous from byte 0, and full unless last
  assign keep_ok = (s_tkeep != '0) && ((s_tkeep & (s_tkeep + 1'b1)) == '0) &&
      (s_tlast || s_tkeep == '1);
  assign write_beat = body_take && (32'(beats_r) < MAX_BEATS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= TX_HEADER;
      exchange_r <= 1'b0;
      session_r <= '0;
      renumber_r <= 1'b0;
      session_bad_r <= 1'b0;
      keep_bad_r <= 1'b0;
      oversize_r <= 1'b0;
      start_ptr_r <= '0;
      wr_ptr_r <= '0;
      beats_r <= '0;
      bytes_r <= '0;
    end else begin
      case (state_r)
        TX_HEADER: begin
          if (header_take && !s_tlast) begin
            state_r <= TX_BODY;
            exchange_r <= s_tdata[0];
            session_r <= s_tdata[8+:SESSION_W];
            renumber_r <= s_tdata[16];
            session_bad_r <= (32'(s_tdata[8+:SESSION_W]) >= SESSIONS);
            keep_bad_r <= 1'b0;
            oversize_r <= 1'b0;
            start_ptr_r <= wr_ptr_r;
            beats_r <= '0;
            bytes_r <= '0;
          end
        end
        TX_BODY: begin
          if (body_take) begin
            if (write_beat) begin
              wr_ptr_r <= wr_ptr_r + 1'b1;
              beats_r  <= beats_r + 1'b1;
            end
            if (!keep_ok) keep_bad_r <= 1'b1;
            if (32'(bytes_r) + 32'(keep_bytes) > MAX_MSG_BYTES) begin
              oversize_r <= 1'b1;
            end else begin
              bytes_r <= bytes_r + POS_W'(keep_bytes);
            end
            if (s_tlast) state_r <= TX_FLUSH;
          end
        end
        TX_FLUSH: begin
          state_r <= TX_FLUSH_LAST;
        end
        TX_FLUSH_LAST: begin
          state_r <= TX_LENGTHS;
        end
        TX_LENGTHS: begin
          state_r <= TX_FINISH;
        end
        TX_FINISH: begin
          state_r <= TX_HEADER;
          if (!finish_ok) wr_ptr_r <= start_ptr_r;
        end
        default: state_r <= TX_HEADER;
      endcase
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
      .i_we   (write_beat),
      .i_waddr(wr_ptr_r[ADDR_W-1:0]),
      .i_wdata(s_tdata)
  );

  // Scan stages: each beat is scanned in the cycle after it reaches the
  // stage, with the beat after it already registered
  assign scan_fire = stage_fresh_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_valid_r <= 1'b0;
      next_data_r <= '0;
      next_keep_r <= '0;
      next_base_r <= '0;
      stage_fresh_r <= 1'b0;
      stage_data_r <= '0;
      stage_keep_r <= '0;
      stage_base_r <= '0;
      prev_soh_r <= 1'b1;
    end else begin
      if (header_take) begin
        next_valid_r  <= 1'b0;
        stage_fresh_r <= 1'b0;
      end else if (body_take || state_r == TX_FLUSH) begin
        next_valid_r  <= body_take && (32'(beats_r) < MAX_BEATS);
        next_data_r   <= s_tdata;
        next_keep_r   <= s_tkeep;
        next_base_r   <= bytes_r;
        stage_fresh_r <= next_valid_r;
        stage_data_r  <= next_data_r;
        stage_keep_r  <= next_keep_r;
        stage_base_r  <= next_base_r;
      end else begin
        stage_fresh_r <= 1'b0;
      end

      if (header_take) begin
        prev_soh_r <= 1'b1;
      end else if (scan_fire) begin
        prev_soh_r <= window[KEEP_W-1] == SOH;
      end
    end
  end

  always_comb begin
    for (int j = 0; j < KEEP_W; j++) begin
      window[j] = stage_keep_r[j] ? stage_data_r[8*j+:8] : 8'd0;
    end
    for (int j = 0; j < 2; j++) begin
      window[KEEP_W+j] = (next_valid_r && next_keep_r[j]) ? next_data_r[8*j+:8] : 8'd0;
    end

    for (int j = 0; j < KEEP_W; j++) begin
      field_start[j] = (j == 0) ? prev_soh_r : (window[j-1] == SOH);
      soh_at[j] = (window[j] == SOH);
      match_9[j] = field_start[j] && window[j] == "9" && window[j+1] == "=";
      match_34[j] = field_start[j] && window[j] == "3" && window[j+1] == "4" && window[j+2] == "=";
      match_10[j] = field_start[j] && window[j] == "1" && window[j+1] == "0" && window[j+2] == "=";
    end

    // A value starting in this beat is placed by its in-beat offset, one
    // found earlier by its registered position, to keep adders off the path
    start_9_here = 4'(first_of(match_9)) + 4'd2;
    start_34_here = 4'(first_of(match_34)) + 4'd3;
    start_9 = found_9_r ? start_9_r : stage_base_r + POS_W'(start_9_here);
    start_34 = found_34_r ? start_34_r : stage_base_r + POS_W'(start_34_here);
    for (int j = 0; j < KEEP_W; j++) begin
      in_9[j] = !end_9_r && (found_9_r ? (stage_base_r + POS_W'(j) >= start_9_r) :
          (match_9 != '0) && (4'(j) >= start_9_here));
      in_34[j] = !end_34_r && (found_34_r ? (stage_base_r + POS_W'(j) >= start_34_r) :
          (match_34 != '0) && (4'(j) >= start_34_here));
      digit_slot[j] = found_9_r ? stage_base_r + POS_W'(j) - start_9_r :
          POS_W'(4'(j) - start_9_here);
      digit_at[j] = in_9[j] && (digit_slot[j] < POS_W'(BODY_DIGITS));
      end_9_at[j] = soh_at[j] && in_9[j];
      end_34_at[j] = soh_at[j] && in_34[j];
    end
  end

  // First 9, 34 and 10 of the message, and where their values end
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      found_9_r <= 1'b0;
      found_34_r <= 1'b0;
      found_10_r <= 1'b0;
      end_9_r <= 1'b0;
      end_34_r <= 1'b0;
      start_9_r <= '0;
      start_34_r <= '0;
      mark_10_r <= '0;
      len_9_r <= '0;
      len_34_r <= '0;
      stop_9_r <= '0;
      stop_34_r <= '0;
      digit_r <= '0;
      digit_ok_r <= '0;
    end else if (header_take) begin
      digit_ok_r <= '0;
      found_9_r <= 1'b0;
      found_34_r <= 1'b0;
      found_10_r <= 1'b0;
      end_9_r <= 1'b0;
      end_34_r <= 1'b0;
    end else if (scan_fire) begin
      if (!found_9_r && match_9 != '0) begin
        found_9_r <= 1'b1;
        start_9_r <= start_9;
      end
      if (!found_34_r && match_34 != '0) begin
        found_34_r <= 1'b1;
        start_34_r <= start_34;
      end
      if (!found_10_r && match_10 != '0) begin
        found_10_r <= 1'b1;
        mark_10_r  <= stage_base_r + POS_W'(first_of(match_10));
      end
      for (int j = 0; j < KEEP_W; j++) begin
        if (digit_at[j]) begin
          digit_r[digit_slot[j][1:0]] <= window[j][3:0];
          digit_ok_r[digit_slot[j][1:0]] <= (window[j] >= "0") && (window[j] <= "9");
        end
      end
      if (end_9_at != '0) begin
        end_9_r  <= 1'b1;
        stop_9_r <= stage_base_r + POS_W'(first_of(end_9_at));
      end
      if (end_34_at != '0) begin
        end_34_r  <= 1'b1;
        stop_34_r <= stage_base_r + POS_W'(first_of(end_34_at));
      end
    end else if (state_r == TX_LENGTHS) begin
      len_9_r  <= stop_9_r - start_9_r;
      len_34_r <= stop_34_r - start_34_r;
    end
  end

  // Received BodyLength, one to four digits
  always_comb begin
    body_length = '0;
    body_length_ok = end_9_r && (len_9_r != '0) && (len_9_r <= POS_W'(BODY_DIGITS));
    for (int k = 0; k < BODY_DIGITS; k++) begin
      if (POS_W'(k) < len_9_r) begin
        body_length = (body_length << 3) + (body_length << 1) + ($bits(body_length))'(digit_r[k]);
        if (!digit_ok_r[k]) body_length_ok = 1'b0;
      end
    end
    if (body_length >= ($bits(body_length))'(1 << MSG_LEN_W)) body_length_ok = 1'b0;
  end

  // Message decision
  assign finish_ok = !session_bad_r && !keep_bad_r && !oversize_r &&
      (!renumber_r || (body_length_ok && end_34_r && found_10_r && mark_10_r > start_9_r + len_9_r));
  assign desc_push = (state_r == TX_FINISH) && finish_ok;

  always_comb begin
    desc_in = '0;
    desc_in.start = start_ptr_r;
    desc_in.beats = beats_r;
    desc_in.exchange = exchange_r;
    desc_in.desc.session = session_r;
    desc_in.desc.renumber = renumber_r;
    desc_in.desc.marks.body_length = MSG_LEN_W'(body_length);
    desc_in.desc.marks.body_length_offset = OFFSET_W'(start_9_r);
    desc_in.desc.marks.body_length_len = FIELD_LEN_W'(len_9_r);
    desc_in.desc.marks.seq_offset = OFFSET_W'(start_34_r);
    desc_in.desc.marks.seq_len = FIELD_LEN_W'(len_34_r);
    desc_in.desc.marks.checksum_offset = OFFSET_W'(mark_10_r);
    desc_in.desc.marks.msg_len = MSG_LEN_W'(bytes_r);
  end

  alb_fifo #(
      .DEPTH(DESC_DEPTH),
      .WIDTH($bits(msg_desc_t))
  ) u_desc_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (desc_push),
      .i_data (desc_in),
      .o_full (desc_full),
      .i_pop  (desc_pop),
      .o_data (desc_head),
      .o_empty(desc_empty),
      .o_count(desc_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sent <= 1'b0;
      o_dropped <= 1'b0;
    end else begin
      o_sent <= desc_push;
      o_dropped <= ((state_r == TX_FINISH) && !finish_ok) || (header_take && s_tlast);
    end
  end

  assign unused_bits = ^{desc_count, len_34_r[POS_W-1:FIELD_LEN_W], reading_desc_r.start};

  // Reader
  assign desc_pop = !reading_r && !desc_empty;
  assign read_issue = reading_r && (32'(out_count) + 32'(read_pending_r) < OUT_DEPTH - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reading_r <= 1'b0;
      reading_desc_r <= '0;
      read_index_r <= '0;
      rd_ptr_r <= '0;
      read_pending_r <= 1'b0;
      read_first_r <= 1'b0;
      read_last_r <= 1'b0;
    end else begin
      read_pending_r <= read_issue;
      if (desc_pop) begin
        reading_r <= 1'b1;
        reading_desc_r <= desc_head;
        read_index_r <= '0;
        rd_ptr_r <= desc_head.start;
      end else if (read_issue) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
        read_index_r <= read_index_r + 1'b1;
        if (read_index_r == reading_desc_r.beats - 1'b1) reading_r <= 1'b0;
      end
      if (read_issue) begin
        read_first_r <= (read_index_r == '0);
        read_last_r  <= (read_index_r == reading_desc_r.beats - 1'b1);
      end
    end
  end

  // Stored messages have full beats but the last, so tkeep follows from the length
  assign tail = reading_desc_r.desc.marks.msg_len[2:0];

  always_comb begin
    out_in = '0;
    out_in.exchange = reading_desc_r.exchange;
    out_in.beat.data = rd_data;
    out_in.beat.keep = '1;
    if (read_last_r) begin
      for (int j = 0; j < KEEP_W; j++) out_in.beat.keep[j] = (tail == 3'd0) || (3'(j) < tail);
    end
    out_in.beat.first = read_first_r;
    out_in.beat.last = read_last_r;
    out_in.beat.seg_end = read_last_r;
    out_in.beat.desc = reading_desc_r.desc;
  end

  alb_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(out_entry_t))
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (read_pending_r),
      .i_data (out_in),
      .o_full (out_full),
      .i_pop  (out_pop),
      .o_data (out_head),
      .o_empty(out_empty),
      .o_count(out_count)
  );

  assign o_x_valid = !out_empty && out_head.exchange;
  assign o_c_valid = !out_empty && !out_head.exchange;
  assign o_x = out_head.beat;
  assign o_c = out_head.beat;
  assign out_pop = (o_x_valid && i_x_ready) || (o_c_valid && i_c_ready);

`ifndef SYNTHESIS
  // Queue invariants
  a_no_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_beat |-> (used < PTR_W'(DEPTH)))
  else $error("alb_host_tx: write into unread space");
  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_pending_r |-> !out_full)
  else $error("alb_host_tx: output FIFO overrun");
  a_input_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (s_tvalid && !s_tready) |=> (s_tvalid && $stable(
      s_tdata
  ) && $stable(
      s_tkeep
  ) && $stable(
      s_tlast
  )))
  else $error("alb_host_tx: input beat changed before it was taken");
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_x_valid && !i_x_ready) |=> (o_x_valid && $stable(
      o_x
  )))
  else $error("alb_host_tx: exchange beat changed while stalled");
  a_desc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) desc_push |-> !desc_full)
  else $error("alb_host_tx: message queue overrun");
`endif

endmodule
