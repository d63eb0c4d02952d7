// Host-placed two-way table of two-slot buckets (Symbol or Account)
module alb_key_table
  import alb_ptr_pkg::*;
#(
    parameter int unsigned BUCKETS = 128,
    parameter int unsigned INDEX_W = 8,
    localparam int unsigned BUCKET_W = (BUCKETS > 1) ? $clog2(BUCKETS) : 1,
    localparam int unsigned KEY_CHARS_W = SYMBOL_CHARS * 8,
    localparam int unsigned SLOT_W = 1 + INDEX_W + KEY_CHARS_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Probe, answered one cycle later
    input  logic                                             i_rd_en,
    input  logic [            1:0][BUCKET_W-1:0]             i_rd_bucket,
    input  logic [KEY_CHARS_W-1:0]                           i_key,
    output logic                                             o_found,
    output logic [    INDEX_W-1:0]                           o_index,
    output logic [            1:0][         1:0][SLOT_W-1:0] o_slot,

    // Slot write from the host, or all four slots of a bucket in the init sweep
    input logic                i_wr_en,
    input logic                i_wr_all,
    input logic                i_wr_way,
    input logic                i_wr_slot,
    input logic [BUCKET_W-1:0] i_wr_bucket,
    input logic [  SLOT_W-1:0] i_wr_data
);

  typedef struct packed {
    logic valid;
    logic [INDEX_W-1:0] index;
    logic [KEY_CHARS_W-1:0] key;
  } slot_t;

  logic [KEY_CHARS_W-1:0] key_r;
  slot_t [1:0][1:0] slot_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      key_r <= '0;
    end else if (i_rd_en) begin
      key_r <= i_key;
    end
  end

  // One RAM per way and slot
  for (genvar way = 0; way < 2; way++) begin : g_way
    for (genvar slot = 0; slot < 2; slot++) begin : g_slot
      logic [SLOT_W-1:0] rdata;

      alb_ram_1r1w #(
          .DEPTH(BUCKETS),
          .WIDTH(SLOT_W)
      ) u_ram (
          .i_clk  (i_clk),
          .i_re   (i_rd_en),
          .i_raddr(i_rd_bucket[way]),
          .o_rdata(rdata),
          .i_we   (i_wr_en && (i_wr_all || (i_wr_way == 1'(way) && i_wr_slot == 1'(slot)))),
          .i_waddr(i_wr_bucket),
          .i_wdata(i_wr_data)
      );

      assign slot_q[way][slot] = slot_t'(rdata);
      assign o_slot[way][slot] = rdata;
    end
  end

  // Key compare
  always_comb begin
    o_found = 1'b0;
    o_index = '0;
    for (int way = 0; way < 2; way++) begin
      for (int slot = 0; slot < 2; slot++) begin
        if (slot_q[way][slot].valid && (slot_q[way][slot].key == key_r) && !o_found) begin
          o_found = 1'b1;
          o_index = slot_q[way][slot].index;
        end
      end
    end
  end

endmodule
