// Unit testbench of the RefSeqNum map and its client-out patch

module tb_refseq #(
    parameter int SESSIONS = 8
);
  import alb_ptr_pkg::*;

  localparam int OPS = 4000;
  // A number reported in cycle c is seen by lookups from cycle c + 2. In the
  // top the report comes in the cycle that exchange out takes the first beat,
  // and the lookup four cycles after exchange in takes the refusal's last.
  localparam int SENT_VISIBLE = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic sent_valid;
  logic [SESSION_W-1:0] sent_session;
  logic [SEQ_TEXT_W-1:0] sent_number;
  logic sent_client;
  logic [SEQ_TEXT_W-1:0] sent_seq_text;
  logic sent_order;
  logic [CLORDID_CHARS*8-1:0] sent_cl_ord_id;
  logic [EPOCH_W-1:0] sent_epoch;
  logic op_valid;
  ref_op_t op;
  logic hold_valid;
  hold_beat_t hold;
  logic held_valid;
  hold_beat_t held;
  logic flush_valid;
  logic [SESSION_W-1:0] flush_session;
  logic held_flush_valid;
  logic [SESSION_W-1:0] held_flush_session;
  logic forward_start;
  logic forward_refusal;
  logic forward_found;
  logic ref_valid;
  ref_result_t ref_result;
  logic [COUNTERS-1:0] cnt_inc;

  alb_refseq_map #(
      .SESSIONS(SESSIONS)
  ) u_map (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_sent_valid     (sent_valid),
      .i_sent_session   (sent_session),
      .i_sent_number    (sent_number),
      .i_sent_client    (sent_client),
      .i_sent_seq_text  (sent_seq_text),
      .i_sent_order     (sent_order),
      .i_sent_cl_ord_id (sent_cl_ord_id),
      .i_sent_epoch     (sent_epoch),
      .i_op_valid       (op_valid),
      .i_op             (op),
      .i_hold_valid     (hold_valid),
      .i_hold           (hold),
      .o_hold_valid     (held_valid),
      .o_hold           (held),
      .i_flush_valid    (flush_valid),
      .i_flush_session  (flush_session),
      .o_flush_valid    (held_flush_valid),
      .o_flush_session  (held_flush_session),
      .i_forward_start  (forward_start),
      .i_forward_refusal(forward_refusal),
      .i_forward_found  (forward_found),
      .o_ref_valid      (ref_valid),
      .o_ref            (ref_result),
      .o_cnt_inc        (cnt_inc)
  );

  // Model of the map: number, origin, 34 and order of every slot, and the
  // writes that a lookup cannot see yet
  typedef struct {
    bit valid;
    longint number;
    bit client;
    longint seq;
    bit order;
    logic [CLORDID_CHARS*8-1:0] cl_ord_id;
    logic [EPOCH_W-1:0] epoch;
  } slot_t;

  typedef struct {
    int cycle;
    int session;
    longint number;
    bit client;
    longint seq;
    bit order;
    logic [CLORDID_CHARS*8-1:0] cl_ord_id;
    logic [EPOCH_W-1:0] epoch;
  } write_t;

  // Record expected for a looked-up op, and the cycle it is due
  typedef struct {
    int cycle;
    ref_result_t record;
  } record_t;

  typedef struct {
    bit hold;
    bit op;
    bit found;
    longint seq;
    hold_beat_t beat;
    bit flush;
    logic [SESSION_W-1:0] flush_session;
  } expect_t;

  slot_t model[SESSIONS][16];
  write_t pending[$];
  expect_t expected[$];
  record_t records[$];
  write_t just_seen[$];
  longint next_number[SESSIONS];
  int cycle = 0;
  int errors = 0;
  int found_count = 0;
  int missed_count = 0;
  int counted = 0;
  int counted_expected = 0;
  int order_count = 0;
  int other_found_count = 0;
  int record_count = 0;
  int unseen_count = 0;
  int collision_count = 0;
  int boundary_count = 0;
  int last_write_session = 0;
  longint last_write_number = 0;

  function automatic logic [SEQ_TEXT_W-1:0] to_bcd(input longint value);
    logic [SEQ_TEXT_W-1:0] text;
    for (int digit = 0; digit < SEQ_TEXT_DIGITS; digit++) begin
      text[4*digit+:4] = 4'(value % 10);
      value = value / 10;
    end
    return text;
  endfunction

  // A ClOrdID of 1 to 20 printable characters, packed low, as the decoder
  // leaves it
  function automatic logic [CLORDID_CHARS*8-1:0] random_cl_ord_id();
    logic [CLORDID_CHARS*8-1:0] text;
    int length;
    text   = '0;
    length = 1 + $urandom_range(CLORDID_CHARS - 1);
    for (int i = 0; i < length; i++) text[8*i+:8] = 8'(33 + $urandom_range(93));
    return text;
  endfunction

  // Record of a slot as issue should get it. A found entry that is no order
  // gives an empty record.
  function automatic ref_result_t record_of(input int session, input bit found, input slot_t slot);
    ref_result_t record;
    logic [KEY_W-1:0] key;
    record = '0;
    if (found && slot.order) begin
      key = {2'b00, SESSION_W'(session), slot.cl_ord_id};
      record.found_order = 1'b1;
      record.cl_ord_id = slot.cl_ord_id;
      record.seq_text = to_bcd(slot.seq);
      record.epoch = slot.epoch;
      for (int way = 0; way < 2; way++) begin
        record.cl_ord_id_hash[way] = h3_hash(HT_ORDER, way[0], key);
      end
    end
    return record;
  endfunction

  task automatic fail(input string text);
    $error("%s", text);
    errors++;
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // Stimulus and model, one cycle at a time. Every cycle may bring a number
  // sent on exchange out, a decoder beat (a message end with an op, or not),
  // a flush, and a forwarded first beat for counter 28.
  task automatic drive(input int ops);
    int op_count;
    op_count = 0;
    while (op_count < ops) begin
      expect_t e;
      @(negedge clk);

      // Writes that the op of this cycle sees
      just_seen.delete();
      while ((pending.size() != 0) && (pending[0].cycle + SENT_VISIBLE <= cycle)) begin
        write_t w;
        w = pending.pop_front();
        if (w.cycle + SENT_VISIBLE == cycle) just_seen.push_back(w);
        model[w.session][w.number%16] = '{
            1'b1,
            w.number,
            w.client,
            w.seq,
            w.client && w.order,
            (w.client && w.order) ? w.cl_ord_id : '0,
            (w.client && w.order) ? w.epoch : '0
        };
      end

      // Beat and op
      hold_valid = ($urandom_range(99) < 70);
      hold = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      hold.marks.ref_found = 1'b0;
      hold.marks.ref_text = '0;
      op_valid = hold_valid && ($urandom_range(99) < 50);
      e.op = op_valid;
      e.found = 1'b0;
      e.seq = 0;
      if (op_valid) begin
        longint ask;
        int session;
        bit found;
        session = $urandom_range(SESSIONS - 1);
        // Mostly numbers sent lately, some older, some never sent, and some
        // just sent, whose writes are seen from two cycles on
        if ($urandom_range(5) == 0) session = last_write_session;
        case ($urandom_range(
            6
        ))
          0: ask = next_number[session] + $urandom_range(3);
          1: ask = (session == last_write_session) ? last_write_number : next_number[session];
          2: ask = (next_number[session] > 40) ? next_number[session] - 17 - $urandom_range(20) : 0;
          default:
          ask = (next_number[session] > 1) ? next_number[session] - 1 - $urandom_range(15) : 1;
        endcase
        if (ask < 0) ask = 0;
        op = '0;
        op.session = SESSION_W'(session);
        op.ref_ok = ($urandom_range(9) != 0);
        op.ref_text = to_bcd(ask);
        hold.session = op.session;
        hold.msg_end = 1'b1;
        found = op.ref_ok && model[session][ask%16].valid && model[session][ask%16].client &&
            (model[session][ask%16].number == ask);
        e.found = found;
        e.seq = found ? model[session][ask%16].seq : 0;
        if (found) found_count++;
        else missed_count++;
        if (op.ref_ok) begin
          record_t record;
          record.cycle  = cycle + 1;
          record.record = record_of(session, found, model[session][ask%16]);
          records.push_back(record);
          if (record.record.found_order) order_count++;
          else if (found) other_found_count++;
        end
        // Lookups of a write too early to see it, among them a write of the
        // same slot in the cycle of the read, and of one just in time
        foreach (pending[i]) begin
          if ((pending[i].session == session) && (pending[i].number == ask) && pending[i].client) begin
            unseen_count++;
          end
          if ((pending[i].session == session) && (pending[i].number % 16 == ask % 16) &&
              (pending[i].cycle + 1 == cycle)) begin
            collision_count++;
          end
        end
        foreach (just_seen[i]) begin
          if ((just_seen[i].session == session) && (just_seen[i].number == ask) && found) begin
            boundary_count++;
          end
        end
        op_count++;
      end
      e.beat = hold;
      e.hold = hold_valid;
      flush_valid = ($urandom_range(99) < 5);
      flush_session = SESSION_W'($urandom);
      e.flush = flush_valid;
      e.flush_session = flush_session;
      if (hold_valid || flush_valid) expected.push_back(e);

      // Number sent on exchange out
      sent_valid = ($urandom_range(99) < 40);
      if (sent_valid) begin
        write_t w;
        w.cycle   = cycle;
        w.session = $urandom_range(SESSIONS - 1);
        w.number  = next_number[w.session];
        next_number[w.session] += 1 + (($urandom_range(9) == 0) ? $urandom_range(40) : 0);
        if (next_number[w.session] > 64'd4294967295) next_number[w.session] = 0;
        w.client = ($urandom_range(3) != 0);
        w.seq = $urandom_range(20) * 100000 + $urandom_range(99999);
        // Host messages come with junk order marks, which the map must not keep
        w.order = ($urandom_range(2) != 0);
        w.cl_ord_id = random_cl_ord_id();
        w.epoch = EPOCH_W'($urandom);
        pending.push_back(w);
        last_write_session = w.session;
        last_write_number  = w.number;
        sent_session       = SESSION_W'(w.session);
        sent_number        = to_bcd(w.number);
        sent_client        = w.client;
        sent_seq_text      = to_bcd(w.seq);
        sent_order         = w.order;
        sent_cl_ord_id     = w.cl_ord_id;
        sent_epoch         = w.epoch;
      end

      forward_start   = ($urandom_range(99) < 30);
      forward_refusal = 1'($urandom);
      forward_found   = 1'($urandom);
      if (forward_start && forward_refusal && !forward_found) counted_expected++;
    end
    @(negedge clk);
    sent_valid = 1'b0;
    op_valid = 1'b0;
    hold_valid = 1'b0;
    flush_valid = 1'b0;
    forward_start = 1'b0;
  endtask

  // Every looked-up op gets its record in the next cycle
  always @(posedge clk) begin
    if (rst_n) begin
      if (ref_valid) begin
        if (records.size() == 0) begin
          fail("record without a looked-up op");
        end else begin
          record_t want;
          want = records.pop_front();
          record_count++;
          if (want.cycle != cycle)
            fail($sformatf("record due in cycle %0d came in %0d", want.cycle, cycle));
          if (ref_result != want.record) begin
            fail($sformatf("record %p, expected %p", ref_result, want.record));
          end
        end
      end
      if ((records.size() != 0) && (records[0].cycle < cycle)) begin
        fail($sformatf("record due in cycle %0d is missing", records[0].cycle));
        void'(records.pop_front());
      end
    end
  end

  // Every beat and flush comes out a cycle later, a message end with the
  // lookup of its op in its marks
  always @(posedge clk) begin
    if (rst_n) begin
      if (cnt_inc[CNT_REF_NOT_FOUND]) counted++;
      if ((cnt_inc & ~(COUNTERS'(1) << CNT_REF_NOT_FOUND)) != '0) fail("a counter other than 28");
      if (held_valid || held_flush_valid) begin
        expect_t e;
        if (expected.size() == 0) begin
          fail("beat or flush out of the map that never went in");
        end else begin
          hold_beat_t want;
          e = expected.pop_front();
          want = e.beat;
          want.marks.ref_found = e.found;
          if (e.found) want.marks.ref_text = to_bcd(e.seq);
          if (!e.found) want.marks.ref_text = held.marks.ref_text;
          if (held_valid != e.hold) fail("beat out of step");
          if (held_flush_valid != e.flush ||
              (e.flush && (held_flush_session != e.flush_session))) begin
            fail("flush out of step");
          end
          if (held_valid && (held != want)) begin
            fail($sformatf("session %0d: beat %p, expected %p", held.session, held.marks, want.marks
                 ));
          end
        end
      end
    end
  end

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    sent_valid = 1'b0;
    op_valid = 1'b0;
    hold_valid = 1'b0;
    flush_valid = 1'b0;
    forward_start = 1'b0;
    sent_order = 1'b0;
    sent_cl_ord_id = '0;
    sent_epoch = '0;
    hold = '0;
    op = '0;
    for (int session = 0; session < SESSIONS; session++) begin
      next_number[session] = 1 + $urandom_range(20000);
      for (int slot = 0; slot < 16; slot++) model[session][slot].valid = 1'b0;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (SESSIONS * 16 + 4) @(posedge clk);
    drive(OPS);
    repeat (10) @(posedge clk);
    if (expected.size() != 0) fail("beats left in the map");
    if (records.size() != 0) fail("records left in the map");
    if ((order_count == 0) || (other_found_count == 0)) fail("records of one kind only");
    if ((boundary_count == 0) || (unseen_count == 0) || (collision_count == 0)) begin
      fail("no lookup at the write boundary");
    end
    if (counted != counted_expected) begin
      fail($sformatf("counter 28 counted %0d, expected %0d", counted, counted_expected));
    end
    if ((found_count == 0) || (missed_count == 0)) fail("lookups of one outcome only");
    $display("lookups found %0d, not found %0d, counter 28 %0d", found_count, missed_count,
             counted);
    $display("records %0d: orders %0d, other messages found %0d", record_count, order_count,
             other_found_count);
    $display("lookups of a write seen just in time %0d, one not yet seen %0d", boundary_count,
             unseen_count);
    $display("reads of a slot written in the same cycle %0d", collision_count);
    $display("%0d passed, %0d failed", (errors == 0) ? 1 : 0, (errors == 0) ? 0 : 1);
    $finish;
  end

endmodule
