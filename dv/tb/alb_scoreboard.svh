// Check log and the output scoreboard

class alb_log;
  static int passed;
  static int failed;
  static int quiet_after = 200;

  // Counts only failures, for protocol answers that every access gets
  static function void require(bit ok, string what);
    if (!ok) check(0, what);
  endfunction

  static function void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= quiet_after) $error("%s", what);
      else if (failed == quiet_after + 1) $error("further failures are counted only");
      else $error("failure %0d", failed);
    end
  endfunction
endclass

typedef class alb_order;

class alb_expected;
  string text;
  int session;
  bit renumber;
  longint in_cycle;
  // Its message in the ideal schedule, -1 for none
  int ideal_index = -1;
  string what;
  // Order entry that a forwarded D or G inserted
  alb_order order;
  // Client op that a reject report answers
  alb_rx_msg op;
endclass

// One slot of a session's RefSeqNum map
class alb_sent_entry;
  longint unsigned number;
  bit from_client;
  string client_seq;
  alb_order order;
  // First beat on exchange out, and the entry that the slot held before
  longint first_cycle;
  alb_sent_entry previous;
  // Left exchange out matching no expectation, so only its number is known
  bit unmatched;
endclass

class alb_admin_expected;
  int cause;
  int session;
  string text;
  bit is_record;
  bit [63:0] record;
endclass

// Sources feeding one output session: forwarded traffic, reject reports, host messages
localparam int SRC_FORWARD = 0;
localparam int SRC_REJECT = 1;
localparam int SRC_HOST = 2;
localparam int OUT_EXCHANGE = 0;
localparam int OUT_CLIENT = 1;
localparam int REJECT_CREDITS = 16;

class alb_scoreboard;
  int sessions;
  alb_expected pending[2*64*3][$];
  longint unsigned next_seq[2][64];
  alb_admin_expected admin_pending[2][$];
  int received[2];
  string last_text[2][64];
  // RefSeqNum map: the last 16 renumbered messages of each session on exchange out, in slot
  // n mod 16. Entries are stored when the last byte arrives and keep the cycle of their first
  // beat, so the model looks up the slot as it stood at any recent cycle.
  alb_sent_entry sent_map[64][16];
  longint last_exec_id;
  int trace_latency;
  int admin_received;
  longint first_byte_max;
  int first_byte_count;
  // First-byte latency against each message's own bound
  int first_byte_target = 28;
  int first_byte_late;
  longint first_byte_worst_excess;
  string first_byte_worst;
  int followers;
  longint follower_max;
  // Each session's last forwarded message: its last input beat, its start,
  // last beat, beats and the cut-in first beats on exchange out
  longint last_in[64];
  longint last_start[64];
  longint last_end[64];
  int last_beats[64];
  int last_cuts[64];
  bit has_last[64];
  // Ideal schedule of exchange out, the first and last beat and the ClOrdID that each of its
  // messages had there, and the client message decided last
  alb_ideal ideal;
  longint ideal_seen[$];
  longint ideal_done[$];
  string ideal_name[$];
  int ideal_last = -1;
  // Cycles of the beats of each session's message in progress on exchange out
  longint exchange_beats[64][$];
  // Forwarded exchange-out orders seen, for the exchange model
  mailbox #(string) exchange_seen[64];
  bit watch_exchange;
  // Decided client ops that took a reject credit, kept while an exchange decision may still
  // look back at them
  alb_rx_msg credit_ops[$];
  int credit_passes;
  int credits_max;
  alb_rx_msg last_decided[2];
  // Outbound counter write of an output session, from its command to its answer plus the
  // editor's lead. A message whose first beat left in that span may carry either counter.
  bit counter_write_open[2][64];
  longint unsigned counter_write_value[2][64];
  longint counter_write_from[2][64];
  longint counter_write_until[2][64];
  int counter_write_between;
  int counter_write_new;
  // The model's stored and edited text of the message that receive matched last, empty when
  // it matched none
  string matched_stored;
  string matched_edited;

  function new(int sessions);
    this.sessions = sessions;
    void'($value$plusargs("TRACE_LATENCY=%d", trace_latency));
    for (int s = 0; s < 64; s++) exchange_seen[s] = new();
    ideal = new(IDEAL_ALLOWANCE);
    reset();
  endfunction

  function void reset();
    foreach (pending[i]) pending[i].delete();
    foreach (sent_map[s, n]) sent_map[s][n] = null;
    foreach (admin_pending[d]) admin_pending[d].delete();
    for (int o = 0; o < 2; o++) for (int s = 0; s < 64; s++) next_seq[o][s] = 1;
    last_exec_id = 0;
    foreach (has_last[s]) has_last[s] = 0;
    credit_ops.delete();
    last_decided = '{null, null};
    ideal.clear();
    ideal_seen.delete();
    ideal_done.delete();
    ideal_name.delete();
    ideal_last = -1;
    foreach (exchange_beats[s]) exchange_beats[s].delete();
    foreach (counter_write_open[o, s]) counter_write_open[o][s] = 0;
  endfunction

  // Counter write from its command on; the test sets counter_write_until once it is answered
  function void counter_write(int out, int session, longint unsigned value, longint from);
    counter_write_open[out][session] = 1;
    counter_write_value[out][session] = value;
    counter_write_from[out][session] = from;
    counter_write_until[out][session] = 64'h7fff_ffff_ffff_ffff;
  endfunction

  function void take_counter_write(int out, int session, string text, longint first_cycle);
    if (!counter_write_open[out][session] || first_cycle < counter_write_from[out][session]) return;
    if (first_cycle <= counter_write_until[out][session]) begin
      counter_write_between++;
      if (field_value(text, "34") != $sformatf("%0d", counter_write_value[out][session])) return;
      counter_write_new++;
    end
    next_seq[out][session] = counter_write_value[out][session];
    counter_write_open[out][session] = 0;
  endfunction

  // Hook for every client decision on the probe, ahead of the model's handling of it. A
  // message that the model then forwards takes this entry.
  function void ideal_decision(int session, longint last_beat);
    ideal_last = ideal.add(session, last_beat, g_cycle);
    ideal_seen.push_back(-1);
    ideal_done.push_back(-1);
    ideal_name.push_back("");
  endfunction

  function void exchange_beat(int session, longint cycle, bit first);
    if (first) exchange_beats[session].delete();
    exchange_beats[session].push_back(cycle);
  endfunction

  function int slot(int out, int session, int source);
    return (out * 64 + session) * 3 + source;
  endfunction

  function void expect_out(int out, int session, int source, string text, bit renumber,
                           longint in_cycle, string what, alb_order order = null,
                           alb_rx_msg op = null);
    alb_expected item = new();
    item.text = text;
    item.order = order;
    item.op = op;
    if (op != null && op.dir == DIR_CLIENT) op.rejected = 1;
    item.renumber = renumber;
    item.in_cycle = in_cycle;
    item.what = what;
    if (out == OUT_EXCHANGE && source == SRC_FORWARD && ideal_last >= 0 &&
        ideal.session[ideal_last] == session && ideal.decided[ideal_last] == g_cycle) begin
      item.ideal_index = ideal_last;
      ideal.forwarded[ideal_last] = 1;
      ideal_name[ideal_last] = field_value(text, "11");
      ideal_last = -1;
    end
    pending[slot(out, session, source)].push_back(item);
  endfunction

  function void expect_admin(int dir, int cause, int session, string text);
    alb_admin_expected item = new();
    item.cause = cause;
    item.session = session;
    item.text = text;
    admin_pending[dir].push_back(item);
  endfunction

  function void expect_admin_record(int dir, int session, bit [63:0] record);
    alb_admin_expected item = new();
    item.cause = ADM_ABANDONED;
    item.session = session;
    item.is_record = 1;
    item.record = record;
    admin_pending[dir].push_back(item);
  endfunction

  function int outstanding();
    int n = 0;
    foreach (pending[i]) n += pending[i].size();
    foreach (admin_pending[d]) n += admin_pending[d].size();
    return n;
  endfunction

  function string expected_text(alb_expected item, int out, int session, int source);
    string wanted = item.text;
    // 35=8 rejects leave in one queue, so their 17 counts up across all sessions
    if (source == SRC_REJECT && find_text(wanted, {string'(SOH), "35=8", string'(SOH)}) > 0)
      wanted = frame_message(replace_field(wanted, "17", $sformatf("%0d", last_exec_id + 1)));
    return item.renumber ? renumber_message(wanted, next_seq[out][session]) : wanted;
  endfunction

  // A whole message arrived on an output session. It should be the oldest expected message of
  // one source; a match further back means the ones before it are missing.
  function void receive(int out, int session, string text, longint first_cycle, int beats = 0,
                        int cuts = 0);
    string names[2] = '{"exchange out", "client out"};
    string candidates = "";
    received[out]++;
    last_text[out][session] = text;
    take_counter_write(out, session, text, first_cycle);
    matched_stored = "";
    matched_edited = "";
    for (int depth = 0; depth < 8; depth++) begin
      for (int source = 0; source < 3; source++) begin
        int index = slot(out, session, source);
        alb_expected item;
        string wanted;
        if (pending[index].size() <= depth) continue;
        item   = pending[index][depth];
        wanted = expected_text(item, out, session, source);
        if (depth == 0)
          candidates = {candidates, $sformatf("\n  expected (%s): %s", item.what, show(wanted))};
        if (wanted != text) continue;
        for (int k = 0; k < depth; k++) begin
          alb_expected lost = pending[index].pop_front();
          alb_log::check(
              0, $sformatf(
              "%s session %0d: %s never sent: %s", names[out], session, lost.what, show(lost.text)
              ));
        end
        void'(pending[index].pop_front());
        matched_stored = item.text;
        matched_edited = wanted;
        if (out == OUT_CLIENT && source == SRC_REJECT && item.op != null)
          item.op.report_out = g_cycle;
        if (item.renumber) next_seq[out][session]++;
        if (source == SRC_REJECT && find_text(wanted, {string'(SOH), "35=8", string'(SOH)}) > 0)
          last_exec_id++;
        alb_log::check(1, "");
        if (out == OUT_EXCHANGE && source == SRC_FORWARD) begin
          longint latency = first_cycle - item.in_cycle;
          if (latency > first_byte_max) first_byte_max = latency;
          if (trace_latency > 0 && latency > trace_latency)
            $display(
                "first-byte latency %0d: session %0d, last input beat at cycle %0d, %s",
                latency,
                session,
                item.in_cycle,
                show(
                    text
                )
            );
          first_byte_count++;
          check_first_byte(item, session, first_cycle, beats, cuts, text);
        end
        if (out == OUT_EXCHANGE && source == SRC_HOST) begin
          foreach (exchange_beats[session][k]) ideal.host_beat(exchange_beats[session][k]);
          ideal.host_message(session, exchange_beats[session][0], exchange_beats[session][$]);
        end
        if (out == OUT_EXCHANGE && item.renumber) begin
          alb_sent_entry entry = new();
          entry.number = next_seq[out][session] - 1;
          entry.from_client = source == SRC_FORWARD;
          entry.client_seq = field_value(item.text, "34");
          entry.order = item.order;
          entry.first_cycle = first_cycle;
          entry.previous = sent_map[session][entry.number%16];
          if (entry.previous != null && entry.previous.previous != null)
            entry.previous.previous.previous = null;
          sent_map[session][entry.number%16] = entry;
        end
        if (out == OUT_EXCHANGE && watch_exchange) void'(exchange_seen[session].try_put(text));
        return;
      end
    end

    // Nothing matches: keep the expectations and follow the numbers that the design used
    alb_log::check(0, $sformatf(
                   "%s session %0d: unexpected message %s%s",
                   names[out],
                   session,
                   show(
                       text
                   ),
                   candidates == "" ? "\n  nothing expected" : candidates
                   ));
    if (field_value(text, "34") != "") next_seq[out][session] = field_value(text, "34").atoi() + 1;
    if (out == OUT_EXCHANGE && field_value(text, "34") != "") begin
      alb_sent_entry entry = new();
      entry.number = next_seq[out][session] - 1;
      entry.unmatched = 1;
      entry.first_cycle = first_cycle;
      entry.previous = sent_map[session][entry.number%16];
      if (entry.previous != null) entry.previous.previous = null;
      sent_map[session][entry.number%16] = entry;
    end
    if (out == OUT_CLIENT && find_text(
            text, {string'(SOH), "37=NONE", string'(SOH)}
        ) > 0 && find_text(
            text, {string'(SOH), "35=8", string'(SOH)}
        ) > 0)
      last_exec_id = field_value(text, "17").atoi();
  endfunction

  // A message leaves by its own target, or later by the bound that its session's previous
  // message A sets. When this message ended before A started, that is A's own target plus
  // A's beats and the first beats that cut into A, plus 4; otherwise it is A's last beat
  // plus 5.
  function void check_first_byte(alb_expected item, int session, longint first_cycle, int beats,
                                 int cuts, string text);
    longint bound = item.in_cycle + first_byte_target;
    longint latency = first_cycle - item.in_cycle;
    longint session_bound = 0;
    if (has_last[session]) begin
      if (item.in_cycle < last_start[session])
        session_bound = last_in[session] + first_byte_target + last_beats[session]
            + last_cuts[session] + 4;
      else session_bound = last_end[session] + 5;
    end
    if (has_last[session] && session_bound > bound) begin
      bound = session_bound;
      followers++;
      if (latency > follower_max) follower_max = latency;
    end
    if (first_cycle > bound) begin
      first_byte_late++;
      if (first_byte_late == 1 || first_cycle - bound > first_byte_worst_excess) begin
        first_byte_worst_excess = first_cycle - bound;
        first_byte_worst = $sformatf(
            "by %0d cycles, session %0d, %0d bytes, last input beat at cycle %0d, first byte at %0d, bound %0d",
            first_cycle - bound,
            session,
            item.text.len(),
            item.in_cycle,
            first_cycle,
            bound
        );
      end
    end
    if (item.ideal_index >= 0) begin
      ideal.beats[item.ideal_index] = ideal.edited_beats(item.text, text);
      ideal_seen[item.ideal_index] = first_cycle;
      ideal_done[item.ideal_index] = g_cycle;
    end

    has_last[session] = 1;
    last_in[session] = item.in_cycle;
    last_start[session] = first_cycle;
    last_end[session] = g_cycle;
    last_beats[session] = beats;
    last_cuts[session] = cuts;
  endfunction

  // Every client op except 0, 1, 2, 3, 4, 5 and A can end in a reject report, so it needs a
  // reject credit before it issues
  function bit takes_reject_credit(alb_rx_msg m);
    string msg_type = m.value(35);
    return !(msg_type == "0" || msg_type == "1" || msg_type == "2" || msg_type == "3" ||
             msg_type == "4" || msg_type == "5" || msg_type == "A");
  endfunction

  // Last cycle in which a decided client op can still hold its reject credit: its decision,
  // or the last beat of its report when rejected. A report still to come holds it up to now.
  function longint credit_release(alb_rx_msg op);
    if (!op.rejected) return op.decided;
    return op.report_out < 0 ? g_cycle : op.report_out;
  endfunction

  // Most reject credits that the decided client ops can have held in one cycle from first to
  // now. An op holds its credit from issue, which is no earlier than its last input beat.
  function int credits_held(longint first);
    int most = 0;
    foreach (credit_ops[i]) begin
      longint point = credit_ops[i].cycle > first ? credit_ops[i].cycle : first;
      int held = 0;
      if (point > g_cycle || credit_release(credit_ops[i]) < point) continue;
      foreach (credit_ops[j])
        if (credit_ops[j].cycle <= point && credit_release(credit_ops[j]) >= point) held++;
      if (held > most) most = held;
    end
    return most;
  endfunction

  // Decision order across directions. An op decided now must not leave behind an undecided op
  // of the other direction that completed earlier (oldest is that direction's oldest undecided
  // op). The one exception is an exchange op passing a client op that waits for one of the
  // 16 reject credits. Client ops issue in completion order, so while oldest waits every
  // credit is held by a client op decided before it, and we accept the pass only when those
  // ops can have held all 16 in some cycle since the exchange op completed.
  function void check_decision_order(int dir, alb_rx_msg m, alb_rx_msg oldest);
    alb_rx_msg previous = last_decided[DIR_CLIENT];
    int held = 0;
    bit credits_out;
    string behind = "";
    last_decided[dir] = m;
    if (dir == DIR_CLIENT && takes_reject_credit(m)) credit_ops.push_back(m);
    if (dir == DIR_EXCHANGE) held = credits_held(m.cycle);
    if (held > credits_max) credits_max = held;
    credits_out = held >= REJECT_CREDITS;

    // Later exchange ops completed no earlier than this one
    if (dir == DIR_EXCHANGE)
      for (int i = credit_ops.size() - 1; i >= 0; i--)
        if ((!credit_ops[i].rejected || credit_ops[i].report_out >= 0) &&
            credit_release(credit_ops[i]) < m.cycle)
          credit_ops.delete(i);

    if (oldest == null || oldest.cycle >= m.cycle) return;
    if (dir == DIR_EXCHANGE && takes_reject_credit(oldest) && credits_out) begin
      credit_passes++;
      return;
    end

    // A client op that needs no credit but was queued behind one that waited for it is not
    // covered by the exception, so it is named apart
    if (dir == DIR_EXCHANGE && credits_out && previous != null && takes_reject_credit(previous) &&
        previous.decided >= m.cycle)
      behind = $sformatf(", queued behind a client op that waited for a reject credit (35=%s of session %0d, decided at %0d)",
                         previous.value(35), previous.session, previous.decided);
    alb_log::check(0, $sformatf(
                   "%s op 35=%s of session %0d (last beat %0d) decided at %0d ahead of %s op 35=%s of session %0d (last beat %0d)%s%s",
                   dir == DIR_CLIENT ? "client" : "exchange", m.value(35), m.session, m.cycle,
                   g_cycle, dir == DIR_CLIENT ? "an exchange" : "a client", oldest.value(35),
                   oldest.session, oldest.cycle, behind,
                   dir == DIR_EXCHANGE ? $sformatf(", at most %0d reject credits held since it completed", held) : ""));
  endfunction

  // Every forwarded message's first beat by the later of its own target and its ideal first
  // beat plus the allowance. Of the orders past the target, those that the ideal also leaves
  // late are forced by session order and the other sessions. A late order fails only when at
  // most IDEAL_WAITING_MAX messages waited for exchange out between its T and its due cycle.
  function void check_ideal(int minimum);
    int orders = 0;
    int missing = 0;
    int past_target = 0;
    int ideal_past_target = 0;
    int past_bound = 0;
    int crowded = 0;
    longint worst_excess = 0;
    longint ideal_max = 0;
    longint behind_max = 0;
    string worst = "";
    ideal.run();

    foreach (ideal_seen[i]) begin
      longint bound;
      int waiting;
      string late;
      if (!ideal.forwarded[i]) continue;
      if (ideal_seen[i] < 0) begin
        missing++;
        continue;
      end
      orders++;
      if (ideal.first[i] - ideal.last_beat[i] > ideal_max)
        ideal_max = ideal.first[i] - ideal.last_beat[i];
      if (orders == 1 || ideal_seen[i] - ideal.first[i] > behind_max)
        behind_max = ideal_seen[i] - ideal.first[i];
      bound = ideal.first[i] + ideal.allowance;
      if (ideal.due(i) > bound) bound = ideal.due(i);
      if (ideal_seen[i] > ideal.due(i)) begin
        past_target++;
        if (ideal.first[i] > ideal.due(i)) ideal_past_target++;
      end
      if (ideal_seen[i] <= bound) continue;

      waiting = ideal.most_waiting(i, ideal_done);
      late = $sformatf(
          "session %0d, order %s, last input beat at cycle %0d, due %0d, decided at %0d, %0d beats, first byte at %0d, ideal %0d, %0d messages waiting",
          ideal.session[i], ideal_name[i], ideal.last_beat[i], ideal.due(i), ideal.decided[i],
          ideal.beats[i], ideal_seen[i], ideal.first[i], waiting);
      if (past_bound + crowded < 50)
        $display("first byte %0d cycles past its bound: %s", ideal_seen[i] - bound, late);
      if (waiting > IDEAL_WAITING_MAX) begin
        crowded++;
        continue;
      end
      past_bound++;
      if (past_bound == 1 || ideal_seen[i] - bound > worst_excess) begin
        worst_excess = ideal_seen[i] - bound;
        worst = late;
      end
    end

    $display("first byte: maximum %0d cycles, %0d of %0d orders past %0d, %0d of those also in the ideal schedule",
             first_byte_max, past_target, orders, first_byte_target, ideal_past_target);
    $display("first byte: %0d orders past the ideal schedule + %0d, at most %0d cycles after the ideal, whose maximum is %0d",
             past_bound + crowded, ideal.allowance, behind_max, ideal_max);
    $display("first byte past its bound: %0d orders with at most %0d messages waiting, %0d with more",
             past_bound, IDEAL_WAITING_MAX, crowded);
    alb_log::check(orders >= minimum && orders == first_byte_count && missing == 0, $sformatf(
                   "cover: %0d of %0d forwarded orders checked against the ideal schedule, %0d never seen, at least %0d wanted",
                   orders, first_byte_count, missing, minimum));
    alb_log::check(past_bound == 0, $sformatf(
                   "first byte past the ideal schedule + %0d for %0d orders with at most %0d messages waiting, worst by %0d: %s",
                   ideal.allowance, past_bound, IDEAL_WAITING_MAX, worst_excess, worst));
  endfunction

  function void receive_admin(int cause, int dir, int session, int length, string text,
                              bit [63:0] first_beat = 0, int bytes = 0);
    alb_admin_expected item;
    admin_received++;
    if (dir > 1 || admin_pending[dir].size() == 0) begin
      alb_log::check(0, $sformatf(
                     "admin: unexpected message cause %0d dir %0d session %0d: %s",
                     cause,
                     dir,
                     session,
                     show(
                         text
                     )
                     ));
      return;
    end
    item = admin_pending[dir].pop_front();
    if (item.is_record) begin
      alb_log::check(
          cause == ADM_ABANDONED && item.session == session && length == 8 && bytes == 8 &&
              first_beat == item.record, $sformatf(
          "admin dir %0d: got cause %0d session %0d length %0d (%0d bytes) %016x\n  expected record cause 4 session %0d length 8 %016x",
          dir, cause, session, length, bytes, first_beat, item.session, item.record));
      return;
    end
    alb_log::check(
        item.cause == cause && item.session == session && item.text == text && length == text.len(),
        $sformatf(
        "admin dir %0d: got cause %0d session %0d length %0d %s\n  expected cause %0d session %0d length %0d %s",
        dir,
        cause,
        session,
        length,
        show(
            text
        ),
        item.cause,
        item.session,
        item.text.len(),
        show(
            item.text
        )
        ));
  endfunction

  function void report_leftovers();
    string names[3] = '{"forwarded", "reject", "host"};
    foreach (pending[i]) begin
      if (pending[i].size() > 0)
        alb_log::check(0, $sformatf(
                       "%s session %0d: %0d %s messages never arrived, first %s",
                       i / 192 == 0 ? "exchange out" : "client out",
                       (i / 3) % 64,
                       pending[i].size(),
                       names[i%3],
                       show(
                           pending[i][0].text
                       )
                       ));
    end
    foreach (admin_pending[d]) begin
      if (admin_pending[d].size() > 0)
        alb_log::check(0, $sformatf(
                       "admin dir %0d: %0d messages never arrived, first %s",
                       d,
                       admin_pending[d].size(),
                       show(
                           admin_pending[d][0].text
                       )
                       ));
    end
  endfunction
endclass
