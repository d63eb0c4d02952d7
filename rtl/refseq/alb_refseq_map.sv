// RefSeqNum map of exchange out and the 45 patch of client out.
// Every renumbered message writes slot n mod 16 of its session as its first
// beat passes the exchange-out editor. Every exchange op reads the slot of its
// 45 as it leaves the decoder, and the result waits by op number until the
// message passes on its way to the client-out merger, where its marks take the
// client's 34 for the editor. Numbers stay in BCD throughout.
module alb_refseq_map
  import alb_ptr_pkg::*;
#(
    parameter int unsigned SESSIONS = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    // First beat of a renumbered message on exchange out
    input logic                  i_sent_valid,
    input logic [ SESSION_W-1:0] i_sent_session,
    input logic [SEQ_TEXT_W-1:0] i_sent_number,
    input logic                  i_sent_client,
    input logic [SEQ_TEXT_W-1:0] i_sent_seq_text,

    // Exchange ops as they leave the decoder
    input logic    i_op_valid,
    input ref_op_t i_op,

    // Forwarded exchange messages on their way to the merger
    input  logic       s_valid,
    output logic       s_ready,
    input  edit_beat_t s_beat,
    output logic       m_valid,
    input  logic       m_ready,
    output edit_beat_t m_beat,

    output logic [COUNTERS-1:0] o_cnt_inc
);

  localparam int unsigned SESSION_INDEX_W = (SESSIONS > 1) ? $clog2(SESSIONS) : 1;
  localparam int unsigned MAP_DEPTH = SESSIONS * REF_SLOTS;
  localparam int unsigned MAP_ADDR_W = SESSION_INDEX_W + REF_SLOT_W;
  localparam int unsigned RESULT_INDEX_W = 10;
  localparam int unsigned RESULT_DEPTH = 2 ** RESULT_INDEX_W;

  typedef struct packed {
    logic valid;
    logic [SEQ_TEXT_W-1:0] number;
    logic client;
    logic [SEQ_TEXT_W-1:0] seq_text;
  } map_entry_t;

  // The full op number is kept so that an entry overwritten by a later op is
  // caught instead of patching the wrong message
  typedef struct packed {
    logic [OP_NUMBER_W-1:0] op_number;
    logic found;
    logic [SEQ_TEXT_W-1:0] seq_text;
  } result_t;

  // n mod 16 from BCD digits, since 10^k is a multiple of 16 from k = 4 on
  // (only the low bits of the hundreds and thousands digits matter)
  function automatic logic [REF_SLOT_W-1:0] slot_of(input logic [3:0] ones, input logic [3:0] tens,
                                                    input logic [1:0] hundreds,
                                                    input logic thousands);
    return ones + tens * 4'd10 + {hundreds, 2'b00} + {thousands, 3'b000};
  endfunction

  // Init sweep
  logic sweep_r;
  logic [MAP_ADDR_W-1:0] sweep_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r      <= 1'b1;
      sweep_addr_r <= '0;
    end else if (sweep_r) begin
      sweep_addr_r <= sweep_addr_r + 1'b1;
      sweep_r      <= (32'(sweep_addr_r) != MAP_DEPTH - 1);
    end
  end

  // Sessions above SESSIONS never reach the outputs
  logic unused_session;
  assign unused_session = ^{i_sent_session, i_op.session};

  // Map writes, a cycle after the editor's first beat
  logic sent_valid_r;
  logic [MAP_ADDR_W-1:0] sent_addr_r;
  map_entry_t sent_entry_r;
  logic map_we;
  logic [MAP_ADDR_W-1:0] map_waddr;
  map_entry_t map_wdata;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_valid_r <= 1'b0;
    end else begin
      sent_valid_r <= i_sent_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sent_valid) begin
      sent_addr_r <= {
        i_sent_session[SESSION_INDEX_W-1:0],
        slot_of(i_sent_number[3:0], i_sent_number[7:4], i_sent_number[9:8], i_sent_number[12])
      };
      sent_entry_r.valid <= 1'b1;
      sent_entry_r.number <= i_sent_number;
      sent_entry_r.client <= i_sent_client;
      sent_entry_r.seq_text <= i_sent_client ? i_sent_seq_text : '0;
    end
  end

  assign map_we    = sweep_r || sent_valid_r;
  assign map_waddr = sweep_r ? sweep_addr_r : sent_addr_r;
  assign map_wdata = sweep_r ? '0 : sent_entry_r;

  // Lookup of each exchange op
  logic map_re;
  logic [MAP_ADDR_W-1:0] map_raddr;
  map_entry_t map_rdata;
  logic look_valid_r;
  logic [OP_NUMBER_W-1:0] look_op_number_r;
  logic look_ok_r;
  logic [SEQ_TEXT_W-1:0] look_text_r;
  logic look_found;

  assign map_re = i_op_valid;
  assign map_raddr = {
    i_op.session[SESSION_INDEX_W-1:0],
    slot_of(i_op.ref_text[3:0], i_op.ref_text[7:4], i_op.ref_text[9:8], i_op.ref_text[12])
  };

  alb_ram_1r1w #(
      .DEPTH(MAP_DEPTH),
      .WIDTH($bits(map_entry_t))
  ) u_map (
      .i_clk  (i_clk),
      .i_re   (map_re),
      .i_raddr(map_raddr),
      .o_rdata(map_rdata),
      .i_we   (map_we),
      .i_waddr(map_waddr),
      .i_wdata(map_wdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      look_valid_r <= 1'b0;
    end else begin
      look_valid_r <= i_op_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_op_valid) begin
      look_op_number_r <= i_op.op_number;
      look_ok_r        <= i_op.ref_ok;
      look_text_r      <= i_op.ref_text;
    end
  end

  assign look_found = look_ok_r && map_rdata.valid && map_rdata.client &&
      (map_rdata.number == look_text_r);

  // Results by op number
  logic result_we;
  logic [RESULT_INDEX_W-1:0] result_waddr;
  result_t result_wdata;
  logic result_re;
  logic [RESULT_INDEX_W-1:0] result_raddr;
  result_t result_rdata;

  assign result_we              = look_valid_r;
  assign result_waddr           = look_op_number_r[RESULT_INDEX_W-1:0];
  assign result_wdata.op_number = look_op_number_r;
  assign result_wdata.found     = look_found;
  assign result_wdata.seq_text  = map_rdata.seq_text;

  alb_ram_1r1w #(
      .DEPTH(RESULT_DEPTH),
      .WIDTH($bits(result_t))
  ) u_results (
      .i_clk  (i_clk),
      .i_re   (result_re),
      .i_raddr(result_raddr),
      .o_rdata(result_rdata),
      .i_we   (result_we),
      .i_waddr(result_waddr),
      .i_wdata(result_wdata)
  );

  // Patch stage. The result is read as the first beat enters and held while
  // the beat waits for the merger.
  logic accept;
  logic out_valid_r;
  edit_beat_t out_beat_r;
  logic read_pending_r;
  result_t result_held_r;
  result_t result;
  logic translated;
  logic not_found;

  assign s_ready      = !out_valid_r || m_ready;
  assign accept       = s_valid && s_ready;
  assign result_re    = accept && s_beat.first;
  assign result_raddr = s_beat.desc.marks.op_number[RESULT_INDEX_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r    <= 1'b0;
      read_pending_r <= 1'b0;
    end else begin
      if (s_ready) out_valid_r <= s_valid;
      read_pending_r <= result_re;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      out_beat_r <= s_beat;
    end
    if (read_pending_r) begin
      result_held_r <= result_rdata;
    end
  end

  assign result = read_pending_r ? result_rdata : result_held_r;
  assign translated = out_beat_r.first && out_beat_r.desc.marks.refusal && result.found &&
      (result.op_number == out_beat_r.desc.marks.op_number);
  assign not_found = out_beat_r.first && out_beat_r.desc.marks.refusal && !translated;

  always_comb begin
    m_beat = out_beat_r;
    if (out_beat_r.first) begin
      m_beat.desc.marks.ref_found = translated;
      m_beat.desc.marks.ref_text  = result.seq_text;
    end
  end

  assign m_valid = out_valid_r;

  // Counter 28 as the refusal goes on untranslated
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cnt_inc <= '0;
    end else begin
      o_cnt_inc <= COUNTERS'(m_valid && m_ready && not_found) << CNT_REF_NOT_FOUND;
    end
  end

`ifndef SYNTHESIS
  a_no_traffic_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_r |-> !i_sent_valid && !i_op_valid)
  else $error("alb_refseq_map: traffic before the map is cleared");

  a_result_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_valid_r && out_beat_r.first && out_beat_r.desc.marks.refusal |->
    (result.op_number == out_beat_r.desc.marks.op_number))
  else
    $error(
        "alb_refseq_map: lookup of op %0d overwritten before its message passed",
        out_beat_r.desc.marks.op_number
    );

  a_hold_until_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    m_valid && !m_ready |=> m_valid && $stable(
      m_beat
  ))
  else $error("alb_refseq_map: output beat changed before ready");
`endif

endmodule
