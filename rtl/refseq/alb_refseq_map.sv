// RefSeqNum map of exchange out.
// Every renumbered message writes slot n mod 16 of its session when its first
// beat is taken on exchange out, and a client D or G also leaves its 11 there.
// Every exchange op reads the slot of its 45 as it leaves the decoder. In the
// next cycle the message end carries the result and the client's 34 in its
// marks to the client-out editor, and a looked-up refusal hands issue a record
// of the order it names. Numbers stay in BCD throughout.
module alb_refseq_map
  import alb_ptr_pkg::*;
#(
    parameter int unsigned SESSIONS = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    // First beat of a renumbered message on exchange out
    input logic                       i_sent_valid,
    input logic [      SESSION_W-1:0] i_sent_session,
    input logic [     SEQ_TEXT_W-1:0] i_sent_number,
    input logic                       i_sent_client,
    input logic [     SEQ_TEXT_W-1:0] i_sent_seq_text,
    input logic                       i_sent_order,
    input logic [CLORDID_CHARS*8-1:0] i_sent_cl_ord_id,
    input logic [        EPOCH_W-1:0] i_sent_epoch,

    // Exchange ops and message bytes as they leave the decoder, and the
    // session flush, all a cycle late toward the hold writer
    input  logic                       i_op_valid,
    input  ref_op_t                    i_op,
    input  logic                       i_hold_valid,
    input  hold_beat_t                 i_hold,
    output logic                       o_hold_valid,
    output hold_beat_t                 o_hold,
    input  logic                       i_flush_valid,
    input  logic       [SESSION_W-1:0] i_flush_session,
    output logic                       o_flush_valid,
    output logic       [SESSION_W-1:0] o_flush_session,

    // First beat of a forwarded exchange message taken by the merger
    input logic i_forward_start,
    input logic i_forward_refusal,
    input logic i_forward_found,

    // One record per op with ref_ok, in the cycle after the op
    output logic        o_ref_valid,
    output ref_result_t o_ref,

    output logic [COUNTERS-1:0] o_cnt_inc
);

  localparam int unsigned SESSION_INDEX_W = (SESSIONS > 1) ? $clog2(SESSIONS) : 1;
  localparam int unsigned MAP_DEPTH = SESSIONS * REF_SLOTS;
  localparam int unsigned MAP_ADDR_W = SESSION_INDEX_W + REF_SLOT_W;

  typedef struct packed {
    logic valid;
    logic [SEQ_TEXT_W-1:0] number;
    logic client;
    logic [SEQ_TEXT_W-1:0] seq_text;
    logic order;
    logic [CLORDID_CHARS*8-1:0] cl_ord_id;
    logic [EPOCH_W-1:0] epoch;
  } map_entry_t;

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
  assign unused_session = ^i_sent_session;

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
      sent_entry_r.order <= i_sent_client && i_sent_order;
      sent_entry_r.cl_ord_id <= (i_sent_client && i_sent_order) ? i_sent_cl_ord_id : '0;
      sent_entry_r.epoch <= (i_sent_client && i_sent_order) ? i_sent_epoch : '0;
    end
  end

  assign map_we    = sweep_r || sent_valid_r;
  assign map_waddr = sweep_r ? sweep_addr_r : sent_addr_r;
  assign map_wdata = sweep_r ? '0 : sent_entry_r;

  // Lookup of each exchange op. A write in the cycle of the read returns the
  // old word, which is what the T+2 rule needs, so there is no bypass.
  logic map_re;
  logic [MAP_ADDR_W-1:0] map_raddr;
  map_entry_t map_rdata;
  logic look_valid_r;
  logic look_ok_r;
  logic [SEQ_TEXT_W-1:0] look_text_r;
  logic [SESSION_W-1:0] look_session_r;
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
      look_ok_r      <= i_op.ref_ok;
      look_text_r    <= i_op.ref_text;
      look_session_r <= i_op.session;
    end
  end

  assign look_found = look_ok_r && map_rdata.valid && map_rdata.client &&
      (map_rdata.number == look_text_r);

  // Message ends of exchange in, a cycle late, with the lookup in their marks
  hold_beat_t hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_hold_valid  <= 1'b0;
      o_flush_valid <= 1'b0;
    end else begin
      o_hold_valid  <= i_hold_valid;
      o_flush_valid <= i_flush_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_hold_valid) begin
      hold_r <= i_hold;
    end
    o_flush_session <= i_flush_session;
  end

  always_comb begin
    o_hold = hold_r;
    o_hold.marks.ref_found = look_valid_r && look_found;
    o_hold.marks.ref_text = map_rdata.seq_text;
  end

  // Record of the named order, left unregistered because issue registers it.
  // The hashes use the key that the client op of this session had, so issue
  // can probe the 11 without hashing it again.
  assign o_ref_valid = look_valid_r && look_ok_r;

  always_comb begin
    o_ref = '0;
    if (look_found && map_rdata.order) begin
      o_ref.found_order = 1'b1;
      o_ref.cl_ord_id   = map_rdata.cl_ord_id;
      o_ref.seq_text    = map_rdata.seq_text;
      o_ref.epoch       = map_rdata.epoch;
      for (int way = 0; way < 2; way++) begin
        o_ref.cl_ord_id_hash[way] =
            h3_hash(HT_ORDER, way[0], order_key_of(look_session_r, map_rdata.cl_ord_id));
      end
    end
  end

  // Counter 28 as a refusal goes on toward client out untranslated
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cnt_inc <= '0;
    end else begin
      o_cnt_inc <= COUNTERS'(i_forward_start && i_forward_refusal && !i_forward_found)
          << CNT_REF_NOT_FOUND;
    end
  end

`ifndef SYNTHESIS
  logic op_ok_q;

  always_ff @(posedge i_clk) begin
    op_ok_q <= i_rst_n && i_op_valid && i_op.ref_ok;
  end

  a_no_traffic_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_r |-> !i_sent_valid && !i_op_valid)
  else $error("alb_refseq_map: traffic before the map is cleared");

  a_record_per_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_op_valid && i_op.ref_ok |=> o_ref_valid)
  else $error("alb_refseq_map: looked-up op without its record");

  a_record_of_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ref_valid |-> op_ok_q)
  else $error("alb_refseq_map: record without a looked-up op");

  a_op_with_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_op_valid |-> i_hold_valid && i_hold.msg_end && (i_hold.session == i_op.session))
  else $error("alb_refseq_map: op without its message end");
`endif

endmodule
