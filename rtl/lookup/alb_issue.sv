// Issue stage of the decision pipeline. Ops wait in a queue per direction
// and host commands in a one-entry slot. Each cycle at most one op issues:
// the older of the two traffic heads, a host command or the mover's empty
// cycle when no traffic op is ready or after eight cycles of waiting.
// A report keeps its distance to the ops on its key just ahead of it. An
// exchange refusal that the RefSeqNum map looked up waits for its record and
// leaves as a 150=8 report on the ClOrdID of the order it names.
module alb_issue
  import alb_ptr_pkg::*;
#(
    parameter  int unsigned SESSIONS = 64,
    parameter  int unsigned WINDOW   = 32,
    localparam int unsigned WINDOW_W = $clog2(WINDOW)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    // Ops from the decoders
    input  logic [1:0] i_op_valid,
    input  op_t  [1:0] i_op,
    output logic [1:0] o_op_space_ok,

    // RefSeqNum map records, one per op with ref_wait, in op order
    input logic        i_ref_valid,
    input ref_result_t i_ref,

    input logic i_rej_credit_return,

    // Host commands
    input logic      i_cmd_valid,
    input host_cmd_t i_cmd,

    input risk_feedback_t i_feedback,

    // ClOrdID index
    input  logic [WINDOW_W:0] i_window_count,
    input  logic              i_claim_shared,
    input  logic              i_claim_live,
    input  logic              i_mover_want,
    output logic              o_mover_go,

    // The op chosen in this cycle
    output logic                       o_issue_any,
    output logic                       o_issue_to_risk,
    output logic                       o_host_issue,
    output logic                       o_issue_credit,
    output logic                       o_claim_req,
    output op_t                        o_issue_op,
    output logic      [PIPE_TAG_W-1:0] o_tag,
    output logic                       o_variant_slot,
    output logic                       o_ref_end,
    output logic      [SEQ_TEXT_W-1:0] o_ref_seq_text,
    output logic      [   EPOCH_W-1:0] o_ref_epoch,
    output host_cmd_t                  o_cmd,
    output logic      [   RECIP_W-1:0] o_tick_recip,
    output logic      [   RECIP_W-1:0] o_lot_recip
);

  localparam int unsigned QUEUE_DEPTH = 8;
  // A beat accepted while space is reported reaches us as an op OP_LATENCY
  // cycles later, and beats of different sessions can end messages back to
  // back, so the beats of those cycles and the accepting one all need room.
  localparam int unsigned OP_LATENCY = 4;
  localparam int unsigned QUEUE_SPACE = OP_LATENCY + 1;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned TAGS = 2 ** PIPE_TAG_W;
  localparam int unsigned CREDIT_W = $clog2(REJECT_CREDITS + 1);
  localparam int unsigned INFLIGHT_W = PIPE_TAG_W + 1;
  // Records never outnumber the ops in the exchange queue, so the record
  // queue and its head register hold as many as that queue
  localparam int unsigned REF_DEPTH = QUEUE_DEPTH - 1;
  localparam int unsigned STAMP_W = $clog2(QUEUE_DEPTH) + 1;

  typedef struct packed {
    logic [STAMP_W-1:0] stamp;
    op_t op;
  } queued_t;

  typedef enum logic [1:0] {
    SRC_CLIENT   = 2'd0,
    SRC_EXCHANGE = 2'd1,
    SRC_HOST     = 2'd2
  } source_e;

  logic init_done_r;
  logic mover_want;
  logic mover_go;
  logic [WINDOW_W:0] window_count;

  assign init_done_r  = i_init_done;
  assign mover_want   = i_mover_want;
  assign window_count = i_window_count;
  assign o_mover_go   = mover_go;

  // Op queues
  logic [1:0] queue_empty;
  logic [1:0] queue_pop;
  op_t [1:0] queue_head;
  logic [1:0][QUEUE_COUNT_W-1:0] queue_count;
  logic [1:0] queue_full;

  // Completion order across the directions. Every exchange op carries the
  // number of client ops that arrived up to its own cycle, and the client
  // pops are counted, so the exchange head is older than every waiting
  // client op when the two are equal. Client ops never pass an older
  // exchange op, so the difference stays within the client queue's depth.
  logic [STAMP_W-1:0] client_arrived_r;
  logic [STAMP_W-1:0] client_popped_r;
  logic [STAMP_W-1:0] client_arrived;
  logic [1:0][STAMP_W-1:0] queue_stamp;

  assign client_arrived = client_arrived_r + STAMP_W'(i_op_valid[DIR_CLIENT]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      client_arrived_r <= '0;
      client_popped_r  <= '0;
    end else begin
      client_arrived_r <= client_arrived;
      client_popped_r  <= client_popped_r + STAMP_W'(queue_pop[DIR_CLIENT]);
    end
  end

  // Each queue keeps its head in a register, so the issue decision starts
  // from flops rather than from the queue's read mux
  for (genvar dir = 0; dir < 2; dir++) begin : g_queue
    logic head_valid_r;
    queued_t head_r;
    queued_t arriving;
    queued_t behind;
    logic behind_empty;
    logic behind_full;
    logic [$clog2(QUEUE_DEPTH+1)-1:0] behind_count;
    logic take;

    assign take = !head_valid_r || queue_pop[dir];
    assign arriving.op = i_op[dir];
    assign arriving.stamp = (dir == DIR_EXCHANGE) ? client_arrived : '0;

    alb_fifo #(
        .DEPTH(QUEUE_DEPTH),
        .WIDTH($bits(queued_t))
    ) u_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (i_op_valid[dir] && !(take && behind_empty)),
        .i_data (arriving),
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
          head_r <= arriving;
        end
      end
    end

    assign queue_head[dir] = head_r.op;
    assign queue_stamp[dir] = head_r.stamp;
    assign queue_empty[dir] = !head_valid_r;
    assign queue_count[dir] = QUEUE_COUNT_W'(behind_count) + QUEUE_COUNT_W'(head_valid_r);
    assign queue_full[dir] = (queue_count[dir] >= QUEUE_COUNT_W'(QUEUE_DEPTH)) || behind_full;
    assign o_op_space_ok[dir] = (queue_count[dir] <= QUEUE_COUNT_W'(QUEUE_DEPTH - QUEUE_SPACE));
  end

  // Map records, with the head in a register like the op queues. Taking a
  // record straight from the input would put the map's output in front of
  // the report interlocks, which does not close timing, so a refusal waits
  // one cycle more for its record.
  logic ref_take;
  logic ref_queue_empty;
  logic ref_queue_full;
  logic [$clog2(REF_DEPTH+1)-1:0] ref_queue_count;
  ref_result_t ref_queue_head;
  logic ref_head_take;
  logic ref_head_valid_r;
  ref_result_t ref_head_r;

  assign ref_head_take = !ref_head_valid_r || ref_take;

  alb_fifo #(
      .DEPTH(REF_DEPTH),
      .WIDTH($bits(ref_result_t))
  ) u_ref_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_ref_valid && !(ref_head_take && ref_queue_empty)),
      .i_data (i_ref),
      .o_full (ref_queue_full),
      .i_pop  (ref_head_take && !ref_queue_empty),
      .o_data (ref_queue_head),
      .o_empty(ref_queue_empty),
      .o_count(ref_queue_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_head_valid_r <= 1'b0;
      ref_head_r <= '0;
    end else if (ref_head_take) begin
      ref_head_valid_r <= !ref_queue_empty || i_ref_valid;
      if (!ref_queue_empty) begin
        ref_head_r <= ref_queue_head;
      end else if (i_ref_valid) begin
        ref_head_r <= i_ref;
      end
    end
  end

  // Host command slot
  logic cmd_pending_r;
  host_cmd_t cmd_r;
  logic cmd_is_lookup;
  logic [1:0] recip_ready_r;
  logic [RECIP_W-1:0] tick_recip_r;
  logic [RECIP_W-1:0] lot_recip_r;
  op_t host_op;
  logic host_issue;

  alb_issue_host u_host (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cmd_valid  (i_cmd_valid),
      .i_cmd        (i_cmd),
      .i_host_issue (host_issue),
      .o_pending    (cmd_pending_r),
      .o_cmd        (cmd_r),
      .o_lookup     (cmd_is_lookup),
      .o_recip_ready(recip_ready_r),
      .o_tick_recip (tick_recip_r),
      .o_lot_recip  (lot_recip_r),
      .o_host_op    (host_op)
  );

  // Ops in flight, by tag, for the interlocks
  logic [TAGS-1:0] flight_valid_r;
  logic [SESSION_W-1:0] flight_session_r[TAGS];
  logic [TAGS-1:0] flight_order_r;
  logic [TAGS-1:0] flight_unsure_r;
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
  // or an insert on the same key, so those have decided when it reads at R6;
  // the price of an insert still in flight at R2 is taken from its stage. An
  // insert whose key was live or claimed when it probed (shared) may leave
  // either of two entries, so a report keeps CLAIM_SPACING from it and reads
  // the price after its decision. The lookup reports shared two cycles after
  // issue, so it is kept from the third entry of the history on. An insert
  // that found its key live while no op that could end the key was in flight
  // (END_WINDOW ops back at its issue) is refused as a duplicate for certain,
  // so it changes no entry (inert).
  localparam int unsigned REPORT_SPACING = 5;
  localparam int unsigned CLAIM_SPACING = 9;
  localparam int unsigned END_WINDOW = 14;
  localparam int unsigned RECENT = END_WINDOW;

  typedef struct packed {
    logic report;
    logic claim;
    logic shared;
    logic inert;
    logic end_ahead;
    logic variant;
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
        if (recent_r[back].claim && !recent_r[back].inert &&
            (back < int'(REPORT_SPACING) - 1 ||
             (recent_r[back].shared && back < int'(CLAIM_SPACING) - 1)) &&
            (recent_r[back].hash == hash || (orig_valid && recent_r[back].hash == orig_hash))) begin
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

  // Ops in flight ahead of an insert on its key: one that may end the key
  // before the insert decides, and another insert of it
  typedef struct packed {
    logic end_op;
    logic claim;
  } ahead_t;

  function automatic ahead_t key_ahead(input logic [SESSION_W-1:0] session,
                                       input logic [HASH_W-1:0] hash);
    ahead_t hit;
    hit = '0;
    for (int back = 0; back < RECENT; back++) begin
      if (recent_r[back].session == session) begin
        if (recent_r[back].report && (recent_r[back].hash == hash ||
            (recent_r[back].orig_valid && recent_r[back].orig_hash == hash))) begin
          hit.end_op = 1'b1;
        end
        if (recent_r[back].claim && recent_r[back].hash == hash) hit.claim = 1'b1;
      end
    end
    return hit;
  endfunction

  // An exchange report does not wait for one op on its entries a few cycles
  // ahead: it issues with a second variant (the entry without that op) and
  // the slot behind it is left empty for it. It still waits behind two such
  // ops, behind an op that had a variant itself, as a replaced report that
  // already needs the slot behind, and until a claim's shared flag is known.
  // A refusal ignores claims: the entry it ends was inserted by an order that
  // has already left for the exchange, so the lookup hands it the committed
  // key and an insert in flight can only find that entry ended or be refused.
  typedef struct packed {
    logic wait_now;
    logic variant;
  } report_hazard_t;

  function automatic report_hazard_t report_hazard(
      input logic [SESSION_W-1:0] session, input logic [HASH_W-1:0] hash, input logic orig_valid,
      input logic [HASH_W-1:0] orig_hash, input logic replaced, input logic refusal);
    report_hazard_t result;
    logic [1:0] hits;
    logic hard;
    hits = '0;
    hard = 1'b0;
    for (int back = 0; back < RECENT; back++) begin
      logic same_session;
      logic claim_match;
      logic report_match;
      same_session = recent_r[back].session == session;
      claim_match = same_session && recent_r[back].claim && !refusal &&
          (recent_r[back].hash == hash || (orig_valid && recent_r[back].hash == orig_hash));
      report_match = same_session && recent_r[back].report && back < int'(REPORT_SPACING) - 1 &&
          (recent_r[back].hash == hash || (orig_valid && recent_r[back].hash == orig_hash) ||
           (recent_r[back].orig_valid && (recent_r[back].orig_hash == hash ||
            (orig_valid && recent_r[back].orig_hash == orig_hash))));
      if (claim_match && (back < 2 || (recent_r[back].shared && back < int'(CLAIM_SPACING) - 1))) begin
        hard = 1'b1;
      end else if ((claim_match && !recent_r[back].inert && back < int'(REPORT_SPACING) - 1) ||
                   report_match) begin
        if (recent_r[back].variant) hard = 1'b1;
        if (hits != 2'd2) hits = hits + 1'b1;
      end
    end
    result.wait_now = hard || hits == 2'd2 || (hits == 2'd1 && replaced);
    result.variant  = !result.wait_now && hits == 2'd1;
    return result;
  endfunction

  // An insert issued behind another insert of its key, or behind an op that
  // may end the key, may commit or be refused as a duplicate, so the key can
  // hold either of two entries until it decides. A replace waits while its
  // OrigClOrdID may name such an insert, because the target's account,
  // instrument and side are read at the probe.
  function automatic logic unsure_match(input logic [SESSION_W-1:0] session,
                                        input logic [HASH_W-1:0] hash);
    logic hit;
    hit = 1'b0;
    for (int tag = 0; tag < TAGS; tag++) begin
      if (flight_valid_r[tag] && flight_unsure_r[tag] && flight_session_r[tag] == session &&
          flight_hash_r[tag] == hash) begin
        hit = 1'b1;
      end
    end
    return hit;
  endfunction

  // Issue selection
  localparam int unsigned HOST_WAIT = 8;
  localparam int unsigned HOST_WAIT_W = $clog2(HOST_WAIT + 1);

  logic [2:0] source_ready;
  logic [HOST_WAIT_W-1:0] host_wait_r;
  logic [HOST_WAIT_W-1:0] mover_wait_r;
  logic clear_bubble_r;
  logic replaced_bubble_r;
  logic variant_bubble_r;
  logic exchange_variant;
  logic [1:0] chosen;
  logic issue_any;
  logic window_ok;
  op_t client_op;
  op_t exchange_op;
  logic client_credit_wait;
  logic exchange_older;

  logic exchange_ref_wait;
  logic exchange_ref_end;

  assign client_op = queue_head[DIR_CLIENT];
  assign client_credit_wait = !queue_empty[DIR_CLIENT] && credits_r == '0 && needs_credit(
      client_op.dir, client_op.msg_type
  );
  assign exchange_older = !queue_empty[DIR_EXCHANGE] &&
      queue_stamp[DIR_EXCHANGE] == client_popped_r;
  assign exchange_ref_wait = !queue_empty[DIR_EXCHANGE] && queue_head[DIR_EXCHANGE].ref_wait &&
      !ref_head_valid_r;
  assign exchange_ref_end = queue_head[DIR_EXCHANGE].ref_wait && ref_head_r.found_order;

  // A refusal of a forwarded D or G issues as a 150=8 report on that order's
  // 11, with no 41, so every interlock of a report applies to it
  always_comb begin
    exchange_op = queue_head[DIR_EXCHANGE];
    if (exchange_ref_end) begin
      exchange_op.msg_type = MT_EXEC_REPORT;
      exchange_op.exec_type = "8";
      exchange_op.cl_ord_id = ref_head_r.cl_ord_id;
      exchange_op.cl_ord_id_hash = ref_head_r.cl_ord_id_hash;
      exchange_op.orig_cl_ord_id = '0;
      for (int way = 0; way < 2; way++) begin
        exchange_op.orig_cl_ord_id_hash[way] =
            h3_hash(HT_ORDER, 1'(way), order_key_of(queue_head[DIR_EXCHANGE].session, '0));
      end
    end
  end
  assign window_ok = ((INFLIGHT_W + 2)'(window_count) + {flight_order_count_r, 1'b0} +
                      (INFLIGHT_W + 2)'({order_issued_r, 1'b0}) + (INFLIGHT_W + 2)'(2)) <= (INFLIGHT_W + 2)'(WINDOW);

  always_comb begin
    logic client_order;
    logic client_hazard;
    logic exchange_report;
    logic exchange_hazard;
    report_hazard_t exchange_check;
    logic host_order;
    logic host_hazard;
    logic blocked;
    client_order  = is_order_op(client_op.dir, client_op.msg_type);
    client_hazard = !window_ok;
    if (client_op.msg_type == MT_REPLACE && unsure_match(
            client_op.session, client_op.orig_cl_ord_id_hash[0]
        )) begin
      client_hazard = 1'b1;
    end
    exchange_report = is_report_op(exchange_op.dir, exchange_op.msg_type);
    exchange_check = report_hazard(
      exchange_op.session,
      exchange_op.cl_ord_id_hash[0],
      exchange_op.orig_cl_ord_id != '0,
      exchange_op.orig_cl_ord_id_hash[0],
      exchange_op.msg_type == MT_EXEC_REPORT && exchange_op.exec_type == "5" &&
            exchange_op.orig_cl_ord_id != '0,
      exchange_ref_end
    );
    exchange_hazard = report_prev_r || !window_ok || exchange_check.wait_now;
    exchange_variant = exchange_report && exchange_check.variant;
    host_order = cmd_r.op inside {CMD_ORDER_INSERT, CMD_ORDER_END, CMD_ORDER_READ};
    // A host read or end of an entry reads the order table at R0 like a report
    host_hazard = host_order && !window_ok;
    if (cmd_r.op inside {CMD_ORDER_END, CMD_ORDER_READ} && (report_prev_r || entry_hazard(
            host_op.session, host_op.cl_ord_id_hash[0], 1'b0, host_op.cl_ord_id_hash[0]
        ))) begin
      host_hazard = 1'b1;
    end

    // Nothing is chosen in the cycle after a gross clear, whose change the op
    // right behind could not take from the exposure forwarding. The cycle
    // after a replaced report stays empty too, because the risk unit puts
    // the end of the report's 41 entry into that slot.
    blocked = !init_done_r || clear_bubble_r || replaced_bubble_r || variant_bubble_r;
    // Neither direction passes an older op of the other, except that
    // exchange ops pass a client op waiting for a reject credit
    source_ready[SRC_CLIENT] = !blocked && !queue_empty[DIR_CLIENT] && !client_credit_wait &&
        !(client_order && client_hazard) && !exchange_older;
    source_ready[SRC_EXCHANGE] = !blocked && !queue_empty[DIR_EXCHANGE] && !exchange_ref_wait &&
        !(exchange_report && exchange_hazard) && (exchange_older || client_credit_wait);
    source_ready[SRC_HOST] = !blocked && cmd_pending_r &&
        (cmd_is_lookup ? (cmd_r.op != CMD_INSTR_WRITE || recip_ready_r == 2'b11) : !host_hazard);
  end

  // The mover gets an empty issue cycle when no op is ready, or once it has
  // waited MOVER_WAIT cycles, and then only with room for its two window
  // entries. A host command that has waited as long goes first.
  assign mover_go = mover_want && window_ok && !(source_ready[SRC_HOST] && host_wait_r == HOST_WAIT_W'(HOST_WAIT)) &&
      (source_ready == '0 || mover_wait_r == HOST_WAIT_W'(HOST_WAIT));

  // At most one traffic op is ready, the older head. A host command takes a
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
    end else if (source_ready[SRC_CLIENT]) begin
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
  logic issue_variant;

  assign queue_pop[DIR_CLIENT] = issue_any && chosen == SRC_CLIENT;
  assign queue_pop[DIR_EXCHANGE] = issue_any && chosen == SRC_EXCHANGE;
  assign ref_take = queue_pop[DIR_EXCHANGE] && queue_head[DIR_EXCHANGE].ref_wait;
  assign host_issue = issue_any && chosen == SRC_HOST;
  assign issue_op = (chosen == SRC_CLIENT) ? client_op :
                    (chosen == SRC_EXCHANGE) ? exchange_op : host_op;
  // An INSTR_WRITE also runs through the risk stages, which only answer it at
  // its W. Inserts in flight carry the multiplier that they read, so the
  // answer must wait until every older op has decided and left its entry.
  assign issue_to_risk = issue_any && !(host_issue && cmd_is_lookup && cmd_r.op != CMD_INSTR_WRITE);
  assign issue_order = (issue_any && !host_issue && is_order_op(
      issue_op.dir, issue_op.msg_type
  )) || (host_issue && cmd_r.op inside {CMD_ORDER_INSERT, CMD_ORDER_END, CMD_ORDER_READ});
  assign issue_report = issue_any && !host_issue && is_report_op(issue_op.dir, issue_op.msg_type);
  assign issue_credit = issue_any && !host_issue && needs_credit(issue_op.dir, issue_op.msg_type);
  assign issue_variant = queue_pop[DIR_EXCHANGE] && exchange_variant;

  // Keys of the ops issued in the last cycles, for the report spacing
  recent_t recent_nxt;
  ahead_t issue_ahead;
  logic issue_unsure;

  assign issue_ahead  = key_ahead(issue_op.session, issue_op.cl_ord_id_hash[0]);
  assign issue_unsure = recent_nxt.claim && (issue_ahead.end_op || issue_ahead.claim);

  always_comb begin
    recent_nxt = '0;
    recent_nxt.report = issue_report || (host_issue && cmd_r.op == CMD_ORDER_END);
    recent_nxt.claim = (issue_any && !host_issue && is_order_op(issue_op.dir, issue_op.msg_type)) ||
        (host_issue && cmd_r.op == CMD_ORDER_INSERT);
    recent_nxt.session = issue_op.session;
    recent_nxt.hash = issue_op.cl_ord_id_hash[0];
    recent_nxt.orig_valid = (issue_op.orig_cl_ord_id != '0) && !host_issue;
    recent_nxt.orig_hash = issue_op.orig_cl_ord_id_hash[0];
    recent_nxt.variant = issue_variant;
    recent_nxt.end_ahead = issue_ahead.end_op;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_wait_r <= '0;
      mover_wait_r <= '0;
      clear_bubble_r <= 1'b0;
      replaced_bubble_r <= 1'b0;
      variant_bubble_r <= 1'b0;
      tag_r <= '0;
      flight_valid_r <= '0;
      flight_order_r <= '0;
      flight_unsure_r <= '0;
      flight_order_count_r <= '0;
      order_issued_r <= 1'b0;
      report_prev_r <= 1'b0;
      recent_r <= '0;
      credits_r <= CREDIT_W'(REJECT_CREDITS);
    end else begin
      report_prev_r <= issue_report;
      recent_r <= {recent_r[RECENT-2:0], recent_nxt};
      recent_r[2].shared <= i_claim_shared && !(i_claim_live && !recent_r[1].end_ahead);
      recent_r[2].inert <= i_claim_live && !recent_r[1].end_ahead;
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
      replaced_bubble_r <= issue_report && issue_op.msg_type == MT_EXEC_REPORT &&
          issue_op.exec_type == "5" && issue_op.orig_cl_ord_id != '0;
      variant_bubble_r <= issue_variant;
      if (i_feedback.valid) begin
        flight_valid_r[i_feedback.tag] <= 1'b0;
      end
      if (issue_to_risk) begin
        tag_r <= tag_r + 1'b1;
        flight_valid_r[tag_r] <= 1'b1;
        flight_order_r[tag_r] <= issue_report || issue_order;
        flight_unsure_r[tag_r] <= issue_unsure;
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

  // Feedback fields for the index and the risk unit's own use, and the
  // client queue's stamp, which is always zero
  logic unused_feedback;

  assign unused_feedback = ^{i_feedback, queue_stamp[DIR_CLIENT]};

  // The op chosen in this cycle
  assign o_issue_any = issue_any;
  assign o_issue_to_risk = issue_to_risk;
  assign o_host_issue = host_issue;
  assign o_issue_credit = issue_credit;
  assign o_claim_req = (issue_any && !host_issue && is_order_op(
      issue_op.dir, issue_op.msg_type
  )) || (host_issue && cmd_r.op == CMD_ORDER_INSERT);
  assign o_issue_op = issue_op;
  assign o_tag = tag_r;
  assign o_variant_slot = issue_variant;
  assign o_ref_end = queue_pop[DIR_EXCHANGE] && exchange_ref_end;
  assign o_ref_seq_text = ref_head_r.seq_text;
  assign o_ref_epoch = ref_head_r.epoch;
  assign o_cmd = cmd_r;
  assign o_tick_recip = tick_recip_r;
  assign o_lot_recip = lot_recip_r;

`ifndef SYNTHESIS
  // Queues, credits and flight bookkeeping
  a_queue_client_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_op_valid[DIR_CLIENT] |-> !queue_full[DIR_CLIENT])
  else $error("alb_issue: client op queue overflow");
  a_ref_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ref_valid |-> !ref_queue_full)
  else $error("alb_issue: map record queue overflow");
  a_ref_only_refusals :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_op_valid[DIR_EXCHANGE] && i_op[DIR_EXCHANGE].ref_wait |->
      i_op[DIR_EXCHANGE].dir == DIR_EXCHANGE &&
      i_op[DIR_EXCHANGE].msg_type inside {MT_SESSION_REJ, MT_BUSINESS_REJ})
  else $error("alb_issue: map lookup for an op other than a 3 or j");
  a_ref_client_none :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_op_valid[DIR_CLIENT] |-> !i_op[DIR_CLIENT].ref_wait)
  else $error("alb_issue: client op waits for a map record");
  a_ref_no_orphan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(ref_queue_count) + 32'(ref_head_valid_r) + 32'(i_ref_valid)) <= 32'(queue_count[DIR_EXCHANGE]))
  else $error("alb_issue: map record without a waiting op");
  a_ref_wait_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exchange_ref_wait |=> !exchange_ref_wait)
  else $error("alb_issue: refusal waited more than one cycle for its map record");
  a_queue_exchange_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_op_valid[DIR_EXCHANGE] |-> !queue_full[DIR_EXCHANGE])
  else $error("alb_issue: exchange op queue overflow");
  a_op_session_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_op_valid[DIR_CLIENT] |-> (32'(i_op[DIR_CLIENT].session) < SESSIONS))
  else $error("alb_issue: op of a session out of range");
  a_credit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credits_r <= CREDIT_W'(REJECT_CREDITS))
  else $error("alb_issue: more reject credits than issued");
  a_order_older_client_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !queue_empty[DIR_EXCHANGE] && !exchange_older |-> !queue_empty[DIR_CLIENT])
  else $error("alb_issue: exchange op counted behind a client op that is not there");
  a_order_client_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    queue_pop[DIR_CLIENT] |-> !exchange_older)
  else $error("alb_issue: client op passed an older exchange op");
  a_order_exchange_behind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    queue_pop[DIR_EXCHANGE] |-> exchange_older || client_credit_wait)
  else $error("alb_issue: exchange op passed an older client op");
  a_credit_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_credit |-> (credits_r != '0))
  else $error("alb_issue: op issued without a reject credit");
  a_feedback_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_feedback.valid |-> flight_valid_r[i_feedback.tag])
  else $error("alb_issue: feedback for an op not in flight");
  a_tag_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_to_risk |-> !flight_valid_r[tag_r])
  else $error("alb_issue: tag reused while in flight");
  a_replaced_slot_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) replaced_bubble_r |-> !issue_to_risk)
  else $error("alb_issue: op issued into the slot behind a replaced report");
  a_variant_slot_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) variant_bubble_r |-> !issue_to_risk)
  else $error("alb_issue: op issued into the slot behind a report with two variants");
  a_no_issue_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_any |-> init_done_r)
  else $error("alb_issue: issue during the init sweep");
  a_no_op_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|i_op_valid) |-> init_done_r)
  else $error("alb_issue: op arrived during the init sweep");
`endif

endmodule
