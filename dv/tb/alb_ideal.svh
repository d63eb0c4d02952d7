// Ideal exchange-out schedule, earliest effective deadline at every beat

localparam int IDEAL_ALLOWANCE = 24;

// Past this many messages waiting for exchange out, a follower can go unseen by the scheduler
// and the bound does not hold
localparam int IDEAL_WAITING_MAX = 8;

class alb_ideal;
  int target = 28;
  int allowance;

  // Every decided client message in decision order, which is input order within a session
  int session[$];
  longint last_beat[$];
  longint decided[$];
  bit forwarded[$];
  int beats[$];

  // First beat of each forwarded message in the ideal schedule
  longint first[$];

  // Cycles in which a host message holds exchange out
  bit host_taken[longint];

  // Session and first and last port beat of every host message on exchange out
  int host_session[$];
  longint host_first[$];
  longint host_last[$];

  // Cycle from which each message can be sent
  longint ready[$];

  // Each session's queue, its head, and the beats of the head sent so far
  int queue[64][$];
  int position[64];
  int sent[64];

  function new(int allowance);
    this.allowance = allowance;
  endfunction

  function void clear();
    session.delete();
    last_beat.delete();
    decided.delete();
    forwarded.delete();
    beats.delete();
    first.delete();
    host_taken.delete();
    host_session.delete();
    host_first.delete();
    host_last.delete();
  endfunction

  function int add(int session, longint last_beat, longint decided);
    this.session.push_back(session);
    this.last_beat.push_back(last_beat);
    this.decided.push_back(decided);
    forwarded.push_back(0);
    beats.push_back(0);
    return this.session.size() - 1;
  endfunction

  // A host beat on exchange out takes the ideal's cycle four before it
  function void host_beat(longint cycle);
    host_taken[cycle - 4] = 1;
  endfunction

  function void host_message(int session, longint first, longint last);
    host_session.push_back(session);
    host_first.push_back(first);
    host_last.push_back(last);
  endfunction

  // Its decision, or three cycles before the last beat of a host message of its session whose
  // first beat the port carried by T + 4, whichever is later
  function longint earliest(int index);
    longint cycle = decided[index];
    foreach (host_session[h])
      if (host_session[h] == session[index] && host_first[h] <= last_beat[index] + 4 &&
          host_last[h] - 3 > cycle)
        cycle = host_last[h] - 3;
    return cycle;
  endfunction

  // The stored bytes in whole beats, and a beat for every started 8 bytes that 9 gains and that
  // 34 gains in the stored line of its first digit. That is what splitting at every line costs.
  function int edited_beats(string stored, string sent);
    int nine_start = find_text(stored, {string'(SOH), "9="}) + 3;
    int nine_end = find_text(stored, string'(SOH), nine_start);
    int seq_start = find_text(stored, {string'(SOH), "34="}) + 4;
    int seq_end = find_text(stored, string'(SOH), seq_start);
    int line_end = (seq_start / 32 + 1) * 32;
    int nine_gain = field_value(sent, "9").len() - (nine_end - nine_start);
    int seq_old = (seq_end < line_end ? seq_end : line_end) - seq_start;
    int seq_gain = field_value(sent, "34").len() - seq_old;
    int count = (stored.len() + 7) / 8;
    if (nine_gain > 0) count += (nine_gain + 7) / 8;
    if (seq_gain > 0) count += (seq_gain + 7) / 8;
    return count;
  endfunction

  function longint due(int index);
    return last_beat[index] + target;
  endfunction

  // A forwarded message whose output was never seen has no length, so it leaves the queue at
  // its decision like a rejected one. The check counts it as missing.
  function bit leaves_at_decision(int index);
    return !forwarded[index] || beats[index] == 0;
  endfunction

  // Drops the heads that left the queue at their decision
  function void settle(int s, longint now);
    while (position[s] < queue[s].size() && sent[s] == 0 &&
           leaves_at_decision(queue[s][position[s]]) && decided[queue[s][position[s]]] <= now)
      position[s]++;
  endfunction

  // The message right behind the head, decided or not, once it has joined in cycle T + 1
  function int follower(int s, longint now);
    for (int p = position[s] + 1; p < queue[s].size(); p++) begin
      int index = queue[s][p];
      if (last_beat[index] + 1 > now) return -1;
      if (leaves_at_decision(index) && decided[index] <= now) continue;
      return index;
    end
    return -1;
  endfunction

  function longint deadline(int s, longint now);
    int index = queue[s][position[s]];
    int behind;
    longint latest;
    if (sent[s] == 0) return due(index);

    latest = due(index) + beats[index];
    behind = follower(s, now);
    if (behind >= 0 && due(behind) - (beats[index] - sent[s]) < latest)
      latest = due(behind) - (beats[index] - sent[s]);
    return latest;
  endfunction

  // A message waits for exchange out from T + 1 until its last beat leaves the port (done, -1
  // when it never did), or until its decision when that is not to forward it
  function bit waits(int index, longint cycle, longint done[$]);
    if (cycle <= last_beat[index]) return 0;
    if (!forwarded[index]) return cycle < decided[index];
    return done[index] < 0 || cycle <= done[index];
  endfunction

  // Most messages waiting in any one cycle from a message's last input beat to its due cycle,
  // the message itself included
  function int most_waiting(int index, longint done[$]);
    int most = 0;
    for (longint cycle = last_beat[index]; cycle <= due(index); cycle++) begin
      int count = 0;
      foreach (session[k]) if (waits(k, cycle, done)) count++;
      if (count > most) most = count;
    end
    return most;
  endfunction

  // One beat per cycle, none where a host message holds the output, no pipeline, and a head no
  // earlier than its decision or the host messages of its session that it waits for
  function void run();
    int left = 0;
    int previous = -1;
    longint now;

    first.delete();
    ready.delete();
    foreach (queue[s]) queue[s].delete();
    foreach (session[i]) begin
      first.push_back(-1);
      ready.push_back(earliest(i));
      queue[session[i]].push_back(i);
      if (!leaves_at_decision(i)) left++;
      if (i == 0 || last_beat[i] < now) now = last_beat[i];
    end
    foreach (position[s]) begin
      position[s] = 0;
      sent[s] = 0;
    end

    while (left > 0) begin
      int pick = -1;
      longint best;

      if (host_taken.exists(now)) begin
        previous = -1;
        now++;
        continue;
      end

      // Earliest effective deadline, then the message that sent the last beat, then the lower
      // session
      for (int s = 0; s < 64; s++) begin
        int index;
        longint candidate;
        settle(s, now);
        if (position[s] >= queue[s].size()) continue;
        index = queue[s][position[s]];
        if (leaves_at_decision(index) || ready[index] > now) continue;
        candidate = deadline(s, now);
        if (pick < 0 || candidate < best || (candidate == best && s == previous)) begin
          pick = s;
          best = candidate;
        end
      end

      previous = -1;
      if (pick >= 0) begin
        int index = queue[pick][position[pick]];
        if (sent[pick] == 0) first[index] = now;
        sent[pick]++;
        previous = pick;
        if (sent[pick] == beats[index]) begin
          position[pick]++;
          sent[pick] = 0;
          previous = -1;
          left--;
        end
      end
      now++;
    end
  endfunction
endclass
