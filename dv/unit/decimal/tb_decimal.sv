// Unit testbench of the decimal converter
module tb_decimal;
  import alb_ptr_pkg::*;
  import decimal_model_pkg::*;

  parameter int unsigned PRICE_SCALE = 9;
  parameter int unsigned SESSIONS = 64;
  parameter int unsigned RANDOM_MESSAGES = 1200;

  localparam int unsigned LATENCY_MAX = 5;
  localparam byte SOH = 8'h01;

  // One byte of a session's stream, as the decoder would mark it
  typedef struct packed {
    logic [7:0] data;
    logic value;
    logic first;
    logic finish;
    num_field_e field;
    logic [31:0] occurrence;
    logic msg_first;
    logic msg_last;
    logic [31:0] msg_id;
  } stream_byte_t;

  typedef struct packed {
    num_record_t record;
    longint unsigned cycle;
  } expect_t;

  logic clk;
  logic rst_n;
  logic beat_valid;
  num_beat_t beat;
  logic flush_valid;
  logic [SESSION_W-1:0] flush_session;
  logic rec_valid;
  num_record_t rec;

  stream_byte_t stream[SESSIONS][$];
  num_record_t message_record[$];
  bit message_drop[$];
  expect_t expected[$];
  int unsigned occurrences;
  longint unsigned cycle;
  int unsigned passed;
  int unsigned failed;
  bit rst_seen;
  bit reset_applied;
  bit flush_next;
  int unsigned flush_next_session;
  bit release_next;
  bit quiet_idle;

  alb_decimal #(
      .SESSIONS   (SESSIONS),
      .PRICE_SCALE(PRICE_SCALE)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_beat_valid   (beat_valid),
      .i_beat         (beat),
      .i_flush_valid  (flush_valid),
      .i_flush_session(flush_session),
      .o_rec_valid    (rec_valid),
      .o_rec          (rec)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic void fail(input string what);
    failed++;
    $error("%s", what);
  endfunction

  function automatic string show(input num_record_t record);
    string text;
    text = $sformatf(
        "session %0d seq %0d new_seq %0d price %0d order_qty %0d last_px %0d",
        record.session,
        record.seq,
        record.new_seq,
        $signed(
            record.price
        ),
        record.order_qty,
        $signed(
            record.last_px
        )
    );
    text = {
      text, $sformatf(" last_qty %0d leaves_qty %0d status", record.last_qty, record.leaves_qty)
    };
    for (int f = 0; f < NUM_FIELDS; f++) begin
      text = {text, $sformatf(" %b", record.status[f])};
    end
    return text;
  endfunction

  // Records in order, each no later than its bound
  initial
    forever begin
      expect_t head;
      longint unsigned latency;
      @(posedge clk);
      if (rec_valid && (rst_n || rst_seen)) begin
        if (expected.size() == 0) begin
          fail($sformatf("unexpected record: %s", show(rec)));
        end else begin
          head = expected.pop_front();
          latency = cycle - head.cycle;
          if (rec !== head.record) begin
            fail($sformatf(
                 "record mismatch\n  got      %s\n  expected %s", show(rec), show(head.record)));
          end else if (latency > 64'(LATENCY_MAX)) begin
            fail($sformatf("record after %0d cycles", latency));
          end else begin
            passed++;
          end
        end
      end else if (rec_valid && reset_applied) begin
        fail("record during reset");
      end
      if (!rst_n && rst_seen) begin
        expected.delete();
      end
      reset_applied = !rst_n;
      rst_seen = rst_n;
      cycle++;
    end

  // Cover points, each of which must be reached
  typedef enum int {
    COV_BOTH_LANES,
    COV_TWO_ENDS,
    COV_MIDDLE_PIECE,
    COV_END_AND_START,
    COV_LANE_NEWEST,
    COV_LANE_OLDER,
    COV_RECORD_NEWEST,
    COV_RECORD_OLDER,
    COV_FLUSH_WAITS,
    COV_POINTS
  } cover_e;
  int unsigned covered[COV_POINTS];

  initial
    forever begin
      @(posedge clk);
      if (rst_n && beat_valid) begin
        if (beat.lane[1].start) covered[COV_BOTH_LANES]++;
        if (beat.lane[0].finish && beat.lane[1].finish) covered[COV_TWO_ENDS]++;
        if (!beat.lane[0].start && !beat.lane[0].finish && (beat.lane[0].bytes == '1)) begin
          covered[COV_MIDDLE_PIECE]++;
        end
        if (beat.msg_end && beat.msg_start) covered[COV_END_AND_START]++;
        if (flush_valid) covered[COV_FLUSH_WAITS]++;
      end
      if (rst_n && dut.s1_valid_r && dut.s1_seg_first_r) begin
        if (dut.s1_lane_hit1_r) covered[COV_LANE_NEWEST]++;
        else if (dut.s1_lane_hit2_r) covered[COV_LANE_OLDER]++;
      end
      if (rst_n && dut.s3_valid_r && dut.s3_seg_first_r) begin
        if (dut.record_wb1_valid_r && (dut.record_wb1_session_r == dut.s3_session_r)) begin
          covered[COV_RECORD_NEWEST]++;
        end else if (dut.record_wb2_valid_r && (dut.record_wb2_session_r == dut.s3_session_r)) begin
          covered[COV_RECORD_OLDER]++;
        end
      end
    end

  function automatic void check_cover();
    cover_e point;
    for (int c = 0; c < COV_POINTS; c++) begin
      point = cover_e'(c);
      if (covered[c] == 0) begin
        fail($sformatf("cover point %s never reached", point.name()));
      end else begin
        $display("cover %-18s %0d", point.name(), covered[c]);
        passed++;
      end
    end
  endfunction

  // Stream building

  function automatic void push_byte(input int unsigned session, input byte data,
                                    input bit msg_first, input bit msg_last,
                                    input int unsigned msg_id);
    stream_byte_t entry;
    entry = '0;
    entry.data = data;
    entry.occurrence = '1;
    entry.msg_first = msg_first;
    entry.msg_last = msg_last;
    entry.msg_id = msg_id;
    stream[session].push_back(entry);
  endfunction

  // Plain text, with '|' standing for SOH
  function automatic void push_text(input int unsigned session, input string text);
    for (int i = 0; i < text.len(); i++) begin
      push_byte(session, (text[i] == "|") ? SOH : text[i], 1'b0, 1'b0, 0);
    end
  endfunction

  // Value bytes of one numeric field occurrence, and its SOH when it ends
  function automatic void push_value(input int unsigned session, input num_field_e field,
                                     input string text, input bit start, input bit finish,
                                     input int unsigned occurrence);
    stream_byte_t entry;
    for (int i = 0; i < text.len(); i++) begin
      entry = '0;
      entry.data = text[i];
      entry.value = 1'b1;
      entry.first = start && (i == 0);
      entry.field = field;
      entry.occurrence = occurrence;
      stream[session].push_back(entry);
    end
    if (finish) begin
      entry = '0;
      entry.data = SOH;
      entry.first = start && (text.len() == 0);
      entry.finish = 1'b1;
      entry.field = field;
      entry.occurrence = occurrence;
      stream[session].push_back(entry);
    end
  endfunction

  function automatic int unsigned begin_message(input int unsigned session, input bit drop);
    num_record_t record;
    record = '0;
    record.session = SESSION_W'(session);
    message_record.push_back(record);
    message_drop.push_back(drop);
    push_byte(session, "8", 1'b1, 1'b0, 0);
    push_text(session, "=FIX.4.4|9=000|35=D|");
    return message_record.size() - 1;
  endfunction

  function automatic void add_number(input int unsigned session, input int unsigned msg_id,
                                     input num_field_e field, input string text);
    push_text(session, {tag_of(field), "="});
    push_value(session, field, text, 1'b1, 1'b1, occurrences);
    occurrences++;
    message_record[msg_id] =
        record_put(message_record[msg_id], field, convert(text, field, PRICE_SCALE));
  endfunction

  function automatic void end_message(input int unsigned session, input int unsigned msg_id);
    push_text(session, "10=000");
    push_byte(session, SOH, 1'b0, 1'b1, msg_id);
  endfunction

  // Driving

  task automatic idle_cycle(input bit flush, input int unsigned session);
    logic [$bits(num_beat_t)-1:0] junk;
    for (int i = 0; i < $bits(num_beat_t); i++) begin
      junk[i] = quiet_idle ? 1'b0 : 1'($urandom);
    end
    @(negedge clk);
    beat_valid = 1'b0;
    beat = junk;
    flush_valid = flush;
    flush_session = SESSION_W'(session);
  endtask

  function automatic num_beat_t make_beat(input int unsigned session, input int unsigned count,
                                          input bit seg_first, input bit seg_last,
                                          output bit has_end, output int unsigned msg_id);
    num_beat_t made;
    int lane;
    logic [31:0] current;
    stream_byte_t entry;
    made = '0;
    made.session = SESSION_W'(session);
    made.seg_first = seg_first;
    made.seg_last = seg_last;
    has_end = 0;
    msg_id = 0;
    lane = -1;
    current = '1;
    for (int i = 0; i < count; i++) begin
      entry = stream[session][i];
      made.data[8*i+:8] = entry.data;
      if (entry.value || entry.finish) begin
        if (entry.occurrence != current) begin
          lane++;
          current = entry.occurrence;
          if (lane > 1) begin
            fail("testbench: three numeric pieces in one beat");
            lane = 1;
          end
          made.lane[lane].field = entry.field;
        end
        if (entry.value) made.lane[lane].bytes[i] = 1'b1;
        if (entry.first) made.lane[lane].start = 1'b1;
        if (entry.finish) made.lane[lane].finish = 1'b1;
      end
      if (entry.msg_first) made.msg_start = 1'b1;
      if (entry.msg_last) begin
        made.msg_end = 1'b1;
        made.msg_drop = message_drop[entry.msg_id];
        has_end = 1;
        msg_id = entry.msg_id;
      end
    end
    return made;
  endfunction

  // A flush or the end of reset can be set to go with the next beat
  task automatic drive_beat(input num_beat_t made, input bit has_end, input int unsigned msg_id);
    expect_t entry;
    @(negedge clk);
    if (release_next) begin
      rst_n = 1'b1;
      release_next = 1'b0;
    end
    beat_valid = 1'b1;
    beat = made;
    flush_valid = flush_next;
    flush_session = SESSION_W'(flush_next_session);
    flush_next = 1'b0;
    if (has_end && !message_drop[msg_id]) begin
      entry.record = message_record[msg_id];
      entry.cycle  = cycle;
      expected.push_back(entry);
    end
  endtask

  // One segment of up to `bytes` bytes of a session, full beats then a partial one
  task automatic send_segment(input int unsigned session, input int unsigned bytes,
                              input int unsigned gap_percent);
    int unsigned total;
    int unsigned sent;
    int unsigned count;
    bit has_end;
    int unsigned msg_id;
    num_beat_t made;
    total = (bytes < stream[session].size()) ? bytes : stream[session].size();
    sent  = 0;
    while (sent < total) begin
      count = ((total - sent) < KEEP_W) ? (total - sent) : KEEP_W;
      made  = make_beat(session, count, sent == 0, (sent + count) == total, has_end, msg_id);
      for (int i = 0; i < count; i++) begin
        void'(stream[session].pop_front());
      end
      while (($urandom % 100) < gap_percent) begin
        idle_cycle(1'b0, 0);
      end
      drive_beat(made, has_end, msg_id);
      sent += count;
    end
  endtask

  // One segment with idle cycles after its first `head` bytes, where a flush
  // of its own session is raised
  task automatic send_split_segment(input int unsigned session, input int unsigned head,
                                    input int unsigned idle_after);
    int unsigned total;
    int unsigned sent;
    int unsigned count;
    bit has_end;
    int unsigned msg_id;
    num_beat_t made;
    total = stream[session].size();
    sent  = 0;
    while (sent < total) begin
      count = ((total - sent) < KEEP_W) ? (total - sent) : KEEP_W;
      made  = make_beat(session, count, sent == 0, (sent + count) == total, has_end, msg_id);
      for (int i = 0; i < count; i++) begin
        void'(stream[session].pop_front());
      end
      if (sent == head) begin
        idle_cycle(1'b1, session);
        repeat (idle_after + 1) idle_cycle(1'b0, 0);
      end
      drive_beat(made, has_end, msg_id);
      sent += count;
    end
  endtask

  task automatic drain();
    int unsigned waited;
    waited = 0;
    idle_cycle(1'b0, 0);
    while ((expected.size() != 0) && (waited < 20)) begin
      idle_cycle(1'b0, 0);
      waited++;
    end
    repeat (LATENCY_MAX + 2) idle_cycle(1'b0, 0);
    if (expected.size() != 0) begin
      fail($sformatf("%0d records never came", expected.size()));
      expected.delete();
    end
  endtask

  // Reset ends with the next beat, so that beat is in the first cycle after it
  task automatic reset_dut(input int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    beat_valid = 1'b0;
    flush_valid = 1'b0;
    repeat (cycles) @(negedge clk);
    release_next = 1'b1;
    for (int s = 0; s < SESSIONS; s++) begin
      stream[s].delete();
    end
  endtask

  // Values

  function automatic string repeat_char(input byte c, input int unsigned count);
    string text;
    text = "";
    for (int unsigned i = 0; i < count; i++) begin
      text = {text, $sformatf("%c", c)};
    end
    return text;
  endfunction

  function automatic string random_digits(input int unsigned count);
    string text;
    text = "";
    for (int unsigned i = 0; i < count; i++) begin
      text = {text, $sformatf("%0d", $urandom % 10)};
    end
    return text;
  endfunction

  // Values one unit either side of every limit, and the malformed cases
  function automatic void limit_values(input num_field_e field, ref string values[$]);
    string nines;
    string digits18;
    values.delete();
    if (price_field(field)) begin
      nines = {repeat_char("9", 18 - PRICE_SCALE), ".", repeat_char("9", PRICE_SCALE)};
      digits18 = "123456789012345678";
      values.push_back(nines);
      values.push_back({"-", nines});
      values.push_back({"1", repeat_char("0", 18 - PRICE_SCALE)});
      values.push_back({"-1", repeat_char("0", 18 - PRICE_SCALE)});
      values.push_back({"1", repeat_char("0", 18 - PRICE_SCALE), ".", repeat_char("0", PRICE_SCALE)
                       });
      values.push_back({nines, "000000"});
      values.push_back({nines, "0000001"});
      values.push_back({"0000000", nines});
      values.push_back(
          {digits18.substr(0, 17 - PRICE_SCALE), ".", digits18.substr(18 - PRICE_SCALE, 17)});
      values.push_back(
          {"-", digits18.substr(0, 17 - PRICE_SCALE), ".", digits18.substr(18 - PRICE_SCALE, 17)});
      values.push_back("6012.25");
      values.push_back("6012.2500000000");
      values.push_back("6012.2500000001");
      values.push_back("6012.2500000000000000000");
      values.push_back("-0");
      values.push_back("-0.000");
      values.push_back("-0.5");
      values.push_back("-.5");
      values.push_back(".5");
      values.push_back("5.");
      values.push_back("-");
      values.push_back(".");
      values.push_back("-.");
      values.push_back("");
      values.push_back("1.2.3");
      values.push_back("12-");
      values.push_back("1-2");
      values.push_back("--1");
      values.push_back("1e3");
      values.push_back("+1");
      values.push_back(" 1");
      values.push_back({repeat_char("0", 31), "1"});
      values.push_back({repeat_char("0", 32), "1"});
      values.push_back({"-", repeat_char("0", 30), "1"});
      values.push_back({"-", repeat_char("0", 31), "1"});
      values.push_back({repeat_char("0", 70), "1"});
      values.push_back(repeat_char("9", 70));
    end else if (integer_field(field)) begin
      values.push_back("4294967295");
      values.push_back("4294967296");
      values.push_back("0000000000004294967295");
      values.push_back("0000000000004294967296");
      values.push_back("99999999999999999999");
      // Multiples of 2^64, which a 64-bit value alone would take for zero
      values.push_back("18446744073709551616");
      values.push_back("110680464442257309696");
      values.push_back("0");
      values.push_back("812");
      values.push_back("1.0");
      values.push_back("-1");
      values.push_back("");
      values.push_back("12a");
      values.push_back({repeat_char("0", 31), "7"});
      values.push_back({repeat_char("0", 32), "7"});
    end else begin
      values.push_back("28147497671.0655");
      values.push_back("28147497671.0656");
      values.push_back("28147497671.06550000");
      values.push_back("28147497671.06551");
      values.push_back("028147497671.0655");
      values.push_back("281474976710655");
      values.push_back("28147497671");
      // 2^60 x 10^4 is a multiple of 2^64
      values.push_back("1152921504606846976");
      values.push_back("1152921504606846976.0001");
      values.push_back("40");
      values.push_back("0.0001");
      values.push_back("0.00001");
      values.push_back("1.00001");
      values.push_back("1.0000");
      values.push_back("-1");
      values.push_back("1.2.3");
      values.push_back("");
      values.push_back(".");
      values.push_back({repeat_char("0", 27), "1.500"});
      values.push_back({repeat_char("0", 28), "1.500"});
    end
  endfunction

  function automatic string random_value(input num_field_e field);
    string values[$];
    string text;
    int unsigned kind;
    int unsigned whole_digits;
    int unsigned frac_digits;
    int unsigned position;
    string junk;
    kind = $urandom % 100;
    if (kind < 15) begin
      limit_values(field, values);
      return values[$urandom%values.size()];
    end

    // Well formed, with leading zeros and fractions past the scale
    text = "";
    if (price_field(field) && ($urandom % 4 == 0)) text = "-";
    if ($urandom % 5 == 0) text = {text, repeat_char("0", $urandom % 4)};
    whole_digits = (integer_field(field) ? 1 : 0) + $urandom % (integer_field(field) ? 11 : 16);
    text = {text, random_digits(whole_digits)};
    if (!integer_field(field) && ($urandom % 3 != 0)) begin
      frac_digits = $urandom % 13;
      text = {text, ".", random_digits(frac_digits)};
      if ($urandom % 3 == 0) text = {text, repeat_char("0", $urandom % 8)};
    end
    if (kind < 85) return text;

    // Malformed
    junk = "-.x+e /";
    position = $urandom % (text.len() + 1);
    return {
      text.substr(0, position - 1),
      $sformatf("%c", junk[$urandom%junk.len()]),
      text.substr(position, text.len() - 1)
    };
  endfunction

  function automatic num_field_e random_field();
    return num_field_e'($urandom % NUM_FIELDS);
  endfunction

  function automatic void push_filler(input int unsigned session);
    case ($urandom % 6)
      0: push_text(session, "55=ESZ6|");
      1: push_text(session, "11=A91|");
      2: push_text(session, "1=ACC3|");
      3: push_text(session, "54=1|");
      4: push_text(session, "40=2|");
      default: push_text(session, {"58=", repeat_char("T", $urandom % 20), "|"});
    endcase
  endfunction

  // A message of random fields, numeric ones sometimes back to back
  function automatic void random_message(input int unsigned session);
    int unsigned msg_id;
    int unsigned fields;
    num_field_e  field;
    msg_id = begin_message(session, ($urandom % 10) == 0);
    fields = $urandom % 9;
    for (int unsigned f = 0; f < fields; f++) begin
      if ($urandom % 3 == 0) push_filler(session);
      field = random_field();
      add_number(session, msg_id, field, random_value(field));
    end
    end_message(session, msg_id);
  endfunction

  // Tests

  // The model against the specification's own examples
  task automatic check_model();
    conversion_t result;
    if (PRICE_SCALE == 9) begin
      result = convert("6012.25", NUM_PRICE, 9);
      if (result.value != 64'd6012250000000 || result.bad || result.off_scale)
        fail("model: 6012.25");
      else passed++;
      result = convert("6012.2500000000", NUM_PRICE, 9);
      if (result.value != 64'd6012250000000 || result.bad || result.off_scale) fail("model: zeros");
      else passed++;
      result = convert("6012.2500000001", NUM_PRICE, 9);
      if (result.value != 64'd6012250000000 || result.bad || !result.off_scale) fail("model: off");
      else passed++;
      result = convert("-0.5", NUM_PRICE, 9);
      if (result.value != -64'sd500000000 || result.bad) fail("model: -0.5");
      else passed++;
      result = convert("999999999.999999999", NUM_PRICE, 9);
      if (result.value != 64'd999999999999999999 || result.bad) fail("model: max price");
      else passed++;
      result = convert("1000000000", NUM_PRICE, 9);
      if (!result.bad) fail("model: 10^18");
      else passed++;
    end
    result = convert("28147497671.0655", NUM_ORDER_QTY, PRICE_SCALE);
    if (result.value != 64'd281474976710655 || result.bad) fail("model: max quantity");
    else passed++;
    result = convert("28147497671.0656", NUM_ORDER_QTY, PRICE_SCALE);
    if (!result.bad) fail("model: 2^48");
    else passed++;
    result = convert("4294967295", NUM_SEQ, PRICE_SCALE);
    if (result.value != 64'd4294967295 || result.bad) fail("model: max integer");
    else passed++;
    result = convert("4294967296", NUM_SEQ, PRICE_SCALE);
    if (!result.bad) fail("model: 2^32");
    else passed++;
  endtask

  // Every limit value of every field, at every alignment in the beat, in
  // segments cut at random
  task automatic test_limits();
    string values[$];
    int unsigned msg_id;
    for (int f = 0; f < NUM_FIELDS; f++) begin
      limit_values(num_field_e'(f), values);
      foreach (values[v]) begin
        for (int unsigned align = 0; align < KEEP_W; align++) begin
          msg_id = begin_message(3, 1'b0);
          push_text(3, {"58=", repeat_char("x", align), "|"});
          add_number(3, msg_id, num_field_e'(f), values[v]);
          end_message(3, msg_id);
        end
      end
    end
    while (stream[3].size() != 0) begin
      send_segment(3, 1 + $urandom % 40, 10);
    end
    drain();
  endtask

  // A field split at every offset, with B segments of 0 to 4 beats between the
  // halves, so the context comes back from every write-back distance
  task automatic test_window();
    int unsigned a_msg;
    int unsigned b_msg;
    int unsigned head;
    string price;
    price = {"-", repeat_char("9", 18 - PRICE_SCALE), ".", repeat_char("8", PRICE_SCALE)};
    for (int unsigned b_beats = 0; b_beats <= 4; b_beats++) begin
      for (int unsigned split = 0; split <= 40; split++) begin
        for (int unsigned gap = 0; gap < 2; gap++) begin
          a_msg = begin_message(5, 1'b0);
          add_number(5, a_msg, NUM_SEQ, "812");
          add_number(5, a_msg, NUM_PRICE, price);
          add_number(5, a_msg, NUM_ORDER_QTY, "12.5");
          end_message(5, a_msg);
          b_msg = begin_message(6, 1'b0);
          add_number(6, b_msg, NUM_LAST_QTY, "7");
          add_number(6, b_msg, NUM_LAST_PX, "1.5");
          add_number(6, b_msg, NUM_LEAVES_QTY, "3");
          end_message(6, b_msg);
          head = 14 + split;
          send_segment(5, head, 0);
          if (gap != 0) idle_cycle(1'b0, 0);
          send_segment(6, 8 * b_beats, 0);
          send_segment(5, 1000, 0);
          send_segment(6, 1000, 0);
        end
      end
    end
    drain();
  endtask

  // Random traffic: up to six sessions interleaved, segments of any length
  task automatic test_random(input int unsigned messages, input int unsigned gap_percent);
    int unsigned active  [$];
    int unsigned session;
    int unsigned previous[2];
    int unsigned length;
    int unsigned pick;
    for (int unsigned s = 0; s < 6; s++) begin
      active.push_back($urandom % SESSIONS);
    end
    for (int unsigned m = 0; m < messages; m++) begin
      random_message(active[$urandom%active.size()]);
    end
    previous[0] = active[0];
    previous[1] = active[0];
    forever begin
      pick = 0;
      foreach (active[i]) begin
        if (stream[active[i]].size() != 0) pick++;
      end
      if (pick == 0) break;

      // Often return to the session before last, to make A, B, A
      session = previous[1];
      if (($urandom % 2 == 0) || (stream[session].size() == 0)) begin
        do begin
          session = active[$urandom%active.size()];
        end while (stream[session].size() == 0);
      end
      case ($urandom % 4)
        0: length = 1 + $urandom % 8;
        1: length = 1 + $urandom % 32;
        2: length = 1 + $urandom % 100;
        default: length = 1 + $urandom % 300;
      endcase
      send_segment(session, length, gap_percent);
      previous[1] = previous[0];
      previous[0] = session;
    end
    drain();
  endtask

  // A segment ends inside a price, the session is flushed, and its stream then
  // goes on without a start. The continuation and everything from before the
  // flush must be gone from the record.
  task automatic test_flush();
    int unsigned msg_id;
    int unsigned other;
    num_record_t record;
    for (int unsigned variant = 0; variant < 12; variant++) begin
      msg_id = begin_message(9, 1'b0);
      add_number(9, msg_id, NUM_SEQ, "77");
      push_text(9, "44=");
      push_value(9, NUM_PRICE, "12", 1'b1, 1'b0, occurrences);
      send_segment(9, 1000, 0);

      // Another session in between, with the flush alone or beside its beats
      other = begin_message(10, 1'b0);
      add_number(10, other, NUM_ORDER_QTY, "25");
      end_message(10, other);
      if (variant < 4) begin
        repeat (variant) idle_cycle(1'b0, 0);
        idle_cycle(1'b1, 9);
        send_segment(10, 1000, 0);
        idle_cycle(1'b0, 0);
      end else if (variant < 8) begin
        send_segment(10, 8 * (variant - 4), 0);
        flush_next = 1'b1;
        flush_next_session = 9;
        send_segment(10, 1000, 0);
        idle_cycle(1'b0, 0);
      end else begin
        // Nothing in between, so the flush is the newest write-back in
        // flight. Idle beats are zero here: random ones could close the
        // field by chance and hide a flush that writes back the open field.
        quiet_idle = 1'b1;
        repeat (variant - 8) idle_cycle(1'b0, 0);
        idle_cycle(1'b1, 9);
        idle_cycle(1'b0, 0);
        quiet_idle = 1'b0;
        send_segment(10, 1000, 0);
      end

      push_value(9, NUM_PRICE, "34", 1'b0, 1'b1, occurrences);
      occurrences++;
      record = '0;
      record.session = 9;
      message_record[msg_id] = record;
      add_number(9, msg_id, NUM_ORDER_QTY, "5");
      end_message(9, msg_id);
      send_segment(9, 1000, 0);
    end
    drain();
  endtask

  // A flush while the session's own segment is open, between two of its beats
  task automatic test_flush_in_segment();
    int unsigned msg_id;
    num_record_t record;
    for (int unsigned variant = 0; variant < 3; variant++) begin
      msg_id = begin_message(11, 1'b0);
      add_number(11, msg_id, NUM_SEQ, "77");
      push_text(11, "44=");
      push_value(11, NUM_PRICE, "12", 1'b1, 1'b0, occurrences);
      push_value(11, NUM_PRICE, "34", 1'b0, 1'b1, occurrences);
      occurrences++;
      record = '0;
      record.session = 11;
      message_record[msg_id] = record;
      add_number(11, msg_id, NUM_ORDER_QTY, "5");
      end_message(11, msg_id);
      send_split_segment(11, 32, variant);
    end
    drain();
  endtask

  // A flush raised while a beat arrives in every cycle applies at once. It
  // goes with the last beat of session 13's cut message, or with a beat of
  // session 14. Session 13's next message follows with no idle cycle and its
  // price is split over two segments with idle cycles between them, where a
  // flush that waited for an idle input would clear the open field.
  task automatic test_flush_busy();
    int unsigned lost;
    int unsigned msg_id;
    int unsigned other;
    for (int unsigned variant = 0; variant < 8; variant++) begin
      lost = begin_message(13, 1'b0);
      add_number(13, lost, NUM_SEQ, "77");
      push_text(13, "44=");
      push_value(13, NUM_PRICE, "12", 1'b1, 1'b0, occurrences);
      occurrences++;
      other = begin_message(14, 1'b0);
      add_number(14, other, NUM_ORDER_QTY, "25");
      end_message(14, other);
      if (variant % 2 == 0) begin
        send_segment(13, stream[13].size() - 2, 0);
        flush_next = 1'b1;
        flush_next_session = 13;
        send_segment(13, 1000, 0);
        send_segment(14, 8 * (variant / 2), 0);
      end else begin
        send_segment(13, 1000, 0);
        send_segment(14, 8 * (variant / 2), 0);
        flush_next = 1'b1;
        flush_next_session = 13;
        send_segment(14, 8, 0);
      end

      msg_id = begin_message(13, 1'b0);
      add_number(13, msg_id, NUM_SEQ, "78");
      push_text(13, "44=");
      push_value(13, NUM_PRICE, "1234", 1'b1, 1'b0, occurrences);
      send_segment(13, 1000, 0);
      send_segment(14, 8, 0);
      repeat (1 + variant % 3) idle_cycle(1'b0, 0);
      push_value(13, NUM_PRICE, "56.5", 1'b0, 1'b1, occurrences);
      occurrences++;
      message_record[msg_id] = record_put(message_record[msg_id], NUM_PRICE,
                                          convert("123456.5", NUM_PRICE, PRICE_SCALE));
      add_number(13, msg_id, NUM_ORDER_QTY, "5");
      end_message(13, msg_id);
      send_segment(13, 1000, 0);
      send_segment(14, 1000, 0);
    end
    drain();
  endtask

  // A field left open when the next message starts is dropped there
  task automatic test_open_at_start();
    int unsigned msg_id;
    int unsigned lost;
    lost = begin_message(12, 1'b0);
    add_number(12, lost, NUM_SEQ, "5");
    push_text(12, "44=");
    push_value(12, NUM_PRICE, "12", 1'b1, 1'b0, occurrences);
    msg_id = begin_message(12, 1'b0);
    push_value(12, NUM_PRICE, "34", 1'b0, 1'b1, occurrences);
    occurrences++;
    add_number(12, msg_id, NUM_ORDER_QTY, "5");
    while (stream[12].size() != 0) begin
      send_segment(12, 1 + $urandom % 24, 0);
    end

    // A piece without a start after its field has ended is not part of it
    push_value(12, NUM_ORDER_QTY, "7", 1'b0, 1'b1, occurrences);
    occurrences++;
    end_message(12, msg_id);
    send_segment(12, 1000, 0);
    drain();
  endtask

  // Reset in mid-traffic, then the same continuation as above in the first
  // cycle after reset, then ordinary traffic
  task automatic test_reset();
    int unsigned msg_id;
    num_record_t record;
    for (int unsigned m = 0; m < 40; m++) begin
      random_message(1 + m % 3);
    end
    for (int unsigned i = 0; i < 12; i++) begin
      send_segment(1 + i % 3, 1 + $urandom % 64, 0);
    end
    msg_id = begin_message(9, 1'b0);
    add_number(9, msg_id, NUM_SEQ, "77");
    push_text(9, "44=");
    push_value(9, NUM_PRICE, "12", 1'b1, 1'b0, occurrences);
    send_segment(9, 1000, 0);

    // Let the context be written, so only reset can hide it
    repeat (6) idle_cycle(1'b0, 0);
    reset_dut(3);

    push_value(9, NUM_PRICE, "34", 1'b0, 1'b1, occurrences);
    occurrences++;
    record = '0;
    record.session = 9;
    message_record[msg_id] = record;
    add_number(9, msg_id, NUM_ORDER_QTY, "5");
    end_message(9, msg_id);
    send_segment(9, 1000, 0);
    drain();
    test_random(100, 5);
  endtask

  initial begin
    int unsigned seed;
    if ($value$plusargs("SEED=%d", seed)) begin
      void'($urandom(seed));
    end
    occurrences = 0;
    cycle = 0;
    passed = 0;
    failed = 0;
    rst_seen = 1'b0;
    reset_applied = 1'b0;
    flush_next = 1'b0;
    flush_next_session = 0;
    release_next = 1'b0;
    quiet_idle = 1'b0;
    rst_n = 1'b0;
    beat_valid = 1'b0;
    beat = '0;
    flush_valid = 1'b0;
    flush_session = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    check_model();
    $display("PRICE_SCALE %0d: model examples done", PRICE_SCALE);
    test_limits();
    $display("limits done, %0d passed, %0d failed", passed, failed);
    test_window();
    $display("window done, %0d passed, %0d failed", passed, failed);
    test_random(RANDOM_MESSAGES, 0);
    test_random(RANDOM_MESSAGES / 2, 20);
    $display("random done, %0d passed, %0d failed", passed, failed);
    test_flush();
    test_flush_in_segment();
    test_flush_busy();
    test_open_at_start();
    $display("flush done, %0d passed, %0d failed", passed, failed);
    test_reset();
    $display("reset done, %0d passed, %0d failed", passed, failed);

    check_cover();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
