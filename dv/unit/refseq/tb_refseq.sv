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
  logic op_valid;
  ref_op_t op;
  logic s_valid;
  logic s_ready;
  edit_beat_t s_beat;
  logic m_valid;
  logic m_ready;
  edit_beat_t m_beat;
  logic [COUNTERS-1:0] cnt_inc;

  alb_refseq_map #(
      .SESSIONS(SESSIONS)
  ) u_map (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_sent_valid   (sent_valid),
      .i_sent_session (sent_session),
      .i_sent_number  (sent_number),
      .i_sent_client  (sent_client),
      .i_sent_seq_text(sent_seq_text),
      .i_op_valid     (op_valid),
      .i_op           (op),
      .s_valid        (s_valid),
      .s_ready        (s_ready),
      .s_beat         (s_beat),
      .m_valid        (m_valid),
      .m_ready        (m_ready),
      .m_beat         (m_beat),
      .o_cnt_inc      (cnt_inc)
  );

  // Model of the map: number, origin and 34 of every slot, and the writes
  // that a lookup cannot see yet
  typedef struct {
    bit valid;
    longint number;
    bit client;
    longint seq;
  } slot_t;

  typedef struct {
    int cycle;
    int session;
    longint number;
    bit client;
    longint seq;
  } write_t;

  typedef struct {
    int op_number;
    int session;
    bit refusal;
    bit found;
    longint seq;
  } expect_t;

  slot_t model[SESSIONS][16];
  write_t pending[$];
  expect_t expected[$];
  expect_t messages[$];
  longint next_number[SESSIONS];
  int cycle = 0;
  int errors = 0;
  int found_count = 0;
  int missed_count = 0;
  int counted = 0;
  int counted_expected = 0;
  bit feeding = 1'b0;

  function automatic logic [SEQ_TEXT_W-1:0] to_bcd(input longint value);
    logic [SEQ_TEXT_W-1:0] text;
    for (int digit = 0; digit < SEQ_TEXT_DIGITS; digit++) begin
      text[4*digit+:4] = 4'(value % 10);
      value = value / 10;
    end
    return text;
  endfunction

  task automatic fail(input string text);
    $error("%s", text);
    errors++;
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // Stimulus and lookup model, one cycle at a time
  task automatic drive(input int ops);
    int op_number;
    op_number = 0;
    while (op_number < ops) begin
      @(negedge clk);
      // Writes that a lookup in this cycle sees
      while ((pending.size() != 0) && (pending[0].cycle + SENT_VISIBLE <= cycle)) begin
        write_t w;
        w = pending.pop_front();
        model[w.session][w.number%16] = '{1'b1, w.number, w.client, w.seq};
      end
      sent_valid = ($urandom_range(99) < 40);
      if (sent_valid) begin
        write_t w;
        w.cycle   = cycle;
        w.session = $urandom_range(SESSIONS - 1);
        w.number  = next_number[w.session];
        next_number[w.session] += 1 + (($urandom_range(9) == 0) ? $urandom_range(40) : 0);
        if (next_number[w.session] > 64'd4294967295) next_number[w.session] = 1;
        w.client = ($urandom_range(3) != 0);
        w.seq = $urandom_range(20) * 100000 + $urandom_range(99999);
        pending.push_back(w);
        sent_session  = SESSION_W'(w.session);
        sent_number   = to_bcd(w.number);
        sent_client   = w.client;
        sent_seq_text = to_bcd(w.seq);
      end
      // Fewer ops wait than the result RAM holds
      op_valid = ($urandom_range(99) < 40) && (expected.size() + messages.size() < 600);
      if (op_valid) begin
        expect_t e;
        longint ask;
        int session;
        session = $urandom_range(SESSIONS - 1);
        // Mostly numbers sent lately, some older, some never sent
        case ($urandom_range(
            5
        ))
          0: ask = next_number[session] + $urandom_range(3);
          1: ask = (next_number[session] > 40) ? next_number[session] - 17 - $urandom_range(20) : 0;
          default:
          ask = (next_number[session] > 1) ? next_number[session] - 1 - $urandom_range(15) : 1;
        endcase
        if (ask < 0) ask = 0;
        op = '0;
        op.op_number = OP_NUMBER_W'(op_number);
        op.session = SESSION_W'(session);
        op.ref_ok = ($urandom_range(9) != 0);
        op.ref_text = to_bcd(ask);
        e.op_number = op_number;
        e.session = session;
        e.refusal = op.ref_ok || ($urandom_range(1) == 0);
        e.found = op.ref_ok && model[session][ask%16].valid && model[session][ask%16].client &&
            (model[session][ask%16].number == ask);
        e.seq = e.found ? model[session][ask%16].seq : 0;
        if (e.found) found_count++;
        else missed_count++;
        if (e.refusal && !e.found) counted_expected++;
        expected.push_back(e);
        op_number++;
      end
    end
    @(negedge clk);
    sent_valid = 1'b0;
    op_valid   = 1'b0;
  endtask

  // Messages reach the patch at least 20 cycles after their op, as after a
  // decision, and in op order
  task automatic feed();
    int wait_cycles;
    forever begin
      expect_t e;
      int beats;
      @(negedge clk);
      if (expected.size() == 0) continue;
      if ($urandom_range(3) != 0) continue;
      e = expected.pop_front();
      feeding = 1'b1;
      repeat (20) @(negedge clk);
      beats = 1 + $urandom_range(3);
      for (int beat = 0; beat < beats; beat++) begin
        s_valid = 1'b1;
        s_beat = '0;
        s_beat.first = (beat == 0);
        s_beat.last = (beat == beats - 1);
        s_beat.keep = '1;
        s_beat.data = {$urandom, $urandom};
        s_beat.desc.session = SESSION_W'(e.session);
        s_beat.desc.renumber = 1'b1;
        if (beat == 0) begin
          s_beat.desc.marks.op_number = OP_NUMBER_W'(e.op_number);
          s_beat.desc.marks.refusal = e.refusal;
          s_beat.desc.marks.ref_offset = 10'd40;
          s_beat.desc.marks.ref_len = 6'd4;
        end
        do @(posedge clk); while (!s_ready);
        if (beat == 0) begin
          messages.push_back(e);
          feeding = 1'b0;
        end
        @(negedge clk);
        s_valid = 1'b0;
      end
    end
  endtask

  // Output check
  always @(posedge clk) begin
    if (rst_n) begin
      m_ready <= ($urandom_range(99) < 70);
      if (cnt_inc[CNT_REF_NOT_FOUND]) counted++;
      if ((cnt_inc & ~(COUNTERS'(1) << CNT_REF_NOT_FOUND)) != '0) fail("a counter other than 28");
      if (m_valid && m_ready && m_beat.first) begin
        expect_t e;
        if (messages.size() == 0) begin
          fail("message out of the patch that never went in");
        end else begin
          e = messages.pop_front();
          if ((m_beat.desc.marks.ref_found != e.found) ||
              (e.found && (m_beat.desc.marks.ref_text != to_bcd(
                  e.seq
              ))) || (m_beat.desc.marks.op_number != OP_NUMBER_W'(e.op_number))) begin
            fail($sformatf(
                 "op %0d session %0d: found %0d text %h, expected found %0d text %h",
                 e.op_number,
                 e.session,
                 m_beat.desc.marks.ref_found,
                 m_beat.desc.marks.ref_text,
                 e.found,
                 to_bcd(
                     e.seq
                 )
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
    s_valid = 1'b0;
    s_beat = '0;
    op = '0;
    m_ready = 1'b1;
    for (int session = 0; session < SESSIONS; session++) begin
      next_number[session] = 1 + $urandom_range(20000);
      for (int slot = 0; slot < 16; slot++) model[session][slot].valid = 1'b0;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (SESSIONS * 16 + 4) @(posedge clk);
    fork
      drive(OPS);
      feed();
    join_any
    repeat (200000) begin
      @(posedge clk);
      if ((expected.size() == 0) && (messages.size() == 0) && !feeding) break;
    end
    repeat (10) @(posedge clk);
    if ((expected.size() != 0) || (messages.size() != 0)) fail("messages left in the patch");
    if (counted != counted_expected) begin
      fail($sformatf("counter 28 counted %0d, expected %0d", counted, counted_expected));
    end
    if ((found_count == 0) || (missed_count == 0)) fail("lookups of one outcome only");
    $display("lookups found %0d, not found %0d, counter 28 %0d", found_count, missed_count,
             counted);
    $display("%0d passed, %0d failed", (errors == 0) ? 1 : 0, (errors == 0) ? 0 : 1);
    $finish;
  end

endmodule
