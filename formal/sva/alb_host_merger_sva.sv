// Simulation checks of the client-out merger, bound to every instance.
// These are the merger proof's properties as concurrent assertions: whole
// messages, the exact beat order on the output, no idle cycle while a beat
// can go, and at most one message of every other source ahead of a waiting one.
module alb_host_merger_sva
  import alb_ptr_pkg::*;
#(
    parameter int unsigned SOURCES = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic       [SOURCES-1:0] i_src_valid,
    input logic       [SOURCES-1:0] o_src_ready,
    input edit_beat_t [SOURCES-1:0] i_src,

    input logic       o_valid,
    input logic       i_ready,
    input edit_beat_t o_beat
);

  // Handshakes and message state
  logic [SOURCES-1:0] take;
  logic [SOURCES-1:0] start;
  logic [SOURCES-1:0] in_message_r;
  logic [SOURCES-1:0] others_busy;
  edit_beat_t taken_beat;

  assign take = i_src_valid & o_src_ready;

  always_comb begin
    taken_beat = '0;
    for (int s = 0; s < SOURCES; s++) begin
      start[s] = take[s] && i_src[s].first;
      others_busy[s] = |(in_message_r & ~(SOURCES'(1) << s));
      if (take[s]) taken_beat = i_src[s];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_message_r <= '0;
    end else begin
      for (int s = 0; s < SOURCES; s++) begin
        if (take[s]) in_message_r[s] <= !i_src[s].last;
      end
    end
  end

  // Output beat owed
  logic owed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= 1'b0;
    end else if (|take) begin
      owed_r <= 1'b1;
    end else if (i_ready) begin
      owed_r <= 1'b0;
    end
  end

  // Waiting messages
  logic [SOURCES-1:0] waiting;
  logic [SOURCES-1:0][SOURCES-1:0] passed_r;

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      waiting[s] = i_src_valid[s] && !in_message_r[s] && !take[s];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      passed_r <= '0;
    end else begin
      for (int s = 0; s < SOURCES; s++) begin
        passed_r[s] <= waiting[s] ? (passed_r[s] | (start & ~(SOURCES'(1) << s))) : '0;
      end
    end
  end

  logic eligible;

  assign eligible = (|in_message_r) ? |(i_src_valid & in_message_r) : |i_src_valid;

  // Whole messages
  a_one_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(take))
  else $error("alb_host_merger: two sources taken in one cycle");

  for (genvar s = 0; s < SOURCES; s++) begin : g_source
    a_first_marked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_src_valid[s] |-> (i_src[s].first == !in_message_r[s]))
    else $error("alb_host_merger: source %0d first flag does not match its message", s);
    a_no_split :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) take[s] |-> !others_busy[s])
    else $error("alb_host_merger: source %0d taken inside another source's message", s);
  end

  // Output order
  a_out_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|take) |=> (o_valid && o_beat == $past(
      taken_beat
  )))
  else $error("alb_host_merger: output beat is not the beat taken");
  a_out_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == owed_r)
  else $error("alb_host_merger: output valid without a beat owed");
  a_work_conserving :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (eligible && (!o_valid || i_ready)) |-> (|take))
  else $error("alb_host_merger: idle while a beat can go");

  // Wait bound
  for (genvar s = 0; s < SOURCES; s++) begin : g_wait
    for (genvar o = 0; o < SOURCES; o++) begin : g_other
      if (o != s) begin : g_pass
        a_one_message_each :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (waiting[s] && passed_r[s][o]) |-> !start[o])
        else $error("alb_host_merger: source %0d passed twice by source %0d", s, o);
      end
    end

    c_passed :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) take[s] && (|passed_r[s]));
  end

endmodule
