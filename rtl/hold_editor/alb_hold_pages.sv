// Page pool of a hold buffer: per-page links and the free list.
// Free pages form one linked list that is popped at its head, up to two pages
// a cycle, and a whole message chain is appended at its tail with one link
// write, so a free never waits for the pops of the same cycle. The links sit
// in flops because the writer, the free list and two readers all touch them
// in the same cycle.
module alb_hold_pages
  import alb_hold_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Allocation
    output logic [PAGE_COUNT_W-1:0] o_free_count,
    output logic [1:0][PAGE_W-1:0] o_alloc_page,
    input logic [1:0] i_alloc_count,

    // Link written when a message crosses into a new page
    input logic i_link_we,
    input logic [PAGE_W-1:0] i_link_page,
    input logic [PAGE_W-1:0] i_link_next,

    // Chains freed by the writer, never held off
    input logic i_wfree_valid,
    input page_chain_t i_wfree,

    // Chains freed by the egress
    input logic i_efree_valid,
    output logic o_efree_ready,
    input page_chain_t i_efree,

    // Link reads of the egress
    input  logic [1:0][PAGE_W-1:0] i_read_page,
    output logic [1:0][PAGE_W-1:0] o_read_next
);

  logic [PAGE_W-1:0] link_r[PAGES];
  logic [PAGE_W-1:0] head_r;
  logic [PAGE_W-1:0] tail_r;
  logic [PAGE_COUNT_W-1:0] free_count_r;
  logic empty_after_alloc;

  logic [PAGE_W-1:0] second_page;
  logic [PAGE_W-1:0] head_after_alloc;
  logic free_valid;
  page_chain_t free_chain;

  // Head and the page behind it
  assign second_page     = link_r[head_r];
  assign o_alloc_page[0] = head_r;
  assign o_alloc_page[1] = second_page;
  assign o_free_count    = free_count_r;

  always_comb begin
    case (i_alloc_count)
      2'd0:    head_after_alloc = head_r;
      2'd1:    head_after_alloc = second_page;
      default: head_after_alloc = link_r[second_page];
    endcase
  end

  // One chain pushed per cycle, the writer first
  assign o_efree_ready = !i_wfree_valid;
  assign free_valid    = i_wfree_valid || i_efree_valid;
  assign free_chain    = i_wfree_valid ? i_wfree : i_efree;

  // A chain freed into an empty list becomes the whole list
  assign empty_after_alloc = (free_count_r == PAGE_COUNT_W'(i_alloc_count));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r       <= '0;
      tail_r       <= PAGE_W'(PAGES - 1);
      free_count_r <= PAGE_COUNT_W'(PAGES);
    end else begin
      head_r <= (free_valid && empty_after_alloc) ? free_chain.first_page : head_after_alloc;
      if (free_valid) begin
        tail_r <= free_chain.last_page;
      end
      free_count_r <= free_count_r - PAGE_COUNT_W'(i_alloc_count)
          + (free_valid ? PAGE_COUNT_W'(free_chain.pages) : '0);
    end
  end

  // Links start as one list through every page
  always_ff @(posedge i_clk) begin
    for (int page = 0; page < PAGES; page++) begin
      if (!i_rst_n) begin
        link_r[page] <= PAGE_W'(page + 1);
      end else if (free_valid && free_count_r != '0 && tail_r == PAGE_W'(page)) begin
        link_r[page] <= free_chain.first_page;
      end else if (i_link_we && i_link_page == PAGE_W'(page)) begin
        link_r[page] <= i_link_next;
      end
    end
  end

  for (genvar port = 0; port < 2; port++) begin : g_read
    assign o_read_next[port] = link_r[i_read_page[port]];
  end

`ifndef SYNTHESIS
  a_alloc_available :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    PAGE_COUNT_W'(i_alloc_count) <= free_count_r)
  else $error("alb_hold_pages: allocation from an empty pool");
  a_free_not_beyond_pool :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    free_valid |-> (free_count_r - PAGE_COUNT_W'(i_alloc_count)
                    + PAGE_COUNT_W'(free_chain.pages)) <= PAGE_COUNT_W'(PAGES))
  else $error("alb_hold_pages: more pages freed than allocated");
  a_free_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_valid |-> free_chain.pages != '0)
  else $error("alb_hold_pages: empty chain freed");
  a_link_not_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (free_valid && free_count_r != '0 && i_link_we) |-> (i_link_page != tail_r))
  else $error("alb_hold_pages: link written on the tail of the free list");
`endif

endmodule
