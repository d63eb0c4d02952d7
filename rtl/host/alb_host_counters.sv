// Event counters of the whole block, 48 bits each
module alb_host_counters
  import alb_ptr_pkg::*;
#(
    localparam int unsigned INDEX_W = $clog2(COUNTERS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [COUNTERS-1:0] i_inc,
    input logic [1:0][3:0] i_discard_bytes,

    input  logic [  INDEX_W-1:0] i_read_index,
    output logic [COUNTER_W-1:0] o_read_value
);

  logic [COUNTERS-1:0] inc_r;
  logic [1:0][3:0] discard_bytes_r;
  logic [COUNTERS-1:0][COUNTER_W-1:0] count_r;
  logic [COUNTERS-1:0][3:0] step;

  // Event inputs come from every unit, so they are registered first
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inc_r <= '0;
      discard_bytes_r <= '0;
    end else begin
      inc_r <= i_inc;
      discard_bytes_r <= i_discard_bytes;
    end
  end

  always_comb begin
    for (int c = 0; c < COUNTERS; c++) begin
      step[c] = {3'd0, inc_r[c]};
    end
    step[CNT_C_DISCARD_BYTES] = discard_bytes_r[DIR_CLIENT];
    step[CNT_X_DISCARD_BYTES] = discard_bytes_r[DIR_EXCHANGE];
  end

  // Counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      for (int c = 0; c < COUNTERS; c++) begin
        count_r[c] <= count_r[c] + COUNTER_W'(step[c]);
      end
    end
  end

  assign o_read_value = count_r[i_read_index];

`ifndef SYNTHESIS
  // Byte counts
  a_discard_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_discard_bytes[0] <= 4'd8) && (i_discard_bytes[1] <= 4'd8))
  else $error("alb_host_counters: more than eight discarded bytes in a beat");
`endif

endmodule
