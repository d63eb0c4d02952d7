// Hold buffers, exchange-out scheduling, abandoned messages and front-end limits

class alb_test_hold_base extends alb_test;
  function new(alb_env env);
    super.new(env);
  endfunction

  // The message padded in one field (58 unless told) to exactly this many bytes
  function string sized(alb_fix_msg m, int target, string tag = "58");
    string text;
    string base;
    if (m.index_of(tag) < 0) m.add(tag, "x");
    base = m.get(tag);
    for (int i = 0; i < 4; i++) begin
      int grow;
      text = m.build();
      if (text.len() == target) break;
      grow = m.get(tag).len() - base.len() + target - text.len();
      m.set(tag, grow > 0 ? {base, pad_of(grow)} : base);
    end
    text = m.build();

    // No message has 122 or 1,023 bytes, where BodyLength gains a digit; one byte more is taken
    if (text.len() == target - 1) begin
      m.set(tag, {m.get(tag), "x"});
      text = m.build();
    end
    alb_log::check(text.len() == target || (text.len() == target + 1 && (target == 122 ||
                                                                          target == 1023)),
                   $sformatf("message built with %0d bytes, wanted %0d", text.len(), target));
    return text;
  endfunction

  // Message without 10 and padded in 58 to this many bytes, ending with the SOH of 58
  function string unfinished(alb_fix_msg m, int length);
    string text;
    string prefix;
    m.add("58", "x");
    text = m.build();
    prefix = text.substr(0, find_text(text, {string'(SOH), "58="}) + 3);
    text = {prefix, pad_of(length - 1 - prefix.len()), string'(SOH)};
    alb_log::check(text.len() == length, $sformatf(
                   "unfinished message built with %0d bytes, wanted %0d", text.len(), length));
    return text;
  endfunction

  function string pad_of(int count);
    string pad = "";
    for (int i = 0; i < count; i++) pad = {pad, string'(8'(97 + i % 26))};
    return pad;
  endfunction

  task setup_load(int count);
    env.instrument_write(17, price("0.25"), quantity("1"), 50, 150, price("6010.00"), quantity(
                         "100000"), quantity("100000000"));
    env.key_add(HT_SYMBOL, "ESZ6", 17);
    env.key_add(HT_ACCOUNT, "ACC3", 3);
    env.account_write(3, huge(), huge());
    env.open_sessions(count);
  endtask

  function alb_fix_msg order(int session, string id);
    return new_order(session, id, "ACC3", "ESZ6", "1", "1", "6012.25");
  endfunction

  function alb_fix_msg heartbeat(int dir, int session);
    return header(dir, session, "0");
  endfunction

  task check_stopped();
    bit [31:0] low;
    bit [31:0] high;
    bit [63:0] want = 0;
    env.reg_read(REG_SESSION_STOPPED, low);
    env.reg_read(REG_SESSION_STOPPED + 4, high);
    for (int s = 0; s < sessions; s++) want[s] = env.model.stopped[s];
    alb_log::check({high, low} == want, $sformatf(
                   "SESSION_STOPPED %016x, model %016x", {high, low}, want));
  endtask
endclass

// 64 sessions hold unfinished messages until the pool runs out. Every filler holds 7 or 8
// pages and nothing completes, so each victim is abandoned when it takes its ninth page, as
// the unfinished message with the most bytes.
class alb_test_pool_exhaustion extends alb_test_hold_base;
  localparam int VICTIM_GAP = 58;
  localparam int VICTIM_REPLACE = 59;
  localparam int VICTIM_ORDER = 60;
  localparam int VICTIM_DUPLICATE = 61;
  localparam int VICTIM_RESET = 62;
  localparam int VICTIM_REPORT = 63;
  localparam int VICTIM_BYTES = 1000;
  // Free pages before each victim
  localparam int FREE_BEFORE_VICTIM = 40;

  string filler_tail[2][64];
  int round;

  function new(alb_env env);
    super.new(env);
  endfunction

  // Fills the pool of one direction to 40 free pages with 7- and 8-page fillers; the last
  // seven bytes (10=nnn and its SOH) are held back
  // A big filler, when given, holds the first 900 bytes of a 1,000-byte order (15 pages)
  task fill_pool(int dir, int victims[$], int big = -1);
    int fillers[$];
    int long_count;
    int big_pages = big >= 0 ? 15 : 0;
    for (int s = 0; s < sessions; s++) begin
      bit victim = s == big;
      foreach (victims[v]) if (victims[v] == s) victim = 1;
      if (!victim) fillers.push_back(s);
    end
    long_count = HOLD_PAGES - FREE_BEFORE_VICTIM - big_pages - 7 * fillers.size();
    alb_log::check(long_count >= 0 && long_count <= fillers.size(), $sformatf(
                   "pool fill: %0d fillers cannot hold %0d pages", fillers.size(),
                   HOLD_PAGES - FREE_BEFORE_VICTIM));
    foreach (fillers[k]) begin
      int s = fillers[k];
      int length = k < long_count ? 500 : 440;
      alb_fix_msg m = dir == DIR_CLIENT ? order(s, $sformatf("W%0d_%0d", s, round)) :
          heartbeat(dir, s);
      string text = sized(m, length);
      env.send(dir, s, text.substr(0, length - 8));
      filler_tail[dir][s] = text.substr(length - 7, length - 1);
    end
    if (big >= 0) begin
      string text = sized(order(big, $sformatf("BIG%0d", round)), VICTIM_BYTES);
      env.send(dir, big, text.substr(0, 899));
      filler_tail[dir][big] = text.substr(900, VICTIM_BYTES - 1);
    end
    env.emit(dir);
    round++;
  endtask

  task send_victim(int dir, int session, alb_fix_msg m);
    env.send(dir, session, sized(m, VICTIM_BYTES));
    env.emit(dir);
  endtask

  task finish_fillers(int dir);
    for (int s = 0; s < sessions; s++) begin
      if (filler_tail[dir][s] == "") continue;
      env.send(dir, s, filler_tail[dir][s]);
      filler_tail[dir][s] = "";
    end
    env.emit(dir);
  endtask

  virtual task run();
    alb_fix_msg m;
    alb_fix_msg fill;
    int victims[$];
    longint overflow_before[2];
    env.wait_init();
    if (sessions < 64) begin
      alb_log::check(0, "pool_exhaustion needs 64 sessions to fill the pool");
      return;
    end
    setup_load(sessions);

    // Orders that the duplicate and the fill refer to
    send_client(VICTIM_DUPLICATE, order(VICTIM_DUPLICATE, "P61"));
    send_client(VICTIM_REPLACE, order(VICTIM_REPLACE, "P59"));
    m = new_order(VICTIM_REPORT, "F63", "ACC3", "ESZ6", "1", "10", "6012.25");
    send_client(VICTIM_REPORT, m);
    env.drain();
    env.check_account(3);

    // Fillers on both inputs
    victims = '{VICTIM_GAP, VICTIM_REPLACE, VICTIM_ORDER, VICTIM_DUPLICATE, VICTIM_RESET};
    fill_pool(DIR_CLIENT, victims);
    victims = '{VICTIM_REPORT};
    fill_pool(DIR_EXCHANGE, victims);
    env.wait_inputs_idle();
    repeat (200) @(posedge env.ctrl_vif.clk);
    alb_log::check(env.parser[0].pages_used == HOLD_PAGES - FREE_BEFORE_VICTIM &&
                       env.parser[1].pages_used == HOLD_PAGES - FREE_BEFORE_VICTIM, $sformatf(
                   "pool model after the fillers: %0d and %0d pages, the test placed %0d",
                   env.parser[0].pages_used,
                   env.parser[1].pages_used,
                   HOLD_PAGES - FREE_BEFORE_VICTIM
                   ));
    overflow_before[0] = env.model.counters[CNT_OVERFLOW];
    overflow_before[1] = env.model.counters[CNT_OVERFLOW+CNT_DIR_STEP];

    // An order with a 34 above the expected number is a sequence gap with a record
    m = order(VICTIM_GAP, "V58");
    m.set("34", "6");
    env.next_seq[DIR_CLIENT][VICTIM_GAP]--;
    send_victim(DIR_CLIENT, VICTIM_GAP, m);

    // A replace with the expected 34 is rejected as overflow with a 35=9
    send_victim(DIR_CLIENT, VICTIM_REPLACE, replace(VICTIM_REPLACE, "V59", "P59", "ACC3", "ESZ6", "1",
                                                    "3", "6012.25"));

    // An order with the expected 34 is rejected as overflow
    send_victim(DIR_CLIENT, VICTIM_ORDER, new_order(VICTIM_ORDER, "V60", "ACC3", "ESZ6", "1", "5",
                                                    "6012.25"));

    // A resent order below the expected number is a PossDup drop
    m = order(VICTIM_DUPLICATE, "P61");
    m.set("34", "1");
    m.add("43", "Y");
    env.next_seq[DIR_CLIENT][VICTIM_DUPLICATE]--;
    send_victim(DIR_CLIENT, VICTIM_DUPLICATE, m);

    // A SequenceReset leaves a record and does not move the expected number
    m = header(DIR_CLIENT, VICTIM_RESET, "4");
    m.add("36", "500");
    send_victim(DIR_CLIENT, VICTIM_RESET, m);
    env.next_seq[DIR_CLIENT][VICTIM_RESET]--;

    // A fill leaves a record and changes no exposure
    fill = env.execution(VICTIM_REPORT, "F63", "", "F", "1", "ESZ6", "1", 6);
    fill.set("34", "1");
    fill.add("31", "6012.25");
    fill.add("32", "4");
    send_victim(DIR_EXCHANGE, VICTIM_REPORT, fill.copy());
    env.next_seq[DIR_EXCHANGE][VICTIM_REPORT] = 1;

    env.drain();
    alb_log::check(
        env.parser[0].abandoned_count == 5 && env.parser[1].abandoned_count == 1 &&
            env.model.counters[CNT_OVERFLOW] - overflow_before[0] == 5 &&
            env.model.counters[CNT_OVERFLOW+CNT_DIR_STEP] - overflow_before[1] == 1,
        $sformatf(
        "pool model abandoned %0d client and %0d exchange messages, the test expects 5 and 1",
        env.parser[0].abandoned_count, env.parser[1].abandoned_count));
    alb_log::check(
        env.model.counters[CNT_REASON_BASE+RSN_OVERFLOW] == 2 &&
            env.model.counters[CNT_POSS_DUP] == 1 && env.model.counters[CNT_SEQ_GAP] == 1 &&
            env.model.stopped[VICTIM_GAP] && !env.model.stopped[VICTIM_REPLACE] &&
            env.model.expected_in[DIR_CLIENT][VICTIM_GAP] == 1 &&
            env.model.expected_in[DIR_CLIENT][VICTIM_REPLACE] == 3 &&
            env.model.stopped[VICTIM_RESET] &&
            env.model.stopped[VICTIM_REPORT] && !env.model.stopped[VICTIM_ORDER] &&
            !env.model.stopped[VICTIM_DUPLICATE] &&
            env.model.expected_in[DIR_CLIENT][VICTIM_RESET] == 1 &&
            env.model.expected_in[DIR_EXCHANGE][VICTIM_REPORT] == 1,
        "model outcome of the abandoned messages differs from the test's own");
    check_stopped();
    env.check_account(3);
    env.check_position(17);

    // The fillers complete and pass
    finish_fillers(DIR_CLIENT);
    finish_fillers(DIR_EXCHANGE);
    env.drain();

    // The gap's sender goes on from the expected number after the release, and the refused
    // replace is sent again
    env.release_session(VICTIM_GAP);
    env.next_seq[DIR_CLIENT][VICTIM_GAP] = 1;
    send_client(VICTIM_GAP, order(VICTIM_GAP, "V58"));
    send_client(VICTIM_REPLACE, replace(VICTIM_REPLACE, "V59", "P59", "ACC3", "ESZ6", "1", "3",
                                        "6012.25"));

    // The client sends the rejected order again with the next number
    send_client(VICTIM_ORDER, new_order(VICTIM_ORDER, "V60", "ACC3", "ESZ6", "1", "5", "6012.25"));

    // The duplicate resent once more is dropped again, and the session goes on
    m = order(VICTIM_DUPLICATE, "P61");
    m.set("34", "1");
    m.add("43", "Y");
    env.next_seq[DIR_CLIENT][VICTIM_DUPLICATE]--;
    send_client(VICTIM_DUPLICATE, m);
    send_client(VICTIM_DUPLICATE, order(VICTIM_DUPLICATE, "Q61"));
    env.drain();

    // After the release the next order still carries 34=1, then the reset is replayed
    env.release_session(VICTIM_RESET);
    send_client(VICTIM_RESET, order(VICTIM_RESET, "Q62"));
    m = header(DIR_CLIENT, VICTIM_RESET, "4");
    m.add("43", "Y");
    m.add("36", "500");
    send_client(VICTIM_RESET, m);
    env.drain();
    env.release_session(VICTIM_RESET);
    env.next_seq[DIR_CLIENT][VICTIM_RESET] = 500;
    send_client(VICTIM_RESET, order(VICTIM_RESET, "R62"));

    // The exchange resends the fill with its number; a second copy is a PossDup drop
    env.release_session(VICTIM_REPORT);
    fill.add("43", "Y");
    env.send_exchange(VICTIM_REPORT, fill.copy());
    env.send_exchange(VICTIM_REPORT, fill.copy());
    env.next_seq[DIR_EXCHANGE][VICTIM_REPORT] = 2;
    send_client(VICTIM_REPORT, order(VICTIM_REPORT, "Q63"));
    env.drain();
    alb_log::check(env.model.find_order(VICTIM_REPORT, "F63") != null &&
                       env.model.find_order(VICTIM_REPORT, "F63").quantity == quantity("6") &&
                       env.model.net(17) == quantity("4"),
                   "model did not apply the replayed fill exactly once");
    check_stopped();
    env.check_account(3);
    env.check_position(17);
    order_read(VICTIM_REPORT, "F63");

    // The message that crosses the threshold is not always the one abandoned: with a filler
    // holding 900 bytes, a 600-byte order that takes the ninth page is stored and the big one
    // goes, and is rejected as overflow when it ends
    begin
      longint overflow = env.model.counters[CNT_OVERFLOW];
      longint rejected = env.model.counters[CNT_REASON_BASE+RSN_OVERFLOW];
      victims = '{VICTIM_GAP};
      fill_pool(DIR_CLIENT, victims, VICTIM_REPLACE);
      env.send(DIR_CLIENT, VICTIM_GAP, sized(order(VICTIM_GAP, "C58"), 600));
      env.emit(DIR_CLIENT);
      env.drain();
      alb_log::check(env.model.counters[CNT_OVERFLOW] == overflow &&
                         env.parser[0].current[VICTIM_REPLACE].abandoned, $sformatf(
                     "pool model did not abandon the 900-byte filler alone"));
      finish_fillers(DIR_CLIENT);
      env.drain();
      alb_log::check(env.model.counters[CNT_OVERFLOW] == overflow + 1 &&
                         env.model.counters[CNT_REASON_BASE+RSN_OVERFLOW] == rejected + 1,
                     "model outcome of the big filler");
    end
    env.check_account(3);
  endtask
endclass

// A message that runs into the 1,024-byte limit where the next message's tag-8 field starts.
// The tag-8 field ends the long one, so the next message is parsed normally.
class alb_test_limit_tag8 extends alb_test_hold_base;
  function new(alb_env env);
    super.new(env);
  endfunction

  // The long message and the next one, with a first segment of lead bytes and then 256-byte
  // segments, so that the 8 falls on every byte lane over the eight leads
  task send_pair(int dir, int position, int lead);
    alb_fix_msg next_message;
    string text;
    longint garbled = env.model.counters[dir_counter(CNT_GARBLED, dir)];
    int started = env.parser[dir].next_id;
    string id = $sformatf("G%0d_%0d", position, lead);
    if (dir == DIR_CLIENT) begin
      text = unfinished(order(3, id), position - 1);
      env.next_seq[dir][3]--;
      next_message = order(3, id);
    end else begin
      text = unfinished(heartbeat(dir, 3), position - 1);
      env.next_seq[dir][3]--;
      next_message = heartbeat(dir, 3);
    end
    text = {text, next_message.build()};
    env.driver[dir].push_segment(3, text.substr(0, lead - 1), 0);
    for (int start = lead; start < text.len(); start += 256)
      env.driver[dir].push_segment(3, text.substr(start, start + 255 < text.len() ? start + 255 :
                                                  text.len() - 1), 0);
    env.drain(20);
    alb_log::check(env.model.counters[dir_counter(CNT_GARBLED, dir)] == garbled + 1 &&
                       env.parser[dir].next_id == started + 2, $sformatf(
                   "framing model: the 8 at byte %0d gave %0d garbled of %0d messages",
                   position,
                   env.model.counters[dir_counter(CNT_GARBLED, dir)] - garbled,
                   env.parser[dir].next_id - started
                   ));

    // A message that the design dropped would shift every later decision, so it is reported
    // here and the expected number is written again
    if (env.decision_pending[dir].size() > 0) begin
      alb_log::check(0, $sformatf(
                     "%s: the message after the long one, 8 at byte %0d with a %0d-byte lead, was never decided",
                     dir == DIR_CLIENT ? "client in" : "exchange in",
                     position,
                     lead
                     ));
      env.decision_pending[dir].delete();
      env.sb.pending[env.sb.slot(dir == DIR_CLIENT ? OUT_EXCHANGE : OUT_CLIENT, 3, SRC_FORWARD)].delete();
      env.session_write(3, dir == DIR_CLIENT ? 1 : 2, env.next_seq[DIR_CLIENT][3],
                        env.next_seq[DIR_EXCHANGE][3]);
    end
  endtask

  virtual task run();
    env.wait_init();
    setup_example(3, 1);

    // The next message's 8 falls on byte 1,021 to 1,027 of the long one's stream
    for (int dir = 0; dir < 2; dir++)
      for (int position = 1021; position <= 1027; position++)
        for (int lead = 1; lead <= 8; lead++) send_pair(dir, position, lead);
    env.check_account(3);
  endtask
endclass

// SESSION_FLUSH while client in takes a beat every cycle: the flush must act before the
// session's next segment arrives, without an idle input cycle
class alb_test_flush_line_rate extends alb_test_hold_base;
  localparam int FLUSHED = 3;
  int burst_orders;

  function new(alb_env env);
    super.new(env);
  endfunction

  // Orders and heartbeats of every other session in whole 256-byte segments, a beat per cycle
  task burst(int orders);
    for (int n = 0; n < orders; n++) begin
      int s = n % 16;
      if (s == FLUSHED) continue;
      env.send(DIR_CLIENT, s, order(s, $sformatf("B%0d", burst_orders++)).build());
      env.send(DIR_EXCHANGE, s, sized(heartbeat(DIR_EXCHANGE, s), 100));
    end
    env.emit(DIR_CLIENT);
    env.emit(DIR_EXCHANGE);
  endtask

  virtual task run();
    string partial;
    string partial_report;
    int cut;
    longint stalled_before;
    longint accepted_before;
    longint write_cycle;
    env.wait_init();
    setup_load(16);

    // Half an order of the flushed session waits in the framer, cut inside the price so that
    // a converter that kept its digits would misread the next price
    partial = order(FLUSHED, "N1").build();
    cut = find_text(partial, {string'(SOH), "44="}) + 6;
    env.next_seq[DIR_CLIENT][FLUSHED]--;
    env.driver[0].push_segment(FLUSHED, partial.substr(0, cut - 1), 0);
    partial_report = sized(heartbeat(DIR_EXCHANGE, FLUSHED), 100);
    env.next_seq[DIR_EXCHANGE][FLUSHED]--;
    env.driver[1].push_segment(FLUSHED, partial_report.substr(0, 60), 0);
    env.wait_inputs_idle();

    env.driver[0].count_stalls = 1;
    burst(240);
    repeat (150) @(posedge env.ctrl_vif.clk);
    alb_log::check(env.driver[0].beats.size() > 400, "flush burst too short");
    stalled_before = env.driver[0].stalled;
    accepted_before = env.driver[0].accepted;
    write_cycle = g_cycle;
    env.reg_write(REG_SESSION_FLUSH, FLUSHED);
    env.parser[0].flush(FLUSHED);
    env.parser[1].flush(FLUSHED);

    // The rest of the flushed order is discarded, the next order passes with 34=1
    env.send(DIR_CLIENT, FLUSHED, partial.substr(cut, partial.len() - 1));
    env.send(DIR_CLIENT, FLUSHED, order(FLUSHED, "N2").build());
    env.send(DIR_EXCHANGE, FLUSHED, partial_report.substr(61, partial_report.len() - 1));
    env.send(DIR_EXCHANGE, FLUSHED, heartbeat(DIR_EXCHANGE, FLUSHED).build());
    burst(240);
    while (env.driver[0].beats.size() > 0) @(posedge env.ctrl_vif.clk);
    alb_log::check(env.driver[0].stalled == stalled_before &&
                       env.driver[0].accepted - accepted_before >= g_cycle - write_cycle - 2,
                   $sformatf(
                   "client in was idle or stalled around the flush: %0d beats in %0d cycles, %0d stalls",
                   env.driver[0].accepted - accepted_before,
                   g_cycle - write_cycle,
                   env.driver[0].stalled - stalled_before
                   ));
    env.drain();

    // Flush while the session's own segment streams in. The partial message is dropped and
    // the rest of the segment is discarded up to the next message, which must pass.
    begin
      alb_fix_msg long_order = order(FLUSHED, "N3");
      string text = sized(long_order, 1000);
      longint discarded_before;
      bit [31:0] counter;
      env.next_seq[DIR_CLIENT][FLUSHED]--;
      env.driver[0].push_segment(FLUSHED, text.substr(0, 40), 0);
      env.wait_inputs_idle();
      env.reg_read(REG_COUNTER + 8 * CNT_DISCARD_BYTES, counter);
      discarded_before = counter;
      burst(40);
      env.send(DIR_CLIENT, FLUSHED, {text.substr(41, text.len() - 1), order(FLUSHED, "N4").build()
               });
      env.emit(DIR_CLIENT);
      burst(120);
      while (!(env.driver[0].current != null && env.driver[0].current.user == FLUSHED))
        @(posedge env.ctrl_vif.clk);
      env.reg_write(REG_SESSION_FLUSH, FLUSHED);
      env.parser[0].flush(FLUSHED);
      env.parser[1].flush(FLUSHED);
      env.wait_inputs_idle();
      env.drain();

      // The flush lands somewhere between the write and the end of the long order, so the
      // discarded bytes are checked against that window rather than the model's one value
      env.reg_read(REG_COUNTER + 8 * CNT_DISCARD_BYTES, counter);
      alb_log::check(counter - discarded_before >= 1 &&
                         counter - discarded_before <= text.len() - 41, $sformatf(
                     "flush in a streaming segment: %0d bytes discarded, expected 1 to %0d",
                     counter - discarded_before,
                     text.len() - 41
                     ));
      env.counter_unchecked[CNT_DISCARD_BYTES] = 1;
    end
    env.check_account(3);
  endtask
endclass

// Every session completes messages at the same point of the round robin at the target load.
// Half the sessions send equal 100-byte orders, two or three ending in each segment, others
// 400-byte orders, and some alternate 400 and 100 bytes, where the predecessor's emission can
// set the bound.
class alb_test_in_phase extends alb_test_hold_base;
  localparam int SHORT = 0;
  localparam int LONG = 1;
  localparam int ALTERNATE = 2;

  function new(alb_env env);
    super.new(env);
  endfunction

  function int next_length(int kind, int n);
    case (kind)
      SHORT: return n == 0 ? $urandom_range(160, 100) : 100;
      LONG: return n == 0 ? $urandom_range(400, 100) : 400;
      default: return n % 2 == 0 ? 400 : 100;
    endcase
  endfunction

  virtual task run();
    int volume = 8000;
    int kind[64];
    int orders = 0;
    void'($value$plusargs("VOLUME=%d", volume));
    env.wait_init();
    setup_load(sessions);
    for (int d = 0; d < 2; d++) begin
      env.segment_min[d] = 256;
      env.segment_max[d] = 256;
      env.paced[d] = 1;
    end
    env.exchange_out.check_quanta = 1;

    for (int s = 0; s < sessions; s++) begin
      int pick = $urandom_range(9);
      int sent = 0;
      kind[s] = pick < 5 ? SHORT : (pick < 8 ? LONG : ALTERNATE);
      for (int n = 0; sent < volume; n++) begin
        int length = next_length(kind[s], n);
        alb_fix_msg report = header(DIR_EXCHANGE, s, "8");
        alb_fix_msg entry = new_order(s, $sformatf("%0d_%0d", s, n), "ACC3", "ESZ6", "1", "1",
                                      "6012");
        // Short orders are padded in their ClOrdID, which leaves room for no 58
        env.send(DIR_CLIENT, s, sized(entry, length, length < 110 ? "11" : "58"));
        report.add("37", "X");
        report.add("11", $sformatf("U%0d_%0d", s, n));
        report.add("17", "E");
        report.add("150", "0");
        report.add("39", "0");
        report.add("151", "1");
        env.send(DIR_EXCHANGE, s, sized(report, length, "37"));
        sent += length;
        orders++;
      end
    end

    @(negedge env.ctrl_vif.clk);
    env.driver[0].count_stalls = 1;
    env.driver[1].count_stalls = 1;
    env.emit(DIR_CLIENT);
    env.emit(DIR_EXCHANGE);
    env.drain();
    $display("in phase: %0d orders, input stall cycles %0d and %0d", orders, env.driver[0].stalled,
             env.driver[1].stalled);
    $display("first-byte latency: maximum %0d, %0d orders bounded by their predecessor, up to %0d",
             env.sb.first_byte_max, env.sb.followers, env.sb.follower_max);
    env.check_stalls();
    alb_log::check(
        env.decision_max[0] <= 24 && env.decision_max[1] <= 24, $sformatf(
        "decision latency %0d / %0d cycles exceeds 24", env.decision_max[0], env.decision_max[1]));
    alb_log::check(env.sb.first_byte_late == 0, $sformatf(
                   "first-byte latency over its bound for %0d orders, worst %s",
                   env.sb.first_byte_late,
                   env.sb.first_byte_worst
                   ));
    env.sb.check_ideal(3000);
    alb_log::check(env.sb.first_byte_count == orders && env.sb.followers > 0, $sformatf(
                   "cover: %0d of %0d orders measured, %0d bounded by their predecessor",
                   env.sb.first_byte_count,
                   orders,
                   env.sb.followers
                   ));
  endtask
endclass

// Random order flow with rejects, reports and host messages on client out while the copy port
// takes beats at a ready rate that changes every few hundred cycles
class alb_test_copy_stream extends alb_test_random_base;
  function new(alb_env env);
    super.new(env);
  endfunction

  task vary_copy_ready(ref bit done);
    while (!done) begin
      env.copy.ready_percent = $urandom_range(4) == 0 ? 100 : $urandom_range(90, 5);
      repeat ($urandom_range(600, 100)) @(posedge env.ctrl_vif.clk);
    end
    env.copy.ready_percent = 100;
  endtask

  virtual task run();
    int messages = 600;
    bit done = 0;
    longint beats_before;
    void'($value$plusargs("MESSAGES=%d", messages));
    env.wait_init();
    if (env.copy == null) begin
      alb_log::check(0, "the client-out copy port is not connected in this testbench");
      return;
    end
    setup_universe(sessions < 16 ? sessions : 16, 6, 6);
    env.segment_min[DIR_CLIENT] = 16;
    env.segment_max[DIR_CLIENT] = 256;
    env.client_out.ready_percent = 70;
    env.exchange_out.ready_percent = 80;
    env.sb.watch_exchange = 1;
    env.exchange_auto = 1;

    // A host that does not read the copy port holds client out after one beat
    env.copy.ready_percent = 0;
    for (int s = 0; s < 4; s++) begin
      alb_fix_msg m = header(DIR_CLIENT, s, "B");
      m.add("58", "held by the copy port");
      send_client(s, m);
    end
    repeat (400) @(posedge env.ctrl_vif.clk);
    beats_before = env.client_out.beats;
    repeat (600) @(posedge env.ctrl_vif.clk);
    alb_log::check(env.client_out.beats == beats_before && beats_before <= 1, $sformatf(
                   "client out took %0d beats while the copy port was never ready",
                   env.client_out.beats
                   ));
    env.copy.ready_percent = 100;
    env.drain();

    fork
      vary_copy_ready(done);
    join_none
    for (int n = 0; n < messages; n += 50) begin
      traffic(50);
      if (n % 150 == 0) begin
        alb_fix_msg m = new();
        m.add("35", "0");
        m.add("34", "1");
        m.add("49", "GATE");
        m.add("56", "DESK7");
        env.send_host(0, n % session_count, 1, m.build());
      end
    end
    env.drain();
    done = 1;
    env.drain();
    check_all_exposure();
    $display("copy port: %0d beats, %0d messages, client out ahead %0d cycles, copy ahead %0d cycles",
             env.copy.copy_count, env.copy.messages, env.copy.client_ahead_cycles,
             env.copy.copy_ahead_cycles);
    alb_log::check(env.copy.messages == env.sb.received[OUT_CLIENT], $sformatf(
                   "copy port carried %0d messages, client out %0d",
                   env.copy.messages,
                   env.sb.received[OUT_CLIENT]
                   ));
    alb_log::check(env.copy.client_ahead_cycles > 0 && env.copy.copy_ahead_cycles > 0,
                   "cover: neither port waited for the other");
  endtask
endclass

// COPY_ENABLE switched under client-out traffic. While the bit is clear the copy port is held not
// ready from the end of the last copied message on, and while it is set it takes beats at a
// random rate.
class alb_test_copy_enable extends alb_test_random_base;
  int rounds;
  bit switched_off;
  longint held_cycles;
  longint held_beats;
  // Windows with client-out messages waiting from start to end, and those in which client out
  // took no more beats than a port in step with a stalled copy can
  int busy_windows;
  int stalled_windows;

  function new(alb_env env);
    super.new(env);
  endfunction

  function int client_waiting();
    int count = 0;
    for (int s = 0; s < 64; s++)
      for (int source = 0; source < 3; source++)
        count += env.sb.pending[env.sb.slot(OUT_CLIENT, s, source)].size();
    return count;
  endfunction

  task switch_copy(ref bit done);
    while (!done) begin
      int hold = $urandom_range(800, 200);
      int waiting;
      int waited = 0;
      longint beats_before;
      env.copy.ready_percent = $urandom_range(3) == 0 ? 100 : $urandom_range(90, 10);
      repeat ($urandom_range(500, 100)) @(posedge env.ctrl_vif.clk);
      env.reg_write(REG_CONTROL, 0);

      // A message already offered when the write was answered is still copied whole
      while (!env.copy.settled() && waited++ < 20000) @(posedge env.ctrl_vif.clk);
      alb_log::check(env.copy.settled(), "a copied message never finished on the copy port");

      env.copy.ready_percent = 0;
      waiting = client_waiting();
      beats_before = env.client_out.beats;
      repeat (hold) @(posedge env.ctrl_vif.clk);
      held_cycles += hold;
      held_beats += env.client_out.beats - beats_before;
      if (waiting > 0 && client_waiting() > 0) begin
        busy_windows++;
        if (env.client_out.beats - beats_before <= 2) stalled_windows++;
      end

      env.reg_write(REG_CONTROL, 2);
      rounds++;
    end
    env.copy.ready_percent = 100;
    switched_off = 1;
  endtask

  virtual task run();
    int messages = 1200;
    bit done = 0;
    bit [31:0] value;
    void'($value$plusargs("MESSAGES=%d", messages));
    env.wait_init();
    if (env.copy == null) begin
      alb_log::check(0, "the client-out copy port is not connected in this testbench");
      return;
    end
    env.reg_read(REG_CONTROL, value);
    alb_log::check(value == 32'h2, $sformatf("CONTROL reads %08x after reset, expected 00000002",
                                            value));

    setup_universe(sessions < 16 ? sessions : 16, 6, 6);
    env.segment_min[DIR_CLIENT] = 16;
    env.segment_max[DIR_CLIENT] = 256;
    env.client_out.ready_percent = 80;
    env.exchange_out.ready_percent = 80;
    env.sb.watch_exchange = 1;
    env.exchange_auto = 1;

    fork
      switch_copy(done);
    join_none
    for (int n = 0; n < messages; n += 50) begin
      traffic(50);
      if (n % 150 == 0) begin
        alb_fix_msg m = new();
        m.add("35", "0");
        m.add("34", "1");
        m.add("49", "GATE");
        m.add("56", "DESK7");
        env.send_host(0, n % session_count, 1, m.build());
      end
    end
    env.drain();
    done = 1;
    wait (switched_off);
    env.drain();
    check_all_exposure();

    $display("copy enable: %0d switches, %0d messages copied, %0d not copied (%0d beats), %0d and %0d writes answered inside a message (clear, set), client out took %0d beats in %0d cycles with the copy port not ready",
             2 * rounds, env.copy.copied_messages, env.copy.skipped_messages,
             env.copy.skipped_beats, env.copy.switches_inside[0], env.copy.switches_inside[1],
             held_beats, held_cycles);
    alb_log::check(stalled_windows == 0, $sformatf(
                   "client out took at most two beats in %0d of %0d windows of 200 to 800 cycles while COPY_ENABLE was clear and the copy port not ready, with messages waiting",
                   stalled_windows, busy_windows));
    alb_log::check(env.copy.messages == env.copy.copied_messages, $sformatf(
                   "copy port carried %0d messages, %0d were copied on client out",
                   env.copy.messages,
                   env.copy.copied_messages
                   ));
    alb_log::check(
        rounds >= 8 && env.copy.copied_messages > 0 && env.copy.skipped_messages > 0 &&
            env.copy.switches_inside[0] > 0 && env.copy.switches_inside[1] > 0 && held_beats > 0 &&
            busy_windows > 0,
        $sformatf(
        "cover: %0d rounds, copied and skipped messages, a write answered inside a message both ways, client out moving while the copy port is held",
        rounds));
  endtask
endclass
