// Per-session state of the decision pipeline: the expected inbound 34 of
// each direction, the client epoch, the stop bit and the token bucket, in
// registers. Ops read and update it in the decision stage, so the op behind
// sees the update of the op ahead. The bucket is read three cycles early for
// its refill, so the takes of the last three decisions are forwarded,
// refilled cycle by cycle.
module alb_session_state
  import alb_ptr_pkg::*;
#(
    parameter int unsigned SESSIONS = 64,
    parameter int unsigned RELEASE_DELAY = 14,
    localparam int unsigned TOKEN_W = 32,
    localparam int unsigned STAMP_W = 48,
    localparam int unsigned RATE_W = 16,
    localparam int unsigned DEPTH_W = 16,
    localparam int unsigned INDEX_W = $clog2(SESSIONS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Token refill: the bucket is selected three cycles before the decision
    // and refilled in the two cycles after
    input logic                 i_select_session_valid,
    input logic [SESSION_W-1:0] i_select_session,
    input logic                 i_refill_valid,

    // Decision stage
    input  logic [SESSION_W-1:0] i_session,
    input  dir_e                 i_dir,
    output logic [    SEQ_W-1:0] o_expected,
    output logic [    SEQ_W-1:0] o_expected_client,
    output logic [    SEQ_W-1:0] o_expected_exchange,
    output logic [  EPOCH_W-1:0] o_epoch_client,
    output logic                 o_stopped,
    output logic [  TOKEN_W-1:0] o_tokens,
    output logic [   RATE_W-1:0] o_rate,
    output logic [  DEPTH_W-1:0] o_depth,

    // Updates by the op in the decision stage
    input logic             i_seq_write,
    input logic [SEQ_W-1:0] i_seq_value,
    input logic             i_stop,
    input logic             i_take_token,

    // Host session write, in the decision stage like any op
    input logic               i_host_write,
    input logic [        2:0] i_host_mask,
    input logic [  SEQ_W-1:0] i_host_client_seq,
    input logic [  SEQ_W-1:0] i_host_exchange_seq,
    input logic [ RATE_W-1:0] i_host_rate,
    input logic [DEPTH_W-1:0] i_host_depth,

    input  logic                 i_release_valid,
    input  logic [SESSION_W-1:0] i_release_session,
    output logic [ SESSIONS-1:0] o_stopped_all
);

  localparam logic [TOKEN_W-1:0] ONE_TOKEN = TOKEN_W'(1 << 16);

  logic [SEQ_W-1:0] expected_r[2][SESSIONS];
  logic [EPOCH_W-1:0] epoch_r[SESSIONS];
  logic [SESSIONS-1:0] stopped_r;
  logic [TOKEN_W-1:0] tokens_r[SESSIONS];
  logic [STAMP_W-1:0] last_r[SESSIONS];
  logic [RATE_W-1:0] rate_r[SESSIONS];
  logic [DEPTH_W-1:0] depth_r[SESSIONS];
  logic [STAMP_W-1:0] now_r;

  // Free-running stamp for the lazy refill
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
    end else begin
      now_r <= now_r + 1'b1;
    end
  end

  // Refill, two cycles
  logic refill_valid;
  logic [TOKEN_W-1:0] refilled_tokens;
  logic [TOKEN_W-1:0] tokens;
  logic [STAMP_W-1:0] stamp_r[2];

  logic [INDEX_W-1:0] select_session;
  logic [INDEX_W-1:0] session;
  logic [TOKEN_W-1:0] select_tokens_r;
  logic [STAMP_W-1:0] select_last_r;
  logic [RATE_W-1:0] select_rate_r;
  logic [DEPTH_W-1:0] select_depth_r;

  // Host commands may name a session out of range; they are refused and read session 0
  assign select_session = (32'(i_select_session) < SESSIONS) ? i_select_session[INDEX_W-1:0] : '0;
  assign session = (32'(i_session) < SESSIONS) ? i_session[INDEX_W-1:0] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      select_tokens_r <= '0;
      select_last_r   <= '0;
      select_rate_r   <= '0;
      select_depth_r  <= '0;
    end else if (i_select_session_valid) begin
      select_tokens_r <= tokens_r[select_session];
      select_last_r   <= last_r[select_session];
      select_rate_r   <= rate_r[select_session];
      select_depth_r  <= depth_r[select_session];
    end
  end

  alb_token_refill u_refill (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_refill_valid),
      .i_tokens(select_tokens_r),
      .i_last  (select_last_r),
      .i_now   (now_r),
      .i_rate  (select_rate_r),
      .i_depth (select_depth_r),
      .o_valid (refill_valid),
      .o_tokens(refilled_tokens)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stamp_r[0] <= '0;
      stamp_r[1] <= '0;
    end else begin
      stamp_r[0] <= now_r;
      stamp_r[1] <= stamp_r[0];
    end
  end

  // Takes of the last three decisions, each refilled to the stamp of the op
  // that meets it in the decision stage
  localparam int unsigned TAKE_HISTORY = 3;

  typedef struct packed {
    logic valid;
    logic [INDEX_W-1:0] session;
    logic [TOKEN_W-1:0] tokens;
    logic [RATE_W-1:0] rate;
    logic [TOKEN_W-1:0] cap;
  } take_t;

  take_t [TAKE_HISTORY-1:0] take_r;

  function automatic logic [TOKEN_W-1:0] refill_one(input logic [TOKEN_W-1:0] value,
                                                    input logic [RATE_W-1:0] rate,
                                                    input logic [TOKEN_W-1:0] cap);
    logic [TOKEN_W:0] sum;
    sum = (TOKEN_W + 1)'(value) + (TOKEN_W + 1)'(rate);
    return (sum > (TOKEN_W + 1)'(cap)) ? cap : TOKEN_W'(sum);
  endfunction

  always_comb begin
    tokens = refilled_tokens;
    for (int back = TAKE_HISTORY - 1; back >= 0; back--) begin
      if (take_r[back].valid && take_r[back].session == session) tokens = take_r[back].tokens;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_r <= '0;
    end else begin
      for (int back = 1; back < TAKE_HISTORY; back++) begin
        take_r[back] <= take_r[back-1];
        take_r[back].tokens <= refill_one(
            take_r[back-1].tokens, take_r[back-1].rate, take_r[back-1].cap
        );
      end
      take_r[0].valid <= i_take_token;
      take_r[0].session <= session;
      take_r[0].tokens <= refill_one(
          tokens - ONE_TOKEN, rate_r[session], TOKEN_W'(depth_r[session]) << 16
      );
      take_r[0].rate <= rate_r[session];
      take_r[0].cap <= TOKEN_W'(depth_r[session]) << 16;
      // A host write of the settings fills the bucket for the ops behind it
      if (i_host_write && i_host_mask[2]) begin
        take_r[0].valid  <= 1'b1;
        take_r[0].tokens <= TOKEN_W'(i_host_depth) << 16;
        take_r[0].rate   <= i_host_rate;
        take_r[0].cap    <= TOKEN_W'(i_host_depth) << 16;
      end
    end
  end

  assign o_tokens = tokens;

  // Reads in the decision stage
  assign o_expected_client = expected_r[DIR_CLIENT][session];
  assign o_expected_exchange = expected_r[DIR_EXCHANGE][session];
  assign o_expected = expected_r[i_dir][session];
  assign o_epoch_client = epoch_r[session];
  assign o_stopped = stopped_r[session];
  assign o_rate = rate_r[session];
  assign o_depth = depth_r[session];
  assign o_stopped_all = stopped_r;

  // Release takes effect behind every op issued before it
  logic [RELEASE_DELAY-1:0] release_valid_r;
  logic [SESSION_W-1:0] release_session_r[RELEASE_DELAY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_valid_r <= '0;
      for (int stage = 0; stage < RELEASE_DELAY; stage++) begin
        release_session_r[stage] <= '0;
      end
    end else begin
      release_valid_r <= {release_valid_r[RELEASE_DELAY-2:0], i_release_valid};
      release_session_r[0] <= i_release_session;
      for (int stage = 1; stage < RELEASE_DELAY; stage++) begin
        release_session_r[stage] <= release_session_r[stage-1];
      end
    end
  end

  // The client epoch moves on whenever the expected client 34 goes down,
  // which includes the wrap of a consumed number
  logic client_lowered;

  assign client_lowered =
      (i_seq_write && i_dir == DIR_CLIENT && i_seq_value < o_expected_client) ||
      (i_host_write && i_host_mask[0] && i_host_client_seq < o_expected_client);

  // Updates
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stopped_r <= '1;
      for (int entry = 0; entry < SESSIONS; entry++) begin
        expected_r[DIR_CLIENT][entry] <= SEQ_W'(1);
        expected_r[DIR_EXCHANGE][entry] <= SEQ_W'(1);
        epoch_r[entry] <= '0;
        tokens_r[entry] <= '0;
        last_r[entry] <= '0;
        rate_r[entry] <= '0;
        depth_r[entry] <= '0;
      end
    end else begin
      if (i_seq_write) begin
        expected_r[i_dir][session] <= i_seq_value;
      end
      if (client_lowered) begin
        epoch_r[session] <= epoch_r[session] + 1'b1;
      end
      if (i_stop) begin
        stopped_r[session] <= 1'b1;
      end
      if (i_take_token) begin
        tokens_r[session] <= tokens - ONE_TOKEN;
        last_r[session]   <= stamp_r[1];
      end
      if (i_host_write) begin
        if (i_host_mask[0]) expected_r[DIR_CLIENT][session] <= i_host_client_seq;
        if (i_host_mask[1]) expected_r[DIR_EXCHANGE][session] <= i_host_exchange_seq;
        if (i_host_mask[2]) begin
          rate_r[session]   <= i_host_rate;
          depth_r[session]  <= i_host_depth;
          tokens_r[session] <= TOKEN_W'(i_host_depth) << 16;
          last_r[session]   <= stamp_r[1];
        end
      end
      if (release_valid_r[RELEASE_DELAY-1] &&
          32'(release_session_r[RELEASE_DELAY-1]) < SESSIONS) begin
        stopped_r[release_session_r[RELEASE_DELAY-1][INDEX_W-1:0]] <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  // A token is taken only from a refilled, nonempty bucket
  a_take_after_refill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_take_token |-> (refill_valid && o_tokens >= ONE_TOKEN))
  else $error("alb_session_state: token taken from an empty bucket");
  a_one_session_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_seq_write && i_host_write))
  else $error("alb_session_state: traffic and host write the expected 34 together");
  a_session_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_seq_write || i_stop || i_take_token || i_host_write) |-> (32'(i_session) < SESSIONS))
  else $error("alb_session_state: session out of range");
`endif

endmodule
