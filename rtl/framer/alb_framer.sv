// Byte classifier of one input stream.
// We register the input beat, drop it when its session or tkeep is illegal,
// and then compare all eight bytes at once against SOH and '='. Whether the
// session is inside a value is the only state carried between beats, one bit
// per session, so segments of other sessions may come in between.
module alb_framer
  import alb_ptr_pkg::*;
#(
    parameter int unsigned SESSIONS = 64,
    parameter int unsigned DIR = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_enable,
    input logic i_space_ok,

    input  logic                 s_tvalid,
    output logic                 s_tready,
    input  logic [   DATA_W-1:0] s_tdata,
    input  logic [   KEEP_W-1:0] s_tkeep,
    input  logic                 s_tlast,
    input  logic [SESSION_W-1:0] s_tuser,

    input logic                 i_flush_valid,
    input logic [SESSION_W-1:0] i_flush_session,

    output logic                        o_beat_valid,
    output framed_beat_t                o_beat,
    output logic         [COUNTERS-1:0] o_cnt_inc
);

  localparam logic [7:0] SOH = 8'h01;
  localparam logic [7:0] EQUALS = 8'h3d;
  localparam logic [COUNTERS-1:0] BAD_BEATS_MASK = COUNTERS'(1) << ((DIR == 0) ? CNT_C_BAD_BEATS :
      CNT_X_BAD_BEATS);

  // Input register
  logic                 in_valid_r;
  logic                 in_bad_r;
  logic [   DATA_W-1:0] in_data_r;
  logic [   KEEP_W-1:0] in_keep_r;
  logic                 in_last_r;
  logic [SESSION_W-1:0] in_session_r;
  logic                 accept;
  logic                 beat_bad;
  logic                 keep_contiguous;

  assign s_tready = i_rst_n && i_enable && i_space_ok;
  assign accept = s_tvalid && s_tready;

  // A legal tkeep is 2^n - 1 with n from 1 to 8
  assign keep_contiguous = (s_tkeep != '0) && ((s_tkeep & (s_tkeep + 1'b1)) == '0);
  assign beat_bad = (32'(s_tuser) >= SESSIONS) || !keep_contiguous || (!s_tlast && (s_tkeep != '1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      in_bad_r   <= 1'b0;
    end else begin
      in_valid_r <= accept;
      in_bad_r   <= accept && beat_bad;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      in_data_r    <= s_tdata;
      in_keep_r    <= s_tkeep;
      in_last_r    <= s_tlast;
      in_session_r <= s_tuser;
    end
  end

  // Per-session value state
  logic [SESSIONS-1:0] in_value_r;
  logic                seg_first_r;
  logic                good;
  logic                value_at_start;
  logic                value_at_end;

  assign good = in_valid_r && !in_bad_r;
  assign value_at_start = in_value_r[in_session_r[$clog2(SESSIONS)-1:0]];

  // Byte classes
  logic [KEEP_W-1:0] is_soh;
  logic [KEEP_W-1:0] is_equals;
  logic [KEEP_W-1:0] mark_soh;
  logic [KEEP_W-1:0] mark_equals;
  logic [KEEP_W-1:0] mark_tag;
  logic [KEEP_W-1:0] mark_value;

  for (genvar i = 0; i < KEEP_W; i++) begin : g_compare
    assign is_soh[i]    = in_keep_r[i] && (in_data_r[8*i+:8] == SOH);
    assign is_equals[i] = in_keep_r[i] && (in_data_r[8*i+:8] == EQUALS);
  end

  // Inside a value means the last delimiter before the byte was a tag's '='.
  // The state walk is written as a chain, but each step is one AND-OR, so it
  // stays a few gates deep.
  always_comb begin
    logic state;
    state = value_at_start;
    for (int i = 0; i < KEEP_W; i++) begin
      mark_soh[i]    = is_soh[i];
      mark_equals[i] = !state && is_equals[i];
      mark_tag[i]    = in_keep_r[i] && !state && !is_soh[i] && !is_equals[i];
      mark_value[i]  = in_keep_r[i] && state && !is_soh[i];
      if (is_soh[i]) state = 1'b0;
      else if (mark_equals[i]) state = 1'b1;
    end
    value_at_end = state;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_value_r  <= '0;
      seg_first_r <= 1'b1;
    end else begin
      if (good) begin
        in_value_r[in_session_r[$clog2(SESSIONS)-1:0]] <= value_at_end;
        seg_first_r <= in_last_r;
      end
      // A flush wins over the beat of the same cycle
      if (i_flush_valid && (32'(i_flush_session) < SESSIONS)) begin
        in_value_r[i_flush_session[$clog2(SESSIONS)-1:0]] <= 1'b0;
      end
    end
  end

  // Classified beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_beat_valid <= 1'b0;
      o_cnt_inc    <= '0;
    end else begin
      o_beat_valid <= good;
      o_cnt_inc    <= (in_valid_r && in_bad_r) ? BAD_BEATS_MASK : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (good) begin
      o_beat.session   <= in_session_r;
      o_beat.data      <= in_data_r;
      o_beat.keep      <= in_keep_r;
      o_beat.seg_first <= seg_first_r;
      o_beat.seg_last  <= in_last_r;
      o_beat.soh       <= mark_soh;
      o_beat.equals    <= mark_equals;
      o_beat.tag       <= mark_tag;
      o_beat.value     <= mark_value;
    end
  end

`ifndef SYNTHESIS
  a_tready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s_tready == (i_enable && i_space_ok))
  else $error("alb_framer: tready is not enable and space");

  a_idle_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !s_tready)
  else $error("alb_framer: tready in reset");

  a_keep_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_beat_valid |-> (o_beat.keep != '0) && ((o_beat.keep & (o_beat.keep + 1'b1)) == '0))
  else $error("alb_framer: illegal tkeep passed");

  a_partial_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_beat_valid && (o_beat.keep != '1) |-> o_beat.seg_last)
  else $error("alb_framer: partial beat without tlast passed");

  a_session_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_beat_valid |-> (32'(o_beat.session) < SESSIONS))
  else $error("alb_framer: session out of range passed");

  // Every kept byte has exactly one class and no class marks an empty byte
  for (genvar i = 0; i < KEEP_W; i++) begin : g_class_check
    a_one_class :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_beat_valid |-> ($countones(
        {o_beat.soh[i], o_beat.equals[i], o_beat.tag[i], o_beat.value[i]}
    ) == (o_beat.keep[i] ? 1 : 0)))
    else
      $error(
          "alb_framer: byte %0d has %0d classes",
          i,
          $countones(
              {o_beat.soh[i], o_beat.equals[i], o_beat.tag[i], o_beat.value[i]}
          )
      );
  end
`endif

endmodule
