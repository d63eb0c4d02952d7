// Unit testbench of the framer and field decoder, both directions

// The model and generator mix byte and integer arithmetic on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module tb_front #(
    parameter int SESSIONS = 8
);
  import alb_ptr_pkg::*;

  `include "front_model.svh"
  `include "front_gen.svh"

  localparam int DIRS = 2;

  // Beat schedule of one input, with flush commands in between
  typedef struct {
    int session;
    logic [63:0] data;
    logic [7:0] keep;
    bit last;
    bit bad;
    bit flush;
  } beat_s;

  typedef struct {
    framed_beat_t beat;
    longint cycle;
  } framed_exp_s;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT signals
  // Each driver writes its own array elements; packed vectors shared by two
  // processes lose non-blocking writes in one of the simulators
  logic enable;
  logic space_ok[DIRS];
  logic tvalid[DIRS];
  logic [DIRS-1:0] tready;
  logic [63:0] tdata[DIRS];
  logic [7:0] tkeep[DIRS];
  logic tlast[DIRS];
  logic [5:0] tuser[DIRS];
  logic flush_valid[DIRS];
  logic [5:0] flush_session[DIRS];
  logic [DIRS-1:0] framed_valid;
  framed_beat_t [DIRS-1:0] framed;
  logic [DIRS-1:0][COUNTERS-1:0] framer_cnt;
  logic [DIRS-1:0] num_valid;
  num_beat_t [DIRS-1:0] num;
  logic [DIRS-1:0] hold_valid;
  hold_beat_t [DIRS-1:0] hold;
  logic [DIRS-1:0] op_valid;
  op_t [DIRS-1:0] op;
  ref_op_t [DIRS-1:0] ref_op;
  logic [DIRS-1:0][3:0] discard;
  logic [DIRS-1:0][COUNTERS-1:0] decoder_cnt;

  for (genvar d = 0; d < DIRS; d++) begin : g_dut
    alb_framer #(
        .SESSIONS(SESSIONS),
        .DIR     (d)
    ) u_framer (
        .i_clk          (clk),
        .i_rst_n        (rst_n),
        .i_enable       (enable),
        .i_space_ok     (space_ok[d]),
        .s_tvalid       (tvalid[d]),
        .s_tready       (tready[d]),
        .s_tdata        (tdata[d]),
        .s_tkeep        (tkeep[d]),
        .s_tlast        (tlast[d]),
        .s_tuser        (tuser[d]),
        .i_flush_valid  (flush_valid[d]),
        .i_flush_session(flush_session[d]),
        .o_beat_valid   (framed_valid[d]),
        .o_beat         (framed[d]),
        .o_cnt_inc      (framer_cnt[d])
    );

    alb_field_decoder #(
        .SESSIONS(SESSIONS),
        .DIR     (d)
    ) u_decoder (
        .i_clk          (clk),
        .i_rst_n        (rst_n),
        .i_beat_valid   (framed_valid[d]),
        .i_beat         (framed[d]),
        .i_flush_valid  (flush_valid[d]),
        .i_flush_session(flush_session[d]),
        .o_num_valid    (num_valid[d]),
        .o_num          (num[d]),
        .o_hold_valid   (hold_valid[d]),
        .o_hold         (hold[d]),
        .o_op_valid     (op_valid[d]),
        .o_op           (op[d]),
        .o_ref          (ref_op[d]),
        .o_discard_bytes(discard[d]),
        .o_cnt_inc      (decoder_cnt[d])
    );
  end

  // Testbench state
  int passed = 0;
  int failed = 0;
  front_model models[DIRS];
  fix_gen gens[DIRS];
  beat_s sched[DIRS][$];
  bytes_t streams[DIRS][MAX_SESSIONS_TB];
  bit space_random = 0;

  framed_exp_s framed_exp[DIRS][$];
  longint framed_cycles[DIRS][$];
  logic [7:0] framed_keeps[DIRS][$];
  bit cut_before[DIRS][$];
  bit tb_in_value[DIRS][MAX_SESSIONS_TB];
  bit tb_seg_first[DIRS];
  int bad_sent[DIRS];
  int bad_counted[DIRS];
  int garbled_counted[DIRS];
  longint discard_counted[DIRS];
  int framer_latency_min = 1000;
  int framer_latency_max = -1;
  int decoder_latency_min = 1000;
  int decoder_latency_max = -1;
  int clean_seen[DIRS];
  int reset_count;
  int cover_soh_first;
  int cover_two_ends;
  int cover_two_lanes;
  int cover_end_and_start;
  int cover_eight_split;
  int cover_eight_first;
  int ops_seen[DIRS];
  // Refusals whose 45 the map may look up
  int refs_ok;
  int refs_bad;
  int orders_marked;

  // Message reassembly from the hold stream
  bit open[DIRS][MAX_SESSIONS_TB];
  byte unsigned cur[DIRS][MAX_SESSIONS_TB][$];
  bit num_open[DIRS][MAX_SESSIONS_TB];
  int num_field[DIRS][MAX_SESSIONS_TB];
  byte unsigned num_text[DIRS][MAX_SESSIONS_TB][$];
  int num_list[DIRS][MAX_SESSIONS_TB][$];

  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $error("%s", what);
    end
  endfunction

  // Expected byte classes, from the SOH and '=' rules
  function automatic framed_beat_t expect_framed(int d, beat_s b);
    framed_beat_t f;
    bit state;
    f = '0;
    f.session = 6'(b.session);
    f.data = b.data;
    f.keep = b.keep;
    f.seg_first = tb_seg_first[d];
    f.seg_last = b.last;
    state = tb_in_value[d][b.session];
    for (int i = 0; i < 8; i++) begin
      byte unsigned c;
      if (!b.keep[i]) continue;
      c = b.data[8*i+:8];
      if (c == SOH) begin
        f.soh[i] = 1'b1;
        state = 0;
      end else if (state) begin
        f.value[i] = 1'b1;
      end else if (c == "=") begin
        f.equals[i] = 1'b1;
        state = 1;
      end else begin
        f.tag[i] = 1'b1;
      end
    end
    tb_in_value[d][b.session] = state;
    tb_seg_first[d] = b.last;
    return f;
  endfunction

  function automatic void on_accept(int d, beat_s b);
    byte unsigned bytes[$];
    framed_exp_s  e;
    if (b.bad) begin
      bad_sent[d]++;
      return;
    end
    e.beat  = expect_framed(d, b);
    e.cycle = cycle;
    framed_exp[d].push_back(e);
    for (int i = 0; i < 8; i++) if (b.keep[i]) bytes.push_back(b.data[8*i+:8]);
    models[d].process_beat(b.session, bytes);
    cut_before[d].push_back(models[d].cut_before);
  endfunction

  // Schedule building
  function automatic void add_segment(int d, int s, bytes_t q);
    beat_s b;
    int i;
    i = 0;
    while (i < q.size()) begin
      b = '{session: s, data: '0, keep: '0, last: 0, bad: 0, flush: 0};
      for (int k = 0; k < 8 && i < q.size(); k++) begin
        b.data[8*k+:8] = q[i++];
        b.keep[k] = 1'b1;
      end
      b.last = (i >= q.size());
      sched[d].push_back(b);
    end
  endfunction

  function automatic void add_bad_beat(int d);
    beat_s b;
    b = '{
        session: $urandom % SESSIONS,
        data: {$urandom, $urandom},
        keep: 8'hff,
        last: 1,
        bad: 1,
        flush: 0
    };
    // With all 64 sessions in use no session ID is out of range
    case ((SESSIONS < 64) ? $urandom % 4 : 1 + $urandom % 3)
      0: b.session = SESSIONS + $urandom % (64 - SESSIONS);
      1: b.keep = 8'h00;
      2: b.keep = 8'h05 << ($urandom % 3);
      default: begin
        b.keep = 8'h0f;
        b.last = 0;
      end
    endcase
    sched[d].push_back(b);
  endfunction

  function automatic bytes_t take(int d, int s, int count);
    bytes_t q;
    for (int i = 0; i < count && streams[d][s].size() > 0; i++)
    q.push_back(streams[d][s].pop_front());
    return q;
  endfunction

  // Cut every session's stream into segments, interleaving sessions at random
  function automatic void segment_streams(int d, int max_bytes, int bad_rate);
    int live [$];
    int s;
    int prev;
    prev = -1;
    forever begin
      live.delete();
      for (int k = 0; k < SESSIONS; k++) if (streams[d][k].size() > 0) live.push_back(k);
      if (live.size() == 0) break;
      s = live[$urandom%live.size()];
      // Often come back to the previous session after one short segment
      if (prev >= 0 && streams[d][prev].size() > 0 && $urandom % 3 == 0) s = prev;
      prev = s;
      add_segment(d, s, take(d, s, 1 + $urandom % max_bytes));
      if (bad_rate > 0 && $urandom % bad_rate == 0) add_bad_beat(d);
    end
  endfunction

  // Output checking
  function automatic void compare_op(int d, expected_msg e, op_t o);
    bit [167:0] key;
    bit ok;
    ok = (o.dir == dir_e'(d)) && (o.session == 6'(e.session)) && (int'(o.msg_type) == e.msg_type) &&
        !o.garbled && (o.malformed == e.malformed) && (o.poss_dup == e.poss_dup) &&
        (o.gap_fill == e.gap_fill) && (o.side == e.side) && (o.ord_type == e.ord_type) &&
        (o.exec_type == e.exec_type) && (o.ord_status == e.ord_status) &&
        (o.cxl_rej_to == e.cxl_rej_to) && (o.msg_type_str == e.msg_type_str) &&
        (o.cl_ord_id == e.cl_ord_id) && (o.orig_cl_ord_id == e.orig_cl_ord_id) &&
        (o.symbol == e.symbol) && (o.account == e.account);
    check(ok, $sformatf(
          "dir %0d session %0d: op fields differ (type %0d/%0d malformed %0d/%0d side %h/%h)",
          d,
          e.session,
          o.msg_type,
          e.msg_type,
          o.malformed,
          e.malformed,
          o.side,
          e.side
          ));
    for (int w = 0; w < 2; w++) begin
      key = {2'b00, 6'(e.session), e.cl_ord_id};
      ok  = (o.cl_ord_id_hash[w] == tb_h3(0, w, key));
      key = {2'b00, 6'(e.session), e.orig_cl_ord_id};
      ok  = ok && (o.orig_cl_ord_id_hash[w] == tb_h3(0, w, key));
      ok  = ok && (o.symbol_hash[w] == tb_h3(1, w, {40'h0, e.symbol}));
      ok  = ok && (o.account_hash[w] == tb_h3(2, w, {40'h0, e.account}));
      check(ok, $sformatf("dir %0d session %0d: hash of way %0d differs", d, e.session, w));
    end
  endfunction

  function automatic void close_message(int d, int s, hold_beat_t h, num_beat_t n, bit op_here,
                                        op_t o);
    expected_msg e;
    if (h.msg_garbled) begin
      check(!op_here, $sformatf("dir %0d session %0d: op for a garbled message", d, s));
      check(!h.marks.order && (h.marks.cl_ord_id == '0), $sformatf(
            "dir %0d session %0d: garbled message marked as an order", d, s));
      check(n.msg_drop, $sformatf("dir %0d session %0d: garbled without msg_drop", d, s));
      return;
    end
    clean_seen[d]++;
    if (models[d].clean[s].size() == 0) begin
      check(0, $sformatf(
            "dir %0d session %0d: clean message of %0d bytes that the model does not have",
            d,
            s,
            cur[d][s].size()
            ));
      return;
    end
    e = models[d].clean[s].pop_front();
    check(cur[d][s] == e.text, $sformatf("dir %0d session %0d: stored bytes differ", d, s));
    check(
        (h.marks.body_length == 11'(e.body_length)) &&
          (h.marks.body_length_offset == 10'(e.body_length_offset)) &&
          (h.marks.body_length_len == 6'(e.body_length_len)) &&
          (h.marks.seq_offset == 10'(e.seq_offset)) && (h.marks.seq_len == 6'(e.seq_len)) &&
          (h.marks.checksum_offset == 10'(e.checksum_offset)) &&
          (h.marks.msg_len == 11'(e.msg_len)),
        $sformatf(
        "dir %0d session %0d: edit marks differ (len %0d/%0d, 9 at %0d/%0d, 34 at %0d/%0d, 10 at %0d/%0d)",
        d,
        s,
        h.marks.msg_len,
        e.msg_len,
        h.marks.body_length_offset,
        e.body_length_offset,
        h.marks.seq_offset,
        e.seq_offset,
        h.marks.checksum_offset,
        e.checksum_offset
        ));
    check(!n.msg_drop, $sformatf("dir %0d session %0d: clean message dropped by lanes", d, s));
    check(num_list[d][s] == e.numbers, $sformatf(
          "dir %0d session %0d: numeric fields differ (%0d against %0d entries)",
          d,
          s,
          num_list[d][s].size(),
          e.numbers.size()
          ));
    check(op_here, $sformatf("dir %0d session %0d: no op for a clean message", d, s));
    if (op_here) begin
      ops_seen[d]++;
      compare_op(d, e, o);
      compare_ref(d, e, h.marks, ref_op[d]);
      compare_order(d, e, h.marks, o);
    end
  endfunction

  // Fields for the RefSeqNum map: marks of the message end and the record
  // beside the op
  function automatic void compare_ref(int d, expected_msg e, edit_marks_t m, ref_op_t r);
    check(m.from_client && (r.session == 6'(e.session)), $sformatf(
          "dir %0d session %0d: origin %0d, map record of session %0d",
          d,
          e.session,
          m.from_client,
          r.session
          ));
    check(m.seq_text == e.seq_text, $sformatf(
          "dir %0d session %0d: 34 digits %h, expected %h", d, e.session, m.seq_text, e.seq_text));
    check(
        (m.refusal == e.refusal) && (m.ref_offset == 10'(e.ref_offset)) &&
          (m.ref_len == 6'(e.ref_len)) && !m.ref_found,
        $sformatf(
        "dir %0d session %0d: 45 marks refusal %0d at %0d len %0d, expected %0d at %0d len %0d",
        d,
        e.session,
        m.refusal,
        m.ref_offset,
        m.ref_len,
        e.refusal,
        e.ref_offset,
        e.ref_len
        ));
    check((r.ref_ok == e.ref_ok) && (!e.ref_ok || (r.ref_text == e.ref_text)), $sformatf(
          "dir %0d session %0d: 45 ok %0d value %h, expected ok %0d value %h",
          d,
          e.session,
          r.ref_ok,
          r.ref_text,
          e.ref_ok,
          e.ref_text
          ));
    if (e.refusal && e.ref_ok) refs_ok++;
    if (e.refusal && !e.ref_ok && (e.ref_len != 0)) refs_bad++;
  endfunction

  // A client D or G names itself for the map entry of exchange out, and a
  // refusal that the map looks up waits for its record
  function automatic void compare_order(int d, expected_msg e, edit_marks_t m, op_t o);
    bit order;
    order = (d == 0) && ((e.msg_type == 1) || (e.msg_type == 2));
    check((m.order == order) && (m.cl_ord_id == (order ? e.cl_ord_id : '0)), $sformatf(
          "dir %0d session %0d: order marks %0d %h, expected %0d %h",
          d,
          e.session,
          m.order,
          m.cl_ord_id,
          order,
          order ? e.cl_ord_id : '0
          ));
    check(o.ref_wait == e.ref_ok, $sformatf(
          "dir %0d session %0d: op waits for a map record %0d, expected %0d",
          d,
          e.session,
          o.ref_wait,
          e.ref_ok
          ));
    if (order) orders_marked++;
  endfunction

  function automatic void on_lanes(int d, int s, num_beat_t n);
    for (int l = 0; l < 2; l++) begin
      num_lane_t lane;
      lane = n.lane[l];
      if (!(lane.start || lane.finish || lane.bytes != 0)) continue;
      if (lane.start) begin
        num_open[d][s]  = 1;
        num_field[d][s] = int'(lane.field);
        num_text[d][s].delete();
      end else begin
        check(num_open[d][s] && num_field[d][s] == int'(lane.field), $sformatf(
              "dir %0d session %0d: numeric piece continues nothing", d, s));
      end
      for (int i = 0; i < 8; i++) if (lane.bytes[i]) num_text[d][s].push_back(n.data[8*i+:8]);
      if (lane.finish) begin
        num_list[d][s].push_back(int'(lane.field));
        num_list[d][s].push_back(num_text[d][s].size());
        foreach (num_text[d][s][k]) num_list[d][s].push_back(num_text[d][s][k]);
        num_open[d][s] = 0;
      end
    end
  endfunction

  function automatic void on_decoder(int d);
    hold_beat_t h;
    num_beat_t n;
    logic [7:0] keep;
    bit cut;
    longint framed_cycle;
    int s;
    byte unsigned fresh[$];
    int latency;
    h = hold[d];
    n = num[d];
    s = h.session;
    if (framed_keeps[d].size() == 0) begin
      check(0, $sformatf("dir %0d: decoder beat without a framed beat", d));
      return;
    end
    keep = framed_keeps[d].pop_front();
    cut = cut_before[d].pop_front();
    framed_cycle = framed_cycles[d].pop_front();
    latency = int'(cycle - framed_cycle);
    if (latency < decoder_latency_min) decoder_latency_min = latency;
    if (latency > decoder_latency_max) decoder_latency_max = latency;
    check((h.store & ~keep) == 0, $sformatf("dir %0d: stored byte outside tkeep", d));
    check(n.session == h.session && n.data == h.data, $sformatf(
          "dir %0d: hold and numeric beats differ", d));

    on_lanes(d, s, n);
    if (open[d][s] && keep[0] && h.data[7:0] == SOH) cover_soh_first++;
    if (open[d][s] && !h.msg_end) begin
      int sohs;
      sohs = 0;
      for (int i = 0; i < 8; i++) if (keep[i] && h.data[8*i+:8] == SOH) sohs++;
      if (sohs == 2) cover_two_ends++;
    end
    if (n.lane[1].start || n.lane[1].finish || n.lane[1].bytes != 0) cover_two_lanes++;
    if (h.msg_end && h.msg_start) cover_end_and_start++;
    check(!h.start_tag8 || (h.msg_start && h.msg_end), $sformatf(
          "dir %0d session %0d: carried 8= without a message end and start", d, s));

    // Bytes of the message in progress, then of a new one
    for (int i = 0; i < 8; i++) begin
      bit old_byte;
      bit new_byte;
      if (!keep[i]) continue;
      old_byte = open[d][s] && !cut && (!h.msg_end || i <= h.end_byte);
      new_byte = h.msg_start && i >= h.start_byte;
      check(h.store[i] == (old_byte || new_byte), $sformatf(
            "dir %0d session %0d: store bit %0d is %0d", d, s, i, h.store[i]));
      if (old_byte) cur[d][s].push_back(h.data[8*i+:8]);
      if (new_byte) fresh.push_back(h.data[8*i+:8]);
    end
    // A restart at a tag-8 field inside a message takes the "8=" that the
    // ending message stored
    if (h.msg_start && h.start_tag8) begin
      int size;
      size = cur[d][s].size();
      check(size >= 2 && cur[d][s][size-2] == "8" && cur[d][s][size-1] == "=", $sformatf(
            "dir %0d session %0d: carried 8= not at the end of the ending message", d, s));
      fresh.push_front("=");
      fresh.push_front("8");
      if (h.start_byte == 3'd1) cover_eight_split++;
      if (h.start_byte == 3'd2) cover_eight_first++;
    end
    if (h.msg_end) begin
      check(open[d][s], $sformatf("dir %0d session %0d: end without a message", d, s));
      close_message(d, s, h, n, op_valid[d], op[d]);
      open[d][s] = 0;
      cur[d][s].delete();
      num_list[d][s].delete();
      num_open[d][s] = 0;
    end else begin
      check(!op_valid[d], $sformatf("dir %0d session %0d: op without a message end", d, s));
    end
    if (h.msg_start) begin
      check(!open[d][s], $sformatf("dir %0d session %0d: start inside a message", d, s));
      open[d][s] = 1;
      cur[d][s]  = fresh;
      num_list[d][s].delete();
      num_open[d][s] = 0;
    end
  endfunction

  for (genvar d = 0; d < DIRS; d++) begin : g_monitor
    always @(posedge clk) begin
      if (rst_n) begin
        if (framed_valid[d]) begin
          framed_exp_s e;
          int latency;
          if (framed_exp[d].size() == 0) begin
            check(0, $sformatf("dir %0d: framed beat that was never sent", d));
          end else begin
            e = framed_exp[d].pop_front();
            check(framed[d] == e.beat, $sformatf(
                  "dir %0d: framed beat differs: got %p expected %p", d, framed[d], e.beat));
            latency = int'(cycle - e.cycle);
            if (latency < framer_latency_min) framer_latency_min = latency;
            if (latency > framer_latency_max) framer_latency_max = latency;
            framed_keeps[d].push_back(framed[d].keep);
            framed_cycles[d].push_back(cycle);
          end
        end
        if (hold_valid[d]) on_decoder(d);
        else check(!op_valid[d], $sformatf("dir %0d: op without a hold beat", d));
        if (flush_valid[d]) begin
          int s;
          s = flush_session[d];
          open[d][s] = 0;
          cur[d][s].delete();
          num_open[d][s] = 0;
          num_list[d][s].delete();
        end
        if (framer_cnt[d][d?CNT_X_BAD_BEATS : CNT_C_BAD_BEATS]) bad_counted[d]++;
        if (decoder_cnt[d][d?CNT_X_GARBLED : CNT_C_GARBLED]) garbled_counted[d]++;
        discard_counted[d] += discard[d];
        check(discard[d] <= 4'd8, $sformatf(
              "dir %0d: %0d discarded bytes in one cycle", d, discard[d]));
        check(
            (framer_cnt[d] & ~(64'd1 << (d ? CNT_X_BAD_BEATS : CNT_C_BAD_BEATS))) == 0 &&
              (decoder_cnt[d] & ~(64'd1 << (d ? CNT_X_GARBLED : CNT_C_GARBLED))) == 0,
            $sformatf("dir %0d: a counter outside the unit's own was pulsed", d));
      end
    end
  end

  // Backpressure from the hold writer and issue queue
  for (genvar d = 0; d < DIRS; d++) begin : g_space
    always @(posedge clk) space_ok[d] <= !space_random || ($urandom % 8 != 0);
  end

  task automatic drive(int d);
    beat_s b;
    while (sched[d].size() > 0) begin
      b = sched[d].pop_front();
      if (b.flush) begin
        repeat (12) @(posedge clk);
        flush_valid[d]   <= 1'b1;
        flush_session[d] <= 6'(b.session);
        @(posedge clk);
        flush_valid[d] <= 1'b0;
        models[d].flush(b.session);
        tb_in_value[d][b.session] = 0;
        continue;
      end
      if (space_random && $urandom % 4 == 0) repeat ($urandom % 3) @(posedge clk);
      tvalid[d] <= 1'b1;
      tdata[d]  <= b.data;
      tkeep[d]  <= b.keep;
      tlast[d]  <= b.last;
      tuser[d]  <= 6'(b.session);
      forever begin
        @(posedge clk);
        if (tready[d]) break;
      end
      on_accept(d, b);
      tvalid[d] <= 1'b0;
    end
  endtask

  task automatic run_both();
    fork
      drive(0);
      drive(1);
    join
    repeat (20) @(posedge clk);
    // Discarded bytes may still be draining at eight a cycle
    while (discard != '0) @(posedge clk);
  endtask

  // Final counts of one phase
  task automatic check_totals(string phase);
    for (int d = 0; d < DIRS; d++) begin
      check(bad_counted[d] == bad_sent[d], $sformatf(
            "%s dir %0d: %0d bad beats counted, %0d sent", phase, d, bad_counted[d], bad_sent[d]));
      check(garbled_counted[d] == models[d].garbled_count, $sformatf(
            "%s dir %0d: %0d garbled counted, model %0d",
            phase,
            d,
            garbled_counted[d],
            models[d].garbled_count
            ));
      check(discard_counted[d] == models[d].discard_count, $sformatf(
            "%s dir %0d: %0d bytes discarded, model %0d",
            phase,
            d,
            discard_counted[d],
            models[d].discard_count
            ));
      for (int s = 0; s < SESSIONS; s++) begin
        check(models[d].clean[s].size() == 0, $sformatf(
              "%s dir %0d session %0d: %0d clean messages never came out",
              phase,
              d,
              s,
              models[d].clean[s].size()
              ));
      end
      check(framed_exp[d].size() == 0, $sformatf("%s dir %0d: framed beats missing", phase, d));
    end
    $display("%s: clean %0d/%0d ops %0d/%0d garbled %0d/%0d discarded %0d/%0d bad beats %0d/%0d",
             phase, clean_seen[0], clean_seen[1], ops_seen[0], ops_seen[1], garbled_counted[0],
             garbled_counted[1], discard_counted[0], discard_counted[1], bad_counted[0],
             bad_counted[1]);
  endtask

  // Forget everything sent before a reset; the unit drops it all
  function automatic void restart_expectations();
    for (int d = 0; d < DIRS; d++) begin
      front_model old;
      old = models[d];
      models[d] = new(d);
      models[d].restarts = old.restarts;
      models[d].edge_restarts = old.edge_restarts;
      models[d].crowded_ends = old.crowded_ends;
      models[d].limit_ends = old.limit_ends;
      models[d].limit_eights = old.limit_eights;
      models[d].limit_waits = old.limit_waits;
      models[d].spanning_aborts = old.spanning_aborts;
      framed_exp[d].delete();
      framed_keeps[d].delete();
      cut_before[d].delete();
      framed_cycles[d].delete();
      tb_seg_first[d] = 1;
      bad_sent[d] = 0;
      bad_counted[d] = 0;
      garbled_counted[d] = 0;
      discard_counted[d] = 0;
      for (int s = 0; s < MAX_SESSIONS_TB; s++) begin
        tb_in_value[d][s] = 0;
        open[d][s] = 0;
        cur[d][s].delete();
        num_open[d][s] = 0;
        num_list[d][s].delete();
      end
    end
  endfunction

  // Reset in the middle of traffic; the drivers go on, and the first beat
  // after reset is offered in the first cycle out of it
  task automatic phase_reset();
    for (int d = 0; d < DIRS; d++) begin
      for (int s = 0; s < SESSIONS; s++) begin
        for (int m = 0; m < 6; m++) streams[d][s] = {streams[d][s], gens[d].message(DMG_NONE)};
      end
      segment_streams(d, 40, 30);
    end
    fork
      run_both();
      begin
        repeat (150 + $urandom % 100) @(posedge clk);
        // The enable is a register and falls a cycle after the reset
        rst_n <= 1'b0;
        @(negedge clk);
        check(tready == '0, "tready high in the first cycle of reset");
        @(posedge clk);
        enable <= 1'b0;
        repeat (2) @(posedge clk);
        check(tready == '0, "tready high in reset");
        // No beat is accepted at this edge, because tready was low before it
        rst_n  <= 1'b1;
        enable <= 1'b1;
        restart_expectations();
        reset_count++;
      end
    join
    check_totals("reset in traffic");
  endtask

  // Message of an exact length, padded with a text field
  function automatic bytes_t sized_message(int d, int target);
    bytes_t q;
    int seq;
    seq = gens[d].seq;
    for (int t = target - 80; t < target; t++) begin
      gens[d].seq = seq;
      q = gens[d].long_message(t);
      if (q.size() == target) return q;
    end
    $fatal(1, "no message of %0d bytes", target);
    return q;
  endfunction

  // Phases
  task automatic phase_basic();
    for (int d = 0; d < DIRS; d++) begin
      for (int s = 0; s < SESSIONS; s++) begin
        add_segment(d, s, gens[d].message(DMG_NONE));
      end
    end
    run_both();
    check_totals("basic");
  endtask

  // Session A split at every offset of one message, with a segment of B
  // between the two halves
  task automatic phase_split();
    for (int d = 0; d < DIRS; d++) begin
      bytes_t b_stream;
      for (int m = 0; m < 200; m++) b_stream = {b_stream, gens[d].message(DMG_NONE)};
      for (int k = 1; k < 140; k++) begin
        bytes_t msg;
        bytes_t first;
        bytes_t second;
        bytes_t other;
        msg = gens[d].message(DMG_NONE);
        if (k >= msg.size()) continue;
        for (int i = 0; i < msg.size(); i++) begin
          if (i < k) first.push_back(msg[i]);
          else second.push_back(msg[i]);
        end
        for (int i = 0; i < 8 * (1 + k % 4) && b_stream.size() > 0; i++) begin
          other.push_back(b_stream.pop_front());
        end
        add_segment(d, 1, first);
        add_segment(d, 2, other);
        add_segment(d, 1, second);
      end
      // Let session 2 finish its message
      add_segment(d, 2, b_stream);
    end
    run_both();
    check_totals("split");
  endtask

  task automatic phase_random(int messages, int max_segment);
    for (int d = 0; d < DIRS; d++) begin
      for (int s = 0; s < SESSIONS; s++) begin
        for (int m = 0; m < messages; m++) begin
          int roll;
          roll = $urandom % 100;
          if (roll < 10) streams[d][s] = {streams[d][s], gens[d].garbage()};
          if (roll >= 10 && roll < 40) begin
            streams[d][s] = {
              streams[d][s], gens[d].message(damage_e'(1 + $urandom % (DMG_COUNT - 1)))
            };
          end else if (roll >= 40 && roll < 45) begin
            bytes_t cut;
            cut = gens[d].message(DMG_NONE);
            cut = cut[0:1+$urandom%(cut.size()-3)];
            streams[d][s] = {streams[d][s], cut};
          end else begin
            streams[d][s] = {streams[d][s], gens[d].message(DMG_NONE)};
          end
        end
      end
      segment_streams(d, max_segment, 40);
    end
    run_both();
    check_totals($sformatf("random segments up to %0d bytes", max_segment));
  endtask

  task automatic phase_long();
    for (int d = 0; d < DIRS; d++) begin
      add_segment(d, 3, sized_message(d, 1024));
      add_segment(d, 3, sized_message(d, 1025));
      add_segment(d, 3, gens[d].long_message(1500));
      add_segment(d, 3, gens[d].message(DMG_NONE));
      add_segment(d, 4, sized_message(d, 1022));
      // Beats with three or more SOH bytes, where the last one is not the
      // third, each followed by a message that starts at byte 0
      begin
        string crowded_beats[3] = '{"|||zqeD|", "|1|2|3|4", "||||||||"};
        foreach (crowded_beats[k]) begin
          bytes_t head;
          bytes_t beat;
          head = gens[d].message(DMG_NONE);
          head = head[0:29];
          for (int i = 0; i < 8; i++)
          beat.push_back((crowded_beats[k][i] == "|") ? SOH : crowded_beats[k][i]);
          add_segment(d, 4, head);
          add_segment(d, 4, beat);
          add_segment(d, 4, gens[d].message(DMG_NONE));
        end
      end
      // A run of SOH bytes inside a message puts three in one beat
      begin
        bytes_t crowded;
        crowded = gens[d].message(DMG_NONE);
        crowded = crowded[0:29];
        for (int i = 0; i < 9; i++) crowded.push_back(SOH);
        add_segment(d, 4, {crowded, gens[d].message(DMG_NONE)});
      end
    end
    run_both();
    check_totals("long messages");
  endtask

  // A message cut at a field boundary and followed at once by a new one, at
  // every alignment of the new '8' in its beat
  task automatic phase_restart();
    for (int d = 0; d < DIRS; d++) begin
      for (int k = 0; k < 32; k++) begin
        bytes_t cut;
        bytes_t msg;
        int ends[$];
        int stop;
        msg = gens[d].message(DMG_NONE);
        foreach (msg[i]) if (msg[i] == SOH && i > 20) ends.push_back(i);
        stop = ends[$urandom%(ends.size()-1)];
        for (int i = 0; i < k % 8; i++) cut.push_back("x");
        cut.push_back(SOH);
        for (int i = 0; i <= stop; i++) cut.push_back(msg[i]);
        streams[d][7] = {streams[d][7], cut, gens[d].message(DMG_NONE)};
      end
      while (streams[d][7].size() > 0) add_segment(d, 7, take(d, 7, (k_split(d))));
    end
    run_both();
    check_totals("restart");
  endtask

  // A message cut before a tag-8 field whose '8' opens a beat or closes the
  // segment before the '=', on four sessions at once, so that segments of
  // other sessions come between the '8' and the '='. Some of the new fields
  // fail the start text, in the beat of the '=' or in a later one.
  task automatic phase_inner_eight();
    int lengths[MAX_SESSIONS_TB][$];
    for (int d = 0; d < DIRS; d++) begin
      int live[$];
      for (int s = 0; s < 4; s++) begin
        for (int k = 0; k < 24; k++) begin
          bytes_t msg;
          bytes_t next;
          int ends[$];
          int stop;
          int head_left;
          int tail_left;
          msg = gens[d].message(DMG_NONE);
          ends.delete();
          foreach (msg[i]) if (msg[i] == SOH && i > 20) ends.push_back(i);
          stop = ends[$urandom%(ends.size()-1)];
          case ($urandom % 6)
            0: put_text(next, "8=FIX.4.2");
            1: put_text(next, "8=FIX");
            2: put_text(next, "8=X");
            default: next = gens[d].message(DMG_NONE);
          endcase
          if (next[next.size()-1] != SOH) begin
            next.push_back(SOH);
            next = {next, gens[d].message(DMG_NONE)};
          end

          // Head of the cut message in a few segments, the last of which
          // ends at the field boundary or just after the new '8'
          head_left = stop + 1 + (k % 2);
          while (head_left > 0) begin
            int n;
            n = 1 + $urandom % 40;
            if (n > head_left) n = head_left;
            lengths[s].push_back(n);
            head_left -= n;
          end
          for (int i = 0; i <= stop; i++) streams[d][s].push_back(msg[i]);
          tail_left = next.size() - (k % 2);
          while (tail_left > 0) begin
            int n;
            n = k_split(d);
            if (n > tail_left) n = tail_left;
            lengths[s].push_back(n);
            tail_left -= n;
          end
          foreach (next[i]) streams[d][s].push_back(next[i]);
        end
      end

      // Interleave the sessions' segments
      forever begin
        int s;
        live.delete();
        for (int k = 0; k < 4; k++) if (lengths[k].size() > 0) live.push_back(k);
        if (live.size() == 0) break;
        s = live[$urandom%live.size()];
        add_segment(d, s, take(d, s, lengths[s].pop_front()));
      end
    end
    run_both();
    check_totals("tag 8 inside a message");
  endtask

  // An unfinished message of 1,024 bytes followed by a new field, so that
  // the field's '8' is the byte past the limit, at every alignment in its
  // beat. The field is a tag-8 field that starts a message or fails the start
  // text, or only begins with an '8'. Every other message is one byte shorter,
  // which makes the '=' of the tag-8 field the byte past the limit instead.
  // Segments end anywhere, or just after the '8'.
  task automatic phase_limit_eight();
    for (int d = 0; d < DIRS; d++) begin
      for (int k = 0; k < 96; k++) begin
        bytes_t open;
        bytes_t next;
        bytes_t q;
        int eight_at;
        open = sized_message(d, 1031 - (k / 48));
        open = open[0:open.size()-8];
        case (k % 4)
          2: put_text(next, "8=FIX.4.2|");
          3: put_text(next, "80=1|");
          default: ;
        endcase
        foreach (next[i]) if (next[i] == "|") next[i] = SOH;
        next = {next, gens[d].message(DMG_NONE)};
        for (int i = 0; i < k % 8; i++) q.push_back("x");
        q.push_back(SOH);
        q = {q, open};
        eight_at = q.size();
        q = {q, next};
        case ((k / 8) % 3)
          0: add_segment(d, 6, q);
          1: begin
            streams[d][6] = q;
            while (streams[d][6].size() > 0) add_segment(d, 6, take(d, 6, k_split(d)));
          end
          default: begin
            add_segment(d, 6, q[0:eight_at]);
            add_segment(d, 6, q[eight_at+1:$]);
          end
        endcase
      end
    end
    run_both();
    check_totals("tag-8 field at the size limit");
    for (int d = 0; d < DIRS; d++) begin
      check(models[d].limit_eights > 0 && models[d].limit_waits > 0, $sformatf(
            "dir %0d: no tag-8 field met the size limit (%0d waits, %0d tag-8 fields)",
            d,
            models[d].limit_waits,
            models[d].limit_eights
            ));
    end
  endtask

  function automatic void put_text(ref bytes_t q, input string text);
    for (int i = 0; i < text.len(); i++) q.push_back(text[i]);
  endfunction

  function automatic int k_split(int d);
    return ($urandom % 2) ? 1 + $urandom % 12 : 64 + $urandom % 64;
  endfunction

  // Loose fields and near-miss start texts between messages, in segments of
  // 8 to 96 bytes
  task automatic phase_garbage();
    for (int d = 0; d < DIRS; d++) begin
      bytes_t junk;
      bytes_t stream;
      fix_gen::put(junk, "garbage|58=loose|=x|8=FIX.4.2|9=5|");
      foreach (junk[i]) if (junk[i] == "|") junk[i] = SOH;
      for (int m = 0; m < 24; m++) begin
        int repeats;
        repeats = 1 + $urandom % 3;
        for (int r = 0; r < repeats; r++) stream = {stream, junk};
        stream = {stream, gens[d].message(DMG_NONE)};
      end
      while (stream.size() > 0) begin
        bytes_t segment;
        int count;
        count = 8 + $urandom % 89;
        for (int k = 0; k < count && stream.size() > 0; k++) segment.push_back(stream.pop_front());
        add_segment(d, 3, segment);
      end
    end
    run_both();
    check_totals("garbage between messages");
  endtask

  // Every session holds nine bytes of a start text, and then all of them fail
  // in back-to-back beats, so far more than eight bytes a beat are released
  task automatic phase_backlog();
    for (int d = 0; d < DIRS; d++) begin
      bytes_t head;
      bytes_t tail;
      fix_gen::put(head, "8=FIX.4.4");
      fix_gen::put(tail, "XXXXXXXX");
      for (int s = 0; s < SESSIONS; s++) add_segment(d, s, head);
      for (int s = 0; s < SESSIONS; s++) add_segment(d, s, tail);
      for (int s = 0; s < SESSIONS; s++) begin
        add_segment(d, s, {SOH});
        add_segment(d, s, gens[d].message(DMG_NONE));
      end
    end
    run_both();
    check_totals("failed start texts in every session");
  endtask

  task automatic phase_flush();
    for (int d = 0; d < DIRS; d++) begin
      bytes_t msg;
      bytes_t head;
      bytes_t tail;
      beat_s  f;
      msg = gens[d].message(DMG_NONE);
      for (int i = 0; i < msg.size(); i++) begin
        if (i < 37) head.push_back(msg[i]);
        else tail.push_back(msg[i]);
      end
      add_segment(d, 5, head);
      add_segment(d, 6, gens[d].message(DMG_NONE));
      f = '{session: 5, data: '0, keep: '0, last: 0, bad: 0, flush: 1};
      sched[d].push_back(f);
      add_segment(d, 5, tail);
      add_segment(d, 5, gens[d].message(DMG_NONE));
    end
    run_both();
    check_totals("flush");
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    for (int d = 0; d < DIRS; d++) begin
      models[d] = new(d);
      gens[d] = new(d);
      tb_seg_first[d] = 1;
      bad_sent[d] = 0;
      bad_counted[d] = 0;
      garbled_counted[d] = 0;
      discard_counted[d] = 0;
      clean_seen[d] = 0;
      ops_seen[d] = 0;
    end
    refs_ok = 0;
    refs_bad = 0;
    orders_marked = 0;
    enable = 1'b0;
    for (int d = 0; d < DIRS; d++) begin
      tvalid[d] = 1'b0;
      tdata[d] = '0;
      tkeep[d] = '0;
      tlast[d] = 1'b0;
      tuser[d] = '0;
      flush_valid[d] = 1'b0;
      flush_session[d] = '0;
    end

    // Nothing is accepted in reset or before the enable
    repeat (5) @(posedge clk);
    check(tready == '0, "tready high while not enabled");
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    check(tready == '0, "tready high before the enable");
    enable <= 1'b1;
    repeat (2) @(posedge clk);

    phase_basic();
    phase_split();
    phase_long();
    phase_flush();
    phase_garbage();
    phase_backlog();
    phase_restart();
    phase_inner_eight();
    phase_limit_eight();
    phase_reset();
    space_random = 1;
    phase_random(40, 24);
    phase_random(40, 256);
    phase_random(20, 6);

    $display(
        "covered: SOH at byte 0 %0d, two field ends %0d, two numeric lanes %0d, end and start %0d",
        cover_soh_first, cover_two_ends, cover_two_lanes, cover_end_and_start);
    $display("covered: carried 8= with the '8' in an earlier beat %0d, at byte 0 %0d",
             cover_eight_split, cover_eight_first);
    check(
        cover_soh_first > 0 && cover_two_ends > 0 && cover_two_lanes > 0 &&
          cover_end_and_start > 0 && cover_eight_split > 0 && cover_eight_first > 0,
        "a beat-level corner case was never exercised");
    $display("covered: refusals with a usable 45 %0d, with an unusable 45 %0d", refs_ok, refs_bad);
    check(refs_ok > 0 && refs_bad > 0, "no refusal 45 of one kind or the other");
    $display("covered: client D or G marked as orders %0d", orders_marked);
    check(orders_marked > 0, "no client order marked");
    for (int d = 0; d < DIRS; d++) begin
      $display(
          "dir %0d model events: restarts %0d, restarts at a beat edge %0d, crowded %0d, limit %0d, spanning aborts %0d",
          d, models[d].restarts, models[d].edge_restarts, models[d].crowded_ends,
          models[d].limit_ends, models[d].spanning_aborts);
      check(
          models[d].restarts > 0 && models[d].edge_restarts > 0 && models[d].limit_ends > 0 &&
            models[d].crowded_ends > 0 && models[d].spanning_aborts > 0,
          $sformatf("dir %0d: a message-level corner case was never exercised", d));
    end
    $display("latency: framer %0d to %0d cycles, decoder %0d to %0d cycles", framer_latency_min,
             framer_latency_max, decoder_latency_min, decoder_latency_max);
    check(framer_latency_min == framer_latency_max && decoder_latency_min == decoder_latency_max,
          "latency is not fixed");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
