// Traffic, decisions and checks around one alb_hold_editor instance
module tb_hold_env
  import alb_ptr_pkg::*;
#(
    parameter int unsigned SESSIONS = 64,
    parameter dir_e DIR = DIR_CLIENT
) (
    input logic clk,
    input logic rst_n,
    input int unsigned cycle
);

  localparam bit CLIENT = (DIR == DIR_CLIENT);

  // First beat on exchange out within 28 cycles of the last input beat,
  // which reaches the hold writer 4 cycles after it is accepted. A message
  // behind another of its session may instead leave up to 5 cycles after the
  // earlier one's last beat on exchange out.
  localparam int BUDGET_AFTER_HOLD_BEAT = 24;
  localparam int AFTER_EARLIER = 5;
  // Unit bound from the decision to the first beat: 28 less a decision at 20
  localparam int AFTER_DECISION = 8;
  // The hold beat of a message's end against the input beat that ends it
  localparam int HOLD_AFTER_INPUT = 4;
  localparam int unsigned FRONT_DELAY = 6;
  localparam int unsigned MSG_MIN = 40;

  // DUT ports
  logic hold_valid;
  hold_beat_t hold;
  logic space_ok;
  logic flag_valid;
  logic flag_overflow;
  logic dec_valid;
  decision_t dec;
  logic src_valid;
  logic src_ready;
  edit_beat_t src;
  logic egress_valid;
  logic egress_ready;
  edit_beat_t egress;
  logic m_tvalid;
  logic m_tready;
  logic [DATA_W-1:0] m_tdata;
  logic [KEEP_W-1:0] m_tkeep;
  logic m_tlast;
  logic [SESSION_W-1:0] m_tuser;
  logic admin_valid;
  logic admin_ready;
  logic [DATA_W-1:0] admin_data;
  logic [KEEP_W-1:0] admin_keep;
  logic admin_last;
  logic flush_valid;
  logic [SESSION_W-1:0] flush_session;
  logic cmd_valid;
  host_cmd_t cmd;
  logic rsp_valid;
  host_rsp_t rsp;
  logic [COUNTERS-1:0] cnt_inc;

  alb_hold_editor #(
      .SESSIONS(SESSIONS),
      .DIR     (DIR)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_hold_valid    (hold_valid),
      .i_hold          (hold),
      .o_space_ok      (space_ok),
      .o_msg_flag_valid(flag_valid),
      .o_msg_overflow  (flag_overflow),
      .i_dec_valid     (dec_valid),
      .i_dec           (dec),
      .i_src_valid     (src_valid),
      .o_src_ready     (src_ready),
      .i_src           (src),
      .o_egress_valid  (egress_valid),
      .i_egress_ready  (egress_ready),
      .o_egress        (egress),
      .m_tvalid        (m_tvalid),
      .m_tready        (m_tready),
      .m_tdata         (m_tdata),
      .m_tkeep         (m_tkeep),
      .m_tlast         (m_tlast),
      .m_tuser         (m_tuser),
      .o_admin_valid   (admin_valid),
      .i_admin_ready   (admin_ready),
      .o_admin_data    (admin_data),
      .o_admin_keep    (admin_keep),
      .o_admin_last    (admin_last),
      .i_flush_valid   (flush_valid),
      .i_flush_session (flush_session),
      .i_cmd_valid     (cmd_valid),
      .i_cmd           (cmd),
      .o_rsp_valid     (rsp_valid),
      .o_rsp           (rsp),
      .o_cnt_inc       (cnt_inc)
  );

  // Messages, by id
  typedef struct {
    int session;
    logic [7:0] bytes[$];
    edit_marks_t marks;
    bit garbled;
    bit host;
    bit flushed;
    bit overflow;
    int unsigned end_cycle;
    int unsigned dec_cycle;
    int prev_id;
    int unsigned first_cycle;
    int unit_bound;
    int ideal_index;
  } message_t;

  message_t msgs[$];

  // Largest inbound 34; a one-digit 34 makes the first quantum grow once
  // the session's outbound counter has two digits
  int seq_max;
  // Bytes of a 49 field placed before 34, which moves 34 into a later line
  int sender_bytes;

  // Last message queued on each session
  int last_queued[SESSIONS];

  // Byte streams of each session: the byte and its message id, or -1 outside
  logic [7:0] stream_byte[SESSIONS][$];
  int stream_id[SESSIONS][$];

  // Ideal schedule of exchange out, shared with the top-level testbench, and
  // the text helpers that it needs
  localparam byte SOH = 8'h01;

  `include "alb_text.svh"

  function automatic string text_of(logic [7:0] bytes[$]);
    string text;
    text = "";
    foreach (bytes[i]) text = {text, string'(bytes[i])};
    return text;
  endfunction

  `include "alb_ideal.svh"

  alb_ideal ideal;
  int ideal_ids[$];

  // Expected outputs
  int exp_flag[$];
  int exp_fwd[SESSIONS][$];
  int exp_host[$];
  int exp_admin[$];
  admin_cause_e exp_cause[$];
  int exp_out_host[$];

  // Decisions waiting for their cycle
  int dec_id[$];
  int unsigned dec_due[$];
  action_e dec_action[$];

  // Decision delays that a phase sets for the next messages, without jitter
  int unsigned forced_delay[$];

  int unsigned passed;
  int unsigned failed;
  int unsigned overflowed;
  int unsigned exhaust_drops;
  int unsigned forwarded;
  int unsigned admin_copies;
  int unsigned latency_max;
  int unsigned latency_count;
  bit measure_latency;
  int unsigned decision_delay;
  int unsigned ready_pct;
  int unsigned admin_ready_pct;
  int forward_pct;
  int discard_pct;
  int admin_pct;
  int garble_pct;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("tb_hold[%s] cycle %0d: %s", CLIENT ? "client" : "exchange", cycle, what);
    end
  endfunction

  function automatic int digits(int value);
    return (value >= 1000) ? 4 : (value >= 100) ? 3 : (value >= 10) ? 2 : 1;
  endfunction

  function automatic void put_string(ref logic [7:0] bytes[$], input string text);
    for (int i = 0; i < text.len(); i++) bytes.push_back(text[i]);
  endfunction

  // A FIX-shaped message of exactly total bytes with its edit marks
  function automatic int make_message(int session, int total, bit garbled, bit host);
    message_t m;
    int seq;
    int filler;
    int body;
    int header;
    int sum;
    logic [7:0] bytes[$];
    seq = 1 + $urandom_range(0, seq_max - 1);
    filler = 1;
    // The smallest filler that reaches the length; where BodyLength gains a
    // digit the message comes out one byte longer
    for (int f = 1; f < total; f++) begin
      body   = 5 + sender_bytes + 3 + digits(seq) + 1 + 3 + f + 1;
      header = 10 + 2 + digits(body) + 1;
      if (header + body + 7 >= total) begin
        filler = f;
        break;
      end
    end
    body = 5 + sender_bytes + 3 + digits(seq) + 1 + 3 + filler + 1;
    put_string(bytes, $sformatf("8=FIX.4.4\0019=%0d\00135=D\001", body));
    if (sender_bytes != 0) begin
      put_string(bytes, "49=");
      for (int i = 0; i < sender_bytes - 4; i++) bytes.push_back(8'h53);
      bytes.push_back(8'h01);
    end
    put_string(bytes, $sformatf("34=%0d\00158=", seq));
    for (int i = 0; i < filler; i++) bytes.push_back(8'(33 + $urandom_range(0, 90)));
    bytes.push_back(8'h01);
    sum = 0;
    foreach (bytes[i]) sum += bytes[i];
    put_string(bytes, $sformatf("10=%03d\001", sum % 256));
    m.session = session;
    m.bytes = bytes;
    m.marks = '0;
    m.marks.body_length = MSG_LEN_W'(body);
    m.marks.body_length_offset = OFFSET_W'(12);
    m.marks.body_length_len = FIELD_LEN_W'(digits(body));
    m.marks.seq_offset = OFFSET_W'(12 + digits(body) + 1 + 5 + sender_bytes + 3);
    m.marks.seq_len = FIELD_LEN_W'(digits(seq));
    m.marks.checksum_offset = OFFSET_W'(bytes.size() - 7);
    m.marks.msg_len = MSG_LEN_W'(bytes.size());
    m.garbled = garbled;
    m.host = host;
    m.flushed = 1'b0;
    m.overflow = 1'b0;
    m.end_cycle = 0;
    m.dec_cycle = 0;
    m.prev_id = -1;
    m.first_cycle = 0;
    m.unit_bound = 0;
    m.ideal_index = -1;
    msgs.push_back(m);
    return msgs.size() - 1;
  endfunction

  // Queue a message on a session's stream, with a few bytes of noise before it
  function automatic void queue_message(int session, int total, int noise);
    int id;
    id = make_message(session, total, ($urandom_range(0, 99) < garble_pct), 1'b0);
    msgs[id].prev_id = last_queued[session];
    last_queued[session] = id;
    for (int i = 0; i < noise; i++) begin
      stream_byte[session].push_back(8'h41);
      stream_id[session].push_back(-1);
    end
    foreach (msgs[id].bytes[i]) begin
      stream_byte[session].push_back(msgs[id].bytes[i]);
      stream_id[session].push_back(id);
    end
  endfunction

  // Front end: one beat a cycle, honouring space_ok a few cycles late
  bit [FRONT_DELAY-1:0] space_hist;
  int seg_session;
  int seg_left;
  int unsigned idle_count;
  int unsigned idle_after_seg;
  bit round_robin;
  int rr_next;
  int unsigned seg_beats_min;
  int unsigned seg_beats_max;
  int last_id[SESSIONS];
  int flush_request;
  int unsigned flushes;
  bit force_beat;

  function automatic bit pending(int session);
    return stream_byte[session].size() != 0;
  endfunction

  // A message of the session has started and not ended
  function automatic bit open_message(int session);
    return last_id[session] >= 0 && stream_id[session].size() != 0
        && stream_id[session][0] == last_id[session];
  endfunction

  function automatic int pick_session();
    int candidates[$];
    if (round_robin) begin
      for (int k = 0; k < SESSIONS; k++) begin
        int s;
        s = (rr_next + k) % SESSIONS;
        if (pending(s)) begin
          rr_next = (s + 1) % SESSIONS;
          return s;
        end
      end
      return -1;
    end
    for (int s = 0; s < SESSIONS; s++) begin
      if (pending(s)) candidates.push_back(s);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(0, candidates.size()-1)];
  endfunction

  task automatic drive_beat();
    hold_beat_t beat;
    int s;
    int n;
    int id;
    bit last;
    s = seg_session;
    beat = '0;
    beat.session = SESSION_W'(s);
    n = (stream_byte[s].size() < KEEP_W) ? stream_byte[s].size() : KEEP_W;
    last = (seg_left == 1) || (n == stream_byte[s].size());
    if (last && !round_robin && n > 1 && $urandom_range(0, 3) == 0) n = $urandom_range(1, n);
    for (int i = 0; i < n; i++) begin
      id = stream_id[s].pop_front();
      beat.data[8*i+:8] = stream_byte[s].pop_front();
      if (id >= 0) begin
        beat.store[i] = 1'b1;
        if (id != last_id[s]) begin
          beat.msg_start  = 1'b1;
          beat.start_byte = 3'(i);
        end
        if (stream_id[s].size() == 0 || stream_id[s][0] != id) begin
          beat.msg_end       = 1'b1;
          beat.end_byte      = 3'(i);
          beat.msg_garbled   = msgs[id].garbled;
          beat.marks         = msgs[id].marks;
          msgs[id].end_cycle = cycle;
          if (!msgs[id].garbled) exp_flag.push_back(id);
        end
      end
      last_id[s] = id;
    end
    seg_left = last ? 0 : seg_left - 1;
    beat.seg_last = last;
    hold_valid = 1'b1;
    hold = beat;
  endtask

  // The decoder drops the rest of the message and resynchronizes at the next one
  task automatic do_flush(int s);
    int id;
    flush_valid   = 1'b1;
    flush_session = SESSION_W'(s);
    if (open_message(s)) begin
      id = last_id[s];
      msgs[id].flushed = 1'b1;
      while (stream_id[s].size() != 0 && stream_id[s][0] == id) begin
        void'(stream_id[s].pop_front());
        void'(stream_byte[s].pop_front());
      end
      flushes++;
    end
    last_id[s] = -1;
  endtask

  always @(negedge clk) begin
    hold_valid = 1'b0;
    hold = '0;
    flush_valid = 1'b0;
    flush_session = '0;
    if (rst_n) begin
      if (idle_count != 0) begin
        idle_count--;
      end else if (space_hist[FRONT_DELAY-1] || force_beat) begin
        force_beat = 1'b0;
        if (seg_left == 0) begin
          seg_session = pick_session();
          seg_left = (seg_session < 0) ? 0 : $urandom_range(seg_beats_min, seg_beats_max);
        end
        if (seg_session >= 0 && seg_left > 0) begin
          drive_beat();
          if (seg_left == 0) idle_count = idle_after_seg;
        end
      end
      // A flush applies after a beat of the same cycle
      if (flush_request >= 0) begin
        do_flush(flush_request);
        flush_request = -1;
      end
    end
  end


  always @(posedge clk) begin
    space_hist <= {space_hist[FRONT_DELAY-2:0], space_ok};
  end

  // Flags, in message-end order, within three cycles
  always @(posedge clk) begin
    if (rst_n && flag_valid) begin
      int id;
      if (exp_flag.size() == 0) begin
        check(0, "overflow flag without a message end");
      end else begin
        id = exp_flag.pop_front();
        check(cycle - msgs[id].end_cycle <= 3, $sformatf(
              "flag of message %0d %0d cycles after its end", id, cycle - msgs[id].end_cycle));
        msgs[id].overflow = flag_overflow;
        if (flag_overflow) overflowed++;
        dec_id.push_back(id);
        if (forced_delay.size() != 0) begin
          dec_due.push_back(msgs[id].end_cycle + forced_delay.pop_front());
        end else begin
          dec_due.push_back(msgs[id].end_cycle + decision_delay + $urandom_range(0, 3));
        end
        dec_action.push_back(flag_overflow ? abandoned_action() : pick_action());
      end
    end
  end

  // Abandoned messages: every other one gets an admin decision, which must
  // leave the record of its 34 and MsgType instead of a copy
  logic [DATA_W-1:0] record_word[int];
  int unsigned abandoned_decisions;
  int unsigned records_seen;

  function automatic action_e abandoned_action();
    abandoned_decisions++;
    return abandoned_decisions[0] ? ACT_ADMIN : ACT_DISCARD;
  endfunction

  // Actions that a phase sets for the next messages, ahead of the mix
  action_e forced_action[$];

  function automatic action_e pick_action();
    int roll;
    if (forced_action.size() != 0) return forced_action.pop_front();
    roll = $urandom_range(0, 99);
    if (roll < forward_pct) return ACT_FORWARD;
    if (roll < forward_pct + discard_pct) return ACT_DISCARD;
    if (roll < forward_pct + discard_pct + admin_pct) return ACT_ADMIN;
    return ACT_FORWARD_ADMIN;
  endfunction

  // Decisions in order, at most one a cycle
  always @(negedge clk) begin
    dec_valid = 1'b0;
    dec = '0;
    if (rst_n && dec_id.size() != 0 && cycle >= dec_due[0]) begin
      int id;
      action_e action;
      id = dec_id.pop_front();
      void'(dec_due.pop_front());
      action = dec_action.pop_front();
      dec_valid = 1'b1;
      dec.session = SESSION_W'(msgs[id].session);
      dec.action = action;
      dec.cause = admin_cause_e'(8'($urandom_range(1, 3)));
      msgs[id].dec_cycle = cycle;
      if (action == ACT_FORWARD || action == ACT_FORWARD_ADMIN) begin
        exp_fwd[msgs[id].session].push_back(id);
      end
      if (measure_latency && CLIENT) begin
        msgs[id].ideal_index = ideal.add(msgs[id].session,
                                         msgs[id].end_cycle - HOLD_AFTER_INPUT, cycle);
        ideal.forwarded[msgs[id].ideal_index] =
            (action == ACT_FORWARD || action == ACT_FORWARD_ADMIN);
        ideal_ids.push_back(id);
      end
      if (msgs[id].overflow) begin
        // The record's cause is 4 whatever the decision's cause says
        dec.seq = $urandom;
        dec.msg_type_str = ($urandom_range(0, 1) == 0) ? 16'($urandom_range(8'h30, 8'h7A))
            : 16'({8'($urandom_range(8'h41, 8'h5A)), 8'($urandom_range(8'h41, 8'h5A))});
        dec.cause = ($urandom_range(0, 3) == 0) ? ADM_SEQ_GAP : ADM_ABANDONED;
        if (action == ACT_ADMIN) begin
          record_word[id] = {16'h0000, dec.msg_type_str, dec.seq};
          exp_admin.push_back(id);
          exp_cause.push_back(ADM_ABANDONED);
        end
      end else if (action == ACT_ADMIN || action == ACT_FORWARD_ADMIN) begin
        exp_admin.push_back(id);
        exp_cause.push_back(dec.cause);
      end
    end
  end

  // Host messages on the source port: whole, with renumber clear
  int host_beats[$];
  bit src_ready_seen;
  int src_order[$];
  int src_id;
  int src_index;
  int unsigned host_pct;

  function automatic void queue_host(int session, int total);
    int id;
    id = make_message(session, total, 1'b0, 1'b1);
    exp_host.push_back(id);
    host_beats.push_back(id);
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      src_valid = 1'b0;
      src = '0;
      src_id = -1;
    end else if (!src_valid || src_ready_seen) begin
      src_valid = 1'b0;
      src = '0;
      if (src_id < 0 && host_beats.size() != 0 && $urandom_range(0, 99) < 50) begin
        src_id = host_beats.pop_front();
        src_index = 0;
        src_order.push_back(src_id);
      end
      if (src_id >= 0) begin
        int n;
        n = msgs[src_id].bytes.size() - src_index;
        if (n > KEEP_W) n = KEEP_W;
        src_valid = 1'b1;
        src.first = (src_index == 0);
        src.desc.session = SESSION_W'(msgs[src_id].session);
        src.desc.renumber = 1'b0;
        src.desc.marks = msgs[src_id].marks;
        for (int i = 0; i < n; i++) begin
          src.data[8*i+:8] = msgs[src_id].bytes[src_index+i];
          src.keep[i] = 1'b1;
        end
        src_index += n;
        src.last = (src_index == msgs[src_id].bytes.size());
        src.seg_end = src.last;
        if (src.last) src_id = -1;
      end
    end
    src_ready_seen = 1'b0;
  end

  always @(posedge clk) begin
    if (src_valid && src_ready) src_ready_seen <= 1'b1;
  end

  // Random readiness of the outputs
  always @(negedge clk) begin
    m_tready = ($urandom_range(0, 99) < ready_pct);
    egress_ready = ($urandom_range(0, 99) < ready_pct);
    admin_ready = ($urandom_range(0, 99) < admin_ready_pct);
  end

  // Forwarded stream: into the editor (client) or toward the merger (exchange)
  logic fwd_valid;
  logic fwd_ready;
  edit_beat_t fwd;
  if (CLIENT) begin : g_probe
    assign fwd_valid = u_dut.edit_valid;
    assign fwd_ready = u_dut.edit_ready;
    assign fwd = u_dut.edit_beat;
  end else begin : g_port
    assign fwd_valid = egress_valid;
    assign fwd_ready = egress_ready;
    assign fwd = egress;
  end

  int rx_id[SESSIONS];
  int rx_index[SESSIONS];
  int rx_prev_session;
  bit rx_prev_boundary;
  bit rx_prev_split;
  int rx_open;
  int rx_run;
  logic [DATA_W-1:0] expect_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SESSIONS; s++) rx_id[s] = -1;
      rx_prev_session = -1;
      rx_prev_boundary = 1'b1;
      rx_prev_split = 1'b0;
      rx_open = 0;
      rx_run = 0;
    end else if (fwd_valid && fwd_ready) begin
      int s;
      int id;
      s = fwd.desc.session;
      // A session switch only at a segment end, and only in the client direction
      if (rx_prev_session >= 0 && s != rx_prev_session) begin
        check(rx_prev_boundary, $sformatf(
              "session %0d follows %0d without a segment end", s, rx_prev_session));
        check(CLIENT || rx_open == 0, "messages interleaved toward the merger");
        rx_run = 0;
      end

      // A segment ends inside a message only where another session follows
      check(!rx_prev_split || s != rx_prev_session, $sformatf(
            "segment of session %0d ends inside a message and the session goes on", s));
      rx_run++;
      if (fwd.first) begin
        check(rx_id[s] < 0, $sformatf("session %0d starts a message inside another", s));
        if (fwd.desc.renumber) begin
          if (exp_fwd[s].size() == 0) begin
            check(0, $sformatf("unexpected forwarded message on session %0d", s));
            id = -1;
          end else begin
            id = exp_fwd[s].pop_front();
            check(fwd.desc.marks == msgs[id].marks, $sformatf("marks of message %0d", id));
            if (measure_latency && CLIENT) begin
              int unsigned wait_cycles;
              wait_cycles = cycle - msgs[id].dec_cycle;
              if (wait_cycles > latency_max) latency_max = wait_cycles;
              latency_count++;
            end
          end
        end else begin
          check(CLIENT && exp_host.size() != 0 && msgs[exp_host[0]].session == s, $sformatf(
                "unexpected host message on session %0d", s));
          id = (exp_host.size() != 0) ? exp_host.pop_front() : -1;
          if (id >= 0) exp_out_host.push_back(id);
        end
        rx_id[s] = id;
        rx_index[s] = 0;
        if (id >= 0) rx_open++;
      end
      id = rx_id[s];
      if (id < 0) begin
        check(fwd.first, $sformatf("beat of session %0d outside a message", s));
      end else begin
        bit ok;
        ok = 1'b1;
        expect_data = '0;
        for (int i = 0; i < KEEP_W; i++) begin
          if (fwd.keep[i] && rx_index[s] < msgs[id].bytes.size()) begin
            expect_data[8*i+:8] = msgs[id].bytes[rx_index[s]];
          end
          if (fwd.keep[i]) begin
            ok &= (rx_index[s] < msgs[id].bytes.size())
                && (fwd.data[8*i+:8] == msgs[id].bytes[rx_index[s]]);
            rx_index[s]++;
          end
        end
        check(ok, $sformatf(
              "bytes of message %0d on session %0d: %h, expected %h at byte %0d",
              id,
              s,
              fwd.data,
              expect_data,
              rx_index[s]
              ));
        if (CLIENT) record_input(fwd, id);
        check(fwd.last || fwd.keep == '1, "partial beat inside a message");
        check(fwd.last == (rx_index[s] == msgs[id].bytes.size()), $sformatf(
              "last beat of message %0d at byte %0d of %0d", id, rx_index[s], msgs[id].bytes.size()
              ));
        if (fwd.last) begin
          if (!msgs[id].host) forwarded++;
          rx_id[s] = -1;
          rx_open--;
        end
      end
      check(!CLIENT || rx_run <= 4 || !rx_prev_boundary || s == rx_prev_session,
            "quantum longer than four beats");
      rx_prev_session  = s;
      rx_prev_boundary = fwd.seg_end || fwd.last;
      rx_prev_split    = fwd.seg_end && !fwd.last;
    end
  end

  // Admin port: header beat, then the message
  int adm_id;
  int adm_index;
  always @(posedge clk) begin
    if (!rst_n) begin
      adm_id = -1;
    end else if (admin_valid && admin_ready) begin
      if (adm_id < 0) begin
        if (exp_admin.size() == 0) begin
          check(0, "unexpected admin header");
        end else begin
          logic [DATA_W-1:0] header;
          adm_id = exp_admin.pop_front();
          header = '0;
          header[7:0] = exp_cause.pop_front();
          header[8] = DIR;
          header[21:16] = SESSION_W'(msgs[adm_id].session);
          header[42:32] = record_word.exists(adm_id) ? MSG_LEN_W'(8) :
              MSG_LEN_W'(msgs[adm_id].bytes.size());
          check(admin_data == header && admin_keep == '1 && !admin_last, $sformatf(
                "admin header %h, expected %h", admin_data, header));
          adm_index = 0;
        end
      end else if (record_word.exists(adm_id)) begin
        check(admin_data == record_word[adm_id] && admin_keep == '1 && admin_last, $sformatf(
              "admin record of message %0d: %h keep %h last %0d, expected %h", adm_id,
              admin_data, admin_keep, admin_last, record_word[adm_id]));
        record_word.delete(adm_id);
        records_seen++;
        adm_id = -1;
      end else begin
        bit ok;
        ok = 1'b1;
        for (int i = 0; i < KEEP_W; i++) begin
          if (admin_keep[i]) begin
            ok &= (adm_index < msgs[adm_id].bytes.size())
                && (admin_data[8*i+:8] == msgs[adm_id].bytes[adm_index]);
            adm_index++;
          end
        end
        check(ok, $sformatf("admin bytes of message %0d", adm_id));
        check(admin_last == (adm_index == msgs[adm_id].bytes.size()), "admin last beat");
        if (admin_last) begin
          admin_copies++;
          adm_id = -1;
        end
      end
    end
  end

  // Expected output of the editor: renumbered messages take the session's
  // next outbound number and get 9 and 10 recomputed, others pass unchanged
  int out_seq[SESSIONS];
  logic [7:0] out_exp[SESSIONS][$];
  int out_exp_id[SESSIONS][$];
  logic [7:0] out_got[SESSIONS][$];
  int unsigned out_got_cycle[SESSIONS][$];
  logic [7:0] in_acc[SESSIONS][$];
  int unsigned out_latency_max;
  int out_latency_worst;
  int out_excess_max;
  int out_excess_worst;
  int budget_excess_max;
  int budget_excess_worst;
  int unsigned budget_count;
  int unsigned budget_misses;
  int unsigned port_last_cycle[SESSIONS];
  int load_excess_max;
  int unsigned in_phase_latency_max;
  int unsigned in_phase_latency_count;
  int unsigned in_phase_editor_max;
  int in_phase_latency_worst;
  int in_phase_excess;
  int in_phase_ideal_orders;
  int in_phase_ideal_late;
  int in_phase_ideal_excess;
  int in_phase_ideal_behind;
  int unsigned load_latency_max;
  int unsigned load_latency_count;
  int load_latency_worst;
  int unsigned out_latency_count;

  function automatic void edit_message(input logic [7:0] in[$], input edit_marks_t marks,
                                       input int seq, output logic [7:0] out[$]);
    string seq_text;
    string body_text;
    int sum;
    int i;
    seq_text = $sformatf("%0d", seq);
    body_text = $sformatf("%0d", int'(marks.body_length) + seq_text.len() - int'(marks.seq_len));
    out = {};
    i = 0;
    while (i < int'(marks.checksum_offset)) begin
      if (i == int'(marks.body_length_offset)) begin
        put_string(out, body_text);
        i += marks.body_length_len;
      end else if (i == int'(marks.seq_offset)) begin
        put_string(out, seq_text);
        i += marks.seq_len;
      end else begin
        out.push_back(in[i]);
        i++;
      end
    end
    sum = 0;
    foreach (out[k]) sum += out[k];
    put_string(out, $sformatf("10=%03d\001", sum % 256));
  endfunction

  edit_marks_t in_marks[SESSIONS];
  bit in_renumber[SESSIONS];

  function automatic void record_input(edit_beat_t beat, int id);
    int s;
    logic [7:0] out[$];
    s = beat.desc.session;
    if (beat.first) begin
      in_acc[s] = {};
      in_marks[s] = beat.desc.marks;
      in_renumber[s] = beat.desc.renumber;
    end
    for (int i = 0; i < KEEP_W; i++) begin
      if (beat.keep[i]) in_acc[s].push_back(beat.data[8*i+:8]);
    end
    if (beat.last) begin
      if (in_renumber[s]) begin
        edit_message(in_acc[s], in_marks[s], out_seq[s], out);
        out_seq[s]++;
        if (id >= 0 && msgs[id].ideal_index >= 0) begin
          ideal.beats[msgs[id].ideal_index] = ideal.edited_beats(text_of(in_acc[s]), text_of(out));
        end
      end else begin
        out = in_acc[s];
      end
      foreach (out[k]) begin
        out_exp[s].push_back(out[k]);
        out_exp_id[s].push_back(k == 0 ? id : -1);
      end
    end
  endfunction

  // The exchange direction edits the stream given on the source port
  int src_fwd_id;
  always @(posedge clk) begin
    if (rst_n && !CLIENT && src_valid && src_ready) begin
      if (src.first) src_fwd_id = src_order.pop_front();
      record_input(src, src_fwd_id);
    end
  end

  // Beats that the editor adds to each segment on exchange out, against the
  // scheduler's count. The scheduler counts a segment when its last beat
  // enters the output register, or when a cut-in ends it there, and a cut
  // beat that ends a segment of its own gains nothing.
  int added_expected[$];
  int added_in[$];
  bit added_in_later[$];
  bit added_later;
  int added_in_beats;
  int added_out_beats;
  int unsigned added_segments;
  int unsigned added_grown;
  int unsigned added_grown_later;
  if (CLIENT) begin : g_added
    always @(posedge clk) begin
      if (!rst_n) begin
        added_expected.delete();
        added_in.delete();
        added_in_later.delete();
        added_in_beats = 0;
        added_out_beats = 0;
      end else begin
        if (u_dut.u_sched.seg_patch) added_expected.push_back(int'(u_dut.u_sched.ended_grow));
        if (u_dut.u_sched.cut_now) begin
          if (u_dut.u_sched.cut_alone) added_expected.push_back(0);
        end else if (u_dut.u_sched.seg_ends) begin
          added_expected.push_back(int'(u_dut.u_sched.ended_grow));
        end
        if (u_dut.edit_valid && u_dut.edit_ready) begin
          if (added_in_beats == 0) added_later = !u_dut.edit_beat.first;
          added_in_beats++;
          if (u_dut.edit_beat.seg_end || u_dut.edit_beat.last) begin
            added_in.push_back(added_in_beats);
            added_in_later.push_back(added_later);
            added_in_beats = 0;
          end
        end
        if (m_tvalid && m_tready) begin
          added_out_beats++;
          if (m_tlast) begin
            int gained;
            int expected;
            check(added_in.size() != 0 && added_expected.size() != 0,
                  "segment on exchange out without a segment from the scheduler");
            if (added_in.size() != 0 && added_expected.size() != 0) begin
              bit later;
              later = added_in_later.pop_front();
              gained = added_out_beats - added_in.pop_front();
              if (gained < 0) gained = 0;
              expected = added_expected.pop_front();
              check(gained == expected, $sformatf(
                    "segment on session %0d gained %0d beats in the editor, scheduler counted %0d",
                    m_tuser, gained, expected));
              added_segments++;
              if (gained != 0) added_grown++;
              if (gained != 0 && later) added_grown_later++;
            end
            added_out_beats = 0;
          end
        end
      end
    end
  end

  // Output port
  int out_prev_session;
  bit out_prev_last;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SESSIONS; s++) begin
        out_seq[s] = 1;
        port_last_cycle[s] = 0;
      end
      out_prev_session = -1;
      out_prev_last = 1'b1;
    end else if (m_tvalid && m_tready) begin
      int s;
      bit ok;
      s = m_tuser;
      check(out_prev_session < 0 || s == out_prev_session || out_prev_last, $sformatf(
            "output switches from session %0d to %0d without tlast", out_prev_session, s));
      check(m_tkeep != '0 && ((m_tkeep & (m_tkeep + 8'd1)) == '0) && (m_tlast || m_tkeep == '1),
            $sformatf("output keep %b", m_tkeep));
      for (int i = 0; i < KEEP_W; i++) begin
        if (m_tkeep[i]) begin
          out_got[s].push_back(m_tdata[8*i+:8]);
          out_got_cycle[s].push_back(cycle);
        end
      end
      ok = 1'b1;
      while (out_got[s].size() != 0 && out_exp[s].size() != 0) begin
        int id;
        int unsigned got_cycle;
        id = out_exp_id[s].pop_front();
        got_cycle = out_got_cycle[s].pop_front();
        ok &= (out_got[s].pop_front() == out_exp[s].pop_front());
        if (id >= 0 && measure_latency && CLIENT && !msgs[id].host) begin
          int unsigned base;
          int prev;
          msgs[id].first_cycle = got_cycle;
          // A message waits for the rest of the one before it in its session,
          // which leaves at one beat a cycle from its own first beat at best.
          // That one may also have taken spare quanta among other sessions
          // before this message ended, and then the follower bound of five
          // cycles after its last beat applies.
          base = msgs[id].dec_cycle;
          prev = msgs[id].prev_id;
          if (prev >= 0 && msgs[prev].first_cycle != 0
              && msgs[prev].first_cycle + (msgs[prev].bytes.size() + 7) / 8 > base) begin
            base = msgs[prev].first_cycle + (msgs[prev].bytes.size() + 7) / 8;
          end
          if (got_cycle - msgs[id].dec_cycle > out_latency_max) begin
            out_latency_max   = got_cycle - msgs[id].dec_cycle;
            out_latency_worst = id;
          end
          msgs[id].unit_bound = int'(base) + AFTER_DECISION;
          if (prev >= 0 && msgs[prev].first_cycle != 0
              && int'(port_last_cycle[s]) + AFTER_EARLIER > msgs[id].unit_bound) begin
            msgs[id].unit_bound = int'(port_last_cycle[s]) + AFTER_EARLIER;
          end
          out_latency_count++;

          // The specification's bound: the message's own budget, or the
          // earlier message's last beat on exchange out
          begin
            int bound;
            bound = int'(msgs[id].end_cycle) + BUDGET_AFTER_HOLD_BEAT;
            if (prev >= 0 && msgs[prev].first_cycle != 0
                && int'(port_last_cycle[s]) + AFTER_EARLIER > bound) begin
              bound = int'(port_last_cycle[s]) + AFTER_EARLIER;
            end
            if (int'(got_cycle) - bound > budget_excess_max) begin
              budget_excess_max   = int'(got_cycle) - bound;
              budget_excess_worst = id;
            end
            if (int'(got_cycle) > bound) budget_misses++;
            budget_count++;
          end
        end
        port_last_cycle[s] = got_cycle;
      end
      check(ok, $sformatf("output bytes on session %0d", s));
      out_prev_session = s;
      out_prev_last = m_tlast;
    end
  end

  // Phases
  task automatic wait_drained(int unsigned limit, string name);
    int unsigned start;
    start = cycle;
    forever begin
      bit busy;
      @(posedge clk);
      busy = (dec_id.size() != 0) || (exp_flag.size() != 0) || (exp_admin.size() != 0)
          || (exp_host.size() != 0) || (adm_id >= 0) || (src_id >= 0) || (host_beats.size() != 0);
      for (int s = 0; s < SESSIONS; s++) begin
        busy |= pending(s) || (exp_fwd[s].size() != 0) || (rx_id[s] >= 0) ||
            (out_exp[s].size() != 0) || (out_got[s].size() != 0);
      end
      if (!busy) break;
      if (cycle - start > limit) begin
        check(0, $sformatf("%s did not drain in %0d cycles", name, limit));
        break;
      end
    end
    repeat (60) @(posedge clk);
    check(u_dut.u_pages.free_count_r + u_dut.u_writer.spare_count_r == 10'(512), $sformatf(
          "%s left %0d pages held",
          name,
          512 - u_dut.u_pages.free_count_r - u_dut.u_writer.spare_count_r
          ));
  endtask

  task automatic set_mix(int fwd_p, int dis_p, int adm_p, int garble_p);
    forward_pct = fwd_p;
    discard_pct = dis_p;
    admin_pct   = adm_p;
    garble_pct  = garble_p;
  endtask

  task automatic phase_random(int messages);
    set_mix(55, 20, 15, 5);
    round_robin = 1'b0;
    seg_beats_max = 12;
    ready_pct = 70;
    admin_ready_pct = 60;
    decision_delay = 18;
    for (int k = 0; k < messages; k++) begin
      queue_message($urandom_range(0, SESSIONS - 1), $urandom_range(MSG_MIN, 300), ($urandom_range(
                    0, 3) == 0) ? $urandom_range(1, 9) : 0);
      if (CLIENT && $urandom_range(0, 99) < host_pct) begin
        queue_host($urandom_range(0, SESSIONS - 1), $urandom_range(MSG_MIN, 200));
      end
    end
    wait_drained(200000, "random traffic");
  endtask

  task automatic phase_flush(int messages);
    set_mix(80, 10, 5, 0);
    round_robin = 1'b0;
    seg_beats_max = 3;
    ready_pct = 90;
    for (int k = 0; k < messages; k++) begin
      queue_message($urandom_range(0, SESSIONS - 1), $urandom_range(100, 400), 0);
    end
    fork
      begin
        for (int k = 0; k < messages / 4; k++) begin
          int s;
          repeat ($urandom_range(20, 80)) @(posedge clk);
          // Half of the flushes hit the session whose segment is streaming
          s = ($urandom_range(0, 1) == 0 && seg_session >= 0) ? seg_session :
              $urandom_range(0, SESSIONS - 1);
          if (open_message(s)) flush_request = s;
        end
      end
    join
    wait_drained(200000, "flush");
  endtask

  // Abandoned messages that also turn out garbled, seen at the writer
  int unsigned garbled_abandoned;
  always @(posedge clk) begin
    if (rst_n && u_dut.u_writer.desc_push && u_dut.u_writer.desc.garbled
        && u_dut.u_writer.desc.overflow) begin
      garbled_abandoned++;
    end
  end

  task automatic phase_exhaust();
    set_mix(100, 0, 0, 25);
    round_robin = 1'b1;
    seg_beats_max = 8;
    ready_pct = 100;
    overflowed = 0;
    for (int s = 0; s < SESSIONS; s++) queue_message(s, 1000, 0);
    set_mix(100, 0, 0, 0);
    for (int s = 0; s < SESSIONS; s++) queue_message(s, 120, 0);
    wait_drained(400000, "pool exhaustion");
    exhaust_drops = overflowed;
    check(overflowed >= 1, $sformatf("pool exhaustion dropped %0d messages", overflowed));
    check(records_seen >= 1 && record_word.size() == 0, $sformatf(
          "abandoned-message records: %0d seen, %0d missing", records_seen, record_word.size()));
    check(garbled_abandoned >= 1, "no abandoned message turned out garbled");
  endtask

  // Outputs held off until the pool fills with ended messages: the input
  // stops, nothing is abandoned, and everything leaves once they resume
  bit space_dropped;
  always @(posedge clk) begin
    if (rst_n && !space_ok && cycle > 20) space_dropped <= 1'b1;
  end

  task automatic phase_stall();
    set_mix(100, 0, 0, 0);
    round_robin = 1'b0;
    seg_beats_min = 1;
    seg_beats_max = 8;
    decision_delay = 18;
    overflowed = 0;
    ready_pct = 0;
    space_dropped = 1'b0;
    for (int k = 0; k < 400; k++) begin
      queue_message($urandom_range(0, SESSIONS - 1), $urandom_range(MSG_MIN, 200), 0);
    end
    repeat (8000) @(posedge clk);
    check(space_dropped, "space_ok stayed high with the outputs stopped");
    ready_pct = 80;
    wait_drained(200000, "output stall");
    check(overflowed == 0, $sformatf("%0d messages dropped while the outputs stalled", overflowed));
  endtask

  // A long admin copy and a short one wait at a stopped admin port, while
  // messages of other sessions decided after them are still forwarded
  task automatic phase_admin_hold();
    int unsigned copies_before;
    int unsigned start;
    bit busy;
    set_mix(100, 0, 0, 0);
    round_robin = 1'b0;
    seg_beats_min = 1;
    seg_beats_max = 8;
    decision_delay = 18;
    ready_pct = 100;
    admin_ready_pct = 0;
    repeat (40) @(posedge clk);
    copies_before = admin_copies;
    forced_action = '{ACT_ADMIN, ACT_ADMIN};
    queue_message(0, 1000, 0);
    queue_message(1, MSG_MIN, 0);
    while (pending(0) || pending(1)) @(posedge clk);
    for (int k = 0; k < 40; k++) begin
      queue_message(2 + k % (SESSIONS - 2), $urandom_range(MSG_MIN, 200), 0);
    end
    start = cycle;
    do begin
      @(posedge clk);
      busy = (dec_id.size() != 0) || (exp_flag.size() != 0);
      for (int s = 2; s < SESSIONS; s++) begin
        busy |= pending(s) || (exp_fwd[s].size() != 0) || (out_exp[s].size() != 0);
      end
    end while (busy && cycle - start < 20000);
    check(!busy, "forwarded messages held up behind a stopped admin port");
    check(admin_copies == copies_before && exp_admin.size() == 2, $sformatf(
          "admin port stopped, yet %0d copies left and %0d wait", admin_copies - copies_before,
          exp_admin.size()));
    admin_ready_pct = 100;
    wait_drained(20000, "admin hold");
    check(admin_copies == copies_before + 2, $sformatf(
          "%0d admin copies after the port resumed, expected 2", admin_copies - copies_before));
  endtask

  // Reset in mid-traffic: the model forgets everything in flight
  task automatic start_traffic();
    set_mix(60, 20, 10, 5);
    round_robin = 1'b0;
    seg_beats_min = 1;
    seg_beats_max = 8;
    ready_pct = 80;
    decision_delay = 18;
    for (int k = 0; k < 300; k++) begin
      queue_message($urandom_range(0, SESSIONS - 1), $urandom_range(MSG_MIN, 300), 0);
      if (CLIENT && $urandom_range(0, 99) < host_pct) begin
        queue_host($urandom_range(0, SESSIONS - 1), $urandom_range(MSG_MIN, 200));
      end
    end
  endtask

  task automatic forget_all();
    for (int s = 0; s < SESSIONS; s++) begin
      stream_byte[s].delete();
      stream_id[s].delete();
      exp_fwd[s].delete();
      out_exp[s].delete();
      out_exp_id[s].delete();
      out_got[s].delete();
      out_got_cycle[s].delete();
      in_acc[s].delete();
      last_id[s] = -1;
    end
    exp_flag.delete();
    exp_host.delete();
    exp_admin.delete();
    exp_cause.delete();
    record_word.delete();
    forced_action.delete();
    forced_delay.delete();
    exp_out_host.delete();
    dec_id.delete();
    dec_due.delete();
    dec_action.delete();
    host_beats.delete();
    src_order.delete();
    src_id = -1;
    seg_left = 0;
    seg_session = -1;
    idle_count = 0;
    flush_request = -1;
  endtask

  // Nothing is offered from the first cycle of a reset
  function automatic void check_reset_idle();
    check(!m_tvalid, "tvalid in the first cycle of reset");
  endfunction

  // The first cycle after reset carries a message start and a flush
  task automatic first_cycle_access();
    int s;
    s = $urandom_range(0, SESSIONS - 1);
    queue_message(s, $urandom_range(MSG_MIN, 300), 0);
    seg_session = s;
    seg_left = 4;
    force_beat = 1'b1;
    flush_request = (s + 1) % SESSIONS;
  endtask

  task automatic finish_after_reset();
    check(u_dut.u_pages.free_count_r + u_dut.u_writer.spare_count_r == 10'(512),
          "pool not full after reset");
    for (int k = 0; k < 100; k++) begin
      queue_message($urandom_range(0, SESSIONS - 1), $urandom_range(MSG_MIN, 300), 0);
    end
    wait_drained(200000, "traffic after reset");
  endtask

  // First beats of a drained phase against the ideal schedule. An order waits
  // there for the earlier messages of its session and for messages of other
  // sessions that are due first, so the unit bound counts from its ideal
  // first beat too. The specification's bound is the later of T + 28 and the
  // ideal first beat plus the allowance.
  int ideal_orders;
  int ideal_late;
  int ideal_excess_max;
  int ideal_behind_max;
  int load_ideal_orders;
  int load_ideal_late;
  int load_ideal_excess;
  int load_ideal_behind;
  int pairs_ideal_orders;
  int pairs_ideal_late;
  int pairs_ideal_excess;
  int pairs_ideal_behind;

  function automatic void judge_orders(string name);
    ideal.run();
    out_excess_max = -1000;
    ideal_orders = 0;
    ideal_late = 0;
    ideal_excess_max = -1000;
    ideal_behind_max = -1000;
    foreach (ideal_ids[k]) begin
      int id;
      int index;
      int unit_bound;
      int bound;
      int got;
      int first;
      id = ideal_ids[k];
      index = msgs[id].ideal_index;
      if (!ideal.forwarded[index]) continue;
      check(msgs[id].first_cycle != 0 && ideal.beats[index] != 0, $sformatf(
            "%s: order %0d not seen on exchange out", name, id));
      if (msgs[id].first_cycle == 0 || ideal.beats[index] == 0) continue;
      got = int'(msgs[id].first_cycle);
      first = int'(ideal.first[index]);

      unit_bound = msgs[id].unit_bound;
      if (first + AFTER_DECISION > unit_bound) unit_bound = first + AFTER_DECISION;
      if (got - unit_bound > out_excess_max) begin
        out_excess_max   = got - unit_bound;
        out_excess_worst = id;
      end

      bound = first + ideal.allowance;
      if (int'(ideal.due(index)) > bound) bound = int'(ideal.due(index));
      if (got > bound) ideal_late++;
      if (got - bound > ideal_excess_max) ideal_excess_max = got - bound;
      if (got - first > ideal_behind_max) ideal_behind_max = got - first;
      ideal_orders++;
    end
    ideal.clear();
    ideal_ids.delete();
  endfunction

  function automatic void start_ideal();
    ideal.clear();
    ideal_ids.delete();
  endfunction

  // The target load: 256-byte segments in round robin with link overhead,
  // orders of 100 to 400 bytes whose neighbours differ by at most 48 bytes.
  // A delay of 17 puts decisions at 21 to 24 cycles from the last input
  // beat, the decision target, and 14 at 18 to 21, the decision pipeline's
  // range.
  task automatic phase_load(int per_session, int delay);
    int length[SESSIONS];
    set_mix(100, 0, 0, 0);
    round_robin = 1'b1;
    rr_next = 0;
    seg_beats_min = 32;
    seg_beats_max = 32;
    idle_after_seg = 10;
    ready_pct = 100;
    decision_delay = delay;
    measure_latency = 1'b1;
    latency_max = 0;
    latency_count = 0;
    out_latency_max = 0;
    out_latency_count = 0;
    start_budget();
    start_ideal();
    foreach (length[s]) length[s] = $urandom_range(100, 400);
    for (int n = 0; n < per_session; n++) begin
      for (int s = 0; s < SESSIONS; s++) begin
        length[s] += $urandom_range(0, 96) - 48;
        if (length[s] < 100) length[s] = 100;
        if (length[s] > 400) length[s] = 400;
        queue_message(s, length[s], 0);
      end
    end
    wait_drained(400000, "target load");
    judge_orders("target load");
    load_ideal_orders = ideal_orders;
    load_ideal_late = ideal_late;
    load_ideal_excess = ideal_excess_max;
    load_ideal_behind = ideal_behind_max;
    load_latency_max = out_latency_max;
    load_excess_max = out_excess_max;
    load_latency_worst = out_latency_worst;
    load_latency_count = out_latency_count;
    load_budget_excess = budget_excess_max;
    load_budget_count = budget_count;
    load_budget_misses = budget_misses;
    measure_latency = 1'b0;
    idle_after_seg = 0;
    seg_beats_min = 1;
  endtask

  // Budget measures of a phase
  task automatic start_budget();
    budget_excess_max = -1000;
    budget_count = 0;
    budget_misses = 0;
  endtask

  int pairs_budget_excess;
  int unsigned pairs_budget_count;
  int unsigned pairs_budget_misses;
  int load_budget_excess;
  int unsigned load_budget_count;
  int unsigned load_budget_misses;

  // Every session sends the same 100, 100 and 312-byte orders in 256-byte
  // segments, so all sessions complete them in phase: one round of segments
  // ends the two short orders of every session, the next ends the long ones.
  // Each pair of short orders then meets the open long orders of other
  // sessions. Decisions take 18 to 21 cycles from the last input beat, the
  // decision pipeline's range. Inbound 34 has one digit, so from the tenth
  // order of a session on every first quantum grows by a beat.
  task automatic phase_pairs(int rounds);
    set_mix(100, 0, 0, 0);
    round_robin = 1'b1;
    rr_next = 0;
    seg_beats_min = 32;
    seg_beats_max = 32;
    idle_after_seg = 10;
    ready_pct = 100;
    decision_delay = 14;
    measure_latency = 1'b1;
    out_latency_max = 0;
    out_latency_count = 0;
    seq_max = 9;
    start_budget();
    start_ideal();
    for (int k = 0; k < rounds; k++) begin
      for (int s = 0; s < SESSIONS; s++) begin
        queue_message(s, 100, 0);
        queue_message(s, 100, 0);
        queue_message(s, 312, 0);
      end
    end
    wait_drained(400000, "pairs of short orders");
    judge_orders("pairs of short orders");
    pairs_ideal_orders = ideal_orders;
    pairs_ideal_late = ideal_late;
    pairs_ideal_excess = ideal_excess_max;
    pairs_ideal_behind = ideal_behind_max;
    pairs_budget_excess = budget_excess_max;
    pairs_budget_count = budget_count;
    pairs_budget_misses = budget_misses;
    seq_max = 9999;
    measure_latency = 1'b0;
    idle_after_seg = 0;
    seg_beats_min = 1;
  endtask

  // Long orders with followers in runs of sessions. In every block of four
  // sessions the first two or three send the same lengths in turn: a 384 to
  // 400-byte order, its 100-byte follower and up to two orders of 100 to 140
  // bytes. The other sessions send orders of 100 to 140 bytes. A short order
  // that cuts into a run then has its rest and its follower behind the long
  // orders that start runs after it.
  int runs_ideal_orders;
  int runs_ideal_late;
  int runs_ideal_excess;
  int runs_ideal_behind;

  task automatic phase_runs(int rounds);
    int long_count[SESSIONS/4];
    int lengths[$];
    set_mix(100, 0, 0, 0);
    round_robin = 1'b1;
    rr_next = 0;
    seg_beats_min = 32;
    seg_beats_max = 32;
    idle_after_seg = 10;
    ready_pct = 100;
    decision_delay = 14;
    measure_latency = 1'b1;
    out_latency_max = 0;
    out_latency_count = 0;
    runs_ideal_orders = 0;
    start_ideal();
    foreach (long_count[b]) long_count[b] = $urandom_range(2, 3);
    for (int k = 0; k < rounds; k++) begin
      for (int b = 0; b < SESSIONS / 4; b++) begin
        lengths.delete();
        lengths.push_back($urandom_range(384, 400));
        lengths.push_back(100);
        repeat ($urandom_range(0, 2)) lengths.push_back($urandom_range(100, 140));
        for (int p = 0; p < 4; p++) begin
          int s;
          s = 4 * b + p;
          if (p < long_count[b]) begin
            foreach (lengths[i]) queue_message(s, lengths[i], 0);
            runs_ideal_orders += lengths.size();
          end else begin
            repeat (3) begin
              queue_message(s, $urandom_range(100, 140), 0);
              runs_ideal_orders++;
            end
          end
        end
      end
    end
    wait_drained(400000, "runs of long orders");
    judge_orders("runs of long orders");
    check(ideal_orders == runs_ideal_orders, $sformatf(
          "runs of long orders: %0d of %0d orders held to the ideal bound", ideal_orders,
          runs_ideal_orders));
    runs_ideal_late = ideal_late;
    runs_ideal_excess = ideal_excess_max;
    runs_ideal_behind = ideal_behind_max;
    measure_latency = 1'b0;
    idle_after_seg = 0;
    seg_beats_min = 1;
  endtask

  task automatic phase_in_phase(int rounds);
    set_mix(100, 0, 0, 0);
    round_robin = 1'b1;
    rr_next = 0;
    seg_beats_min = 32;
    seg_beats_max = 32;
    idle_after_seg = 10;
    ready_pct = 100;
    decision_delay = 17;
    measure_latency = 1'b1;
    latency_max = 0;
    latency_count = 0;
    out_latency_max = 0;
    out_latency_count = 0;
    start_ideal();
    for (int k = 0; k < rounds; k++) begin
      for (int s = 0; s < SESSIONS; s++) queue_message(s, 400, 0);
    end
    wait_drained(400000, "in-phase orders");
    judge_orders("in-phase orders");
    in_phase_excess = out_excess_max;
    in_phase_ideal_orders = ideal_orders;
    in_phase_ideal_late = ideal_late;
    in_phase_ideal_excess = ideal_excess_max;
    in_phase_ideal_behind = ideal_behind_max;
    in_phase_latency_max = out_latency_max;
    in_phase_latency_count = out_latency_count;
    in_phase_editor_max = latency_max;
    in_phase_latency_worst = out_latency_worst;
    measure_latency = 1'b0;
    idle_after_seg = 0;
    seg_beats_min = 1;
  endtask

  // Host write of a session's next outbound 34
  task automatic set_out_seq(int session, int value);
    @(negedge clk);
    cmd_valid = 1'b1;
    cmd = '0;
    cmd.op = CMD_OUT_SEQ_WRITE;
    cmd.index = CMD_INDEX_W'(session);
    cmd.data[0] = !CLIENT;
    cmd.data[32+:SEQ_W] = SEQ_W'(value);
    @(negedge clk);
    cmd_valid = 1'b0;
    while (!rsp_valid) @(negedge clk);
    check(rsp.status == CST_OK, $sformatf("outbound 34 write of session %0d refused", session));
    out_seq[session] = value;
  endtask

  // Where a first quantum stood when a message of another session was offered
  int unsigned grown_probe_session;
  int unsigned grown_probe_length;
  int grown_probe_index;
  bit grown_probe_on;
  always @(posedge clk) begin
    if (grown_probe_on && grown_probe_index < 0 && u_dut.u_sched.i_new_valid
        && u_dut.u_sched.i_new_desc.session != SESSION_W'(grown_probe_session)) begin
      grown_probe_index = 4;
      if (u_dut.u_sched.q_active_r && u_dut.u_sched.q_r.session == SESSION_W'(grown_probe_session)
          && u_dut.u_sched.q_r.remaining > MSG_LEN_W'(grown_probe_length - 32)) begin
        grown_probe_index = u_dut.u_sched.q_r.index;
      end
    end
  end

  // An order A whose 34 goes from one digit to ten, and whose 9 goes from 95
  // to 104, so its first quantum leaves with two beats more. The editor adds
  // them after that quantum has left the scheduler, often while A's second
  // quantum is going out. An order B of another session ends 13 beats after
  // A and is decided 21 cycles after its last input beat, and must still
  // leave by its own 28 cycles. The decision of A sweeps from 9 cycles before
  // B's to 1 cycle before it, so that B is offered at beats 1 to 3 of A's
  // first quantum and during the quanta after it.
  int unsigned grown_offers[5];

  task automatic phase_grown(int rounds);
    if (!CLIENT) return;
    set_mix(100, 0, 0, 0);
    round_robin = 1'b1;
    seg_beats_min = 32;
    seg_beats_max = 32;
    idle_after_seg = 0;
    ready_pct = 100;
    seq_max = 9;
    grown_offers = '{default: 0};
    for (int k = 0; k < 2 * rounds; k++) begin
      // The second half of the rounds places 34 in the second stored line
      sender_bytes = (k < rounds) ? 0 : 28;
      for (int delay = 21; delay <= 29; delay++) begin
        int a;
        int b;
        int id;
        int late;
        a = k % SESSIONS;
        b = (k + 1) % SESSIONS;
        set_out_seq(a, 1000000000 + 1000 * k + delay);
        forced_delay = '{delay, 17};
        rr_next = a;
        queue_message(a, 117, 0);
        queue_message(b, 100, 0);
        grown_probe_session = a;
        grown_probe_length = msgs[last_queued[a]].bytes.size();
        grown_probe_index = -1;
        grown_probe_on = 1'b1;
        measure_latency = 1'b1;
        wait_drained(20000, "grown first quantum");
        measure_latency = 1'b0;
        grown_probe_on = 1'b0;
        if (grown_probe_index >= 0) grown_offers[grown_probe_index]++;
        id = last_queued[b];
        late = int'(msgs[id].first_cycle) - int'(msgs[id].end_cycle) - BUDGET_AFTER_HOLD_BEAT;
        check(msgs[id].first_cycle != 0 && msgs[id].dec_cycle - msgs[id].end_cycle == 17,
              $sformatf("grown first quantum: order %0d not measured", id));
        if (SESSIONS == 64) begin
          $display("grown first quantum: A decided %0d cycles after its end, B offered at beat %0d, first beat %0d cycles past its bound",
                   delay, grown_probe_index, late);
        end
        check(late <= 0, $sformatf(
              "grown first quantum: first beat %0d cycles past its own bound, A decided %0d cycles after its end, B offered at beat %0d",
              late, delay, grown_probe_index));
      end
    end
    check(grown_offers[2] != 0, "grown first quantum: no order offered with two beats of it left");
    sender_bytes = 0;
    seq_max = 9999;
    idle_after_seg = 0;
    seg_beats_min = 1;
  endtask

  initial begin
    flush_request = -1;
    sender_bytes = 0;
    seg_left = 0;
    seg_session = -1;
    idle_count = 0;
    idle_after_seg = 0;
    seg_beats_min = 1;
    seg_beats_max = 8;
    rr_next = 0;
    round_robin = 1'b0;
    for (int s = 0; s < SESSIONS; s++) begin
      last_id[s] = -1;
      last_queued[s] = -1;
    end
    measure_latency = 1'b0;
    host_pct = 10;
    seq_max = 9999;
    space_hist = '0;
    passed = 0;
    failed = 0;
    flushes = 0;
    force_beat = 1'b0;
    space_dropped = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    grown_probe_on = 1'b0;
    ideal = new(IDEAL_ALLOWANCE);
  end

endmodule
