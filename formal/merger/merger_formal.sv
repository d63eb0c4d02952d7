// Proof harness: the client-out merger keeps messages whole and serves a
// waiting message within one message of each other source.
// The sources are free apart from the stream rules and a length bound per
// source. With STEADY set, the output is always ready and every source sends
// a message's beats back to back, and we also prove a bound in cycles.
module merger_formal
  import alb_ptr_pkg::*;
#(
    parameter bit STEADY = 1'b0,
    localparam int unsigned SOURCES = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic       [SOURCES-1:0] i_src_valid,
    input edit_beat_t [SOURCES-1:0] i_src,
    input logic                     i_ready
);

  localparam int unsigned COUNT_W = 3;
  localparam int unsigned WAIT_W = 4;

  // Longest message per source, in beats (forwarded reports, rejects, host)
  localparam logic [SOURCES-1:0][COUNT_W-1:0] MAX_BEATS = {3'd2, 3'd3, 3'd4};

  logic [SOURCES-1:0] src_ready;
  logic out_valid;
  edit_beat_t out_beat;

  alb_host_merger #(
      .SOURCES(SOURCES)
  ) u_merger (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_src_valid(i_src_valid),
      .o_src_ready(src_ready),
      .i_src      (i_src),
      .o_valid    (out_valid),
      .i_ready    (i_ready),
      .o_beat     (out_beat)
  );

  // First cycle
  logic started = 1'b0;

  always_ff @(posedge i_clk) begin
    started <= 1'b1;
  end

  m_reset_first :
  assume property (@(posedge i_clk) started || !i_rst_n);

  // Source side: handshakes and message state
  logic [SOURCES-1:0] take;
  logic [SOURCES-1:0] start;
  logic [SOURCES-1:0] in_message_r;
  logic [SOURCES-1:0][COUNT_W-1:0] beats_r;
  logic [SOURCES-1:0] offered_r;
  edit_beat_t [SOURCES-1:0] offer_r;

  assign take = i_src_valid & src_ready;

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      start[s] = take[s] && i_src[s].first;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_message_r <= '0;
      beats_r <= '0;
      offered_r <= '0;
    end else begin
      for (int s = 0; s < SOURCES; s++) begin
        offered_r[s] <= i_src_valid[s] && !src_ready[s];
        if (take[s]) begin
          in_message_r[s] <= !i_src[s].last;
          beats_r[s] <= i_src[s].last ? '0 : beats_r[s] + 1'b1;
        end
      end
    end
    offer_r <= i_src;
  end

  // Source rules
  // A source holds an offered beat until it is taken, marks the first beat of
  // each message, and ends a message within its length bound.
  for (genvar s = 0; s < SOURCES; s++) begin : g_source
    m_hold :
    assume property (@(posedge i_clk) !i_rst_n || !offered_r[s]
                     || (i_src_valid[s] && i_src[s] == offer_r[s]));
    m_first :
    assume property (@(posedge i_clk) !i_src_valid[s] || i_src[s].first == !in_message_r[s]);
    m_length :
    assume property (@(posedge i_clk) !i_src_valid[s] || beats_r[s] != MAX_BEATS[s] - 1'b1
                     || i_src[s].last);
    if (STEADY) begin : g_steady
      m_back_to_back :
      assume property (@(posedge i_clk) !i_rst_n || !in_message_r[s] || i_src_valid[s]);
    end
  end

  if (STEADY) begin : g_ready
    m_ready :
    assume property (@(posedge i_clk) i_ready);
  end

  // Whole messages
  // At most one source is taken per cycle, and while one source is inside a
  // message no other source is taken.
  logic [SOURCES-1:0] others_busy;

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      others_busy[s] = |(in_message_r & ~(SOURCES'(1) << s));
    end
  end

  a_busy :
  assert property (@(posedge i_clk) !i_rst_n || u_merger.busy_r == |in_message_r);
  a_last_range :
  assert property (@(posedge i_clk) !i_rst_n || u_merger.last_served_r < SOURCES);
  a_served_current :
  assert property (@(posedge i_clk) !i_rst_n || !u_merger.busy_r
                   || u_merger.last_served_r == u_merger.current_r);
  a_one_take :
  assert property (@(posedge i_clk) !i_rst_n || (take & (take - 1'b1)) == '0);
  for (genvar s = 0; s < SOURCES; s++) begin : g_whole
    a_no_split :
    assert property (@(posedge i_clk) !i_rst_n || !(take[s] && others_busy[s]));
    a_beats_range :
    assert property (@(posedge i_clk) !i_rst_n || beats_r[s] < MAX_BEATS[s]);
    a_lock :
    assert property (@(posedge i_clk) !i_rst_n
                     || in_message_r[s] == (u_merger.busy_r && u_merger.current_r == s));
  end

  // Output: exactly the taken beats, in order, each once
  logic expect_valid_r;
  edit_beat_t expect_beat_r;
  edit_beat_t taken_beat;

  always_comb begin
    taken_beat = '0;
    for (int s = 0; s < SOURCES; s++) begin
      if (take[s]) taken_beat = i_src[s];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_valid_r <= 1'b0;
    end else if (|take) begin
      expect_valid_r <= 1'b1;
    end else if (i_ready) begin
      expect_valid_r <= 1'b0;
    end
    if (|take) expect_beat_r <= taken_beat;
  end

  a_out_valid :
  assert property (@(posedge i_clk) !i_rst_n || out_valid == expect_valid_r);
  a_out_beat :
  assert property (@(posedge i_clk) !i_rst_n || !out_valid || out_beat == expect_beat_r);
  a_no_overrun :
  assert property (@(posedge i_clk) !i_rst_n || !(|take) || !out_valid || i_ready);

  // Never idle while a beat can go
  logic eligible;

  assign eligible = (|in_message_r) ? |(i_src_valid & in_message_r) : |i_src_valid;

  a_work_conserving :
  assert property (@(posedge i_clk) !i_rst_n || !(eligible && (!out_valid || i_ready)) || |take);

  // Waiting messages
  // A source waits from the cycle it offers a first beat until that beat is
  // taken. While it waits, every other source starts at most one message.
  logic [SOURCES-1:0] waiting;
  logic [SOURCES-1:0][SOURCES-1:0] passed_r;
  logic [SOURCES-1:0][WAIT_W-1:0] wait_r;

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      waiting[s] = i_src_valid[s] && !in_message_r[s] && !take[s];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      passed_r <= '0;
      wait_r   <= '0;
    end else begin
      for (int s = 0; s < SOURCES; s++) begin
        if (waiting[s]) begin
          passed_r[s] <= passed_r[s] | start;
          wait_r[s]   <= wait_r[s] + 1'b1;
        end else begin
          passed_r[s] <= '0;
          wait_r[s]   <= '0;
        end
      end
    end
  end

  // Round-robin distance from the last source served
  function automatic logic [1:0] distance(input logic [1:0] last, input int unsigned source);
    return 2'((source + 2 * SOURCES - 32'(last) - 1) % SOURCES);
  endfunction

  for (genvar s = 0; s < SOURCES; s++) begin : g_wait
    for (genvar o = 0; o < SOURCES; o++) begin : g_other
      if (o != s) begin : g_pass
        a_one_message_each :
        assert property (@(posedge i_clk) !i_rst_n || !(waiting[s] && passed_r[s][o] && start[o]));
        // Once a source has passed a waiting one, the grant order puts the
        // waiting source ahead of it.
        a_order :
        assert property (@(posedge i_clk) !i_rst_n || !(waiting[s] && passed_r[s][o]) || distance(
            u_merger.last_served_r, s
        ) < distance(
            u_merger.last_served_r, o
        ));
      end
    end

    if (STEADY) begin : g_bound
      // Cycles a first beat waits, at most the longest message of every other source
      localparam logic [WAIT_W-1:0] BOUND = WAIT_W'(MAX_BEATS[0]) + WAIT_W'(MAX_BEATS[1])
          + WAIT_W'(MAX_BEATS[2]) - WAIT_W'(MAX_BEATS[s]);
      a_wait_bound :
      assert property (@(posedge i_clk) !i_rst_n || wait_r[s] <= BOUND);
      c_wait_bound :
      cover property (@(posedge i_clk) i_rst_n && wait_r[s] == BOUND && take[s]);
    end
  end

endmodule
