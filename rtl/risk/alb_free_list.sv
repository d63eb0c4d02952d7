// Free list of order indices: a ring in a 1R1W RAM with a two-entry
// prefetch buffer in front, so one index can be taken every cycle.
// Returned indices fill the buffer before they go to the RAM, so an index
// freed at W can be taken by the op right behind.
module alb_free_list #(
    parameter  int unsigned ORDERS  = 8192,
    localparam int unsigned INDEX_W = $clog2(ORDERS),
    localparam int unsigned COUNT_W = INDEX_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Loading during the init sweep
    input logic               i_sweep_valid,
    input logic [INDEX_W-1:0] i_sweep_index,

    // Take one index
    input  logic               i_pop,
    output logic [INDEX_W-1:0] o_head,
    output logic               o_avail,
    output logic               o_avail_next,

    // Return up to two indices
    input logic [1:0]              i_push,
    input logic [1:0][INDEX_W-1:0] i_push_index
);

  localparam int unsigned QUEUE_DEPTH = 4;

  logic [INDEX_W-1:0] rd_ptr_r;
  logic [INDEX_W-1:0] wr_ptr_r;
  logic [COUNT_W-1:0] ram_count_r;
  logic [1:0][INDEX_W-1:0] buffer_r;
  logic [1:0] buffer_count_r;
  logic read_pending_r;
  logic [INDEX_W-1:0] ram_q;

  // Returned indices wait here for the RAM write port
  logic [QUEUE_DEPTH-1:0][INDEX_W-1:0] queue_r;
  logic [2:0] queue_count_r;
  logic queue_write;
  logic queue_to_buffer;
  logic read_now;
  logic [1:0] buffer_after_pop;
  logic [1:0] buffer_space;
  logic [1:0] push_to_buffer;
  logic [1:0] buffer_next;

  // Buffer refill: pending read, returned indices, queue head, then the RAM
  always_comb begin
    logic [1:0] space;
    buffer_after_pop = buffer_count_r - 2'(i_pop);
    buffer_space = 2'd2 - buffer_after_pop - 2'(read_pending_r);
    space = buffer_space;
    for (int push = 0; push < 2; push++) begin
      push_to_buffer[push] = i_push[push] && (space != '0);
      space = space - 2'(push_to_buffer[push]);
    end
    queue_to_buffer = (queue_count_r != '0) && (space != '0);
    space = space - 2'(queue_to_buffer);
    buffer_next = 2'd2 - space;
  end

  assign queue_write = (queue_count_r != '0) && !queue_to_buffer && !i_sweep_valid;

  alb_ram_1r1w #(
      .DEPTH(ORDERS),
      .WIDTH(INDEX_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (read_now),
      .i_raddr(rd_ptr_r),
      .o_rdata(ram_q),
      .i_we   (i_sweep_valid || queue_write),
      .i_waddr(i_sweep_valid ? i_sweep_index : wr_ptr_r),
      .i_wdata(i_sweep_valid ? i_sweep_index : queue_r[0])
  );

  // Prefetch
  assign read_now = !i_sweep_valid && (ram_count_r != '0) && (buffer_next < 2'd2);

  assign o_head = buffer_r[0];
  assign o_avail = (buffer_count_r != '0);
  assign o_avail_next = (buffer_next != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      ram_count_r <= '0;
      buffer_r <= '0;
      buffer_count_r <= '0;
      read_pending_r <= 1'b0;
    end else begin
      logic [1:0] count;
      logic [1:0][INDEX_W-1:0] buffer;
      if (i_sweep_valid) begin
        ram_count_r <= ram_count_r + 1'b1;
      end else begin
        ram_count_r <= ram_count_r - COUNT_W'(read_now) + COUNT_W'(queue_write);
        wr_ptr_r <= wr_ptr_r + INDEX_W'(queue_write);
      end
      rd_ptr_r <= rd_ptr_r + INDEX_W'(read_now);
      read_pending_r <= read_now;

      buffer = buffer_r;
      count  = buffer_count_r;
      if (i_pop) begin
        buffer[0] = buffer[1];
        count = count - 1'b1;
      end
      if (read_pending_r) begin
        buffer[count[0]] = ram_q;
        count = count + 1'b1;
      end
      for (int push = 0; push < 2; push++) begin
        if (push_to_buffer[push]) begin
          buffer[count[0]] = i_push_index[push];
          count = count + 1'b1;
        end
      end
      if (queue_to_buffer) begin
        buffer[count[0]] = queue_r[0];
        count = count + 1'b1;
      end
      buffer_r <= buffer;
      buffer_count_r <= count;
    end
  end

  // Return queue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_r <= '0;
      queue_count_r <= '0;
    end else begin
      logic [QUEUE_DEPTH-1:0][INDEX_W-1:0] queue;
      logic [2:0] count;
      queue = queue_r;
      count = queue_count_r;
      if (queue_write || queue_to_buffer) begin
        for (int entry = 0; entry < QUEUE_DEPTH - 1; entry++) begin
          queue[entry] = queue[entry+1];
        end
        count = count - 1'b1;
      end
      for (int push = 0; push < 2; push++) begin
        if (i_push[push] && !push_to_buffer[push]) begin
          queue[count[1:0]] = i_push_index[push];
          count = count + 1'b1;
        end
      end
      queue_r <= queue;
      queue_count_r <= count;
    end
  end

`ifndef SYNTHESIS
  // Handshakes
  a_no_pop_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_avail)
  else $error("alb_free_list: index taken from an empty list");
  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (queue_count_r - 3'(queue_write || queue_to_buffer) + 3'(i_push[0] && !push_to_buffer[0]) +
     3'(i_push[1] && !push_to_buffer[1])) <= 3'(QUEUE_DEPTH))
  else $error("alb_free_list: return queue overflow");
  a_buffer_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (COUNT_W'(buffer_after_pop) + COUNT_W'(read_pending_r)) <= COUNT_W'(2))
  else $error("alb_free_list: prefetch buffer overflow");
  a_free_index_in_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_sweep_valid)
    ((queue_count_r != '0) || read_pending_r) |-> o_avail_next)
  else $error("alb_free_list: a free index is held back from the next take");
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ram_count_r + COUNT_W'(buffer_count_r)) <= COUNT_W'(ORDERS))
  else $error("alb_free_list: more free indices than orders");
`endif

endmodule
