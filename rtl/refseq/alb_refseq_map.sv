// RefSeqNum map of exchange out.
// Every renumbered message writes slot n mod 16 of its session when its first
// beat is taken on exchange out, and a client D or G also leaves its 11 there.
// Every exchange op reads the slot of its 45 in the cycle before it leaves the
// decoder. The message end, held back one cycle, carries the result and the
// client's 34 in its marks to the client-out editor, and in the same cycle a
// looked-up refusal hands issue a record of the order it names. Numbers stay
// in BCD throughout.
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

    // Slot read for the op of the next cycle
    input logic                  i_look_valid,
    input logic [ SESSION_W-1:0] i_look_session,
    input logic [SEQ_TEXT_W-1:0] i_look_text,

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

  // Sessions above SESSIONS never reach the outputs, and a slot needs only
  // the low digits
  logic unused_look;
  assign unused_look = ^{i_sent_session, i_look_session, i_look_text};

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
    end
  end

  assign map_we    = sweep_r || sent_valid_r;
  assign map_waddr = sweep_r ? sweep_addr_r : sent_addr_r;
  assign map_wdata = sweep_r ? '0 : sent_entry_r;

  // Lookup of each exchange op, read in the cycle before the op leaves the
  // decoder. The write of that cycle reaches the RAM too late for the read, so
  // it is kept aside and taken instead when its address matches. We compare
  // the addresses a cycle later, because the read address comes late from the
  // decode.
  logic map_re;
  logic [MAP_ADDR_W-1:0] map_raddr;
  map_entry_t map_rdata;
  logic [MAP_ADDR_W-1:0] look_addr_r;
  logic bypass_valid_r;
  logic [MAP_ADDR_W-1:0] bypass_addr_r;
  map_entry_t bypass_entry_r;
  map_entry_t entry;
  logic look_found;

  assign map_re = i_look_valid;
  assign map_raddr = {
    i_look_session[SESSION_INDEX_W-1:0],
    slot_of(i_look_text[3:0], i_look_text[7:4], i_look_text[9:8], i_look_text[12])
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
      bypass_valid_r <= 1'b0;
    end else if (i_look_valid) begin
      bypass_valid_r <= sent_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_look_valid) begin
      look_addr_r    <= map_raddr;
      bypass_addr_r  <= sent_addr_r;
      bypass_entry_r <= sent_entry_r;
    end
  end

  assign entry = (bypass_valid_r && (bypass_addr_r == look_addr_r)) ? bypass_entry_r : map_rdata;
  assign look_found = i_op.ref_ok && entry.valid && entry.client && (entry.number == i_op.ref_text);

  // Message ends of exchange in, a cycle late, with the lookup in their marks
  hold_beat_t hold_r;
  logic found_r;
  logic [SEQ_TEXT_W-1:0] found_text_r;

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
      hold_r       <= i_hold;
      found_r      <= i_op_valid && look_found;
      found_text_r <= entry.seq_text;
    end
    o_flush_session <= i_flush_session;
  end

  always_comb begin
    o_hold = hold_r;
    o_hold.marks.ref_found = found_r;
    o_hold.marks.ref_text = found_text_r;
  end

  // Record of the named order. The hashes use the key that the client op of
  // this session had, so issue can probe the 11 without hashing it again.
  ref_result_t ref_next;

  always_comb begin
    logic [KEY_W-1:0] order_key;
    order_key = {2'b00, i_op.session, entry.cl_ord_id};
    ref_next  = '0;
    if (look_found && entry.order) begin
      ref_next.found_order = 1'b1;
      ref_next.cl_ord_id   = entry.cl_ord_id;
      ref_next.seq_text    = entry.seq_text;
      for (int way = 0; way < 2; way++) begin
        ref_next.cl_ord_id_hash[way] = h3_hash(HT_ORDER, way[0], order_key);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ref_valid <= 1'b0;
    end else begin
      o_ref_valid <= i_op_valid && i_op.ref_ok;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_op_valid && i_op.ref_ok) begin
      o_ref <= ref_next;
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
  // Reads and ops of the cycle before
  logic look_valid_q;
  logic op_ok_q;
  logic [MAP_ADDR_W-1:0] op_addr;

  assign op_addr = {
    i_op.session[SESSION_INDEX_W-1:0],
    slot_of(i_op.ref_text[3:0], i_op.ref_text[7:4], i_op.ref_text[9:8], i_op.ref_text[12])
  };

  always_ff @(posedge i_clk) begin
    look_valid_q <= i_rst_n && i_look_valid;
    op_ok_q      <= i_rst_n && i_op_valid && i_op.ref_ok;
  end

  a_no_traffic_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sweep_r |-> !i_sent_valid && !i_look_valid && !i_op_valid)
  else $error("alb_refseq_map: traffic before the map is cleared");

  a_look_then_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_look_valid |=> i_op_valid)
  else $error("alb_refseq_map: slot read without its op");

  a_op_after_look :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_op_valid |-> look_valid_q && (look_addr_r == op_addr))
  else $error("alb_refseq_map: op without the read of its slot");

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
