// Field decoder of one direction.
// Each framed beat is scanned on arrival while the session's context is read
// from the context RAM, then decoded against that context one cycle later. The
// new context is written back every beat, and the two write-backs still in
// flight are forwarded, so a session may come back after a one-beat segment of
// another. Message ends, ops, hold beats and numeric pieces leave together two
// cycles after the framed beat.
module alb_field_decoder
  import alb_ptr_pkg::*;
  import alb_decoder_pkg::*;
#(
    parameter int unsigned SESSIONS = 64,
    parameter int unsigned DIR = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic         i_beat_valid,
    input framed_beat_t i_beat,

    input logic                 i_flush_valid,
    input logic [SESSION_W-1:0] i_flush_session,

    output logic                      o_num_valid,
    output num_beat_t                 o_num,
    output logic                      o_hold_valid,
    output hold_beat_t                o_hold,
    output logic                      o_op_valid,
    output op_t                       o_op,
    output ref_op_t                   o_ref,
    output logic       [         3:0] o_discard_bytes,
    output logic       [COUNTERS-1:0] o_cnt_inc
);

  localparam int unsigned INDEX_W = (SESSIONS > 1) ? $clog2(SESSIONS) : 1;
  localparam int unsigned CONTEXT_W = $bits(context_t);
  localparam logic [COUNTERS-1:0] GARBLED_MASK = COUNTERS'(1) << ((DIR == 0) ? CNT_C_GARBLED :
      CNT_X_GARBLED);
  // Discarded bytes wait here until they can leave at eight a cycle. A failed
  // start text can release up to nine bytes of earlier beats of each session,
  // so the backlog is bounded by ten bytes a session plus a few beats.
  localparam int unsigned BACKLOG_MAX = START_LEN * SESSIONS + 4 * KEEP_W;
  localparam int unsigned BACKLOG_W = $clog2(BACKLOG_MAX + 1);
  localparam logic [BACKLOG_W-1:0] DISCARD_MAX = BACKLOG_W'(KEEP_W);

  // Scan and context read
  scan_t                 scan;
  logic                  s1_valid_r;
  scan_t                 s1_scan_r;
  logic  [CONTEXT_W-1:0] ram_rdata;

  alb_decoder_scan u_scan (
      .i_beat(i_beat),
      .o_scan(scan)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_beat_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_beat_valid) begin
      s1_scan_r <= scan;
    end
  end

  // Context RAM, written every decoded beat
  logic                   ctx_valid_r;
  logic     [INDEX_W-1:0] ctx_session_r;
  context_t               ctx_r;
  context_t               wb_r;

  alb_ram_1r1w #(
      .DEPTH(SESSIONS),
      .WIDTH(CONTEXT_W)
  ) u_context (
      .i_clk  (i_clk),
      .i_re   (i_beat_valid),
      .i_raddr(i_beat.session[INDEX_W-1:0]),
      .o_rdata(ram_rdata),
      .i_we   (ctx_valid_r),
      .i_waddr(ctx_session_r),
      .i_wdata(ctx_r)
  );

  // Sessions whose context is valid; reset and flush clear them
  logic     [SESSIONS-1:0] known_r;
  logic     [ INDEX_W-1:0] s1_session;
  context_t                ctx_in;
  context_t                ctx_next;

  assign s1_session = s1_scan_r.session[INDEX_W-1:0];

  // Context source of the next beat, chosen a cycle early so that the select
  // is a register: the beat now in decode, then the write landing with the
  // read, then the RAM, and zeros for a session that reset or a flush cleared
  logic [INDEX_W-1:0] in_session;
  logic               in_flushed;
  logic               in_known;
  logic               use_ctx_r;
  logic               use_wb_r;
  logic               use_ram_r;

  assign in_session = i_beat.session[INDEX_W-1:0];
  assign in_flushed = i_flush_valid && (i_flush_session == SESSION_W'(in_session));
  assign in_known = !in_flushed && (known_r[in_session] || (s1_valid_r && (s1_session == in_session)));

  always_ff @(posedge i_clk) begin
    if (i_beat_valid) begin
      use_ctx_r <= in_known && s1_valid_r && (s1_session == in_session);
      use_wb_r  <= in_known && !(s1_valid_r && (s1_session == in_session)) && ctx_valid_r &&
          (ctx_session_r == in_session);
      use_ram_r <= in_known && !(s1_valid_r && (s1_session == in_session)) &&
          !(ctx_valid_r && (ctx_session_r == in_session));
    end
  end

  always_comb begin
    ctx_in = ({CONTEXT_W{use_ctx_r}} & ctx_r) | ({CONTEXT_W{use_wb_r}} & wb_r) |
        ({CONTEXT_W{use_ram_r}} & ram_rdata);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      known_r     <= '0;
      ctx_valid_r <= 1'b0;
    end else begin
      if (s1_valid_r) known_r[s1_session] <= 1'b1;
      if (i_flush_valid && (32'(i_flush_session) < SESSIONS)) begin
        known_r[i_flush_session[INDEX_W-1:0]] <= 1'b0;
      end
      ctx_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      ctx_r         <= ctx_next;
      ctx_session_r <= s1_session;
    end
    if (ctx_valid_r) begin
      wb_r <= ctx_r;
    end
  end

  // Decode
  hold_beat_t       hold_next;
  num_beat_t        num_next;
  logic             op_valid_next;
  context_t         msg_next;
  logic             abort_next;
  logic             carry_lost_next;
  logic       [3:0] abort_prior_next;
  logic             garbled_next;

  alb_decoder_step u_step (
      .i_scan      (s1_scan_r),
      .i_ctx       (ctx_in),
      .o_ctx       (ctx_next),
      .o_hold      (hold_next),
      .o_num       (num_next),
      .o_op_valid  (op_valid_next),
      .o_msg       (msg_next),
      .o_abort     (abort_next),
      .o_carry_lost(carry_lost_next),
      .o_prior     (abort_prior_next),
      .o_garbled   (garbled_next)
  );

  // Refusals are marked for the RefSeqNum map and counter 28, and a client D
  // or G carries its 11 to the map entry that exchange out writes
  hold_beat_t hold_marked;

  always_comb begin
    msg_type_e msg_type;
    logic order;
    msg_type = msg_type_of(msg_next.msg_type_str[7:0], msg_next.msg_type_long);
    order = (DIR == 0) && op_valid_next && ((msg_type == MT_NEW_ORDER) || (msg_type == MT_REPLACE));
    hold_marked = hold_next;
    hold_marked.marks.refusal = (DIR == 1) &&
        ((msg_type == MT_SESSION_REJ) || (msg_type == MT_BUSINESS_REJ));
    hold_marked.marks.order = order;
    hold_marked.marks.cl_ord_id = (order && msg_next.seen[FLD_CL_ORD_ID]) ? msg_next.cl_ord_id : '0;
  end

  // Output registers
  context_t                 msg_r;
  logic     [SESSION_W-1:0] msg_session_r;
  logic     [   KEEP_W-1:0] keep_r;
  logic                     abort_r;
  logic                     carry_lost_r;
  logic     [          3:0] abort_prior_r;
  logic     [          4:0] discard_count;
  logic                     garbled_r;
  logic     [BACKLOG_W-1:0] discard_backlog_r;
  logic     [BACKLOG_W-1:0] discard_total;
  logic     [BACKLOG_W-1:0] discard_out;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_hold_valid <= 1'b0;
      o_num_valid  <= 1'b0;
      o_op_valid   <= 1'b0;
      abort_r      <= 1'b0;
      carry_lost_r <= 1'b0;
      garbled_r    <= 1'b0;
    end else begin
      o_hold_valid <= s1_valid_r;
      o_num_valid  <= s1_valid_r;
      o_op_valid   <= s1_valid_r && op_valid_next;
      abort_r      <= s1_valid_r && abort_next;
      carry_lost_r <= s1_valid_r && carry_lost_next;
      garbled_r    <= s1_valid_r && garbled_next;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      o_hold        <= hold_marked;
      o_num         <= num_next;
      keep_r        <= s1_scan_r.keep;
      abort_prior_r <= abort_prior_next;
      msg_r         <= msg_next;
      msg_session_r <= s1_scan_r.session;
    end
  end

  // Discarded bytes, counted from the registered hold beat: the kept bytes
  // that are not stored, and on a failed start text the bytes of the candidate
  always_comb begin
    discard_count = '0;
    if (o_hold_valid) begin
      for (int i = 0; i < KEEP_W; i++) begin
        if (keep_r[i] && !o_hold.store[i]) discard_count = discard_count + 1'b1;
      end
      if (abort_r) discard_count = discard_count + 5'(abort_prior_r) + 5'(o_hold.end_byte) + 1'b1;
      if (carry_lost_r) discard_count = discard_count + 5'd2;
    end
  end

  // At most eight a cycle, a cycle behind the beats
  assign discard_total = discard_backlog_r + BACKLOG_W'(discard_count);
  assign discard_out   = (discard_total > DISCARD_MAX) ? DISCARD_MAX : discard_total;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_discard_bytes   <= '0;
      discard_backlog_r <= '0;
      o_cnt_inc         <= '0;
    end else begin
      o_discard_bytes   <= discard_out[3:0];
      discard_backlog_r <= discard_total - discard_out;
      o_cnt_inc         <= garbled_r ? GARBLED_MASK : '0;
    end
  end

  logic ref_ok;

  // Op from the registered message fields. The hashes are one XOR tree per
  // bit over registered key bits, and the type checks are a few gates.
  always_comb begin
    logic [KEY_W-1:0] order_key;
    logic [KEY_W-1:0] orig_key;
    logic [KEY_W-1:0] symbol_key;
    logic [KEY_W-1:0] account_key;
    logic [CLORDID_CHARS*8-1:0] cl_ord_id;
    logic [CLORDID_CHARS*8-1:0] orig_cl_ord_id;
    logic [SYMBOL_CHARS*8-1:0] symbol;
    logic [ACCOUNT_CHARS*8-1:0] account;
    // Strings are left over from earlier messages until their tag is seen
    cl_ord_id           = msg_r.seen[FLD_CL_ORD_ID] ? msg_r.cl_ord_id : '0;
    orig_cl_ord_id      = msg_r.seen[FLD_ORIG_CL_ORD] ? msg_r.orig_cl_ord_id : '0;
    symbol              = msg_r.seen[FLD_SYMBOL] ? msg_r.symbol : '0;
    account             = msg_r.seen[FLD_ACCOUNT] ? msg_r.account : '0;
    order_key           = order_key_of(msg_session_r, cl_ord_id);
    orig_key            = order_key_of(msg_session_r, orig_cl_ord_id);
    symbol_key          = KEY_W'(symbol);
    account_key         = KEY_W'(account);
    o_op                = '0;
    o_op.dir            = dir_e'(DIR);
    o_op.session        = msg_session_r;
    o_op.msg_type       = msg_type_of(msg_r.msg_type_str[7:0], msg_r.msg_type_long);
    o_op.garbled        = 1'b0;
    o_op.malformed      = msg_r.malformed || required_missing(DIR[0], msg_r);
    o_op.poss_dup       = (msg_r.poss_dup == "Y");
    o_op.gap_fill       = (msg_r.gap_fill == "Y");
    o_op.side           = msg_r.side;
    o_op.ord_type       = msg_r.ord_type;
    o_op.exec_type      = msg_r.exec_type;
    o_op.ord_status     = msg_r.ord_status;
    o_op.cxl_rej_to     = msg_r.cxl_rej_to;
    o_op.msg_type_str   = msg_r.msg_type_str;
    o_op.cl_ord_id      = cl_ord_id;
    o_op.orig_cl_ord_id = orig_cl_ord_id;
    o_op.symbol         = symbol;
    o_op.account        = account;
    o_op.ref_wait       = ref_ok;
    for (int way = 0; way < 2; way++) begin
      o_op.cl_ord_id_hash[way]      = h3_hash(HT_ORDER, way[0], order_key);
      o_op.orig_cl_ord_id_hash[way] = h3_hash(HT_ORDER, way[0], orig_key);
      o_op.symbol_hash[way]         = h3_hash(HT_SYMBOL, way[0], symbol_key);
      o_op.account_hash[way]        = h3_hash(HT_ACCOUNT, way[0], account_key);
    end
  end

  // Beside the op, its number and first 45 for the RefSeqNum map
  localparam logic [SEQ_TEXT_W-1:0] SEQ_TEXT_MAX = 40'h42_9496_7295;

  assign ref_ok = o_hold.marks.refusal && msg_r.seen[FLD_REF_SEQ_NUM] && !msg_r.ref_lost &&
      !msg_r.ref_nondigit && (msg_r.ref_len <= VALUE_LEN_W'(NUM_MAX_CHARS)) &&
      (msg_r.ref_text <= SEQ_TEXT_MAX);

  always_comb begin
    o_ref = '0;
    o_ref.session = msg_session_r;
    o_ref.ref_text = msg_r.ref_text;
    o_ref.ref_ok = ref_ok;
  end

`ifndef SYNTHESIS
  a_op_with_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_op_valid |-> o_hold_valid && o_hold.msg_end && !o_hold.msg_garbled)
  else $error("alb_field_decoder: op without a clean message end");

  // Only an exchange 3 or j is looked up
  if (DIR == 0) begin : g_no_lookup
    a_no_lookup :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_op_valid |-> !o_ref.ref_ok)
    else $error("alb_field_decoder: map lookup for a client message");
  end else begin : g_lookup
    a_lookup_only_refusals :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_op_valid && o_ref.ref_ok |->
      (o_op.msg_type == MT_SESSION_REJ) || (o_op.msg_type == MT_BUSINESS_REJ))
    else $error("alb_field_decoder: map lookup for a message other than a 3 or j");
  end

  a_wait_for_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_op_valid |-> o_op.ref_wait == o_ref.ref_ok)
  else $error("alb_field_decoder: op waits for a map record it does not get");

  a_order_marks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_hold_valid |->
    (o_hold.marks.order == ((DIR == 0) && o_op_valid &&
                            ((o_op.msg_type == MT_NEW_ORDER) || (o_op.msg_type == MT_REPLACE)))) &&
    (o_hold.marks.cl_ord_id == (o_hold.marks.order ? o_op.cl_ord_id : '0)))
  else $error("alb_field_decoder: order marks differ from the op");

  a_streams_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_hold_valid == o_num_valid) &&
    (!o_hold_valid || ((o_hold.msg_end == o_num.msg_end) && (o_hold.msg_start == o_num.msg_start) &&
                       (!o_hold.msg_end || (o_hold.msg_garbled == o_num.msg_drop)))))
  else $error("alb_field_decoder: hold and numeric beats disagree");

  a_end_before_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_hold_valid && o_hold.msg_start && o_hold.msg_end |-> (o_hold.end_byte < o_hold.start_byte))
  else $error("alb_field_decoder: message starts before the previous one ends");

  a_carried_eight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_hold_valid && o_hold.start_tag8 |->
    o_hold.msg_start && o_hold.msg_end && o_hold.msg_garbled &&
    (o_hold.start_byte == o_hold.end_byte + 1'b1))
  else $error("alb_field_decoder: carried 8= without a garbled end just before the start");
  a_clean_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_op_valid |-> (o_hold.marks.msg_len <= MSG_LEN_W'(MAX_MSG_BYTES)))
  else $error("alb_field_decoder: clean message of %0d bytes", o_hold.marks.msg_len);

  a_lanes_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_num_valid && (o_num.lane[1].start || o_num.lane[1].finish || (o_num.lane[1].bytes != '0)) |->
    (o_num.lane[0].start || o_num.lane[0].finish || (o_num.lane[0].bytes != '0)))
  else $error("alb_field_decoder: lane 1 used without lane 0");

  a_lane_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_num_valid && (o_num.lane[1].bytes != '0) && (o_num.lane[0].bytes != '0) |->
    (o_num.lane[0].bytes < o_num.lane[1].bytes))
  else $error("alb_field_decoder: numeric lanes out of byte order");

  a_no_number_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_num_valid && o_num.msg_start && !o_num.msg_end |->
    !(o_num.lane[0].start || o_num.lane[0].finish || (o_num.lane[0].bytes != '0)))
  else $error("alb_field_decoder: numeric piece in the beat where a message starts");

  a_discard_per_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_discard_bytes <= 4'(KEEP_W))
  else $error("alb_field_decoder: %0d discarded bytes in one cycle", o_discard_bytes);

  a_discard_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(discard_backlog_r) + 32'(discard_count)) <= BACKLOG_MAX)
  else $error("alb_field_decoder: discarded-byte backlog of %0d", discard_backlog_r);
`endif

endmodule
