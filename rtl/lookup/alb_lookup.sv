// Issue stage and lookups of the decision pipeline. Ops wait in a queue per
// direction and host commands in a one-entry slot, and each cycle at most one
// issues, round robin, skipping a source whose head has to wait. The index
// RAMs are 1R1W and the ClOrdID index has one copy per probe (11 and 41), so
// no op ever waits for a RAM port; the remaining hazards are interlocks here.
module alb_lookup
  import alb_ptr_pkg::*;
#(
    parameter int unsigned SESSIONS = 64,
    parameter int unsigned ORDERS = 8192,
    parameter int unsigned INSTRUMENTS = 4096
) (
    input logic i_clk,
    input logic i_rst_n,

    // Ops from the decoders
    input  logic [1:0] i_op_valid,
    input  op_t  [1:0] i_op,
    output logic [1:0] o_op_space_ok,

    input logic i_rej_credit_return,

    // Host commands
    input  logic      i_cmd_valid,
    input  host_cmd_t i_cmd,
    output logic      o_rsp_valid,
    output host_rsp_t o_rsp,

    // To the risk unit
    output logic           o_issue_valid,
    output issue_t         o_issue,
    input  risk_feedback_t i_feedback,

    output logic                o_init_done,
    output logic [COUNTERS-1:0] o_cnt_inc
);

  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_SPACE = 4;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned TAGS = 2 ** PIPE_TAG_W;
  localparam int unsigned WINDOW = 32;
  localparam int unsigned WINDOW_W = $clog2(WINDOW);
  localparam int unsigned SYMBOL_BUCKETS = INSTRUMENTS / 2;
  localparam int unsigned SYMBOL_BUCKET_W = $clog2(SYMBOL_BUCKETS);
  localparam int unsigned ACCOUNT_BUCKETS = ACCOUNTS / 2;
  localparam int unsigned ACCOUNT_BUCKET_W = $clog2(ACCOUNT_BUCKETS);
  localparam int unsigned ORDER_BUCKETS = ORDERS / 2;
  localparam int unsigned ORDER_BUCKET_BITS = $clog2(ORDER_BUCKETS);
  localparam int unsigned INSTR_W = $clog2(INSTRUMENTS);
  localparam int unsigned SWEEP_LEN = (ORDERS > INSTRUMENTS) ? ORDERS : INSTRUMENTS;
  localparam int unsigned SWEEP_W = $clog2(SWEEP_LEN + 1);
  localparam int unsigned CREDIT_W = $clog2(REJECT_CREDITS + 1);
  localparam int unsigned INFLIGHT_W = PIPE_TAG_W + 1;
  localparam int unsigned SYMBOL_SLOT_W = 1 + INSTR_W + SYMBOL_CHARS * 8;
  localparam int unsigned ACCOUNT_SLOT_W = 1 + ACCOUNT_W + ACCOUNT_CHARS * 8;
  localparam int unsigned ENTRY_W = $bits(instr_entry_t) + 2 * RECIP_W;

  typedef enum logic [1:0] {
    SRC_CLIENT   = 2'd0,
    SRC_EXCHANGE = 2'd1,
    SRC_HOST     = 2'd2
  } source_e;

  // Init sweep
  logic [SWEEP_W-1:0] sweep_count_r;
  logic sweep_valid;
  logic init_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_count_r <= '0;
      init_done_r   <= 1'b0;
    end else if (!init_done_r) begin
      sweep_count_r <= sweep_count_r + 1'b1;
      init_done_r   <= (sweep_count_r == SWEEP_W'(SWEEP_LEN - 1));
    end
  end

  assign sweep_valid = !init_done_r;
  assign o_init_done = init_done_r;

  // Op queues
  logic [1:0] queue_empty;
  logic [1:0] queue_pop;
  op_t [1:0] queue_head;
  logic [1:0][QUEUE_COUNT_W-1:0] queue_count;
  logic [1:0] queue_full;

  // Each queue keeps its head in a register, so the issue decision starts
  // from flops rather than from the queue's read mux
  for (genvar dir = 0; dir < 2; dir++) begin : g_queue
    logic head_valid_r;
    op_t head_r;
    op_t behind;
    logic behind_empty;
    logic behind_full;
    logic [$clog2(QUEUE_DEPTH+1)-1:0] behind_count;
    logic take;

    assign take = !head_valid_r || queue_pop[dir];

    alb_fifo #(
        .DEPTH(QUEUE_DEPTH),
        .WIDTH($bits(op_t))
    ) u_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (i_op_valid[dir] && !(take && behind_empty)),
        .i_data (i_op[dir]),
        .o_full (behind_full),
        .i_pop  (take && !behind_empty),
        .o_data (behind),
        .o_empty(behind_empty),
        .o_count(behind_count)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        head_valid_r <= 1'b0;
        head_r <= '0;
      end else if (take) begin
        head_valid_r <= !behind_empty || i_op_valid[dir];
        if (!behind_empty) begin
          head_r <= behind;
        end else if (i_op_valid[dir]) begin
          head_r <= i_op[dir];
        end
      end
    end

    assign queue_head[dir] = head_r;
    assign queue_empty[dir] = !head_valid_r;
    assign queue_count[dir] = QUEUE_COUNT_W'(behind_count) + QUEUE_COUNT_W'(head_valid_r);
    assign queue_full[dir] = (queue_count[dir] >= QUEUE_COUNT_W'(QUEUE_DEPTH)) || behind_full;
    assign o_op_space_ok[dir] = (queue_count[dir] <= QUEUE_COUNT_W'(QUEUE_DEPTH - QUEUE_SPACE));
  end

  // Host command slot
  logic cmd_pending_r;
  host_cmd_t cmd_r;
  logic cmd_is_lookup;
  logic recip_start_r;
  logic [1:0] recip_done;
  logic [1:0] recip_ready_r;
  logic [1:0][RECIP_W-1:0] recip;
  logic [1:0] recip_busy;
  logic [RECIP_W-1:0] tick_recip_r;
  logic [RECIP_W-1:0] lot_recip_r;

  function automatic logic is_lookup_cmd(input cmd_e op);
    return op inside {CMD_INSTR_WRITE, CMD_INSTR_READ, CMD_SYMBOL_SLOT_WR, CMD_SYMBOL_SLOT_RD,
                      CMD_ACCOUNT_SLOT_WR, CMD_ACCOUNT_SLOT_RD};
  endfunction

  function automatic logic is_pipe_cmd(input cmd_e op);
    return op inside {CMD_ACCOUNT_WRITE, CMD_ACCOUNT_READ, CMD_GROSS_CLEAR, CMD_POSITION_READ,
                      CMD_ORDER_INSERT, CMD_ORDER_READ, CMD_ORDER_END, CMD_SESSION_WRITE,
                      CMD_SESSION_READ};
  endfunction

  assign cmd_is_lookup = is_lookup_cmd(cmd_r.op);

  logic host_issue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_pending_r <= 1'b0;
      cmd_r <= '0;
      recip_start_r <= 1'b0;
      recip_ready_r <= '0;
    end else begin
      recip_start_r <= 1'b0;
      if (i_cmd_valid && (is_lookup_cmd(i_cmd.op) || is_pipe_cmd(i_cmd.op))) begin
        cmd_pending_r <= 1'b1;
        cmd_r <= i_cmd;
        recip_ready_r <= '0;
        recip_start_r <= (i_cmd.op == CMD_INSTR_WRITE);
      end else if (host_issue) begin
        cmd_pending_r <= 1'b0;
      end
      for (int unit = 0; unit < 2; unit++) begin
        if (recip_done[unit]) begin
          recip_ready_r[unit] <= 1'b1;
        end
      end
    end
  end

  // Tick and lot reciprocals
  for (genvar unit = 0; unit < 2; unit++) begin : g_recip
    alb_recip_div u_recip (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_start  (recip_start_r),
        .i_divisor((unit == 0) ? cmd_r.data[63:0] : {16'd0, cmd_r.data[64+:QTY_W]}),
        .o_busy   (recip_busy[unit]),
        .o_done   (recip_done[unit]),
        .o_recip  (recip[unit])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_recip_r <= '0;
      lot_recip_r  <= '0;
    end else begin
      if (recip_done[0]) tick_recip_r <= recip[0];
      if (recip_done[1]) lot_recip_r <= recip[1];
    end
  end

  // Host op as a pipeline op
  logic [ORDER_KEY_W-1:0] cmd_key;
  op_t host_op;

  assign cmd_key = {cmd_r.index[SESSION_W-1:0], cmd_r.data[CLORDID_CHARS*8-1:0]};

  always_comb begin
    host_op = '0;
    host_op.dir = DIR_CLIENT;
    host_op.session = cmd_r.index[SESSION_W-1:0];
    host_op.cl_ord_id = cmd_r.data[CLORDID_CHARS*8-1:0];
    for (int way = 0; way < 2; way++) begin
      host_op.cl_ord_id_hash[way] = h3_hash(HT_ORDER, 1'(way), KEY_W'(cmd_key));
      host_op.orig_cl_ord_id_hash[way] = host_op.cl_ord_id_hash[way];
    end
    host_op.orig_cl_ord_id = host_op.cl_ord_id;
  end

  // Ops in flight, by tag, for the interlocks
  logic [TAGS-1:0] flight_valid_r;
  logic [SESSION_W-1:0] flight_session_r[TAGS];
  logic [TAGS-1:0] flight_order_r;
  logic [TAGS-1:0] flight_join_r;
  logic [HASH_W-1:0] flight_hash_r[TAGS];
  logic [INFLIGHT_W-1:0] flight_order_count_r;
  // The order count takes an issue a cycle late, so the issue decision does
  // not feed its own counter; the late op is added back where it is read
  logic order_issued_r;
  logic [PIPE_TAG_W-1:0] tag_r;
  logic report_prev_r;
  logic [CREDIT_W-1:0] credits_r;

  function automatic logic is_order_op(input dir_e dir, input msg_type_e msg_type);
    return (dir == DIR_CLIENT && msg_type inside {MT_NEW_ORDER, MT_REPLACE});
  endfunction

  function automatic logic is_report_op(input dir_e dir, input msg_type_e msg_type);
    return (dir == DIR_EXCHANGE && msg_type inside {MT_EXEC_REPORT, MT_CANCEL_REJ});
  endfunction

  // Every client op that can be rejected holds a reject credit. An abandoned
  // application message is rejected, so H takes one although it passes otherwise.
  function automatic logic needs_credit(input dir_e dir, input msg_type_e msg_type);
    return (dir == DIR_CLIENT) && !(msg_type inside {MT_HEARTBEAT, MT_TEST_REQUEST,
        MT_SESSION_REJ, MT_LOGON, MT_RESEND, MT_SEQ_RESET, MT_LOGOUT});
  endfunction

  // A report reads the order entries of its 11 and 41 early (the price at R2,
  // the entry at R6). It issues at least REPORT_SPACING cycles after a report
  // on the same key and CLAIM_SPACING cycles after an insert of it, so those
  // have decided when it reads; everything later is forwarded in the risk
  // unit. Only a report in flight with its own order, or one that names an
  // order still in the pipeline, is ever held.
  localparam int unsigned REPORT_SPACING = 5;
  localparam int unsigned CLAIM_SPACING = 9;
  localparam int unsigned RECENT = CLAIM_SPACING - 1;

  typedef struct packed {
    logic report;
    logic claim;
    logic [SESSION_W-1:0] session;
    logic [HASH_W-1:0] hash;
    logic orig_valid;
    logic [HASH_W-1:0] orig_hash;
  } recent_t;

  recent_t [RECENT-1:0] recent_r;

  function automatic logic entry_hazard(input logic [SESSION_W-1:0] session,
                                        input logic [HASH_W-1:0] hash, input logic orig_valid,
                                        input logic [HASH_W-1:0] orig_hash);
    logic hit;
    hit = 1'b0;
    for (int back = 0; back < RECENT; back++) begin
      if (recent_r[back].session == session) begin
        if (recent_r[back].claim && (recent_r[back].hash == hash ||
                                     (orig_valid && recent_r[back].hash == orig_hash))) begin
          hit = 1'b1;
        end
        if (recent_r[back].report && back < int'(REPORT_SPACING) - 1 &&
            (recent_r[back].hash == hash ||
             (orig_valid && recent_r[back].hash == orig_hash) ||
             (recent_r[back].orig_valid && (recent_r[back].orig_hash == hash ||
              (orig_valid && recent_r[back].orig_hash == orig_hash))))) begin
          hit = 1'b1;
        end
      end
    end
    return hit;
  endfunction

  // A client order whose own ClOrdID may already be claimed in flight can join
  // that claim in the index. A replace waits while its OrigClOrdID may name
  // such a chain, because the target's account, instrument and side are read
  // before it is known which op of the chain inserts.
  function automatic logic join_match(input logic [SESSION_W-1:0] session,
                                      input logic [HASH_W-1:0] hash,
                                      input logic [TAGS-1:0] against);
    logic hit;
    hit = 1'b0;
    for (int tag = 0; tag < TAGS; tag++) begin
      if (flight_valid_r[tag] && against[tag] && flight_session_r[tag] == session &&
          flight_hash_r[tag] == hash) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  function automatic logic [COUNTERS-1:0] counter_bit(input counter_e counter);
    return COUNTERS'(1) << counter;
  endfunction

  // The mover of the ClOrdID index asks for an empty issue cycle
  logic mover_want;
  logic mover_go;

  // Issue selection
  localparam int unsigned HOST_WAIT = 8;
  localparam int unsigned HOST_WAIT_W = $clog2(HOST_WAIT + 1);

  logic [2:0] source_ready;
  logic rr_r;
  logic [HOST_WAIT_W-1:0] host_wait_r;
  logic [HOST_WAIT_W-1:0] mover_wait_r;
  logic clear_bubble_r;
  logic [1:0] chosen;
  logic issue_any;
  logic window_ok;
  logic [WINDOW_W:0] window_count;
  op_t client_op;
  op_t exchange_op;
  logic client_join;

  assign client_op = queue_head[DIR_CLIENT];
  assign exchange_op = queue_head[DIR_EXCHANGE];
  assign window_ok = ((INFLIGHT_W + 2)'(window_count) + {flight_order_count_r, 1'b0} +
                      (INFLIGHT_W + 2)'({order_issued_r, 1'b0}) + (INFLIGHT_W + 2)'(2)) <= (INFLIGHT_W + 2)'(WINDOW);

  always_comb begin
    logic client_order;
    logic client_hazard;
    logic client_credit_ok;
    logic exchange_report;
    logic exchange_hazard;
    logic host_order;
    logic host_hazard;
    logic blocked;
    client_order = is_order_op(client_op.dir, client_op.msg_type);
    client_credit_ok = !needs_credit(client_op.dir, client_op.msg_type) || (credits_r != '0);
    client_hazard = !window_ok;
    if (client_op.msg_type == MT_REPLACE && join_match(
            client_op.session, client_op.orig_cl_ord_id_hash[0], flight_join_r
        )) begin
      client_hazard = 1'b1;
    end
    client_join = join_match(client_op.session, client_op.cl_ord_id_hash[0], flight_order_r);
    exchange_report = is_report_op(exchange_op.dir, exchange_op.msg_type);
    exchange_hazard = report_prev_r || !window_ok || entry_hazard(
      exchange_op.session,
      exchange_op.cl_ord_id_hash[0],
      exchange_op.orig_cl_ord_id != '0,
      exchange_op.orig_cl_ord_id_hash[0]
    );
    host_order = cmd_r.op inside {CMD_ORDER_INSERT, CMD_ORDER_END, CMD_ORDER_READ};
    // A host read or end of an entry reads the order table at R0 like a report
    host_hazard = host_order && !window_ok;
    if (cmd_r.op inside {CMD_ORDER_END, CMD_ORDER_READ} && (report_prev_r || entry_hazard(
            host_op.session, host_op.cl_ord_id_hash[0], 1'b0, host_op.cl_ord_id_hash[0]
        ))) begin
      host_hazard = 1'b1;
    end

    // Nothing is chosen in the cycle after a gross clear, whose change the op
    // right behind could not take from the exposure forwarding
    blocked = !init_done_r || clear_bubble_r;
    source_ready[SRC_CLIENT] = !blocked && !queue_empty[DIR_CLIENT] && client_credit_ok && !(client_order && client_hazard);
    source_ready[SRC_EXCHANGE] = !blocked && !queue_empty[DIR_EXCHANGE] && !(exchange_report && exchange_hazard);
    source_ready[SRC_HOST] = !blocked && cmd_pending_r &&
        (cmd_is_lookup ? (cmd_r.op != CMD_INSTR_WRITE || recip_ready_r == 2'b11) : !host_hazard);
  end

  // The mover gets an empty issue cycle when no op is ready, or once it has
  // waited MOVER_WAIT cycles, and then only with room for its two window
  // entries. A host command that has waited as long goes first.
  assign mover_go = mover_want && window_ok && !(source_ready[SRC_HOST] && host_wait_r == HOST_WAIT_W'(HOST_WAIT)) &&
      (source_ready == '0 || mover_wait_r == HOST_WAIT_W'(HOST_WAIT));

  // Traffic goes round robin between the directions. A host command takes a
  // cycle with no traffic op ready, or the next cycle once it has waited
  // HOST_WAIT cycles.
  always_comb begin
    logic host_now;
    host_now = source_ready[SRC_HOST] &&
        (!(source_ready[SRC_CLIENT] || source_ready[SRC_EXCHANGE]) || host_wait_r == HOST_WAIT_W'(HOST_WAIT));
    issue_any = 1'b1;
    if (mover_go) begin
      chosen = SRC_CLIENT;
      issue_any = 1'b0;
    end else if (host_now) begin
      chosen = SRC_HOST;
    end else if (source_ready[SRC_CLIENT] && (!source_ready[SRC_EXCHANGE] || !rr_r)) begin
      chosen = SRC_CLIENT;
    end else if (source_ready[SRC_EXCHANGE]) begin
      chosen = SRC_EXCHANGE;
    end else begin
      chosen = SRC_CLIENT;
      issue_any = 1'b0;
    end
  end

  op_t  issue_op;
  logic issue_to_risk;
  logic issue_order;
  logic issue_report;
  logic issue_credit;

  assign queue_pop[DIR_CLIENT] = issue_any && chosen == SRC_CLIENT;
  assign queue_pop[DIR_EXCHANGE] = issue_any && chosen == SRC_EXCHANGE;
  assign host_issue = issue_any && chosen == SRC_HOST;
  assign issue_op = (chosen == SRC_CLIENT) ? client_op :
                    (chosen == SRC_EXCHANGE) ? exchange_op : host_op;
  assign issue_to_risk = issue_any && !(host_issue && cmd_is_lookup);
  assign issue_order = (issue_any && !host_issue && is_order_op(
      issue_op.dir, issue_op.msg_type
  )) || (host_issue && cmd_r.op inside {CMD_ORDER_INSERT, CMD_ORDER_END, CMD_ORDER_READ});
  assign issue_report = issue_any && !host_issue && is_report_op(issue_op.dir, issue_op.msg_type);
  assign issue_credit = issue_any && !host_issue && needs_credit(issue_op.dir, issue_op.msg_type);

  // Keys of the ops issued in the last cycles, for the report spacing
  recent_t recent_nxt;

  always_comb begin
    recent_nxt = '0;
    recent_nxt.report = issue_report || (host_issue && cmd_r.op == CMD_ORDER_END);
    recent_nxt.claim = (issue_any && !host_issue && is_order_op(issue_op.dir, issue_op.msg_type)) ||
        (host_issue && cmd_r.op == CMD_ORDER_INSERT);
    recent_nxt.session = issue_op.session;
    recent_nxt.hash = issue_op.cl_ord_id_hash[0];
    recent_nxt.orig_valid = (issue_op.orig_cl_ord_id != '0) && !host_issue;
    recent_nxt.orig_hash = issue_op.orig_cl_ord_id_hash[0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rr_r <= 1'b0;
      host_wait_r <= '0;
      mover_wait_r <= '0;
      clear_bubble_r <= 1'b0;
      tag_r <= '0;
      flight_valid_r <= '0;
      flight_order_r <= '0;
      flight_join_r <= '0;
      flight_order_count_r <= '0;
      order_issued_r <= 1'b0;
      report_prev_r <= 1'b0;
      recent_r <= '0;
      credits_r <= CREDIT_W'(REJECT_CREDITS);
    end else begin
      report_prev_r <= issue_report;
      recent_r <= {recent_r[RECENT-2:0], recent_nxt};
      if (queue_pop != '0) begin
        rr_r <= (chosen == SRC_CLIENT);
      end
      if (!cmd_pending_r || host_issue) begin
        host_wait_r <= '0;
      end else if (host_wait_r != HOST_WAIT_W'(HOST_WAIT)) begin
        host_wait_r <= host_wait_r + 1'b1;
      end
      if (!mover_want || mover_go) begin
        mover_wait_r <= '0;
      end else if (mover_wait_r != HOST_WAIT_W'(HOST_WAIT)) begin
        mover_wait_r <= mover_wait_r + 1'b1;
      end
      clear_bubble_r <= host_issue && cmd_r.op == CMD_GROSS_CLEAR;
      if (i_feedback.valid) begin
        flight_valid_r[i_feedback.tag] <= 1'b0;
      end
      if (issue_to_risk) begin
        tag_r <= tag_r + 1'b1;
        flight_valid_r[tag_r] <= 1'b1;
        flight_order_r[tag_r] <= issue_report || issue_order;
        flight_join_r[tag_r] <= queue_pop[DIR_CLIENT] && client_join && is_order_op(
            client_op.dir, client_op.msg_type
        );
      end
      order_issued_r <= issue_order || issue_report;
      flight_order_count_r <= flight_order_count_r + INFLIGHT_W'(order_issued_r) -
          INFLIGHT_W'(i_feedback.valid && flight_order_r[i_feedback.tag]);
      credits_r <= credits_r - CREDIT_W'(issue_credit) +
          CREDIT_W'(i_feedback.valid && i_feedback.credit_return) + CREDIT_W'(i_rej_credit_return);
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_to_risk) begin
      flight_session_r[tag_r] <= issue_op.session;
      flight_hash_r[tag_r] <= issue_op.cl_ord_id_hash[0];
    end
  end

  // Address stage: the op chosen in the last cycle reads the index RAMs.
  // Choosing and addressing in one cycle does not close timing.
  logic p0_valid;
  logic p0_risk;
  logic p0_host;
  logic p0_credit;
  logic p0_claim_req;
  op_t p0_op;
  logic [PIPE_TAG_W-1:0] p0_tag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p0_valid <= 1'b0;
      p0_risk <= 1'b0;
      p0_host <= 1'b0;
      p0_credit <= 1'b0;
      p0_claim_req <= 1'b0;
      p0_op <= '0;
      p0_tag <= '0;
    end else begin
      p0_valid <= issue_any;
      p0_risk <= issue_to_risk;
      p0_host <= host_issue;
      p0_credit <= issue_credit;
      p0_claim_req <= (issue_any && !host_issue && is_order_op(
          issue_op.dir, issue_op.msg_type
      )) || (host_issue && cmd_r.op == CMD_ORDER_INSERT);
      if (issue_any) begin
        p0_op  <= issue_op;
        p0_tag <= tag_r;
      end
    end
  end

  // Symbol and Account tables
  logic symbol_found;
  logic [INSTR_W-1:0] symbol_index;
  logic [1:0][1:0][SYMBOL_SLOT_W-1:0] symbol_slot;
  logic account_found;
  logic [ACCOUNT_W-1:0] account_index;
  logic [1:0][1:0][ACCOUNT_SLOT_W-1:0] account_slot;
  logic symbol_host;
  logic account_host;
  logic [1:0][SYMBOL_BUCKET_W-1:0] symbol_bucket;
  logic [1:0][ACCOUNT_BUCKET_W-1:0] account_bucket;

  assign symbol_host  = p0_host && cmd_r.op inside {CMD_SYMBOL_SLOT_WR, CMD_SYMBOL_SLOT_RD};
  assign account_host = p0_host && cmd_r.op inside {CMD_ACCOUNT_SLOT_WR, CMD_ACCOUNT_SLOT_RD};

  always_comb begin
    for (int way = 0; way < 2; way++) begin
      symbol_bucket[way] = symbol_host ? cmd_r.index[SYMBOL_BUCKET_W-1:0] :
                                         p0_op.symbol_hash[way][SYMBOL_BUCKET_W-1:0];
      account_bucket[way] = account_host ? cmd_r.index[ACCOUNT_BUCKET_W-1:0] :
                                           p0_op.account_hash[way][ACCOUNT_BUCKET_W-1:0];
    end
  end

  logic symbol_wr;
  logic account_wr;
  logic symbol_index_ok;
  logic account_index_ok;

  assign symbol_index_ok = (cmd_r.index < CMD_INDEX_W'(SYMBOL_BUCKETS)) &&
      (cmd_r.data[32+:32] < 32'(INSTRUMENTS));
  assign account_index_ok = (cmd_r.index < CMD_INDEX_W'(ACCOUNT_BUCKETS)) &&
      (cmd_r.data[32+:32] < 32'(ACCOUNTS));
  assign symbol_wr = p0_host && cmd_r.op == CMD_SYMBOL_SLOT_WR && symbol_index_ok;
  assign account_wr = p0_host && cmd_r.op == CMD_ACCOUNT_SLOT_WR && account_index_ok;

  alb_key_table #(
      .BUCKETS(SYMBOL_BUCKETS),
      .INDEX_W(INSTR_W)
  ) u_symbol (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(p0_valid),
      .i_rd_bucket(symbol_bucket),
      .i_key(p0_op.symbol),
      .o_found(symbol_found),
      .o_index(symbol_index),
      .o_slot(symbol_slot),
      .i_wr_en(symbol_wr || (sweep_valid && sweep_count_r < SWEEP_W'(SYMBOL_BUCKETS))),
      .i_wr_all(sweep_valid),
      .i_wr_way(cmd_r.data[0]),
      .i_wr_slot(cmd_r.data[1]),
      .i_wr_bucket(sweep_valid ? sweep_count_r[SYMBOL_BUCKET_W-1:0] :
                                 cmd_r.index[SYMBOL_BUCKET_W-1:0]),
      .i_wr_data  (sweep_valid ? '0 : {cmd_r.data[2], cmd_r.data[32+:INSTR_W],
                                       cmd_r.data[64+:SYMBOL_CHARS*8]})
  );

  alb_key_table #(
      .BUCKETS(ACCOUNT_BUCKETS),
      .INDEX_W(ACCOUNT_W)
  ) u_account (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(p0_valid),
      .i_rd_bucket(account_bucket),
      .i_key(p0_op.account),
      .o_found(account_found),
      .o_index(account_index),
      .o_slot(account_slot),
      .i_wr_en(account_wr || (sweep_valid && sweep_count_r < SWEEP_W'(ACCOUNT_BUCKETS))),
      .i_wr_all(sweep_valid),
      .i_wr_way(cmd_r.data[0]),
      .i_wr_slot(cmd_r.data[1]),
      .i_wr_bucket(sweep_valid ? sweep_count_r[ACCOUNT_BUCKET_W-1:0] :
                                 cmd_r.index[ACCOUNT_BUCKET_W-1:0]),
      .i_wr_data  (sweep_valid ? '0 : {cmd_r.data[2], cmd_r.data[32+:ACCOUNT_W],
                                       cmd_r.data[64+:ACCOUNT_CHARS*8]})
  );

  // Stage 1
  logic s1_valid;
  logic s1_risk;
  logic s1_host;
  logic s1_credit;
  op_t s1_op;
  logic [PIPE_TAG_W-1:0] s1_tag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid <= 1'b0;
      s1_risk <= 1'b0;
      s1_host <= 1'b0;
      s1_credit <= 1'b0;
      s1_op <= '0;
      s1_tag <= '0;
    end else begin
      s1_valid  <= p0_valid;
      s1_risk   <= p0_risk;
      s1_host   <= p0_host;
      s1_credit <= p0_credit;
      if (p0_valid) begin
        s1_op  <= p0_op;
        s1_tag <= p0_tag;
      end
    end
  end

  // ClOrdID index
  order_probe_t probe_ord;
  order_probe_t probe_orig;
  logic claim;
  logic no_slot;
  order_attr_t claim_attr;
  logic claim_req;
  logic stash_insert;
  logic relocation;

  assign claim_req = p0_claim_req;

  alb_order_index #(
      .ORDERS(ORDERS),
      .WINDOW(WINDOW)
  ) u_order_index (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_probe_valid (p0_valid),
      .i_probe_track (p0_risk),
      .i_key_a       ({p0_op.session, p0_op.cl_ord_id}),
      .i_hash_a      (p0_op.cl_ord_id_hash),
      .i_key_b       ({p0_op.session, p0_op.orig_cl_ord_id}),
      .i_hash_b      (p0_op.orig_cl_ord_id_hash),
      .i_tag         (p0_tag),
      .i_claim_req   (claim_req),
      .i_claim_from_b(!p0_host && p0_op.msg_type == MT_REPLACE),
      .i_claim_attr  (claim_attr),
      .o_probe_a     (probe_ord),
      .o_probe_b     (probe_orig),
      .o_claim       (claim),
      .o_no_slot     (no_slot),
      .i_feedback    (i_feedback),
      .i_sweep_valid (sweep_valid && sweep_count_r < SWEEP_W'(ORDER_BUCKETS)),
      .i_sweep_bucket(sweep_count_r[ORDER_BUCKET_BITS-1:0]),
      .o_mover_want  (mover_want),
      .i_mover_go    (mover_go),
      .o_relocation  (relocation),
      .o_window_count(window_count),
      .o_stash_insert(stash_insert)
  );

  // Instrument and account of the op
  logic s1_instr_found;
  logic [INSTR_INDEX_W-1:0] s1_instrument;
  logic s1_account_found;
  logic [ACCOUNT_W-1:0] s1_account;
  logic s1_buy;

  always_comb begin
    logic target_found;
    logic ord_named;
    ord_named = probe_ord.found || probe_ord.tentative;
    target_found = ord_named || probe_orig.found || probe_orig.tentative;
    s1_instr_found = symbol_found;
    s1_instrument = INSTR_INDEX_W'(symbol_index);
    s1_account_found = account_found;
    s1_account = account_index;
    s1_buy = (s1_op.side == "1");
    if (s1_host) begin
      s1_instr_found = 1'b0;
      s1_instrument = cmd_r.index[INSTR_INDEX_W-1:0];
      s1_account = cmd_r.index[ACCOUNT_W-1:0];
      s1_account_found = 1'b0;
      case (cmd_r.op)
        CMD_ORDER_INSERT: begin
          s1_instrument = cmd_r.data[6*32+:INSTR_INDEX_W];
          s1_instr_found = (cmd_r.data[6*32+:32] < 32'(INSTRUMENTS));
          s1_account = cmd_r.data[5*32+:ACCOUNT_W];
          s1_account_found = (cmd_r.data[5*32+8+:24] == '0);
          s1_buy = (cmd_r.data[7*32+:8] == "1");
        end
        CMD_ORDER_READ, CMD_ORDER_END: begin
          s1_instrument = probe_ord.attr.instrument;
          s1_account = probe_ord.attr.account;
          s1_buy = probe_ord.attr.buy;
        end
        default: ;
      endcase
    end else if (s1_op.msg_type == MT_REPLACE && s1_op.dir == DIR_CLIENT) begin
      s1_instr_found = probe_orig.found || probe_orig.tentative;
      s1_instrument = probe_orig.attr.instrument;
      s1_account_found = s1_instr_found;
      s1_account = probe_orig.attr.account;
      s1_buy = probe_orig.attr.buy;
    end else if (s1_op.dir == DIR_EXCHANGE) begin
      // An order still being inserted carries its own account, instrument and side
      s1_instr_found = target_found;
      s1_instrument = ord_named ? probe_ord.attr.instrument : probe_orig.attr.instrument;
      s1_account_found = target_found;
      s1_account = ord_named ? probe_ord.attr.account : probe_orig.attr.account;
      s1_buy = ord_named ? probe_ord.attr.buy : probe_orig.attr.buy;
    end
    claim_attr = '0;
    claim_attr.account = s1_account;
    claim_attr.instrument = s1_instrument;
    claim_attr.buy = s1_buy;
  end

  // Stage 2
  logic   s2_valid;
  logic   s2_risk;
  logic   s2_host;
  issue_t s2_issue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid <= 1'b0;
      s2_risk  <= 1'b0;
      s2_host  <= 1'b0;
      s2_issue <= '0;
    end else begin
      s2_valid <= s1_valid;
      s2_risk  <= s1_risk;
      s2_host  <= s1_host;
      if (s1_valid) begin
        s2_issue.tag <= s1_tag;
        s2_issue.host <= s1_host;
        s2_issue.cmd <= s1_host ? cmd_r.op : CMD_NOP;
        s2_issue.dir <= s1_op.dir;
        s2_issue.session <= s1_op.session;
        s2_issue.msg_type <= s1_op.msg_type;
        s2_issue.malformed <= s1_op.malformed;
        s2_issue.poss_dup <= s1_op.poss_dup;
        s2_issue.gap_fill <= s1_op.gap_fill;
        s2_issue.side <= s1_op.side;
        s2_issue.ord_type <= s1_op.ord_type;
        s2_issue.exec_type <= s1_op.exec_type;
        s2_issue.cxl_rej_to <= s1_op.cxl_rej_to;
        s2_issue.msg_type_str <= s1_op.msg_type_str;
        s2_issue.cl_ord_id <= s1_op.cl_ord_id;
        s2_issue.orig_cl_ord_id <= s1_op.orig_cl_ord_id;
        s2_issue.symbol <= s1_op.symbol;
        s2_issue.credit <= s1_credit;
        s2_issue.instr_found <= s1_instr_found;
        s2_issue.instrument <= s1_instrument;
        s2_issue.account_found <= s1_account_found;
        s2_issue.account <= s1_account;
        s2_issue.buy <= s1_buy;
        s2_issue.ord <= probe_ord;
        s2_issue.orig <= probe_orig;
        s2_issue.claim <= claim;
        s2_issue.no_slot <= no_slot;
      end
    end
  end

  // Instrument entries
  logic entry_we;
  logic [INSTR_W-1:0] entry_waddr;
  logic [ENTRY_W-1:0] entry_wdata;
  logic [ENTRY_W-1:0] entry_rdata;
  instr_entry_t cmd_entry;
  logic instr_index_ok;

  assign instr_index_ok = (cmd_r.index < CMD_INDEX_W'(INSTRUMENTS));

  always_comb begin
    cmd_entry = '0;
    cmd_entry.tick = cmd_r.data[0+:PRICE_W];
    cmd_entry.lot = cmd_r.data[64+:QTY_W];
    cmd_entry.multiplier = cmd_r.data[128+:MULT_W];
    cmd_entry.band = cmd_r.data[144+:BAND_W];
    cmd_entry.ref_price = cmd_r.data[160+:PRICE_W];
    cmd_entry.max_qty = cmd_r.data[224+:QTY_W];
    cmd_entry.position_limit = cmd_r.data[288+:QTY_W];
  end

  assign entry_we = sweep_valid ? (sweep_count_r < SWEEP_W'(INSTRUMENTS)) :
      (s2_valid && s2_host && s2_issue.cmd == CMD_INSTR_WRITE && instr_index_ok);
  assign entry_waddr = sweep_valid ? sweep_count_r[INSTR_W-1:0] : cmd_r.index[INSTR_W-1:0];
  assign entry_wdata = sweep_valid ? '0 : {cmd_entry, tick_recip_r, lot_recip_r};

  alb_ram_1r1w #(
      .DEPTH(INSTRUMENTS),
      .WIDTH(ENTRY_W)
  ) u_entries (
      .i_clk  (i_clk),
      .i_re   (s2_valid),
      .i_raddr(s2_issue.instrument[INSTR_W-1:0]),
      .o_rdata(entry_rdata),
      .i_we   (entry_we),
      .i_waddr(entry_waddr),
      .i_wdata(entry_wdata)
  );

  // Stage 3
  logic   s3_valid;
  logic   s3_risk;
  issue_t s3_issue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid <= 1'b0;
      s3_risk  <= 1'b0;
      s3_issue <= '0;
    end else begin
      s3_valid <= s2_valid;
      s3_risk  <= s2_risk;
      if (s2_valid) begin
        s3_issue <= s2_issue;
      end
    end
  end

  issue_t s3_out;

  always_comb begin
    s3_out = s3_issue;
    {s3_out.entry, s3_out.tick_recip, s3_out.lot_recip} = entry_rdata;
  end

  // The op leaves with the instrument entry straight from the RAM register
  assign o_issue_valid = s3_risk;
  assign o_issue = s3_out;

  // Answers to lookup commands
  host_rsp_t rsp_nxt;
  logic rsp_valid_nxt;
  logic [SYMBOL_SLOT_W-1:0] read_symbol_slot;
  logic [ACCOUNT_SLOT_W-1:0] read_account_slot;

  assign read_symbol_slot  = symbol_slot[cmd_r.data[0]][cmd_r.data[1]];
  assign read_account_slot = account_slot[cmd_r.data[0]][cmd_r.data[1]];

  always_comb begin
    rsp_valid_nxt = 1'b0;
    rsp_nxt = '0;
    // Slot commands answer from stage 1, instrument commands from stages 2 and 3
    if (s1_valid && s1_host && cmd_r.op inside {CMD_SYMBOL_SLOT_WR, CMD_ACCOUNT_SLOT_WR}) begin
      rsp_valid_nxt = 1'b1;
      rsp_nxt.status = ((cmd_r.op == CMD_SYMBOL_SLOT_WR) ? symbol_index_ok : account_index_ok) ?
          CST_OK : CST_REFUSED;
    end
    if (s1_valid && s1_host && cmd_r.op inside {CMD_SYMBOL_SLOT_RD, CMD_ACCOUNT_SLOT_RD}) begin
      rsp_valid_nxt = 1'b1;
      if (cmd_r.op == CMD_SYMBOL_SLOT_RD) begin
        rsp_nxt.status = (cmd_r.index < CMD_INDEX_W'(SYMBOL_BUCKETS)) ? CST_OK : CST_REFUSED;
        rsp_nxt.data[2] = read_symbol_slot[SYMBOL_SLOT_W-1];
        rsp_nxt.data[32+:INSTR_W] = read_symbol_slot[SYMBOL_CHARS*8+:INSTR_W];
        rsp_nxt.data[64+:SYMBOL_CHARS*8] = read_symbol_slot[SYMBOL_CHARS*8-1:0];
      end else begin
        rsp_nxt.status = (cmd_r.index < CMD_INDEX_W'(ACCOUNT_BUCKETS)) ? CST_OK : CST_REFUSED;
        rsp_nxt.data[2] = read_account_slot[ACCOUNT_SLOT_W-1];
        rsp_nxt.data[32+:ACCOUNT_W] = read_account_slot[ACCOUNT_CHARS*8+:ACCOUNT_W];
        rsp_nxt.data[64+:ACCOUNT_CHARS*8] = read_account_slot[ACCOUNT_CHARS*8-1:0];
      end
      if (rsp_nxt.status != CST_OK) rsp_nxt.data = '0;
    end
    if (s2_valid && s2_host && s2_issue.cmd == CMD_INSTR_WRITE) begin
      rsp_valid_nxt  = 1'b1;
      rsp_nxt.status = instr_index_ok ? CST_OK : CST_REFUSED;
    end
    if (s3_valid && s3_issue.host && s3_issue.cmd == CMD_INSTR_READ) begin
      rsp_valid_nxt  = 1'b1;
      rsp_nxt.status = instr_index_ok ? CST_OK : CST_REFUSED;
      if (instr_index_ok) begin
        rsp_nxt.data[0+:PRICE_W] = s3_out.entry.tick;
        rsp_nxt.data[64+:QTY_W] = s3_out.entry.lot;
        rsp_nxt.data[128+:MULT_W] = s3_out.entry.multiplier;
        rsp_nxt.data[144+:BAND_W] = s3_out.entry.band;
        rsp_nxt.data[160+:PRICE_W] = s3_out.entry.ref_price;
        rsp_nxt.data[224+:QTY_W] = s3_out.entry.max_qty;
        rsp_nxt.data[288+:QTY_W] = s3_out.entry.position_limit;
        rsp_nxt.data[352+:RECIP_W] = s3_out.tick_recip;
        rsp_nxt.data[416+:RECIP_W] = s3_out.lot_recip;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rsp_valid <= 1'b0;
      o_rsp <= '0;
    end else begin
      o_rsp_valid <= rsp_valid_nxt;
      if (rsp_valid_nxt) begin
        o_rsp <= rsp_nxt;
      end
    end
  end

  // Fields of the op that the risk unit takes from the number record instead
  logic unused_op;

  assign unused_op = ^{s1_op.garbled, s1_op.ord_status, s1_op.account,
                       s1_op.cl_ord_id_hash, s1_op.orig_cl_ord_id_hash, s1_op.symbol_hash,
                       s1_op.account_hash, probe_ord.attr.order_index, probe_orig.attr.order_index};

  // Counters owned here
  assign o_cnt_inc = (stash_insert ? counter_bit(
      CNT_STASH_INSERTS
  ) : '0) | (relocation ? counter_bit(
      CNT_RELOCATIONS
  ) : '0);

`ifndef SYNTHESIS
  // Queues, credits and flight bookkeeping
  a_queue_client_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_op_valid[DIR_CLIENT] |-> !queue_full[DIR_CLIENT])
  else $error("alb_lookup: client op queue overflow");
  a_queue_exchange_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_op_valid[DIR_EXCHANGE] |-> !queue_full[DIR_EXCHANGE])
  else $error("alb_lookup: exchange op queue overflow");
  a_op_session_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_op_valid[DIR_CLIENT] |-> (32'(i_op[DIR_CLIENT].session) < SESSIONS))
  else $error("alb_lookup: op of a session out of range");
  a_recip_idle_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) recip_start_r |-> (recip_busy == '0))
  else $error("alb_lookup: reciprocal started while busy");
  a_credit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credits_r <= CREDIT_W'(REJECT_CREDITS))
  else $error("alb_lookup: more reject credits than issued");
  a_credit_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_credit |-> (credits_r != '0))
  else $error("alb_lookup: op issued without a reject credit");
  a_feedback_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_feedback.valid |-> flight_valid_r[i_feedback.tag])
  else $error("alb_lookup: feedback for an op not in flight");
  a_tag_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_to_risk |-> !flight_valid_r[tag_r])
  else $error("alb_lookup: tag reused while in flight");
  a_no_issue_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_any |-> init_done_r)
  else $error("alb_lookup: issue during the init sweep");
  a_no_op_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|i_op_valid) |-> init_done_r)
  else $error("alb_lookup: op arrived during the init sweep");
  a_one_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_cmd_valid && (is_lookup_cmd(
      i_cmd.op
  ) || is_pipe_cmd(
      i_cmd.op
  ))) |-> !cmd_pending_r)
  else $error("alb_lookup: command arrived while one is pending");
`endif

endmodule
