// Single-port RAM wrapper, one-cycle read latency. Arrays over 4,096 bits are
// built from ASAP7 fakeram7 macros (2048x39 for narrow words, 256x256
// otherwise); smaller ones stay in registers.
module alb_ram_1rw #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef ALB_ASAP7_MACROS
  localparam bit USE_MACRO = (DEPTH * WIDTH) > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif
  localparam bit NARROW = WIDTH <= 39;
  localparam int unsigned MACRO_DEPTH = NARROW ? 2048 : 256;
  localparam int unsigned MACRO_WIDTH = NARROW ? 39 : 256;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (USE_MACRO) begin : g_macro
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [ROW_W-1:0] row;
    logic [COLS*MACRO_WIDTH-1:0] wdata_wide;
    logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] rdata_rows;

    // Address split
    if (ROWS > 1) begin : g_rows
      assign row = i_addr[ADDR_W-1-:ROW_W];
    end else begin : g_one_row
      assign row = '0;
    end
    assign macro_addr = MACRO_ADDR_W'(i_addr);
    assign wdata_wide = (COLS * MACRO_WIDTH)'(i_wdata);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic ce;
        assign ce = i_en && (row == ROW_W'(r));
        if (NARROW) begin : g_narrow
          fakeram7_2048x39 u_macro (
              .rd_out (rdata_rows[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .addr_in(macro_addr),
              .we_in  (i_we),
              .wd_in  (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .clk    (i_clk),
              .ce_in  (ce)
          );
        end else begin : g_wide
          fakeram7_256x256 u_macro (
              .rd_out (rdata_rows[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .addr_in(macro_addr),
              .we_in  (i_we),
              .wd_in  (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .clk    (i_clk),
              .ce_in  (ce)
          );
        end
      end
    end

    // A single row needs no select, and its one-bit row register would index past it
    if (ROWS > 1) begin : g_select
      logic [ROW_W-1:0] row_r;

      always_ff @(posedge i_clk) begin
        if (i_en && !i_we) begin
          row_r <= row;
        end
      end

      assign o_rdata = WIDTH'(rdata_rows[row_r]);
    end else begin : g_single
      assign o_rdata = WIDTH'(rdata_rows[0]);
    end
  end else begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem_r[i_addr] <= i_wdata;
        end else begin
          rdata_r <= mem_r[i_addr];
        end
      end
    end

    assign o_rdata = rdata_r;
  end

`ifndef SYNTHESIS
  // Address range
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> (32'(i_addr) < DEPTH))
  else $error("alb_ram_1rw: address %0d out of range", i_addr);
`endif

endmodule
