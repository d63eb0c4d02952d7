// Number records and overflow flags of both directions, each in a FIFO whose
// head waits in a register for the op that takes it at R1.
module alb_risk_numbers
  import alb_ptr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic        [1:0] i_num_valid,
    input num_record_t [1:0] i_num,
    input logic        [1:0] i_msg_flag_valid,
    input logic        [1:0] i_msg_overflow,

    input  logic      [1:0] i_pop,
    output risk_num_t [1:0] o_head,
    output logic      [1:0] o_overflow,
    output logic      [1:0] o_empty,
    output logic      [1:0] o_flag_empty
);

  localparam int unsigned NUM_DEPTH = 16;

  function automatic risk_num_t to_num(input num_record_t rec);
    risk_num_t num;
    logic unused_session;
    unused_session = ^rec.session;
    num.seq = rec.seq;
    num.seq_ok = rec.status[NUM_SEQ].present && !rec.status[NUM_SEQ].bad;
    num.new_seq = rec.new_seq;
    num.new_seq_ok = rec.status[NUM_NEW_SEQ].present && !rec.status[NUM_NEW_SEQ].bad;
    num.price = rec.price;
    num.price_abs = rec.price[PRICE_W-1] ? PRICE_W'(-rec.price) : PRICE_W'(rec.price);
    num.price_status = rec.status[NUM_PRICE];
    num.qty = rec.order_qty;
    num.qty_status = rec.status[NUM_ORDER_QTY];
    num.last_px_abs = rec.last_px[PRICE_W-1] ? PRICE_W'(-rec.last_px) : PRICE_W'(rec.last_px);
    num.last_px_status = rec.status[NUM_LAST_PX];
    num.last_qty = rec.last_qty;
    num.last_qty_status = rec.status[NUM_LAST_QTY];
    num.leaves = rec.leaves_qty;
    num.leaves_status = rec.status[NUM_LEAVES_QTY];
    return num;
  endfunction

  for (genvar dir = 0; dir < 2; dir++) begin : g_num
    logic num_full;
    logic flag_full;
    logic [$clog2(NUM_DEPTH+1)-1:0] num_count;
    logic [$clog2(NUM_DEPTH+1)-1:0] flag_count;
    logic head_valid_r;
    risk_num_t head_r;
    risk_num_t queue_out;
    logic queue_empty;
    logic take;

    // The head record waits in a register, so the arithmetic units see a
    // flop and a two-way select instead of the queue's read mux.
    assign take = !head_valid_r || i_pop[dir];

    alb_fifo #(
        .DEPTH(NUM_DEPTH),
        .WIDTH($bits(risk_num_t))
    ) u_num (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (i_num_valid[dir] && !(take && queue_empty)),
        .i_data (to_num(i_num[dir])),
        .o_full (num_full),
        .i_pop  (take && !queue_empty),
        .o_data (queue_out),
        .o_empty(queue_empty),
        .o_count(num_count)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        head_valid_r <= 1'b0;
        head_r <= '0;
      end else if (take) begin
        head_valid_r <= !queue_empty || i_num_valid[dir];
        if (!queue_empty) begin
          head_r <= queue_out;
        end else if (i_num_valid[dir]) begin
          head_r <= to_num(i_num[dir]);
        end
      end
    end

    assign o_head[dir]  = head_r;
    assign o_empty[dir] = !head_valid_r;

    alb_fifo #(
        .DEPTH(NUM_DEPTH),
        .WIDTH(1)
    ) u_flag (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (i_msg_flag_valid[dir]),
        .i_data (i_msg_overflow[dir]),
        .o_full (flag_full),
        .i_pop  (i_pop[dir]),
        .o_data (o_overflow[dir]),
        .o_empty(o_flag_empty[dir]),
        .o_count(flag_count)
    );

`ifndef SYNTHESIS
    // Records never outrun their ops by more than the queue holds
    a_num_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_num_valid[dir] |-> (!num_full && 32'(num_count) < NUM_DEPTH))
    else $error("alb_risk_numbers: number record queue overflow");
    a_flag_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_msg_flag_valid[dir] |-> (!flag_full && 32'(flag_count) < NUM_DEPTH))
    else $error("alb_risk_numbers: overflow flag queue overflow");
`endif
  end

endmodule
