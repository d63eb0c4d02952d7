// Two-port RAM wrapper (one read, one write port), one-cycle read latency
module alb_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata
);

  // Storage
  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  // A read of the address being written returns the old word, as the macro does
  always_ff @(posedge i_clk) begin
    if (i_re) begin
      rdata_r <= mem_r[i_raddr];
    end
    if (i_we) begin
      mem_r[i_waddr] <= i_wdata;
    end
  end

  assign o_rdata = rdata_r;

`ifndef SYNTHESIS
  // Address range
  a_raddr_range :
  assert property (@(posedge i_clk) i_re |-> (i_raddr < ADDR_W'(DEPTH)))
  else $error("alb_ram_1r1w: read address %0d out of range", i_raddr);
  a_waddr_range :
  assert property (@(posedge i_clk) i_we |-> (i_waddr < ADDR_W'(DEPTH)))
  else $error("alb_ram_1r1w: write address %0d out of range", i_waddr);
`endif

endmodule
