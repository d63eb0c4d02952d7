// Unit testbench of the field editor

module tb_editor #(
    parameter int SESSIONS = 64,
    // Output of the editor that carries the stream: 0 exchange out, 1 client out
    parameter bit OUT = 1'b0
);
  import alb_ptr_pkg::*;

  localparam int WAIT_LIMIT = 200000;
  localparam byte unsigned SOH = 8'h01;

  typedef byte unsigned bytes_t[$];
  typedef int ints_t[$];

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  // Editor under test on output OUT, and a second on the other output that
  // only sees commands
  logic in_valid;
  logic in_ready;
  edit_beat_t in_beat;
  logic [SESSION_W-1:0] in_next_session;
  logic out_valid;
  logic out_ready;
  logic [63:0] out_data;
  logic [7:0] out_keep;
  logic out_last;
  logic [5:0] out_user;

  logic cmd_valid;
  host_cmd_t cmd;
  logic [1:0] rsp_valid;
  host_rsp_t rsp[2];

  logic idle_valid;
  logic idle_ready;
  logic [63:0] idle_data;
  logic [7:0] idle_keep;
  logic idle_last;
  logic [5:0] idle_user;
  edit_beat_t idle_beat;

  assign idle_beat = '0;

  // Numbers given to renumbered messages, for the RefSeqNum map
  logic sent_valid;
  logic [SESSION_W-1:0] sent_session;
  logic [SEQ_TEXT_W-1:0] sent_number;
  logic sent_client;
  logic [SEQ_TEXT_W-1:0] sent_seq_text;
  logic sent_order;
  logic [CLORDID_CHARS*8-1:0] sent_cl_ord_id;
  logic idle_sent_valid;

  alb_editor #(
      .SESSIONS(SESSIONS),
      .OUTPUT  (OUT)
  ) u_exchange (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_valid         (in_valid),
      .o_ready         (in_ready),
      .i_beat          (in_beat),
      .i_next_session  (in_next_session),
      .m_tvalid        (out_valid),
      .m_tready        (out_ready),
      .m_tdata         (out_data),
      .m_tkeep         (out_keep),
      .m_tlast         (out_last),
      .m_tuser         (out_user),
      .i_cmd_valid     (cmd_valid),
      .i_cmd           (cmd),
      .o_rsp_valid     (rsp_valid[0]),
      .o_rsp           (rsp[0]),
      .o_sent_valid    (sent_valid),
      .o_sent_session  (sent_session),
      .o_sent_number   (sent_number),
      .o_sent_client   (sent_client),
      .o_sent_seq_text (sent_seq_text),
      .o_sent_order    (sent_order),
      .o_sent_cl_ord_id(sent_cl_ord_id)
  );

  alb_editor #(
      .SESSIONS(SESSIONS),
      .OUTPUT  (!OUT)
  ) u_client (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_valid         (1'b0),
      .o_ready         (idle_ready),
      .i_beat          (idle_beat),
      .i_next_session  ('0),
      .m_tvalid        (idle_valid),
      .m_tready        (1'b1),
      .m_tdata         (idle_data),
      .m_tkeep         (idle_keep),
      .m_tlast         (idle_last),
      .m_tuser         (idle_user),
      .i_cmd_valid     (cmd_valid),
      .i_cmd           (cmd),
      .o_rsp_valid     (rsp_valid[1]),
      .o_rsp           (rsp[1]),
      .o_sent_valid    (idle_sent_valid),
      .o_sent_session  (),
      .o_sent_number   (),
      .o_sent_client   (),
      .o_sent_seq_text (),
      .o_sent_order    (),
      .o_sent_cl_ord_id()
  );

  // Test bookkeeping
  int errors = 0;
  int passed = 0;
  int failed = 0;
  longint cycle = 0;
  int ready_percent = 100;
  int seq_last_percent = 0;
  // A 45 field for the next built message, and how often a message with one
  // has it translated
  string ref_field_text = "";
  int translate_percent = 0;
  int translated_count = 0;
  int ref_before_seq = 0;
  int sent_checked = 0;
  int sent_orders = 0;
  bit abort_drive = 1'b0;

  // Scoreboard, per session
  bytes_t expected_stream[SESSIONS];
  ints_t expected_bounds[SESSIONS];
  bytes_t actual_stream[SESSIONS];
  ints_t actual_bounds[SESSIONS];
  int unsigned model_seq[SESSIONS];
  // Map writes expected from each session: number, origin, 34 digits, order
  // and its 11
  localparam int SENT_W = SEQ_TEXT_W + 1 + SEQ_TEXT_W + 1 + CLORDID_CHARS * 8;
  logic [SENT_W-1:0] sent_expected[SESSIONS][$];

  // Beats of each session waiting to be scheduled
  edit_beat_t session_beats[SESSIONS][$];
  int session_beat_bounds[SESSIONS][$];
  edit_beat_t schedule[$];

  // Measurements
  longint first_accept_cycle;
  longint first_output_cycle;
  int stall_cycles;
  int accepted_beats;
  bit rotate_sessions = 1'b0;
  bit exact_quanta = 1'b0;
  // Beats after the first of a message, by cycles since their session's
  // previous beat was taken: 1, 2, 3 and more
  int beat_distance[4];
  longint session_taken_cycle[SESSIONS];

  task automatic fail(input string text);
    $error("%s", text);
    errors++;
  endtask

  // ---------------------------------------------------------------------
  // Byte helpers

  function automatic bytes_t text_bytes(input string text);
    bytes_t result;
    for (int index = 0; index < text.len(); index++) begin
      result.push_back(byte'(text[index]));
    end
    return result;
  endfunction

  function automatic string char_text(input byte unsigned value);
    string text = " ";
    text[0] = value;
    return text;
  endfunction

  function automatic string decimal(input longint unsigned value);
    return $sformatf("%0d", value);
  endfunction

  function automatic string random_digits(input int count);
    string text = "";
    for (int index = 0; index < count; index++) begin
      text = {text, decimal($urandom_range(9))};
    end
    return text;
  endfunction

  // A number with exactly count digits, at most 4294967295
  function automatic int unsigned value_with_digits(input int count);
    longint unsigned low;
    longint unsigned high;
    longint unsigned span;
    low = 1;
    for (int index = 1; index < count; index++) low = low * 10;
    high = low * 10 - 1;
    if (count == 1) low = 0;
    if (high > 64'd4294967295) high = 64'd4294967295;
    span = high - low + 1;
    return int'(low + ((longint'($urandom) << 16 ^ longint'($urandom)) % span));
  endfunction

  // ---------------------------------------------------------------------
  // Message generator. Builds a message whose body has body_target bytes
  // when the fields allow it, with 34 at a random place in the header.

  function automatic bytes_t build_message(input int body_target, input string seq_text);
    string header[$];
    string body[$];
    string fields[$];
    string message;
    string soh;
    int body_length;
    int sum;
    int pad;
    bit seq_last;
    bytes_t result;

    soh = char_text(SOH);
    header.push_back("49=DESK7");
    header.push_back("56=XCHG");
    header.push_back(
        $sformatf(
        "52=20261220-07:%02d:%02d.%03d", $urandom_range(59), $urandom_range(59), $urandom_range(999)
        ));
    seq_last = ($urandom_range(99) < seq_last_percent);
    if (!seq_last) header.insert($urandom_range(header.size()), {"34=", seq_text});

    if (ref_field_text != "") body.push_back({"45=", ref_field_text});
    body.push_back({"11=A", random_digits(1 + $urandom_range(8))});
    body.push_back("1=ACC3");
    body.push_back("55=ESZ6");
    body.push_back("54=1");
    body.push_back({"38=", random_digits(1 + $urandom_range(4))});
    body.push_back("40=2");
    body.push_back({"44=6012.", random_digits(2)});

    fields.push_back("35=D");
    foreach (header[index]) fields.push_back(header[index]);
    body_length = seq_last ? seq_text.len() + 4 : 0;
    foreach (fields[index]) body_length += fields[index].len() + 1;
    foreach (body[index]) begin
      if (body_length + body[index].len() + 1 + 5 <= body_target) begin
        fields.push_back(body[index]);
        body_length += body[index].len() + 1;
      end
    end
    pad = body_target - body_length - 4;
    if (pad >= 1) begin
      string text = "";
      for (int index = 0; index < pad; index++) begin
        text = {text, char_text(8'h61 + 8'($urandom_range(25)))};
      end
      fields.push_back({"58=", text});
      body_length += pad + 4;
    end
    if (seq_last) fields.push_back({"34=", seq_text});

    message = {"8=FIX.4.4", soh, "9=", decimal(body_length), soh};
    foreach (fields[index]) message = {message, fields[index], soh};
    result = text_bytes(message);
    sum = 0;
    foreach (result[index]) sum += result[index];
    begin
      bytes_t trailer;
      trailer = text_bytes({"10=", $sformatf("%03d", sum % 256), soh});
      foreach (trailer[index]) result.push_back(trailer[index]);
    end
    return result;
  endfunction

  // Field boundaries of a message: start, '=' and SOH of every field
  function automatic void split_fields(input bytes_t message, output ints_t starts,
                                       output ints_t equals, output ints_t ends,
                                       output ints_t tags);
    int position;
    starts = {};
    equals = {};
    ends = {};
    tags = {};
    position = 0;
    while (position < message.size()) begin
      int equal;
      int soh;
      int tag;
      equal = position;
      tag   = 0;
      while (message[equal] != "=") begin
        tag = tag * 10 + int'(message[equal] - 8'h30);
        equal++;
      end
      soh = equal;
      while (message[soh] != SOH) soh++;
      starts.push_back(position);
      equals.push_back(equal);
      ends.push_back(soh);
      tags.push_back(tag);
      position = soh + 1;
      if (tag == 10) break;
    end
  endfunction

  // Edit marks as the field decoder reports them
  function automatic edit_marks_t find_marks(input bytes_t message);
    ints_t starts;
    ints_t equals;
    ints_t ends;
    ints_t tags;
    edit_marks_t marks;
    marks = '0;
    split_fields(message, starts, equals, ends, tags);
    foreach (tags[field]) begin
      int value_start;
      int value_len;
      value_start = equals[field] + 1;
      value_len   = ends[field] - value_start;
      if (tags[field] == 9) begin
        int value;
        value = 0;
        for (int index = value_start; index < ends[field]; index++) begin
          value = value * 10 + int'(message[index] - 8'h30);
        end
        marks.body_length = MSG_LEN_W'(value);
        marks.body_length_offset = OFFSET_W'(value_start);
        marks.body_length_len = FIELD_LEN_W'(value_len);
      end else if (tags[field] == 34) begin
        marks.seq_offset = OFFSET_W'(value_start);
        marks.seq_len = FIELD_LEN_W'(value_len);
      end else if ((tags[field] == 45) && (marks.ref_len == 0)) begin
        marks.ref_offset = OFFSET_W'(value_start);
        marks.ref_len = FIELD_LEN_W'(value_len);
      end else if (tags[field] == 10) begin
        marks.checksum_offset = OFFSET_W'(starts[field]);
        marks.msg_len = MSG_LEN_W'(ends[field] + 1);
      end
    end
    return marks;
  endfunction

  // ---------------------------------------------------------------------
  // Reference model. Rebuilds the message field by field: 34 takes seq, 9
  // the length of the new body and 10 the sum of the new bytes before it.
  // Every output byte records the input byte it leaves with. A new value of
  // 34, 9 or 45 leaves with the first digit of the old one, and each digit of
  // 10 with the old digit in its place, as the quanta of exchange out need.

  function automatic bytes_t model_edit(input bytes_t message, input bit renumber,
                                        input int unsigned seq, input string ref_text,
                                        output ints_t owners);
    bytes_t result;
    ints_t starts;
    ints_t equals;
    ints_t ends;
    ints_t tags;
    string seq_text;
    string body_text;
    int body_field;
    int body_length;
    bit ref_done;
    owners = {};
    if (!renumber) begin
      foreach (message[index]) begin
        result.push_back(message[index]);
        owners.push_back(index);
      end
      return result;
    end

    split_fields(message, starts, equals, ends, tags);
    seq_text = decimal(seq);
    ref_done = 1'b0;
    body_field = -1;
    body_length = 0;
    foreach (tags[field]) begin
      if (tags[field] == 9) begin
        body_field = field;
      end else if ((body_field >= 0) && (tags[field] != 10)) begin
        if (tags[field] == 34) begin
          body_length += equals[field] - starts[field] + 2 + seq_text.len();
        end else if ((tags[field] == 45) && (ref_text != "") && !ref_done) begin
          body_length += equals[field] - starts[field] + 2 + ref_text.len();
          ref_done = 1'b1;
        end else begin
          body_length += ends[field] - starts[field] + 1;
        end
      end
    end
    body_text = decimal(body_length);

    ref_done  = 1'b0;
    foreach (tags[field]) begin
      string value_text;
      bit replaced;
      replaced = 1'b1;
      if (tags[field] == 9) begin
        value_text = body_text;
      end else if (tags[field] == 34) begin
        value_text = seq_text;
      end else if ((tags[field] == 45) && (ref_text != "") && !ref_done) begin
        value_text = ref_text;
        ref_done   = 1'b1;
      end else if (tags[field] == 10) begin
        int sum;
        sum = 0;
        foreach (result[index]) sum += result[index];
        value_text = $sformatf("%03d", sum % 256);
      end else begin
        replaced = 1'b0;
      end
      for (int index = starts[field]; index <= equals[field]; index++) begin
        result.push_back(message[index]);
        owners.push_back(index);
      end
      if (replaced) begin
        for (int index = 0; index < value_text.len(); index++) begin
          result.push_back(byte'(value_text[index]));
          owners.push_back(equals[field] + 1 + ((tags[field] == 10) ? index : 0));
        end
      end else begin
        for (int index = equals[field] + 1; index < ends[field]; index++) begin
          result.push_back(message[index]);
          owners.push_back(index);
        end
      end
      result.push_back(SOH);
      owners.push_back(ends[field]);
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------
  // Stimulus: a message becomes beats of its session, with the output
  // position that a segment ending on each beat must end at.

  task automatic add_message(input int session, input bytes_t message, input bit renumber);
    edit_marks_t marks;
    bytes_t edited;
    ints_t owners;
    int base;
    int beats;
    string ref_text;
    logic [SEQ_TEXT_W-1:0] client_seq;
    marks = find_marks(message);
    // The map's fields carry noise except where the editor must act on them:
    // client out translates a found 45 that follows 34, and exchange out
    // never translates
    client_seq = '0;
    for (int digit = 0; digit < SEQ_TEXT_DIGITS; digit++) begin
      client_seq[4*digit+:4] = 4'($urandom_range(9));
    end
    if ($urandom_range(1)) client_seq = client_seq >> (4 * $urandom_range(SEQ_TEXT_DIGITS - 1));
    marks.from_client = 1'($urandom);
    marks.seq_text = {$urandom, $urandom};
    marks.refusal = 1'($urandom);
    marks.order = 1'($urandom);
    for (int i = 0; i < CLORDID_CHARS; i++) marks.cl_ord_id[8*i+:8] = 8'($urandom);
    marks.ref_text  = client_seq;
    marks.ref_found = (marks.ref_len != 0) && ($urandom_range(99) < translate_percent);
    if (!OUT && (marks.ref_len != 0)) marks.ref_found = 1'($urandom);
    if (OUT && marks.ref_found && (marks.ref_offset < marks.seq_offset)) ref_before_seq++;
    ref_text = "";
    if (OUT && renumber && marks.ref_found) begin
      longint unsigned value;
      value = 0;
      for (int digit = SEQ_TEXT_DIGITS - 1; digit >= 0; digit--) begin
        value = value * 10 + longint'(client_seq[4*digit+:4]);
      end
      ref_text = decimal(value);
      translated_count++;
    end
    edited = model_edit(message, renumber, model_seq[session], ref_text, owners);
    if (renumber) begin
      logic [SEQ_TEXT_W-1:0] number;
      longint unsigned value;
      value = model_seq[session];
      for (int digit = 0; digit < SEQ_TEXT_DIGITS; digit++) begin
        number[4*digit+:4] = 4'(value % 10);
        value = value / 10;
      end
      // Only exchange out passes an order on to the map
      sent_expected[session].push_back(
          {
          number, marks.from_client, marks.seq_text, !OUT && marks.order, OUT ? '0 : marks.cl_ord_id
          });
      if (!OUT && marks.order) sent_orders++;
      model_seq[session]++;
    end
    base = expected_stream[session].size();
    foreach (edited[index]) expected_stream[session].push_back(edited[index]);

    beats = (message.size() + 7) / 8;
    for (int beat = 0; beat < beats; beat++) begin
      edit_beat_t item;
      int beat_end;
      int bound;
      // Descriptor fields other than the session are only valid on the
      // first beat, so they carry noise elsewhere
      item = '0;
      item.desc.marks = edit_marks_t'({$urandom, $urandom});
      item.desc.renumber = 1'($urandom);
      if (beat == 0) begin
        item.desc.marks = marks;
        item.desc.renumber = renumber;
      end
      item.desc.session = SESSION_W'(session);
      item.first = (beat == 0);
      item.last = (beat == beats - 1);
      for (int lane = 0; lane < 8; lane++) begin
        int position;
        position = beat * 8 + lane;
        if (position < message.size()) begin
          item.data[lane*8+:8] = message[position];
          item.keep[lane] = 1'b1;
        end
      end
      beat_end = (beat * 8 + 7 < message.size()) ? beat * 8 + 7 : message.size() - 1;
      bound = base;
      foreach (owners[index]) if (owners[index] <= beat_end) bound = base + index + 1;
      session_beats[session].push_back(item);
      session_beat_bounds[session].push_back(bound);
    end
  endtask

  // Interleaves the sessions' beats. A segment is quantum beats long, or
  // runs to the message end when quantum is 0.
  task automatic build_schedule(input int quantum_max);
    int pending[$];
    int last_session;
    schedule = {};
    last_session = -1;
    forever begin
      int session;
      int quantum;
      pending = {};
      for (int index = 0; index < SESSIONS; index++) begin
        if (session_beats[index].size() != 0) pending.push_back(index);
      end
      if (pending.size() == 0) break;
      session = pending[$urandom_range(pending.size()-1)];
      // In turn, the next waiting session after the last one
      if (rotate_sessions) begin
        session = pending[0];
        for (int index = pending.size() - 1; index >= 0; index--) begin
          if (pending[index] > last_session) session = pending[index];
        end
      end
      last_session = session;
      quantum = (quantum_max == 0) ? 1 << 20 : 1 + $urandom_range(quantum_max - 1);
      if (exact_quanta) quantum = quantum_max;
      for (int count = 0; count < quantum; count++) begin
        edit_beat_t item;
        int bound;
        item  = session_beats[session].pop_front();
        bound = session_beat_bounds[session].pop_front();
        if ((count == quantum - 1) || (session_beats[session].size() == 0)) begin
          item.seg_end = 1'b1;
        end
        // A segment left with no bytes after editing ends nothing
        if ((item.seg_end || item.last) && ((expected_bounds[session].size() == 0) ||
                                            (bound != expected_bounds[session][$]))) begin
          expected_bounds[session].push_back(bound);
        end
        schedule.push_back(item);
        if (session_beats[session].size() == 0) break;
        if (((quantum_max == 0) || exact_quanta) && item.last) break;
      end
    end
  endtask

  // Drives the schedule, holding each beat until it is taken. An abort
  // takes effect between beats, so no offered beat is ever withdrawn. The
  // editor is told the session of the beat after the one offered, as the
  // scheduler does.
  task automatic drive_schedule(input int idle_percent);
    for (int index = 0; index < schedule.size(); index++) begin
      int idle_draw;
      idle_draw = $urandom_range(99);
      while ((idle_draw < idle_percent) && !abort_drive) begin
        in_valid <= 1'b0;
        in_next_session <= schedule[index].desc.session;
        @(posedge clk);
        idle_draw = $urandom_range(99);
      end
      if (abort_drive) break;
      in_valid <= 1'b1;
      in_beat  <= schedule[index];
      if (index + 1 < schedule.size()) in_next_session <= schedule[index+1].desc.session;
      do begin
        @(posedge clk);
        if (in_valid && !in_ready) stall_cycles++;
      end while (!in_ready);
      accepted_beats++;
      if (first_accept_cycle < 0) first_accept_cycle = cycle;
    end
    in_valid <= 1'b0;
  endtask

  always @(posedge clk) begin
    if (rst_n && in_valid && in_ready) begin
      int session;
      longint distance;
      session  = int'(in_beat.desc.session);
      distance = cycle - session_taken_cycle[session];
      if (!in_beat.first) beat_distance[(distance>3)?3 : int'(distance)]++;
      session_taken_cycle[session] = cycle;
    end
  end

  // ---------------------------------------------------------------------
  // Output monitor
  int split_passes = 0;

  int removed_ends = 0;

  always @(posedge clk) begin
    if (rst_n && u_exchange.u_packer.take && !u_exchange.u_packer.pass_final) split_passes++;
  end

  // A segment's last beat that holds nothing but old digits
  always @(posedge clk) begin
    if (rst_n && u_exchange.u_packer.take && u_exchange.u_packer.pass_final &&
        u_exchange.u_packer.beat_r.flush && (u_exchange.u_packer.chunk_count == 0)) begin
      removed_ends++;
    end
  end

  // Map writes: one per renumbered message, in its session's order, with the
  // number that the message took
  always @(posedge clk) begin
    if (rst_n) begin
      if (idle_sent_valid) fail("the idle editor gave a number");
      if (sent_valid) begin
        if (!(out_valid && out_ready && (out_user == sent_session) && (out_data[7:0] == "8") &&
              (out_data[15:8] == "=") && (out_data[23:16] == "F"))) begin
          fail($sformatf(
               "session %0d: map write without the message's first beat on the output", sent_session
               ));
        end
        if (sent_expected[sent_session].size() == 0) begin
          fail($sformatf(
               "session %0d: number %h given to no renumbered message", sent_session, sent_number));
        end else if (sent_expected[sent_session][0] != {
                       sent_number, sent_client, sent_seq_text, sent_order, sent_cl_ord_id
                     }) begin
          fail($sformatf(
               "session %0d: map write %h, expected %h",
               sent_session,
               {
                 sent_number, sent_client, sent_seq_text, sent_order, sent_cl_ord_id
               },
               sent_expected[sent_session][0]
               ));
          void'(sent_expected[sent_session].pop_front());
        end else begin
          void'(sent_expected[sent_session].pop_front());
          sent_checked++;
        end
      end
    end
  end

  logic [5:0] previous_user;
  logic previous_last = 1'b1;
  logic hold_valid = 1'b0;
  logic [63:0] hold_data;
  logic [7:0] hold_keep;
  logic hold_last;
  logic [5:0] hold_user;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    out_ready <= ($urandom_range(99) < ready_percent);
    if (!rst_n) begin
      hold_valid <= 1'b0;
      previous_last <= 1'b1;
    end else begin
      if (hold_valid && !(out_valid && out_data == hold_data && out_keep == hold_keep &&
                          out_last == hold_last && out_user == hold_user)) begin
        fail("output beat changed while tready was low");
      end
      hold_valid <= out_valid && !out_ready;
      hold_data  <= out_data;
      hold_keep  <= out_keep;
      hold_last  <= out_last;
      hold_user  <= out_user;
      if (out_valid && out_ready) begin
        if (first_output_cycle < 0) first_output_cycle = cycle;
        if (int'(out_user) >= SESSIONS) fail($sformatf("output session %0d", out_user));
        if (out_keep == 8'd0) fail("beat with no bytes");
        if (!out_last && out_keep != 8'hFF) begin
          fail($sformatf("partial beat %b without tlast", out_keep));
        end
        if ((out_keep & (out_keep + 8'd1)) != 8'd0) begin
          fail($sformatf("tkeep %b not contiguous", out_keep));
        end
        if (!previous_last && out_user != previous_user) begin
          fail($sformatf("session %0d starts inside a segment of %0d", out_user, previous_user));
        end
        previous_last <= out_last;
        previous_user <= out_user;
        for (int lane = 0; lane < 8; lane++) begin
          if (out_keep[lane]) actual_stream[out_user].push_back(out_data[lane*8+:8]);
        end
        if (out_last) actual_bounds[out_user].push_back(actual_stream[out_user].size());
      end
    end
  end

  // ---------------------------------------------------------------------
  // Checks

  function automatic string show(input bytes_t stream, input int from, input int count);
    string text = "";
    for (int index = from; index < from + count && index < stream.size(); index++) begin
      text = {text, (stream[index] == SOH) ? "|" : char_text(stream[index])};
    end
    return text;
  endfunction

  task automatic wait_drained();
    int quiet;
    int waited;
    quiet  = 0;
    waited = 0;
    while ((quiet < 50) && (waited < WAIT_LIMIT)) begin
      @(posedge clk);
      waited++;
      quiet = (out_valid || in_valid) ? 0 : quiet + 1;
    end
    if (waited >= WAIT_LIMIT) fail("output did not drain");
  endtask

  function automatic bit same_ints(input ints_t left, input ints_t right);
    if (left.size() != right.size()) return 1'b0;
    foreach (left[index]) if (left[index] != right[index]) return 1'b0;
    return 1'b1;
  endfunction

  task automatic check_streams();
    for (int session = 0; session < SESSIONS; session++) begin
      int mismatch;
      mismatch = -1;
      for (int index = 0; index < expected_stream[session].size(); index++) begin
        if ((index >= actual_stream[session].size()) ||
            (actual_stream[session][index] != expected_stream[session][index])) begin
          mismatch = index;
          break;
        end
      end
      if ((mismatch < 0) && (actual_stream[session].size() != expected_stream[session].size())) begin
        mismatch = expected_stream[session].size();
      end
      if (mismatch >= 0) begin
        int from;
        from = (mismatch > 24) ? mismatch - 24 : 0;
        fail($sformatf(
             "session %0d: byte %0d differs (%0d sent, %0d expected)\n  got  %s\n  want %s",
             session,
             mismatch,
             actual_stream[session].size(),
             expected_stream[session].size(),
             show(
                 actual_stream[session], from, 48
             ),
             show(
                 expected_stream[session], from, 48
             )
             ));
      end
      if (!same_ints(actual_bounds[session], expected_bounds[session])) begin
        string got = "";
        string want = "";
        for (int index = 0; index < actual_bounds[session].size(); index++) begin
          got = {got, " ", decimal(actual_bounds[session][index])};
        end
        for (int index = 0; index < expected_bounds[session].size(); index++) begin
          want = {want, " ", decimal(expected_bounds[session][index])};
        end
        fail($sformatf("session %0d: tlast after bytes%s, expected%s", session, got, want));
      end
      if (sent_expected[session].size() != 0) begin
        fail($sformatf("session %0d: %0d map writes missing", session, sent_expected[session].size()
             ));
        sent_expected[session] = {};
      end
      expected_stream[session] = {};
      actual_stream[session]   = {};
      expected_bounds[session] = {};
      actual_bounds[session]   = {};
    end
  endtask

  task automatic finish_test(input string name, input int errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors - errors_before);
    end
  endtask

  task automatic run_schedule(input int quantum_max, input int idle_percent);
    build_schedule(quantum_max);
    stall_cycles = 0;
    accepted_beats = 0;
    first_accept_cycle = -1;
    first_output_cycle = -1;
    drive_schedule(idle_percent);
    wait_drained();
    check_streams();
  endtask

  // ---------------------------------------------------------------------
  // Host commands

  task automatic host_command(input cmd_e op, input int index, input bit output_select,
                              input int unsigned value, output bit answered,
                              output host_rsp_t answer, output int which);
    int waited;
    @(posedge clk);
    cmd_valid <= 1'b1;
    cmd <= '0;
    cmd.op <= op;
    cmd.index <= CMD_INDEX_W'(index);
    cmd.data[0] <= output_select;
    cmd.data[63:32] <= value;
    @(posedge clk);
    cmd_valid <= 1'b0;
    answered = 1'b0;
    which = -1;
    answer = '0;
    for (waited = 0; waited < 100; waited++) begin
      @(posedge clk);
      if (rsp_valid != 2'b00) begin
        if (rsp_valid == 2'b11) fail("both editors answered");
        which = rsp_valid[1] ? 1 : 0;
        answer = rsp[which];
        answered = 1'b1;
        break;
      end
    end
    // Let a late second answer show up
    repeat (4) begin
      @(posedge clk);
      if (rsp_valid != 2'b00) fail("a second answer followed");
    end
  endtask

  task automatic write_counter(input int session, input bit output_select,
                               input int unsigned value);
    bit answered;
    host_rsp_t answer;
    int which;
    host_command(CMD_OUT_SEQ_WRITE, session, output_select, value, answered, answer, which);
    if (!answered || (which != int'(output_select ^ OUT)) || (answer.status != CST_OK)) begin
      fail($sformatf(
           "counter write of session %0d output %0d: answered %0d by %0d status %0d",
           session,
           output_select,
           answered,
           which,
           answer.status
           ));
    end
    if (output_select == OUT) model_seq[session] = value;
  endtask

  task automatic check_counter(input int session, input bit output_select,
                               input int unsigned value);
    bit answered;
    host_rsp_t answer;
    int which;
    host_command(CMD_OUT_SEQ_READ, session, output_select, 0, answered, answer, which);
    if (!answered || (which != int'(output_select ^ OUT)) || (answer.status != CST_OK) ||
        (answer.data[63:32] != value)) begin
      fail($sformatf(
           "counter read of session %0d output %0d: answered %0d by %0d status %0d value %0d, expected %0d",
           session,
           output_select,
           answered,
           which,
           answer.status,
           answer.data[63:32],
           value
           ));
    end
  endtask

  // ---------------------------------------------------------------------
  // Tests

  task automatic reset_dut();
    rst_n <= 1'b0;
    in_valid <= 1'b0;
    cmd_valid <= 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int session = 0; session < SESSIONS; session++) model_seq[session] = 1;
  endtask

  // Renumber clear on one session: bytes pass unchanged, no stall, and the
  // first byte leaves two cycles after its beat is taken
  task automatic test_passthrough();
    int errors_before = errors;
    ready_percent = 100;
    for (int count = 0; count < 20; count++) begin
      add_message(5, build_message(40 + $urandom_range(900), decimal(count + 1)), 1'b0);
    end
    run_schedule(0, 0);
    if (stall_cycles != 0) fail($sformatf("passthrough stalled %0d cycles", stall_cycles));
    if (first_output_cycle - first_accept_cycle != 2) begin
      fail($sformatf("latency %0d cycles, expected 2", first_output_cycle - first_accept_cycle));
    end
    check_counter(5, OUT, 1);
    finish_test("passthrough", errors_before);
  endtask

  // Counters set by command, read back, refused out of range, and answered
  // only by the editor of the named output
  task automatic test_counters();
    int errors_before = errors;
    int unsigned values[8];
    bit answered;
    host_rsp_t answer;
    int which;
    for (int index = 0; index < 8; index++) begin
      int session;
      session = (index == 0) ? 0 : ((index == 1) ? SESSIONS - 1 : $urandom_range(SESSIONS - 1));
      values[index] = (index == 2) ? 32'hFFFF_FFFF : value_with_digits(1 + $urandom_range(9));
      write_counter(session, OUT, values[index]);
      check_counter(session, OUT, values[index]);
      write_counter(session, !OUT, ~values[index]);
      check_counter(session, !OUT, ~values[index]);
      check_counter(session, OUT, values[index]);
      write_counter(session, OUT, 1);
      write_counter(session, !OUT, 1);
    end
    host_command(CMD_OUT_SEQ_WRITE, SESSIONS, OUT, 7, answered, answer, which);
    if (!answered || which != 0 || answer.status != CST_REFUSED) begin
      fail("counter write out of range not refused");
    end
    host_command(CMD_OUT_SEQ_READ, 1000, !OUT, 0, answered, answer, which);
    if (!answered || which != 1 || answer.status != CST_REFUSED) begin
      fail("counter read out of range not refused");
    end
    host_command(CMD_SESSION_WRITE, 3, OUT, 7, answered, answer, which);
    if (answered) fail("an editor answered a command it does not own");
    check_counter(3, OUT, 1);
    finish_test("counters", errors_before);
  endtask

  // Values whose digit counts cross a power of ten, one message each
  task automatic test_digit_edges();
    int errors_before = errors;
    int unsigned counters[$];
    string received[$];
    int bodies[$];
    ready_percent = 100;
    // 34 stays one digit
    counters.push_back(9);
    received.push_back("1");
    bodies.push_back(99);
    // 34=9 becomes 10, 9=99 becomes 100
    counters.push_back(10);
    received.push_back("9");
    bodies.push_back(99);
    // 9=100 becomes 99
    counters.push_back(10);
    received.push_back("123");
    bodies.push_back(100);
    // 9=999 becomes 1000
    counters.push_back(99);
    received.push_back("1");
    bodies.push_back(999);
    // 9=1000 becomes 999
    counters.push_back(1);
    received.push_back("22");
    bodies.push_back(1000);
    // grows by nine digits
    counters.push_back(1000000000);
    received.push_back("7");
    bodies.push_back(95);
    // leading zeros go
    counters.push_back(5);
    received.push_back("0000000005");
    bodies.push_back(100);
    // the counter wraps to 0
    counters.push_back(32'hFFFF_FFFF);
    received.push_back("12");
    bodies.push_back(300);
    foreach (counters[index]) begin
      write_counter(7, OUT, counters[index]);
      add_message(7, build_message(bodies[index], received[index]), 1'b1);
      add_message(7, build_message(bodies[index], received[index]), 1'b1);
      run_schedule(1 + $urandom_range(3), 0);
      check_counter(7, OUT, counters[index] + 2);
    end
    finish_test("digit_edges", errors_before);
  endtask

  // 34 as the last field, so that one beat holds the first digits of both 34
  // and 10 at every alignment and is taken in two passes
  task automatic test_seq_before_checksum();
    int errors_before = errors;
    int passes_before;
    ready_percent = 100;
    seq_last_percent = 100;
    passes_before = split_passes;
    write_counter(4, OUT, 9);
    for (int body = 120; body < 136; body++) begin
      add_message(4, build_message(body, "5"), 1'b1);
      add_message(4, build_message(body, "123"), 1'b1);
    end
    seq_last_percent = 0;
    run_schedule(2, 0);
    if (split_passes == passes_before) fail("no beat was taken in two passes");
    finish_test("seq_before_checksum", errors_before);
  endtask

  // Messages of 130 and 131 stored bytes, whose 10 starts in the last two
  // bytes of the fourth line, in segments of one line from two sessions in
  // turn. The line's segment must end before the digits of 10 that lie in
  // the next line.
  task automatic test_split_checksum();
    int errors_before = errors;
    ready_percent = 100;
    rotate_sessions = 1'b1;
    exact_quanta = 1'b1;
    for (int round = 0; round < 4; round++) begin
      for (int length = 129; length <= 132; length++) begin
        for (int session = 1; session <= 2; session++) begin
          bytes_t message;
          message = build_message(length - 23, (round < 2) ? "7" : "123");
          if (message.size() != length) begin
            fail($sformatf("split_checksum: built %0d bytes for %0d", message.size(), length));
          end
          add_message(session, message, round != 3);
        end
      end
      run_schedule(4, 0);
    end
    rotate_sessions = 1'b0;
    exact_quanta = 1'b0;
    finish_test("split_checksum", errors_before);
  endtask

  // Long received 34 values (nine to sixteen digits, leading zeros included)
  // at every alignment, cut into short segments, so that many segments end
  // on a beat of old digits alone, with and without bytes buffered before it
  task automatic test_removed_tail();
    int errors_before = errors;
    int ends_before;
    ends_before = removed_ends;
    for (int round = 0; round < 2; round++) begin
      ready_percent = (round == 0) ? 100 : 40;
      for (int digits = 9; digits <= 16; digits++) begin
        for (int body = 100; body < 116; body++) begin
          string seq_text;
          int session;
          seq_text = "";
          for (int digit = 0; digit < digits - 2; digit++) seq_text = {seq_text, "0"};
          seq_text = {seq_text, random_digits(2)};
          session  = (digits * 16 + body) % SESSIONS;
          add_message(session, build_message(body, seq_text), 1'b1);
        end
      end
      run_schedule(1 + round * 3, 0);
    end
    if (removed_ends - ends_before < 20) begin
      fail($sformatf("only %0d segments ended on old digits alone", removed_ends - ends_before));
    end else begin
      $display("removed_tail: %0d segments ended on old digits alone", removed_ends - ends_before);
    end
    ready_percent = 100;
    finish_test("removed_tail", errors_before);
  endtask

  // A counter write while a message of the session is being edited applies
  // to the next message only
  task automatic test_write_mid_message();
    int errors_before = errors;
    edit_beat_t tail[$];
    ready_percent = 100;
    write_counter(6, OUT, 41);
    add_message(6, build_message(300, "41"), 1'b1);
    model_seq[6] = 5000;
    add_message(6, build_message(200, "42"), 1'b1);
    build_schedule(0);
    tail = schedule;
    schedule = {};
    for (int index = 0; index < 6; index++) schedule.push_back(tail.pop_front());
    first_accept_cycle = -1;
    first_output_cycle = -1;
    drive_schedule(0);
    write_counter(6, OUT, 5000);
    model_seq[6] = 5001;
    schedule = tail;
    drive_schedule(0);
    wait_drained();
    check_streams();
    check_counter(6, OUT, 5001);
    finish_test("write_mid_message", errors_before);
  endtask

  // Random messages over many sessions, interleaved by beats and quanta,
  // with random backpressure
  task automatic test_random(input string name, input int messages, input int quantum_max,
                             input int ready, input int idle_percent);
    int errors_before = errors;
    int sessions_used;
    ready_percent = 100;
    sessions_used = 1 + $urandom_range(SESSIONS - 1);
    seq_last_percent = 15;
    translate_percent = 75;
    for (int index = 0; index < sessions_used; index++) begin
      int session;
      session = $urandom_range(SESSIONS - 1);
      if ($urandom_range(1)) write_counter(session, OUT, value_with_digits(1 + $urandom_range(9)));
    end
    for (int index = 0; index < messages; index++) begin
      int session;
      int body;
      string received;
      session = $urandom_range(sessions_used - 1);
      case ($urandom_range(
          5
      ))
        0: body = 95 + $urandom_range(10);
        1: body = 990 + $urandom_range(10);
        default: body = 40 + $urandom_range(950);
      endcase
      received = random_digits(1 + $urandom_range(9));
      ref_field_text = "";
      if ($urandom_range(2) == 0) ref_field_text = random_digits(1 + $urandom_range(11));
      add_message(session, build_message(body, received), ($urandom_range(3) != 0));
      ref_field_text = "";
    end
    ready_percent = ready;
    run_schedule(quantum_max, idle_percent);
    seq_last_percent = 0;
    translate_percent = 0;
    ready_percent = 100;
    finish_test(name, errors_before);
  endtask

  // Messages whose length does not change never stall the input; messages
  // that grow stall at most once per segment end
  task automatic test_throughput();
    int errors_before = errors;
    int segments;
    ready_percent = 100;
    for (int session = 0; session < 8; session++) write_counter(session, OUT, 100);
    for (int index = 0; index < 200; index++) begin
      add_message(index % 8, build_message(100 + $urandom_range(300), "555"), 1'b1);
    end
    run_schedule(0, 0);
    if (stall_cycles != 0) begin
      fail($sformatf("%0d stall cycles with no change of length", stall_cycles));
    end

    for (int session = 0; session < 8; session++) write_counter(session, OUT, 10);
    for (int index = 0; index < 200; index++) begin
      add_message(index % 8, build_message(100 + $urandom_range(300), "5"), 1'b1);
    end
    build_schedule(4);
    segments = 0;
    foreach (schedule[index]) if (schedule[index].seg_end) segments++;
    stall_cycles = 0;
    drive_schedule(0);
    wait_drained();
    check_streams();
    if (stall_cycles > segments) begin
      fail($sformatf("%0d stall cycles for %0d segments", stall_cycles, segments));
    end
    $display("throughput: %0d stall cycles over %0d beats and %0d segments when 34 grows",
             stall_cycles, schedule.size(), segments);
    finish_test("throughput", errors_before);
  endtask

  // Beats of one session back to back, then two and three sessions in turn
  // a beat at a time, so each beat's context comes from the last write-back,
  // the one before it, or the register file. Output stalls repeat the reads.
  task automatic test_forwarding();
    int errors_before = errors;
    int counts[3][4];
    rotate_sessions = 1'b1;
    for (int phase = 0; phase < 3; phase++) begin
      for (int index = 0; index < 4; index++) beat_distance[index] = 0;
      for (int round = 0; round < 2; round++) begin
        ready_percent = (round == 0) ? 100 : 60;
        for (int count = 0; count < 12; count++) begin
          for (int session = 0; session <= phase; session++) begin
            ref_field_text = (count % 3 == 0) ? random_digits(1 + $urandom_range(11)) : "";
            add_message(10 + session, build_message(150 + 40 * count, random_digits(1 + (count % 9))
                        ), (count % 4 != 3));
            ref_field_text = "";
          end
        end
        run_schedule((phase == 0) ? 0 : 1, 0);
      end
      counts[phase] = beat_distance;
      $display(
          "forwarding, %0d session(s) in turn: %0d, %0d and %0d beats 1, 2 and 3+ cycles apart",
          phase + 1, beat_distance[1], beat_distance[2], beat_distance[3]);
    end
    rotate_sessions = 1'b0;
    ready_percent   = 100;
    if (counts[0][1] == 0) fail("no beat followed its session's beat of the cycle before");
    if (counts[1][2] == 0) fail("no beat followed its session's beat of two cycles before");
    if (counts[2][3] == 0) fail("no beat read its context from the register file");
    finish_test("forwarding", errors_before);
  endtask

  // Reset in mid-traffic: idle during reset, counters back to 1, and a beat
  // offered in the first cycle after reset is taken
  task automatic test_reset();
    int errors_before = errors;
    ready_percent = 60;
    for (int index = 0; index < 40; index++) begin
      add_message($urandom_range(7), build_message(
                  60 + $urandom_range(400), random_digits(1 + $urandom_range(5))), 1'b1);
    end
    build_schedule(4);
    abort_drive = 1'b0;
    fork
      drive_schedule(10);
      begin
        repeat (150 + $urandom_range(100)) @(posedge clk);
        abort_drive = 1'b1;
      end
    join
    rst_n <= 1'b0;
    in_valid <= 1'b0;
    @(negedge clk);
    if (in_ready) fail("input ready in the first cycle of reset");
    if (out_valid) fail("output valid in the first cycle of reset");
    @(posedge clk);
    repeat (3) begin
      @(posedge clk);
      if (in_ready) fail("input ready during reset");
      if (out_valid) fail("output valid during reset");
    end
    abort_drive = 1'b0;
    for (int session = 0; session < SESSIONS; session++) begin
      model_seq[session] = 1;
      sent_expected[session] = {};
      session_beats[session] = {};
      session_beat_bounds[session] = {};
      expected_stream[session] = {};
      expected_bounds[session] = {};
      actual_stream[session] = {};
      actual_bounds[session] = {};
    end

    add_message(2, build_message(120, "77"), 1'b1);
    add_message(3, build_message(500, "8"), 1'b1);
    build_schedule(2);
    rst_n <= 1'b1;
    in_valid <= 1'b1;
    in_beat <= schedule[0];
    in_next_session <= schedule[1].desc.session;
    cmd_valid <= 1'b1;
    cmd <= '0;
    cmd.op <= CMD_OUT_SEQ_READ;
    cmd.index <= CMD_INDEX_W'(4);
    cmd.data[0] <= OUT;
    @(posedge clk);
    cmd_valid <= 1'b0;
    if (!in_ready) fail("first beat after reset not taken");
    void'(schedule.pop_front());
    accepted_beats = 0;
    stall_cycles   = 0;
    fork
      drive_schedule(0);
      begin
        int waited;
        for (waited = 0; waited < 100; waited++) begin
          @(posedge clk);
          if (rsp_valid[0]) break;
        end
        if ((waited == 100) || (rsp[0].status != CST_OK) || (rsp[0].data[63:32] != 1)) begin
          fail("counter read in the first cycle after reset not answered with 1");
        end
      end
    join
    wait_drained();
    ready_percent = 100;
    check_streams();
    check_counter(2, OUT, 2);
    check_counter(3, OUT, 2);
    // A counter that moved as reset ended shows on a session left idle
    for (int session = 0; session < SESSIONS; session++) begin
      if (session != 2 && session != 3) check_counter(session, OUT, 1);
    end
    finish_test("reset", errors_before);
  endtask

  initial begin
    in_valid = 1'b0;
    in_beat = '0;
    in_next_session = '0;
    cmd_valid = 1'b0;
    cmd = '0;
    out_ready = 1'b1;
    rst_n = 1'b0;
    reset_dut();
    repeat (2) @(posedge clk);

    test_passthrough();
    test_counters();
    test_digit_edges();
    test_write_mid_message();
    test_seq_before_checksum();
    test_split_checksum();
    test_removed_tail();
    test_forwarding();
    test_random("random_whole_messages", 150, 0, 100, 5);
    test_random("random_beat_interleave", 150, 1, 70, 10);
    test_random("random_quanta", 300, 4, 50, 5);
    test_random("random_slow_output", 120, 4, 15, 0);
    test_throughput();
    test_reset();
    test_random("random_after_reset", 150, 3, 80, 5);

    begin
      int errors_before = errors;
      $display("map writes checked %0d, messages with 45 translated %0d (%0d of them before 34)",
               sent_checked, translated_count, ref_before_seq);
      $display("map writes of orders %0d", sent_orders);
      if (sent_checked == 0) fail("no map write was checked");
      if (!OUT && (sent_orders == 0)) fail("no map write of an order");
      if (OUT && ((translated_count == 0) || (ref_before_seq == 0))) begin
        fail("client out translated no 45, or none ahead of 34");
      end
      finish_test("map_writes_and_45", errors_before);
    end
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
