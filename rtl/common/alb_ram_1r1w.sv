// Two-port RAM wrapper (one read, one write port), one-cycle read latency.
// Arrays over 4,096 bits are built from ASAP7 fakeregfile_128x64 macros;
// smaller ones stay in registers. Builds without ALB_ASAP7_MACROS keep
// every array in registers. A read of the word being written returns
// the old word in both forms.
module alb_ram_1r1w #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 32,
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

`ifdef ALB_ASAP7_MACROS
  localparam bit USE_MACRO = (DEPTH * WIDTH) > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif
  localparam int unsigned MACRO_DEPTH = 128;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (USE_MACRO) begin : g_macro
    logic [6:0] raddr;
    logic [6:0] waddr;
    logic [ROW_W-1:0] rrow;
    logic [ROW_W-1:0] wrow;
    logic [COLS*MACRO_WIDTH-1:0] wdata_wide;
    logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] rdata_rows;

    // Address split
    if (ROWS > 1) begin : g_rows
      assign rrow = i_raddr[ADDR_W-1-:ROW_W];
      assign wrow = i_waddr[ADDR_W-1-:ROW_W];
    end else begin : g_one_row
      assign rrow = '0;
      assign wrow = '0;
    end
    assign raddr = 7'(i_raddr);
    assign waddr = 7'(i_waddr);
    assign wdata_wide = (COLS * MACRO_WIDTH)'(i_wdata);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        fakeregfile_128x64 u_macro (
            .rdata_out(rdata_rows[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .raddr_in (raddr),
            .ren_in   (i_re && (rrow == ROW_W'(r))),
            .rclk     (i_clk),
            .waddr_in (waddr),
            .wen_in   (i_we && (wrow == ROW_W'(r))),
            .wdata_in (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}}),
            .wclk     (i_clk)
        );
      end
    end

    // A single row needs no select, and its one-bit row register would index past it
    if (ROWS > 1) begin : g_select
      logic [ROW_W-1:0] rrow_r;

      always_ff @(posedge i_clk) begin
        if (i_re) begin
          rrow_r <= rrow;
        end
      end

      assign o_rdata = WIDTH'(rdata_rows[rrow_r]);
    end else begin : g_single
      assign o_rdata = WIDTH'(rdata_rows[0]);
    end
  end else begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rdata_r <= mem_r[i_raddr];
      end
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
    end

    assign o_rdata = rdata_r;
  end

`ifndef SYNTHESIS
  // Address range
  a_raddr_range :
  assert property (@(posedge i_clk) i_re |-> (32'(i_raddr) < DEPTH))
  else $error("alb_ram_1r1w: read address %0d out of range", i_raddr);
  a_waddr_range :
  assert property (@(posedge i_clk) i_we |-> (32'(i_waddr) < DEPTH))
  else $error("alb_ram_1r1w: write address %0d out of range", i_waddr);
`endif

endmodule
