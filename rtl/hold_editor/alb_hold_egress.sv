// Hold egress: pairs stored messages with decisions, in order. Descriptors
// move into a short stage where the first line of each message is read ahead
// of its decision. Garbled messages leave the stage without a decision,
// discarded and overflowed ones free their pages, forwarded ones go to the
// scheduler, and admin ones are copied to the admin port behind a header beat
// before they are freed or forwarded.
module alb_hold_egress
  import alb_ptr_pkg::*;
  import alb_hold_pkg::*;
#(
    parameter int unsigned SESSIONS = 64,
    parameter dir_e DIR = DIR_CLIENT,
    parameter int unsigned STAGE_DEPTH = 4,
    parameter int unsigned DEC_DEPTH = 64,
    parameter int unsigned WQ_COUNT_W = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Stored messages
    input logic i_desc_valid,
    input hold_desc_t i_desc,
    output logic o_desc_pop,
    input logic [WMARK_W-1:0] i_wr_pushed,
    input logic [WQ_COUNT_W-1:0] i_wr_count,

    // Decisions, never held off
    input logic i_dec_valid,
    input decision_t i_dec,

    // Line reads and links
    output logic o_rd_req,
    output logic [LINE_W-1:0] o_rd_line,
    input logic i_rd_grant,
    input logic [LINE_BITS-1:0] i_rd_data,
    output logic [PAGE_W-1:0] o_link_page,
    input logic [PAGE_W-1:0] i_link_next,

    // Forwarded message with its first line
    output logic o_new_valid,
    input logic i_new_ready,
    output hold_desc_t o_new_desc,
    output logic [LINE_BITS-1:0] o_new_line,

    // Pages of discarded messages
    output logic o_free_valid,
    input logic i_free_ready,
    output page_chain_t o_free,

    // Admin copies
    output logic o_admin_valid,
    input logic i_admin_ready,
    output logic [DATA_W-1:0] o_admin_data,
    output logic [KEEP_W-1:0] o_admin_keep,
    output logic o_admin_last
);

  localparam int unsigned STAGE_PTR_W = $clog2(STAGE_DEPTH);
  localparam int unsigned STAGE_COUNT_W = $clog2(STAGE_DEPTH + 1);
  localparam int unsigned DEC_COUNT_W = $clog2(DEC_DEPTH + 1);

  typedef enum logic [1:0] {
    ADM_IDLE,
    ADM_HEADER,
    ADM_DATA
  } admin_state_e;

  typedef enum logic [1:0] {
    BUF_EMPTY,
    BUF_PENDING,
    BUF_FULL
  } buf_e;

  // Stage of descriptors with their first lines
  hold_desc_t stage_desc_r[STAGE_DEPTH];
  logic [LINE_BITS-1:0] stage_line_r[STAGE_DEPTH];
  logic [STAGE_PTR_W-1:0] stage_rd_r;
  logic [STAGE_PTR_W-1:0] stage_wr_r;
  logic [STAGE_COUNT_W-1:0] stage_count_r;
  logic fill_pending_r;
  logic [STAGE_PTR_W-1:0] fill_slot_r;

  // Decision queue
  logic dec_empty;
  logic dec_full;
  decision_t dec_queued;
  decision_t dec_head;
  logic dec_push;
  logic dec_pop;
  logic dec_bypass;
  logic [DEC_COUNT_W-1:0] unused_dec_count;

  // Admin copy
  admin_state_e adm_state_r;
  logic adm_done_r;
  logic [SESSION_W-1:0] adm_session_r;
  logic [MSG_LEN_W-1:0] adm_length_r;
  admin_cause_e adm_cause_r;
  buf_e adm_buf_r;
  logic [LINE_BITS-1:0] adm_line_r;
  logic [1:0] adm_index_r;
  logic [MSG_LEN_W-1:0] adm_remaining_r;
  logic [PAGE_W-1:0] adm_page_r;
  logic adm_line_bit_r;
  logic adm_out_valid_r;
  logic [DATA_W-1:0] adm_out_data_r;
  logic [KEEP_W-1:0] adm_out_keep_r;
  logic adm_out_last_r;

  logic free_valid_r;
  page_chain_t free_r;

  // Stage fill
  logic [WMARK_W-1:0] since_mark;
  logic writes_done;
  logic fill_needs_line;
  logic fill_ok;
  logic prefetch_req;
  logic prefetch_go;
  logic admin_req;
  logic admin_go;
  logic fill;

  // Head
  logic head_valid;
  hold_desc_t head;
  logic head_line_ok;
  logic head_has_dec;
  action_e action;
  logic free_slot_ok;
  logic head_done;
  logic head_free;
  logic admin_start;
  logic adm_can_load;
  logic adm_emit;
  logic adm_last_beat;

  // The first line of a message is read only after its writes have left the queue
  assign since_mark = i_wr_pushed - i_desc.wmark;
  assign writes_done = (since_mark >= WMARK_W'(i_wr_count));
  assign fill_needs_line = !i_desc.garbled && !i_desc.overflow && (i_desc.pages != '0);
  assign fill_ok = i_desc_valid && writes_done && !fill_pending_r
      && (stage_count_r != STAGE_COUNT_W'(STAGE_DEPTH));
  assign prefetch_req = fill_ok && fill_needs_line;
  assign fill = fill_ok && (!fill_needs_line || prefetch_go);
  assign o_desc_pop = fill;

  // Admin reads go first, then prefetches
  assign admin_req = (adm_state_r != ADM_IDLE) && (adm_buf_r == BUF_EMPTY)
      && (adm_remaining_r != '0);
  assign o_rd_req = admin_req || prefetch_req;
  assign o_rd_line = admin_req ? {adm_page_r, adm_line_bit_r} : {i_desc.first_page, 1'b0};
  assign admin_go = admin_req && i_rd_grant;
  assign prefetch_go = !admin_req && prefetch_req && i_rd_grant;
  assign o_link_page = adm_page_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_rd_r     <= '0;
      stage_wr_r     <= '0;
      stage_count_r  <= '0;
      fill_pending_r <= 1'b0;
      fill_slot_r    <= '0;
    end else begin
      if (fill) begin
        stage_wr_r <= stage_wr_r + STAGE_PTR_W'(1);
      end
      if (head_done) begin
        stage_rd_r <= stage_rd_r + STAGE_PTR_W'(1);
      end
      stage_count_r  <= stage_count_r + STAGE_COUNT_W'(fill) - STAGE_COUNT_W'(head_done);
      fill_pending_r <= prefetch_go;
      if (prefetch_go) begin
        fill_slot_r <= stage_wr_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fill) begin
      stage_desc_r[stage_wr_r] <= i_desc;
    end
    if (fill_pending_r) begin
      stage_line_r[fill_slot_r] <= i_rd_data;
    end
  end

  // Decision queue
  alb_fifo #(
      .DEPTH(DEC_DEPTH),
      .WIDTH($bits(decision_t))
  ) u_dec_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (dec_push),
      .i_data (i_dec),
      .o_full (dec_full),
      .i_pop  (dec_pop && !dec_bypass),
      .o_data (dec_queued),
      .o_empty(dec_empty),
      .o_count(unused_dec_count)
  );

  // Head of the stage
  assign head_valid = (stage_count_r != '0);
  assign head = stage_desc_r[stage_rd_r];
  assign head_line_ok = !(fill_pending_r && fill_slot_r == stage_rd_r);
  // A decision arriving at an empty queue is used in the same cycle
  assign dec_bypass = dec_empty && i_dec_valid;
  assign dec_head = dec_empty ? i_dec : dec_queued;
  assign head_has_dec = !dec_empty || i_dec_valid;
  assign dec_push = i_dec_valid && !(dec_bypass && dec_pop);
  assign action = head.overflow ? ACT_DISCARD : dec_head.action;
  assign free_slot_ok = !free_valid_r || i_free_ready;

  always_comb begin
    head_done   = 1'b0;
    head_free   = 1'b0;
    admin_start = 1'b0;
    o_new_valid = 1'b0;
    if (head_valid && head.garbled) begin
      head_free = (head.pages != '0);
      head_done = free_slot_ok || !head_free;
    end else if (head_valid && head_has_dec) begin
      case (action)
        ACT_FORWARD: begin
          o_new_valid = head_line_ok;
          head_done   = o_new_valid && i_new_ready;
        end
        ACT_ADMIN, ACT_FORWARD_ADMIN: begin
          admin_start = !adm_done_r && (adm_state_r == ADM_IDLE) && head_line_ok;
          if (adm_done_r && action == ACT_ADMIN) begin
            head_free = 1'b1;
            head_done = free_slot_ok;
          end else if (adm_done_r) begin
            o_new_valid = 1'b1;
            head_done   = i_new_ready;
          end
        end
        default: begin
          head_free = (head.pages != '0);
          head_done = free_slot_ok || !head_free;
        end
      endcase
    end
  end

  assign dec_pop = head_done && !head.garbled;
  assign o_new_desc = head;
  assign o_new_line = stage_line_r[stage_rd_r];

  // Freed chains
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_valid_r <= 1'b0;
      free_r       <= '0;
    end else begin
      if (free_valid_r && i_free_ready) begin
        free_valid_r <= 1'b0;
      end
      if (head_done && head_free) begin
        free_valid_r      <= 1'b1;
        free_r.first_page <= head.first_page;
        free_r.last_page  <= head.last_page;
        free_r.pages      <= head.pages;
      end
    end
  end

  assign o_free_valid = free_valid_r;
  assign o_free = free_r;

  // Admin copy: header beat, then the message
  assign adm_can_load = !adm_out_valid_r || i_admin_ready;
  assign adm_emit = adm_can_load && ((adm_state_r == ADM_HEADER)
      || (adm_state_r == ADM_DATA && adm_buf_r == BUF_FULL));
  assign adm_last_beat = (adm_remaining_r <= MSG_LEN_W'(KEEP_W));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adm_state_r     <= ADM_IDLE;
      adm_done_r      <= 1'b0;
      adm_buf_r       <= BUF_EMPTY;
      adm_index_r     <= '0;
      adm_remaining_r <= '0;
      adm_page_r      <= '0;
      adm_line_bit_r  <= 1'b0;
      adm_session_r   <= '0;
      adm_length_r    <= '0;
      adm_cause_r     <= ADM_SESSION_MSG;
    end else begin
      if (head_done) begin
        adm_done_r <= 1'b0;
      end
      case (adm_state_r)
        ADM_IDLE: begin
          if (admin_start) begin
            adm_state_r     <= ADM_HEADER;
            adm_session_r   <= head.session;
            adm_length_r    <= head.length;
            adm_cause_r     <= dec_head.cause;
            adm_buf_r       <= BUF_FULL;
            adm_index_r     <= '0;
            adm_remaining_r <= head.length;
            adm_page_r      <= head.first_page;
            adm_line_bit_r  <= 1'b1;
          end
        end
        ADM_HEADER: begin
          if (adm_emit) adm_state_r <= ADM_DATA;
        end
        default: begin
          if (adm_emit) begin
            adm_index_r     <= adm_index_r + 2'd1;
            adm_remaining_r <= adm_last_beat ? '0 : adm_remaining_r - MSG_LEN_W'(KEEP_W);
            if (adm_last_beat) begin
              adm_state_r <= ADM_IDLE;
              adm_done_r  <= 1'b1;
              adm_buf_r   <= BUF_EMPTY;
            end else if (adm_index_r == 2'(BEATS_PER_LINE - 1)) begin
              adm_buf_r <= BUF_EMPTY;
            end
          end
          if (admin_go) begin
            adm_buf_r      <= BUF_PENDING;
            adm_line_bit_r <= !adm_line_bit_r;
            if (adm_line_bit_r) begin
              adm_page_r <= i_link_next;
            end
          end
          if (adm_buf_r == BUF_PENDING) begin
            adm_buf_r <= BUF_FULL;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (admin_start) begin
      adm_line_r <= stage_line_r[stage_rd_r];
    end else if (adm_buf_r == BUF_PENDING) begin
      adm_line_r <= i_rd_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adm_out_valid_r <= 1'b0;
      adm_out_data_r  <= '0;
      adm_out_keep_r  <= '0;
      adm_out_last_r  <= 1'b0;
    end else if (adm_can_load) begin
      adm_out_valid_r <= adm_emit;
      if (adm_state_r == ADM_HEADER) begin
        adm_out_data_r        <= '0;
        adm_out_data_r[7:0]   <= adm_cause_r;
        adm_out_data_r[8]     <= DIR;
        adm_out_data_r[21:16] <= adm_session_r;
        adm_out_data_r[42:32] <= adm_length_r;
        adm_out_keep_r        <= '1;
        adm_out_last_r        <= 1'b0;
      end else begin
        adm_out_data_r <= adm_line_r[DATA_W*adm_index_r+:DATA_W];
        adm_out_keep_r <= keep_of(adm_remaining_r);
        adm_out_last_r <= adm_last_beat;
      end
    end
  end

  assign o_admin_valid = adm_out_valid_r;
  assign o_admin_data  = adm_out_data_r;
  assign o_admin_keep  = adm_out_keep_r;
  assign o_admin_last  = adm_out_last_r;

`ifndef SYNTHESIS
  a_dec_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_push |-> !dec_full)
  else $error("alb_hold_egress: decision queue overflow");
  a_dec_session :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (head_valid && !head.garbled && head_has_dec) |-> (dec_head.session == head.session))
  else
    $error(
        "alb_hold_egress: decision for session %0d paired with a message of session %0d",
        dec_head.session,
        head.session
    );
  a_admin_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_admin_valid && !i_admin_ready) |=> (o_admin_valid && $stable(
      o_admin_data
  )))
  else $error("alb_hold_egress: admin beat changed while stalled");
  a_new_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_new_valid && !i_new_ready) |=> o_new_valid)
  else $error("alb_hold_egress: forwarded message withdrawn");
`endif

endmodule
