// Decision pipeline (lookup and risk) against a transaction-level model
// Monitors use blocking temporaries in clocked processes
/* verilator lint_off BLKSEQ */
/* verilator lint_off MULTIDRIVENPROC */
/* verilator lint_off UNUSEDSIGNAL */

module tb_pipe
  import alb_ptr_pkg::*;
#(
    parameter int unsigned SESSIONS = 8,
    parameter int unsigned ORDERS = 1024,
    parameter int unsigned INSTRUMENTS = 256,
    parameter int unsigned PRICE_SCALE = 4,
    // Run only the stash tests. Parameters rather than plusargs, so each
    // build carries one sequence in its process.
    parameter bit STASH_TESTS = 1'b0,
    // Add the fills that fall back to a 41 of another instrument
    parameter bit FALLBACK_MULTIPLIER = 1'b1,
    // Run only the refusals that end the entry of the order they name
    parameter bit REFUSAL_TESTS = 1'b0
);

  `include "pipe_model.svh"

  localparam int unsigned OP_GAP = 4;
  localparam longint PRICE_ONE = 10_000;
  localparam longint QTY_ONE = 10_000;
  localparam int unsigned LATENCY_TARGET = 18;

  // Clock, reset and cycle count
  logic clk;
  logic rst_n;
  longint cycle;
  int unsigned passed;
  int unsigned failed;

  initial begin
    clk = 1'b0;
    passed = 0;
    failed = 0;
  end
  always #1.28ns clk = ~clk;

  always_ff @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // Device under test
  logic [1:0] op_valid;
  op_t [1:0] op;
  logic [1:0] op_space_ok;
  logic ref_valid;
  ref_result_t ref_result;
  logic rej_credit_return;
  logic cmd_valid;
  host_cmd_t cmd;
  logic rsp_valid_lookup;
  host_rsp_t rsp_lookup;
  logic rsp_valid_risk;
  host_rsp_t rsp_risk;
  logic issue_valid;
  issue_t issue;
  risk_feedback_t feedback;
  logic place_next_valid;
  logic [PIPE_TAG_W-1:0] place_next_tag;
  logic place_found;
  order_loc_t place;
  logic init_done;
  logic [COUNTERS-1:0] cnt_lookup;
  logic [COUNTERS-1:0] cnt_risk;
  logic [1:0] num_valid;
  num_record_t [1:0] num;
  logic [1:0] flag_valid;
  logic [1:0] overflow;
  logic [SESSIONS-1:0] session_kill;
  logic [ACCOUNTS-1:0] account_kill;
  logic release_valid;
  logic [SESSION_W-1:0] release_session;
  logic [SESSIONS-1:0] session_stopped;
  logic [1:0] dec_valid;
  decision_t [1:0] dec;
  logic rej_valid;
  reject_t rej;

  alb_lookup #(
      .SESSIONS   (SESSIONS),
      .ORDERS     (ORDERS),
      .INSTRUMENTS(INSTRUMENTS)
  ) u_lookup (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_op_valid         (op_valid),
      .i_op               (op),
      .o_op_space_ok      (op_space_ok),
      .i_ref_valid        (ref_valid),
      .i_ref              (ref_result),
      .i_rej_credit_return(rej_credit_return),
      .i_cmd_valid        (cmd_valid),
      .i_cmd              (cmd),
      .o_rsp_valid        (rsp_valid_lookup),
      .o_rsp              (rsp_lookup),
      .o_issue_valid      (issue_valid),
      .o_issue            (issue),
      .i_feedback         (feedback),
      .i_place_next_valid      (place_next_valid),
      .i_place_next_tag        (place_next_tag),
      .o_place_found      (place_found),
      .o_place            (place),
      .o_init_done        (init_done),
      .o_cnt_inc          (cnt_lookup)
  );

  alb_risk #(
      .SESSIONS   (SESSIONS),
      .ORDERS     (ORDERS),
      .INSTRUMENTS(INSTRUMENTS),
      .PRICE_SCALE(PRICE_SCALE)
  ) u_risk (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_issue_valid    (issue_valid),
      .i_issue          (issue),
      .o_feedback       (feedback),
      .o_place_next_valid    (place_next_valid),
      .o_place_next_tag      (place_next_tag),
      .i_place_found    (place_found),
      .i_place          (place),
      .i_num_valid      (num_valid),
      .i_num            (num),
      .i_msg_flag_valid (flag_valid),
      .i_msg_overflow   (overflow),
      .i_session_kill   (session_kill),
      .i_account_kill   (account_kill),
      .i_release_valid  (release_valid),
      .i_release_session(release_session),
      .o_session_stopped(session_stopped),
      .i_cmd_valid      (cmd_valid),
      .i_cmd            (cmd),
      .o_rsp_valid      (rsp_valid_risk),
      .o_rsp            (rsp_risk),
      .o_dec_valid      (dec_valid),
      .o_dec            (dec),
      .o_rej_valid      (rej_valid),
      .o_rej            (rej),
      .o_cnt_inc        (cnt_risk)
  );

  pipe_model model;

  // A run of a known failing case names it in every failure line
  string case_name = "";

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("tb_pipe: %s%s", case_name, what);
    end
  endfunction

  // Messages
  // A refusal with op.ref_wait carries the record that the map gives for it
  typedef struct {
    op_t op;
    num_record_t num;
    bit overflow;
    ref_result_t ref_record;
    longint sent_cycle;
  } message_t;

  function automatic logic [CLORDID_CHARS*8-1:0] text20(string text);
    logic [CLORDID_CHARS*8-1:0] bits;
    bits = '0;
    for (int i = 0; i < text.len() && i < CLORDID_CHARS; i++) bits[8*i+:8] = text[i];
    return bits;
  endfunction

  function automatic logic [SYMBOL_CHARS*8-1:0] text16(string text);
    logic [SYMBOL_CHARS*8-1:0] bits;
    bits = '0;
    for (int i = 0; i < text.len() && i < SYMBOL_CHARS; i++) bits[8*i+:8] = text[i];
    return bits;
  endfunction

  function automatic logic [15:0] type_string(msg_type_e msg_type);
    case (msg_type)
      MT_NEW_ORDER: return 16'h0044;
      MT_REPLACE: return 16'h0047;
      MT_CANCEL: return 16'h0046;
      MT_HEARTBEAT: return 16'h0030;
      MT_TEST_REQUEST: return 16'h0031;
      MT_RESEND: return 16'h0032;
      MT_SESSION_REJ: return 16'h0033;
      MT_SEQ_RESET: return 16'h0034;
      MT_LOGOUT: return 16'h0035;
      MT_LOGON: return 16'h0041;
      MT_EXEC_REPORT: return 16'h0038;
      MT_CANCEL_REJ: return 16'h0039;
      MT_BUSINESS_REJ: return 16'h006A;
      MT_STATUS_REQ: return 16'h0048;
      default: return 16'h0055;
    endcase
  endfunction

  function automatic num_status_t good();
    num_status_t status;
    status.present = 1'b1;
    status.bad = 1'b0;
    status.off_scale = 1'b0;
    return status;
  endfunction

  // Every message carries its own 34 from the sender's counter
  int unsigned next_seq[2][SESSIONS];

  function automatic message_t message(dir_e dir, int session, msg_type_e msg_type);
    message_t m;
    m.op = '0;
    m.num = '0;
    m.overflow = 1'b0;
    m.ref_record = '0;
    m.sent_cycle = 0;
    m.op.dir = dir;
    m.op.session = SESSION_W'(session);
    m.op.msg_type = msg_type;
    m.op.msg_type_str = type_string(msg_type);
    m.num.session = SESSION_W'(session);
    m.num.seq = next_seq[dir][session];
    m.num.status[NUM_SEQ] = good();
    next_seq[dir][session]++;
    return m;
  endfunction

  function automatic message_t with_ids(message_t m, string cl_ord_id, string orig);
    m.op.cl_ord_id = text20(cl_ord_id);
    m.op.orig_cl_ord_id = text20(orig);
    for (int way = 0; way < 2; way++) begin
      m.op.cl_ord_id_hash[way] = h3_hash(HT_ORDER, 1'(way), KEY_W'({m.op.session, m.op.cl_ord_id}));
      m.op.orig_cl_ord_id_hash[way] =
          h3_hash(HT_ORDER, 1'(way), KEY_W'({m.op.session, m.op.orig_cl_ord_id}));
    end
    return m;
  endfunction

  function automatic message_t order(int session, string cl_ord_id, string account, string symbol,
                                     bit buy, longint qty, longint price);
    message_t m;
    m = message(DIR_CLIENT, session, MT_NEW_ORDER);
    m = with_ids(m, cl_ord_id, "");
    m.op.account = text16(account);
    m.op.symbol = text16(symbol);
    m.op.side = buy ? "1" : "2";
    m.op.ord_type = "2";
    for (int way = 0; way < 2; way++) begin
      m.op.symbol_hash[way]  = h3_hash(HT_SYMBOL, 1'(way), KEY_W'(m.op.symbol));
      m.op.account_hash[way] = h3_hash(HT_ACCOUNT, 1'(way), KEY_W'(m.op.account));
    end
    m.num.order_qty = QTY_W'(qty);
    m.num.status[NUM_ORDER_QTY] = good();
    m.num.price = PRICE_W'(price);
    m.num.status[NUM_PRICE] = good();
    return m;
  endfunction

  function automatic message_t replace(int session, string cl_ord_id, string orig, bit buy,
                                       longint qty, longint price);
    message_t m;
    m = order(session, cl_ord_id, "", "", buy, qty, price);
    m.op.msg_type = MT_REPLACE;
    m.op.msg_type_str = type_string(MT_REPLACE);
    m = with_ids(m, cl_ord_id, orig);
    return m;
  endfunction

  function automatic message_t cancel(int session, string cl_ord_id, string orig);
    message_t m;
    m = message(DIR_CLIENT, session, MT_CANCEL);
    m = with_ids(m, cl_ord_id, orig);
    m.op.side = "1";
    return m;
  endfunction

  function automatic message_t report(int session, string cl_ord_id, string orig, byte exec_type,
                                      longint leaves, longint last_qty, longint last_px);
    message_t m;
    m = message(DIR_EXCHANGE, session, MT_EXEC_REPORT);
    m = with_ids(m, cl_ord_id, orig);
    m.op.exec_type = exec_type;
    m.num.leaves_qty = QTY_W'(leaves);
    m.num.status[NUM_LEAVES_QTY] = good();
    if (exec_type == "F") begin
      m.num.last_qty = QTY_W'(last_qty);
      m.num.status[NUM_LAST_QTY] = good();
      m.num.last_px = PRICE_W'(last_px);
      m.num.status[NUM_LAST_PX] = good();
    end
    return m;
  endfunction

  function automatic message_t cancel_reject(int session, string cl_ord_id, string orig,
                                             byte response_to);
    message_t m;
    m = message(DIR_EXCHANGE, session, MT_CANCEL_REJ);
    m = with_ids(m, cl_ord_id, orig);
    m.op.cxl_rej_to = response_to;
    return m;
  endfunction

  // Op driver: each direction sends at most one op every OP_GAP cycles
  message_t send_queue[2][$];
  message_t sent[2][$];
  int unsigned gap[2];
  num_record_t num_pipe[2][$];
  longint num_due[2][$];
  bit flag_pipe[2][$];
  longint flag_due[2][$];
  longint last_sent[2];
  int unsigned jitter[2];
  bit jitter_on;
  // The map's record is valid in the cycle after its op
  ref_result_t ref_pipe[$];
  longint ref_due[$];

  task automatic send(message_t m);
    send_queue[m.op.dir].push_back(m);
  endtask

  always @(negedge clk) begin
    op_valid   <= '0;
    num_valid  <= '0;
    flag_valid <= '0;
    ref_valid  <= 1'b0;
    if (rst_n && init_done) begin
      if (ref_due.size() != 0 && ref_due[0] <= cycle) begin
        void'(ref_due.pop_front());
        ref_valid  <= 1'b1;
        ref_result <= ref_pipe.pop_front();
      end
      for (int dir = 0; dir < 2; dir++) begin
        if (send_queue[dir].size() != 0 && op_space_ok[dir] &&
            cycle - last_sent[dir] >= longint'(gap[dir] + jitter[dir])) begin
          message_t m;
          m = send_queue[dir].pop_front();
          m.sent_cycle = cycle;
          op_valid[dir] <= 1'b1;
          op[dir] <= m.op;
          if (m.op.ref_wait) begin
            ref_pipe.push_back(m.ref_record);
            ref_due.push_back(cycle + 1);
          end
          sent[dir].push_back(m);
          num_pipe[dir].push_back(m.num);
          num_due[dir].push_back(cycle + 2 + (m.op.session % 4));
          flag_pipe[dir].push_back(m.overflow);
          flag_due[dir].push_back(cycle + 1 + (m.op.session % 3));
          last_sent[dir] = cycle;
          jitter[dir] = jitter_on ? $urandom % 4 : 0;
        end
        if (num_due[dir].size() != 0 && num_due[dir][0] <= cycle) begin
          void'(num_due[dir].pop_front());
          num_valid[dir] <= 1'b1;
          num[dir] <= num_pipe[dir].pop_front();
        end
        if (flag_due[dir].size() != 0 && flag_due[dir][0] <= cycle) begin
          void'(flag_due[dir].pop_front());
          flag_valid[dir] <= 1'b1;
          overflow[dir]   <= flag_pipe[dir].pop_front();
        end
      end
    end
  end

  // The host returns each reject credit a few cycles after its reject
  longint credit_due[$];

  always @(negedge clk) begin
    rej_credit_return <= 1'b0;
    if (credit_due.size() != 0 && credit_due[0] <= cycle) begin
      void'(credit_due.pop_front());
      rej_credit_return <= 1'b1;
    end
  end

  // Issue monitor: the model takes ops and host commands in issue order.
  // It takes each cycle's issues one cycle late, after the moves pushed in
  // that cycle. A move reads in an issue cycle left empty and pushes its
  // window entries two cycles later, so the design orders it ahead of the
  // ops issued in the cycle of its push and the cycle before.
  typedef struct {
    int dir;
    message_t m;
    longint issue_cycle;
    logic [SESSIONS-1:0] session_kill;
    logic [ACCOUNTS-1:0] account_kill;
  } issued_op_t;

  int refusals_issued;
  longint ref_issue_max;
  expect_t expected_dec[2][$];
  host_rsp_t expected_rsp[$];
  bit [CMD_DATA_W-1:0] expected_care[$];
  host_cmd_t cmd_sent;
  int issued_count;
  issued_op_t issued_ops[$];
  bit issued_command;
  host_cmd_t issued_command_data;
  bit issued_release;
  logic [SESSION_W-1:0] issued_release_session;

  always @(posedge clk) begin
    if (rst_n) begin
      // Relocations are the mover's choice; the model follows them
      for (int push = 0; push < 2; push++) begin
        if (u_lookup.u_order_index.move_push_valid[push]) begin
          model.relocate(u_lookup.u_order_index.move_push[push].key,
                         u_lookup.u_order_index.move_push[push].way,
                         u_lookup.u_order_index.move_push[push].bucket,
                         u_lookup.u_order_index.move_push[push].slot);
        end
      end

      // Last cycle's issues
      while (issued_ops.size() != 0) begin
        issued_op_t issued;
        expect_t result;
        issued = issued_ops.pop_front();
        result = model.process(issued.m.op, issued.m.num, issued.m.overflow, issued.issue_cycle,
                               64'(issued.session_kill), issued.account_kill, issued.m.ref_record);
        expected_dec[issued.dir].push_back(result);
      end
      if (issued_command) begin
        bit [CMD_DATA_W-1:0] care;
        expected_rsp.push_back(model.command(issued_command_data, cycle - 1, care));
        expected_care.push_back(care);
      end
      if (issued_release) begin
        model.stopped[issued_release_session] = 1'b0;
      end

      // This cycle's issues
      for (int dir = 0; dir < 2; dir++) begin
        if (u_lookup.u_issue.queue_pop[dir]) begin
          issued_op_t issued;
          issued.dir = dir;
          issued.m = sent[dir].pop_front();
          issued.issue_cycle = cycle;
          issued.session_kill = session_kill;
          issued.account_kill = account_kill;
          issued_ops.push_back(issued);
          issued_count++;
          if (issued.m.op.ref_wait) begin
            refusals_issued++;
            ref_issue_max = (cycle - issued.m.sent_cycle > ref_issue_max) ?
                cycle - issued.m.sent_cycle : ref_issue_max;
          end
        end
      end
      issued_command = u_lookup.u_issue.host_issue;
      issued_command_data = cmd_sent;
      issued_release = release_valid;
      issued_release_session = release_session;
    end
  end

  // Cycles that a refusal at the head of its queue waits for its map record
  int ref_wait_run;
  int ref_wait_max;
  int ref_queue_max;

  always @(posedge clk) begin
    if (rst_n) begin
      if (int'(u_lookup.u_issue.ref_queue_count) > ref_queue_max) begin
        ref_queue_max = int'(u_lookup.u_issue.ref_queue_count);
      end
      if (u_lookup.u_issue.exchange_ref_wait) begin
        ref_wait_run++;
        if (ref_wait_run > ref_wait_max) ref_wait_max = ref_wait_run;
      end else begin
        ref_wait_run = 0;
      end
    end
  end

  // Cycles in which two live entries of the index window name one slot
  int shared_slot_cycles;
  int wrapped_slot_cycles;
  int moves_in_traffic;

  always @(posedge clk) begin
    if (rst_n) begin
      bit shared;
      bit wrapped;
      shared  = 0;
      wrapped = 0;
      for (int a = 0; a < u_lookup.WINDOW; a++) begin
        for (int b = a + 1; b < u_lookup.WINDOW; b++) begin
          if (u_lookup.u_order_index.window_live_r[a] && u_lookup.u_order_index.window_live_r[b] &&
              u_lookup.u_order_index.window_r[a].way == u_lookup.u_order_index.window_r[b].way &&
              u_lookup.u_order_index.window_r[a].bucket == u_lookup.u_order_index.window_r[b].bucket &&
              u_lookup.u_order_index.window_r[a].slot == u_lookup.u_order_index.window_r[b].slot) begin
            shared = 1;
            // The older entry of the pair sits at the higher place: the ring has wrapped
            if (((a - int'(u_lookup.u_order_index.head_r)) & (u_lookup.WINDOW - 1)) >
                ((b - int'(u_lookup.u_order_index.head_r)) & (u_lookup.WINDOW - 1))) begin
              wrapped = 1;
            end
          end
        end
      end
      if (shared) shared_slot_cycles++;
      if (wrapped) wrapped_slot_cycles++;
      if (u_lookup.u_order_index.move_done && u_lookup.u_issue.flight_valid_r != '0) moves_in_traffic++;
    end
  end

  // Decision, reject and answer monitors
  longint latency_max;
  longint latency_sum;
  int latency_count;
  longint dec_arrival[2][$];
  longint unsigned dut_counters[COUNTERS];
  int rsp_count;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int dir = 0; dir < 2; dir++) begin
        if (op_valid[dir]) dec_arrival[dir].push_back(cycle);
        if (dec_valid[dir]) begin
          expect_t want;
          longint  arrived;
          if (expected_dec[dir].size() == 0) begin
            check(0, $sformatf("decision on direction %0d with none expected", dir));
          end else begin
            want = expected_dec[dir].pop_front();
            arrived = dec_arrival[dir].pop_front();
            check(dec[dir] == want.dec, $sformatf(
                  "dir %0d decision session %0d action %0d cause %0d, expected %0d %0d %0d",
                  dir,
                  dec[dir].session,
                  dec[dir].action,
                  dec[dir].cause,
                  want.dec.session,
                  want.dec.action,
                  want.dec.cause
                  ));
            if (want.reject) begin
              check(rej_valid && rej == want.rej, $sformatf(
                    "reject reason %0d kind %0d seq %0d, expected %0d %0d %0d (valid %0b)",
                    rej.reason,
                    rej.kind,
                    rej.ref_seq,
                    want.rej.reason,
                    want.rej.kind,
                    want.rej.ref_seq,
                    rej_valid
                    ));
            end else begin
              check(!rej_valid || dir == DIR_EXCHANGE, "reject for an op that passed");
            end
            if (dir == DIR_CLIENT) begin
              latency_max = (cycle - arrived > latency_max) ? cycle - arrived : latency_max;
              latency_sum += cycle - arrived;
              latency_count++;
            end
          end
        end
      end
      if (rej_valid && !dec_valid[DIR_CLIENT]) check(0, "reject without a client decision");
      if (rej_valid) credit_due.push_back(cycle + 1 + ($urandom % 8));
      if (!$onehot0({rsp_valid_lookup, rsp_valid_risk})) check(0, "two units answered one command");
      if (rsp_valid_lookup || rsp_valid_risk) begin
        host_rsp_t got;
        host_rsp_t want;
        bit [CMD_DATA_W-1:0] care;
        got  = rsp_valid_lookup ? rsp_lookup : rsp_risk;
        want = expected_rsp.pop_front();
        care = expected_care.pop_front();
        check(got.status == want.status && ((got.data ^ want.data) & care) == '0, $sformatf(
              "command %0d index %0d answer status %0d, expected %0d, data %0h, expected %0h",
              cmd_sent.op,
              cmd_sent.index,
              got.status,
              want.status,
              got.data & care,
              want.data & care
              ));
        rsp_count++;
      end
      for (int c = 0; c < COUNTERS; c++) begin
        if (cnt_lookup[c] || cnt_risk[c]) dut_counters[c]++;
      end
    end
  end

  // Host command and wait for its answer
  task automatic command(cmd_e code, int index, bit [CMD_DATA_W-1:0] data, output host_rsp_t rsp);
    int answers_before;
    answers_before = rsp_count;
    @(negedge clk);
    cmd_valid <= 1'b1;
    cmd.op <= code;
    cmd.index <= CMD_INDEX_W'(index);
    cmd.data <= data;
    cmd_sent.op = code;
    cmd_sent.index = CMD_INDEX_W'(index);
    cmd_sent.data = data;
    @(negedge clk);
    cmd_valid <= 1'b0;
    while (rsp_count == answers_before) @(negedge clk);
    rsp = rsp_valid_lookup ? rsp_lookup : rsp_risk;
  endtask

  // Outputs stay idle in reset and during the init sweep
  logic reset_seen;

  // The reset is synchronous, so outputs are checked from the cycle after it is asserted
  always @(posedge clk) begin
    reset_seen <= !rst_n;
    if ((!rst_n && reset_seen) || (rst_n && !init_done)) begin
      if (dec_valid != '0 || rej_valid || rsp_valid_lookup || rsp_valid_risk || issue_valid ||
          feedback.valid || cnt_lookup != '0 || cnt_risk != '0) begin
        check(0, "output active in reset or the init sweep");
      end
    end
  end

  // A reset drops everything in flight; the testbench forgets it too
  task automatic flush_testbench();
    for (int dir = 0; dir < 2; dir++) begin
      send_queue[dir].delete();
      sent[dir].delete();
      num_pipe[dir].delete();
      num_due[dir].delete();
      flag_pipe[dir].delete();
      flag_due[dir].delete();
      ref_pipe.delete();
      ref_due.delete();
      expected_dec[dir].delete();
      dec_arrival[dir].delete();
      last_sent[dir] = -100;
      for (int s = 0; s < SESSIONS; s++) next_seq[dir][s] = 1;
    end
    credit_due.delete();
    issued_ops.delete();
    issued_command = 1'b0;
    issued_release = 1'b0;
    expected_rsp.delete();
    expected_care.delete();
    for (int c = 0; c < COUNTERS; c++) dut_counters[c] = 0;
    session_kill = '0;
    account_kill = '0;
    model.reset();
  endtask

  task automatic wait_idle();
    int quiet;
    quiet = 0;
    while (quiet < 40) begin
      @(negedge clk);
      if (send_queue[0].size() == 0 && send_queue[1].size() == 0 && sent[0].size() == 0 &&
          sent[1].size() == 0 && expected_dec[0].size() == 0 && expected_dec[1].size() == 0 &&
          num_due[0].size() == 0 && num_due[1].size() == 0 && ref_due.size() == 0 &&
          issued_ops.size() == 0) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
  endtask

  task automatic check_counters(string where);
    for (int c = 0; c < COUNTERS; c++) begin
      // When the mover runs depends on timing, so relocations are checked by the stash test
      if (c == CNT_RELOCATIONS) continue;
      check(dut_counters[c] == model.counters[c], $sformatf(
            "%s: counter %0d is %0d, expected %0d", where, c, dut_counters[c], model.counters[c]));
    end
  endtask

  // Table setup through commands
  host_rsp_t rsp;

  task automatic place_key(hash_table_e table_id, string name, int index);
    bit [CMD_DATA_W-1:0] data;
    logic [SYMBOL_CHARS*8-1:0] key;
    int buckets;
    int way;
    int bucket;
    int slot;
    host_rsp_t read;
    key = text16(name);
    buckets = (table_id == HT_SYMBOL) ? INSTRUMENTS / 2 : ACCOUNTS / 2;
    // First empty slot of the two buckets
    way = -1;
    for (int w = 0; w < 2 && way < 0; w++) begin
      bucket = h3_hash(table_id, 1'(w), KEY_W'(key)) % buckets;
      for (int s = 0; s < 2 && way < 0; s++) begin
        data = '0;
        data[0] = w[0];
        data[1] = s[0];
        command((table_id == HT_SYMBOL) ? CMD_SYMBOL_SLOT_RD : CMD_ACCOUNT_SLOT_RD, bucket, data,
                read);
        if (!read.data[2]) begin
          way  = w;
          slot = s;
        end
      end
    end
    check(way >= 0, $sformatf("no slot for key %s", name));
    bucket = h3_hash(table_id, 1'(way), KEY_W'(key)) % buckets;
    data = '0;
    data[0] = way[0];
    data[1] = slot[0];
    data[2] = 1'b1;
    data[32+:32] = index;
    data[64+:128] = key;
    command((table_id == HT_SYMBOL) ? CMD_SYMBOL_SLOT_WR : CMD_ACCOUNT_SLOT_WR, bucket, data, rsp);
    check(rsp.status == CST_OK, "slot write refused");
  endtask

  task automatic write_instrument(int index, longint tick, longint lot, int mult, int band,
                                  longint ref_price, longint max_qty, longint position_limit);
    bit [CMD_DATA_W-1:0] data;
    data = '0;
    data[0+:64] = tick;
    data[64+:48] = lot;
    data[128+:16] = mult;
    data[144+:16] = band;
    data[160+:64] = ref_price;
    data[224+:48] = max_qty;
    data[288+:48] = position_limit;
    command(CMD_INSTR_WRITE, index, data, rsp);
  endtask

  task automatic write_account(int index, bit [127:0] open_limit, bit [127:0] gross_limit);
    bit [CMD_DATA_W-1:0] data;
    data = '0;
    data[0+:128] = open_limit;
    data[128+:128] = gross_limit;
    command(CMD_ACCOUNT_WRITE, index, data, rsp);
  endtask

  task automatic write_session(int index, int mask, int client_seq, int exchange_seq, int rate,
                               int depth);
    bit [CMD_DATA_W-1:0] data;
    data = '0;
    data[0+:32] = mask;
    data[32+:32] = client_seq;
    data[64+:32] = exchange_seq;
    data[96+:16] = rate;
    data[128+:16] = depth;
    command(CMD_SESSION_WRITE, index, data, rsp);
  endtask

  task automatic release_all();
    for (int s = 0; s < SESSIONS; s++) begin
      @(negedge clk);
      release_valid   <= 1'b1;
      release_session <= SESSION_W'(s);
    end
    @(negedge clk);
    release_valid <= 1'b0;
  endtask

  task automatic read_checks(int account, int instrument);
    command(CMD_ACCOUNT_READ, account, '0, rsp);
    command(CMD_POSITION_READ, instrument, '0, rsp);
  endtask

  `include "pipe_tests.svh"
  `include "pipe_stash_tests.svh"
  `include "pipe_refusal_tests.svh"
  `include "pipe_order_tests.svh"

  // Sequence
  initial begin
    string test_name;
    model = new(SESSIONS, ORDERS, INSTRUMENTS);
    rst_n = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    op_valid = '0;
    op = '0;
    ref_valid = 1'b0;
    ref_result = '0;
    refusals_issued = 0;
    ref_issue_max = 0;
    ref_wait_run = 0;
    ref_wait_max = 0;
    ref_queue_max = 0;
    num_valid = '0;
    num = '0;
    flag_valid = '0;
    overflow = '0;
    session_kill = '0;
    account_kill = '0;
    release_valid = 1'b0;
    release_session = '0;
    rej_credit_return = 1'b0;
    latency_max = 0;
    latency_sum = 0;
    latency_count = 0;
    jitter_on = 1'b0;
    issued_count = 0;
    issued_command = 1'b0;
    issued_release = 1'b0;
    shared_slot_cycles = 0;
    wrapped_slot_cycles = 0;
    moves_in_traffic = 0;
    rsp_count = 0;
    for (int dir = 0; dir < 2; dir++) begin
      gap[dir] = OP_GAP;
      jitter[dir] = 0;
      last_sent[dir] = -100;
      for (int s = 0; s < SESSIONS; s++) next_seq[dir][s] = 1;
    end
    for (int c = 0; c < COUNTERS; c++) dut_counters[c] = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    if (STASH_TESTS) begin
      run_stash_tests();
    end else if (REFUSAL_TESTS) begin
      run_refusal_tests();
    end else begin
      run_tests();
      $display("%0d: test_reused_tag", cycle);
      test_reused_tag();
      $display("%0d: test_replace_behind_claim", cycle);
      test_replace_behind_claim();
      $display("%0d: test_abandoned_gap_fill", cycle);
      test_abandoned_gap_fill();
      $display("%0d: test_reinsert_in_flight", cycle);
      test_reinsert_in_flight();
      $display("%0d: test_multiplier_write_race", cycle);
      test_multiplier_write_race();
      $display("%0d: test_insert_into_freed_index", cycle);
      test_insert_into_freed_index();
    end

    wait_idle();
    check_counters("end");
    $display("decision latency at the op rate of both inputs: max %0d cycles", load_latency_max);
    $display("decision latency after the op: max %0d, mean %0.1f cycles over %0d client ops",
             latency_max, (latency_count == 0) ? 0.0 : real'(latency_sum) / latency_count,
             latency_count);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #20ms;
    $display(
        "queues: send %0d %0d, sent %0d %0d, expected %0d %0d, ready %b, empty %b, credits %0d",
        send_queue[0].size(), send_queue[1].size(), sent[0].size(), sent[1].size(),
        expected_dec[0].size(), expected_dec[1].size(), u_lookup.u_issue.source_ready,
        u_lookup.u_issue.queue_empty, u_lookup.u_issue.credits_r);
    $error("tb_pipe: timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
