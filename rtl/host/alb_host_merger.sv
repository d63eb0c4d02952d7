// Client-out merger: forwarded reports, reject reports and host messages.
// A source is granted for one whole message, and the grant goes round robin
// from the source after the last one served, so a waiting message is passed
// by at most one message of each other source.
module alb_host_merger
  import alb_ptr_pkg::*;
#(
    parameter int unsigned SOURCES = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic       [SOURCES-1:0] i_src_valid,
    output logic       [SOURCES-1:0] o_src_ready,
    input  edit_beat_t [SOURCES-1:0] i_src,

    output logic       o_valid,
    input  logic       i_ready,
    output edit_beat_t o_beat
);

  localparam int unsigned SOURCE_W = $clog2(SOURCES);

  logic busy_r;
  logic [SOURCE_W-1:0] current_r;
  logic [SOURCE_W-1:0] last_served_r;
  logic grant_valid;
  logic [SOURCE_W-1:0] grant;
  logic [SOURCE_W-1:0] source;
  logic out_valid_r;
  edit_beat_t out_beat_r;
  logic out_free;
  logic take;
  logic source_valid;
  edit_beat_t source_beat;

  // Round robin from the source after the last one served
  always_comb begin
    int unsigned candidate;
    grant_valid = 1'b0;
    grant = '0;
    for (int step = SOURCES; step >= 1; step--) begin
      candidate = 32'(last_served_r) + 32'(step);
      if (candidate >= SOURCES) candidate = candidate - SOURCES;
      for (int k = 0; k < SOURCES; k++) begin
        if (candidate == k && i_src_valid[k]) begin
          grant_valid = 1'b1;
          grant = SOURCE_W'(k);
        end
      end
    end
  end

  assign source = busy_r ? current_r : grant;
  assign out_free = !out_valid_r || i_ready;
  assign take = out_free && (busy_r || grant_valid) && source_valid;

  always_comb begin
    source_valid = 1'b0;
    source_beat  = '0;
    for (int s = 0; s < SOURCES; s++) begin
      if (source == SOURCE_W'(s)) begin
        source_valid = i_src_valid[s];
        source_beat  = i_src[s];
      end
    end
  end

  always_comb begin
    o_src_ready = '0;
    o_src_ready[source] = i_rst_n && out_free && (busy_r || grant_valid);
  end

  // Message lock
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      current_r <= '0;
      last_served_r <= SOURCE_W'(SOURCES - 1);
    end else if (take) begin
      busy_r <= !source_beat.last;
      current_r <= source;
      last_served_r <= source;
    end
  end

  // Output register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_beat_r  <= '0;
    end else if (out_free) begin
      out_valid_r <= take;
      if (take) out_beat_r <= source_beat;
    end
  end

  assign o_valid = out_valid_r;
  assign o_beat  = out_beat_r;

`ifndef SYNTHESIS
  // Whole messages only
  a_first_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (take && !busy_r) |-> source_beat.first)
  else $error("alb_host_merger: message from source %0d starts without its first beat", source);
  a_no_first_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (take && busy_r) |-> !source_beat.first)
  else $error("alb_host_merger: source %0d starts a message inside another", source);
  for (genvar s = 0; s < SOURCES; s++) begin : g_source_checks
    a_source_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_src_valid[s] && !o_src_ready[s]) |=> (i_src_valid[s] && $stable(
        i_src[s]
    )))
    else $error("alb_host_merger: source %0d changed a beat before it was taken", s);
  end
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_valid && !i_ready) |=> (o_valid && $stable(
      o_beat
  )))
  else $error("alb_host_merger: output beat changed while stalled");
`endif

endmodule
