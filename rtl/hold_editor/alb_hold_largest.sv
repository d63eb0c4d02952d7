// Index of the largest of many sizes, by a tree of compares. The tree is
// registered after its third level from the top, so the answer is two
// cycles old and its user must check the entry again before acting on it.
module alb_hold_largest #(
    parameter  int unsigned ENTRIES = 64,
    parameter  int unsigned SIZE_W  = 11,
    localparam int unsigned INDEX_W = $clog2(ENTRIES)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [SIZE_W-1:0] i_size[ENTRIES],
    output logic o_valid,
    output logic [INDEX_W-1:0] o_index
);

  // Nodes 8 to 15 cover every leaf when there are at least eight
  localparam int unsigned CUT = 8;

  logic [SIZE_W-1:0] size_level[2*ENTRIES];
  logic [INDEX_W-1:0] index_level[2*ENTRIES];
  logic [SIZE_W-1:0] cut_size_r[CUT];
  logic [INDEX_W-1:0] cut_index_r[CUT];
  logic [SIZE_W-1:0] top_size[2*CUT];
  logic [INDEX_W-1:0] top_index[2*CUT];
  logic valid_r;
  logic [INDEX_W-1:0] index_r;

  // Lower levels
  always_comb begin
    for (int leaf = 0; leaf < ENTRIES; leaf++) begin
      size_level[ENTRIES+leaf]  = i_size[leaf];
      index_level[ENTRIES+leaf] = INDEX_W'(leaf);
    end
    for (int node = ENTRIES - 1; node >= CUT; node--) begin
      if (size_level[2*node+1] > size_level[2*node]) begin
        size_level[node]  = size_level[2*node+1];
        index_level[node] = index_level[2*node+1];
      end else begin
        size_level[node]  = size_level[2*node];
        index_level[node] = index_level[2*node];
      end
    end
    for (int node = 0; node < CUT; node++) begin
      size_level[node]  = '0;
      index_level[node] = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int node = 0; node < CUT; node++) begin
        cut_size_r[node]  <= '0;
        cut_index_r[node] <= '0;
      end
    end else begin
      for (int node = 0; node < CUT; node++) begin
        cut_size_r[node]  <= size_level[CUT+node];
        cut_index_r[node] <= index_level[CUT+node];
      end
    end
  end

  // Top levels
  always_comb begin
    for (int node = 0; node < CUT; node++) begin
      top_size[CUT+node]  = cut_size_r[node];
      top_index[CUT+node] = cut_index_r[node];
    end
    for (int node = CUT - 1; node >= 1; node--) begin
      if (top_size[2*node+1] > top_size[2*node]) begin
        top_size[node]  = top_size[2*node+1];
        top_index[node] = top_index[2*node+1];
      end else begin
        top_size[node]  = top_size[2*node];
        top_index[node] = top_index[2*node];
      end
    end
    top_size[0]  = '0;
    top_index[0] = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      index_r <= '0;
    end else begin
      valid_r <= (top_size[1] != '0);
      index_r <= top_index[1];
    end
  end

  assign o_valid = valid_r;
  assign o_index = index_r;

`ifndef SYNTHESIS
  initial begin
    assert (ENTRIES >= CUT)
    else $error("alb_hold_largest: needs at least %0d entries", CUT);
  end
`endif

endmodule
