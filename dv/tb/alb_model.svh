// Transaction-level reference model of the gate

class alb_order;
  int session;
  string cl_ord_id;
  int account;
  int instrument;
  byte side;
  s192_t price;
  s192_t quantity;
  s192_t reservation;
  bit pending;
  int bucket[2];
  // Client 34 of the D or G that inserted the entry; clear for ORDER_INSERT
  bit origin_valid;
  longint unsigned origin_seq;
endclass

class alb_instrument;
  s192_t tick;
  s192_t lot;
  int multiplier;
  int band;
  s192_t reference_price;
  s192_t max_quantity;
  s192_t position_limit;
endclass

typedef class alb_output_monitor;

class alb_model;
  int sessions;
  int orders;
  int instruments;
  int price_scale;
  alb_scoreboard sb;
  // Partial messages on exchange out, for RefSeqNum lookups that see a message still leaving
  alb_output_monitor exchange_out;

  // Session state
  longint unsigned expected_in[2][64];
  bit stopped[64];
  bit session_kill[64];
  bit account_kill[ACCOUNTS];

  // Tables
  alb_instrument instrument_table[int];
  int symbol_slot_index[int];
  string symbol_slot_key[int];
  int account_slot_index[int];
  string account_slot_key[int];
  alb_order order_table[string];
  // ClOrdID index: keys that may sit in each bucket, and keys per pair of buckets
  int order_candidates[2][int];
  int order_pair_count[longint];
  bit order_crowded[longint];

  // Exposure
  s192_t open_limit[ACCOUNTS];
  s192_t gross_limit[ACCOUNTS];
  s192_t open_notional[ACCOUNTS];
  s192_t filled_notional[ACCOUNTS];
  s192_t net_position[int];
  s192_t open_buy[int];
  s192_t open_sell[int];

  // Throttle, modelled only where a test sets it
  longint token_rate[64];
  longint token_depth[64];
  longint tokens[64];
  longint token_cycle[64];

  // Reject reports
  int reject_code[REASONS];
  string sender_comp[64];
  string target_comp[64];
  string sending_time;
  longint exec_id;

  longint counters[COUNTERS];
  int unsigned cover_count[string];
  bit trace;
  int last_reason;
  bit last_forwarded;
  alb_order last_inserted;

  function new(int sessions, int orders, int instruments, int price_scale, alb_scoreboard sb);
    this.sessions = sessions;
    this.orders = orders;
    this.instruments = instruments;
    this.price_scale = price_scale;
    this.sb = sb;
    reset();
  endfunction

  function void reset();
    for (int s = 0; s < 64; s++) begin
      expected_in[0][s] = 1;
      expected_in[1][s] = 1;
      stopped[s] = 1;
      session_kill[s] = 0;
      token_rate[s] = 0;
      token_depth[s] = 0;
      tokens[s] = 0;
      token_cycle[s] = 0;
      sender_comp[s] = "GATE";
      target_comp[s] = "CLIENT";
    end
    for (int a = 0; a < ACCOUNTS; a++) begin
      account_kill[a] = 0;
      open_limit[a] = 0;
      gross_limit[a] = 0;
      open_notional[a] = 0;
      filled_notional[a] = 0;
    end
    admin_used = 0;
    instrument_table.delete();
    symbol_slot_index.delete();
    symbol_slot_key.delete();
    account_slot_index.delete();
    account_slot_key.delete();
    order_table.delete();
    order_candidates[0].delete();
    order_candidates[1].delete();
    order_pair_count.delete();
    order_crowded.delete();
    net_position.delete();
    open_buy.delete();
    open_sell.delete();
    for (int r = 0; r < REASONS; r++) reject_code[r] = default_reject_code(r);
    sending_time = "19700101-00:00:00.000";
    exec_id = 0;
    foreach (counters[c]) counters[c] = 0;
  endfunction

  // Lookups

  function int buckets(int table_id);
    return table_id == HT_SYMBOL ? instruments / 2 : (table_id == HT_ACCOUNT ? 128 : orders / 2);
  endfunction

  function int slot_key(int table_id, int way, int bucket, int slot);
    return (way * buckets(table_id) + bucket) * 2 + slot;
  endfunction

  function int bucket_of(int table_id, int way, string key);
    return h3_hash(table_id, way, string_key(key)) & (buckets(table_id) - 1);
  endfunction

  function int find_slot(int table_id, string key);
    for (int way = 0; way < 2; way++) begin
      int bucket = bucket_of(table_id, way, key);
      for (int slot = 0; slot < 2; slot++) begin
        int k = slot_key(table_id, way, bucket, slot);
        if (table_id == HT_SYMBOL && symbol_slot_key.exists(k) && symbol_slot_key[k] == key)
          return symbol_slot_index[k];
        if (table_id == HT_ACCOUNT && account_slot_key.exists(k) && account_slot_key[k] == key)
          return account_slot_index[k];
      end
    end
    return -1;
  endfunction

  function void write_slot(int table_id, int bucket, int way, int slot, bit valid, int index,
                           string key);
    int k = slot_key(table_id, way, bucket, slot);
    if (table_id == HT_SYMBOL) begin
      if (valid) begin
        symbol_slot_key[k]   = key;
        symbol_slot_index[k] = index;
      end else begin
        symbol_slot_key.delete(k);
        symbol_slot_index.delete(k);
      end
    end else begin
      if (valid) begin
        account_slot_key[k]   = key;
        account_slot_index[k] = index;
      end else begin
        account_slot_key.delete(k);
        account_slot_index.delete(k);
      end
    end
  endfunction

  function alb_instrument instrument(int index);
    if (!instrument_table.exists(index)) instrument_table[index] = new();
    return instrument_table[index];
  endfunction

  function string order_key(int session, string cl_ord_id);
    return $sformatf("%0d:%s", session, cl_ord_id);
  endfunction

  function int order_bucket(int session, string cl_ord_id, int way);
    bit [167:0] key = string_key(cl_ord_id);
    key[165:160] = 6'(session);
    return h3_hash(HT_ORDER, way, key) & (buckets(HT_ORDER) - 1);
  endfunction

  function longint bucket_pair(int bucket[2]);
    return longint'(bucket[1]) << 32 | bucket[0];
  endfunction

  function void index_count(int bucket[2], int step);
    longint pair = bucket_pair(bucket);
    for (int way = 0; way < 2; way++) begin
      if (!order_candidates[way].exists(bucket[way])) order_candidates[way][bucket[way]] = 0;
      order_candidates[way][bucket[way]] += step;
    end
    if (!order_pair_count.exists(pair)) order_pair_count[pair] = 0;
    order_pair_count[pair] += step;
    if (order_pair_count[pair] > 4) order_crowded[pair] = 1;
    else if (order_crowded.exists(pair)) order_crowded.delete(pair);
    if (order_pair_count[pair] == 0) order_pair_count.delete(pair);
  endfunction

  // Keys that no placement fits must sit in the stash. The model finds them only where the
  // keys of one bucket pair are the only keys that may use either bucket; elsewhere it
  // expects the mover to make room.
  function int stash_needed();
    int total = 0;
    foreach (order_crowded[pair]) begin
      int count = order_pair_count[pair];
      int bucket0 = int'(pair & 32'hFFFF_FFFF);
      int bucket1 = int'(pair >> 32);
      if (count > 4 && order_candidates[0][bucket0] == count &&
          order_candidates[1][bucket1] == count)
        total += count - 4;
    end
    return total;
  endfunction

  // No free order entry, or the new key would need a ninth stash entry
  function bit table_full(int session, string cl_ord_id);
    int bucket[2];
    bit full;
    if (order_table.num() >= orders) return 1;
    for (int way = 0; way < 2; way++) bucket[way] = order_bucket(session, cl_ord_id, way);
    index_count(bucket, 1);
    full = stash_needed() > 8;
    index_count(bucket, -1);
    if (full) hit("stash full");
    return full;
  endfunction

  function alb_order find_order(int session, string cl_ord_id);
    string k = order_key(session, cl_ord_id);
    return order_table.exists(k) ? order_table[k] : null;
  endfunction

  function s192_t notional(s192_t price, s192_t quantity, int multiplier);
    return s192_t'(abs_value(price)) * quantity * multiplier;
  endfunction

  // Exposure bookkeeping

  // Buy and Buy minus; every other side is a sell
  function bit is_buy(byte side);
    return side == "1" || side == "3";
  endfunction

  function void add_open(alb_order order, s192_t sign);
    if (!open_buy.exists(order.instrument)) open_buy[order.instrument] = 0;
    if (!open_sell.exists(order.instrument)) open_sell[order.instrument] = 0;
    if (is_buy(order.side)) open_buy[order.instrument] += sign * order.quantity;
    else open_sell[order.instrument] += sign * order.quantity;
    open_notional[order.account] += sign * order.reservation;
  endfunction

  function alb_order insert_order(int session, string cl_ord_id, int account, int instrument_index,
                                  byte side, s192_t price, s192_t quantity, bit pending,
                                  bit origin_valid = 0, longint unsigned origin_seq = 0);
    alb_order order = new();
    order.session = session;
    order.cl_ord_id = cl_ord_id;
    order.account = account;
    order.instrument = instrument_index;
    order.side = side;
    order.price = price;
    order.quantity = quantity;
    order.pending = pending;
    order.origin_valid = origin_valid;
    order.origin_seq = origin_seq;
    order.reservation = notional(price, quantity, instrument(instrument_index).multiplier);
    for (int way = 0; way < 2; way++) order.bucket[way] = order_bucket(session, cl_ord_id, way);
    index_count(order.bucket, 1);
    order_table[order_key(session, cl_ord_id)] = order;
    add_open(order, 1);
    return order;
  endfunction

  function void set_leaves(alb_order order, s192_t leaves);
    add_open(order, -1);
    order.quantity = leaves;
    order.reservation = notional(order.price, leaves, instrument(order.instrument).multiplier);
    add_open(order, 1);
  endfunction

  function void end_order(alb_order order);
    add_open(order, -1);
    index_count(order.bucket, -1);
    order_table.delete(order_key(order.session, order.cl_ord_id));
  endfunction

  function s192_t net(int index);
    return net_position.exists(index) ? net_position[index] : 0;
  endfunction

  function s192_t buy_open(int index);
    return open_buy.exists(index) ? open_buy[index] : 0;
  endfunction

  function s192_t sell_open(int index);
    return open_sell.exists(index) ? open_sell[index] : 0;
  endfunction

  // Token bucket in 1/65536 tokens
  function void write_tokens(int session, longint rate, longint depth, longint cycle);
    token_rate[session] = rate;
    token_depth[session] = depth;
    tokens[session] = depth * 65536;
    token_cycle[session] = cycle;
  endfunction

  function bit take_token(int session, longint cycle);
    longint full = token_depth[session] * 65536;
    if (token_depth[session] == 0) return 1;
    tokens[session] += token_rate[session] * (cycle - token_cycle[session]);
    if (tokens[session] > full) tokens[session] = full;
    token_cycle[session] = cycle;
    if (tokens[session] < 65536) return 0;
    tokens[session] -= 65536;
    return 1;
  endfunction

  // Field checks

  function bit malformed(alb_rx_msg m, string msg_type);
    int captured[] = '{36, 43, 123, 11, 41, 1, 55, 54, 40, 150, 39, 434, 38, 32, 151, 44, 31};
    int chars[] = '{43, 123, 54, 40, 150, 39, 434};
    int required[$];
    foreach (captured[i]) if (m.count(captured[i]) > 1) return 1;
    if (m.value(11).len() > 20 || m.value(41).len() > 20) return 1;
    if (m.value(1).len() > 16 || m.value(55).len() > 16) return 1;
    foreach (chars[i]) if (m.has(chars[i]) && m.value(chars[i]).len() != 1) return 1;

    // Only the numbers that the type needs can make it malformed
    if (m.dir == DIR_CLIENT && (msg_type == "D" || msg_type == "G")) begin
      if (bad_number(m, 38, NUM_QTY)) return 1;
      if (m.value(40) == "2" && bad_number(m, 44, NUM_PRICE)) return 1;
    end else if (m.dir == DIR_EXCHANGE && msg_type == "8") begin
      if (bad_number(m, 151, NUM_QTY, 1)) return 1;
      if (m.value(150) == "F" && (bad_number(m, 31, NUM_PRICE, 1) || bad_number(m, 32, NUM_QTY, 1)))
        return 1;
    end

    if (m.dir == DIR_CLIENT && msg_type == "D") begin
      required = '{11, 1, 55, 54, 38, 40};
      if (m.value(40) == "2") required.push_back(44);
    end else if (m.dir == DIR_CLIENT && msg_type == "G") begin
      required = '{11, 41, 1, 55, 54, 38, 40};
      if (m.value(40) == "2") required.push_back(44);
    end else if (m.dir == DIR_CLIENT && msg_type == "F") begin
      required = '{11, 41, 55, 54};
    end else if (m.dir == DIR_EXCHANGE && msg_type == "8") begin
      required = '{11, 150, 39, 151};
      if (m.value(150) == "F") begin
        required.push_back(31);
        required.push_back(32);
      end
    end else if (m.dir == DIR_EXCHANGE && msg_type == "9") begin
      required = '{11, 41, 39, 434};
    end else if (msg_type == "4") begin
      required = '{36};
    end
    foreach (required[i]) if (!m.has(required[i])) return 1;
    return 0;
  endfunction

  // A report's numbers must also have no nonzero digit beyond the scale
  function bit bad_number(alb_rx_msg m, int tag, num_kind_e kind, bit whole = 0);
    num_t n;
    if (!m.has(tag)) return 0;
    n = convert_number(m.value(tag), kind, price_scale);
    return n.bad || whole && n.off_scale;
  endfunction

  function num_t number(alb_rx_msg m, int tag, num_kind_e kind);
    num_t n;
    if (!m.has(tag)) begin
      n.present = 0;
      n.bad = 0;
      n.off_scale = 0;
      n.value = 0;
      return n;
    end
    return convert_number(m.value(tag), kind, price_scale);
  endfunction

  // Outputs

  function void hit(string point);
    if (!cover_count.exists(point)) cover_count[point] = 0;
    cover_count[point]++;
  endfunction

  // Admin queue space in bytes, header beat included, in whole beats
  int admin_used;

  function int admin_size(int length);
    return 8 + 8 * ((length + 7) / 8);
  endfunction

  // The 512 beats exclude up to three beats that wait at the output
  function bit admin_fits(int length);
    return admin_used + admin_size(length) <= 4096 + (admin_used < 24 ? admin_used : 24);
  endfunction

  // Counters 9 and 19 count every message bound for the admin queue, dropped or not
  function void admin_copy(alb_rx_msg m, int cause);
    hit($sformatf("admin cause %0d", cause));
    counters[dir_counter(CNT_ADMIN_COPIES, m.dir)]++;
    if (!admin_fits(m.text.len())) begin
      hit("admin message dropped");
      counters[CNT_ADMIN_DROPPED]++;
      return;
    end
    admin_used += admin_size(m.text.len());
    sb.expect_admin(m.dir, cause, m.session, m.text);
  endfunction

  // Record of an abandoned message: its 34 (0 when it did not convert) and the two characters
  // of its 35
  function void admin_record(alb_rx_msg m, num_t seq_number);
    bit [63:0] record = 0;
    string msg_type = m.value(35);
    hit("admin record");
    counters[dir_counter(CNT_ADMIN_COPIES, m.dir)]++;
    if (seq_number.present && !seq_number.bad) record[31:0] = 32'(seq_number.value);
    if (msg_type.len() > 0) record[39:32] = msg_type[0];
    if (msg_type.len() > 1) record[47:40] = msg_type[1];
    if (!admin_fits(8)) begin
      hit("admin message dropped");
      counters[CNT_ADMIN_DROPPED]++;
      return;
    end
    admin_used += admin_size(8);
    sb.expect_admin_record(m.dir, m.session, record);
  endfunction

  function void forward(alb_rx_msg m, string text = "", alb_order order = null);
    last_forwarded = 1;
    counters[dir_counter(CNT_FORWARDED, m.dir)]++;
    sb.expect_out(m.dir == DIR_CLIENT ? OUT_EXCHANGE : OUT_CLIENT, m.session, SRC_FORWARD,
                  text != "" ? text : m.text, 1, m.cycle, $sformatf("forwarded message %0d", m.id),
                  order);
  endfunction

  // Slot of a session's RefSeqNum map as a lookup sees it: with every message whose first beat
  // left exchange out by the cycle given, and none later. A message that started by then but
  // has not yet arrived whole is taken from the exchange-out monitor, matched against the head
  // of the forwarded and host queues. It stays undecided when both heads fit what has arrived
  // and would leave the slot different.
  function alb_sent_entry map_slot(int session, int slot, longint seen_by, output bit undecided);
    alb_sent_entry entry = sb.sent_map[session][slot];
    alb_sent_entry leaving[$];
    int fits = 0;
    undecided = 0;
    while (entry != null && entry.first_cycle > seen_by) begin
      hit("lookup misses a message started after it");
      entry = entry.previous;
    end
    if (entry != null && entry.first_cycle + 4 >= seen_by)
      hit("lookup sees a message started just before it");
    if (exchange_out == null || exchange_out.buffer[session].len() == 0) return entry;
    if (exchange_out.first_cycle[session] > seen_by) begin
      if (sb.next_seq[OUT_EXCHANGE][session] % 16 == slot)
        hit("lookup misses a message started after it");
      return entry;
    end
    foreach (sb.pending[i]) begin
      int source = i % 3;
      alb_expected item;
      string wanted;
      alb_sent_entry started;
      if (i / 3 != session || source == SRC_REJECT || sb.pending[i].size() == 0) continue;
      item = sb.pending[i][0];
      wanted = sb.expected_text(item, OUT_EXCHANGE, session, source);
      if (wanted.len() < exchange_out.buffer[session].len() ||
          wanted.substr(0, exchange_out.buffer[session].len() - 1) != exchange_out.buffer[session])
        continue;
      fits++;
      started = entry;
      if (item.renumber && sb.next_seq[OUT_EXCHANGE][session] % 16 == slot) begin
        started = new();
        started.number = sb.next_seq[OUT_EXCHANGE][session];
        started.from_client = source == SRC_FORWARD;
        started.client_seq = field_value(item.text, "34");
        started.order = item.order;
        started.first_cycle = exchange_out.first_cycle[session];
      end
      leaving.push_back(started);
    end
    if (fits == 0) return entry;
    hit("lookup sees a message still leaving");
    if (fits > 1 && (leaving[0] != leaving[1] && (leaving[0] == null || leaving[1] == null ||
        leaving[0].number != leaving[1].number || leaving[0].from_client != leaving[1].from_client ||
        leaving[0].client_seq != leaving[1].client_seq || leaving[0].order != leaving[1].order)))
      undecided = 1;
    return leaving[0];
  endfunction

  // An exchange refusal names our outbound 34 in its first 45. The lookup sees every message
  // whose first beat left exchange out by two cycles after the refusal's last input beat. When
  // the slot holds that number for a client message, the client sees its own 34. When that
  // message was a D or G, the open entry of its session and 11 ends if that very D or G
  // inserted it. A later order that repeats the 11 and the 34 is left alone.
  function string translate_refusal(alb_rx_msg m);
    num_t named;
    alb_sent_entry sent;
    num_t client_seq;
    bit undecided;
    if (find_text(m.text, {string'(SOH), "45="}) >= 0)
      named = convert_number(field_value(m.text, "45"), NUM_INT, price_scale);
    if (find_text(m.text, {string'(SOH), "45="}) < 0 || named.bad) begin
      hit("refusal without a valid 45");
      counters[CNT_REFSEQ_MISSES]++;
      return "";
    end

    // The model must run after the lookup point to know what it saw
    alb_log::require(g_cycle > m.cycle + 2, $sformatf(
                     "refusal of session %0d: modelled at cycle %0d, before its lookup at %0d",
                     m.session, g_cycle, m.cycle + 2));
    sent = map_slot(m.session, int'(named.value % 16), m.cycle + 2, undecided);
    alb_log::require(!undecided, $sformatf(
                     "refusal of session %0d, 45=%0d: the message leaving exchange out at the lookup fits two queues",
                     m.session, named.value));
    if (trace)
      $display("cycle %0d: refusal of session %0d, last beat %0d, 45=%0d, slot holds %s", g_cycle,
               m.session, m.cycle, named.value, sent == null ? "nothing" : $sformatf(
               "%0d from %s, first beat %0d, 34=%s", sent.number, sent.from_client ? "client" :
               "host", sent.first_cycle, sent.client_seq));
    if (sent != null && sent.unmatched && sent.number == named.value) begin
      alb_log::check(0, $sformatf("refusal of session %0d names %0d, which left exchange out unexpected",
                                  m.session, named.value));
      return "";
    end
    if (sent == null || sent.number != named.value || !sent.from_client) begin
      hit(sent != null && sent.number == named.value ? "refusal of a host message" :
              "refusal of a number not in the map");
      counters[CNT_REFSEQ_MISSES]++;
      return "";
    end
    hit("refusal of a forwarded message");
    client_seq = convert_number(sent.client_seq, NUM_INT, price_scale);
    if (sent.order != null) begin
      alb_order order = find_order(sent.order.session, sent.order.cl_ord_id);
      if (order == null) begin
        hit("refusal of an order already ended");
      end else if (!order.origin_valid) begin
        hit("refusal of a ClOrdID entered by the host");
      end else if (order.origin_seq != client_seq.value) begin
        hit("refusal of a ClOrdID entered again");
      end else if (order != sent.order) begin
        hit("refusal of a later order with the same ClOrdID and 34");
      end else begin
        hit("refusal ends an open entry");
        end_order(order);
      end
    end
    return frame_message(replace_field(m.text, "45", $sformatf("%0d", client_seq.value)));
  endfunction

  // Strings longer than their limit are echoed cut
  function string limit_text(string text, int limit);
    return text.len() > limit ? text.substr(0, limit - 1) : text;
  endfunction

  function void reject(alb_rx_msg m, string msg_type, int reason);
    alb_fix_msg report = new();
    string report_type = msg_type == "D" ? "8" : ((msg_type == "G" || msg_type == "F") ? "9" : "j");
    int s = m.session;
    last_reason = reason;
    hit({"reject ", reason_text(reason)});
    report.add("35", report_type);
    report.add("34", "1");
    report.add("49", sender_comp[s]);
    report.add("56", target_comp[s]);
    report.add("52", sending_time);
    if (report_type == "8") begin
      exec_id++;
      report.add("37", "NONE");
      report.add("11", limit_text(m.value(11), 20));
      report.add("17", $sformatf("%0d", exec_id));
      report.add("150", "8");
      report.add("39", "8");
      report.add("55", limit_text(m.value(55), 16));
      // A Side that is not exactly one character is sent empty
      report.add("54", m.value(54).len() == 1 ? m.value(54) : "");
      report.add("151", "0");
      report.add("14", "0");
      report.add("6", "0");
      report.add("103", $sformatf("%0d", reject_code[reason]));
    end else if (report_type == "9") begin
      report.add("37", "NONE");
      report.add("11", limit_text(m.value(11), 20));
      report.add("41", limit_text(m.value(41), 20));
      report.add("39", "8");
      report.add("434", msg_type == "G" ? "2" : "1");
      report.add("102", $sformatf("%0d", reject_code[reason]));
    end else begin
      num_t seq_number = number(m, 34, NUM_INT);
      report.add("45", $sformatf("%0d", seq_number.value));
      report.add("372", msg_type);
      report.add("380", "3");
    end
    report.add("58", reason_text(reason));
    counters[CNT_C_REJECTED]++;
    counters[CNT_REJECTS_SENT]++;
    counters[CNT_REASON_BASE+reason]++;
    if (reason == RSN_TABLE_FULL) counters[CNT_TABLE_FULL]++;
    sb.expect_out(OUT_CLIENT, s, SRC_REJECT, report.build(), 1, m.cycle, $sformatf(
                  "reject %s of message %0d", reason_text(reason), m.id), null, m);
  endfunction

  // One op, in decision order
  function void process(alb_rx_msg m, longint issue_cycle);
    int d = m.dir;
    int s = m.session;
    string msg_type;
    num_t seq_number;
    last_reason = 0;
    last_forwarded = 0;
    if (m.garbled) begin
      hit({"garbled ", m.garble_cause});
      counters[dir_counter(CNT_GARBLED, d)]++;
      return;
    end
    counters[dir_counter(CNT_OPS, d)]++;
    msg_type = m.value(35);
    hit($sformatf("%s 35=%s", d == DIR_CLIENT ? "client" : "exchange", msg_type));
    seq_number = number(m, 34, NUM_INT);

    if (m.abandoned) begin
      process_abandoned(m, msg_type, seq_number);
      return;
    end

    // A sequence reset in reset mode is not sequence-checked; a gap fill (123=Y) is
    if (msg_type == "4" && m.value(123) != "Y") begin
      num_t new_seq = number(m, 36, NUM_INT);
      if (new_seq.present && !new_seq.bad && m.count(36) == 1) expected_in[d][s] = new_seq.value;
      admin_copy(m, ADM_SESSION_MSG);
      stopped[s] = 1;
      return;
    end

    if (!seq_number.bad && seq_number.value == expected_in[d][s]) begin
      expected_in[d][s]++;
      if (msg_type == "4") gap_fill(m, seq_number);
    end else if (!seq_number.bad && seq_number.value < expected_in[d][s] && m.value(
            43
        ) == "Y") begin
      hit("PossDup dropped");
      counters[dir_counter(CNT_POSS_DUP, d)]++;
      return;
    end else begin
      counters[dir_counter(CNT_SEQ_GAP, d)]++;
      admin_copy(m, ADM_SEQ_GAP);
      stopped[s] = 1;
      return;
    end

    if (msg_type == "A" || msg_type == "2" || msg_type == "4" || msg_type == "5") begin
      admin_copy(m, ADM_SESSION_MSG);
      stopped[s] = 1;
      return;
    end

    if (d == DIR_CLIENT) process_client(m, msg_type, issue_cycle);
    else process_exchange(m, msg_type);
  endfunction

  // A gap fill with the expected 34 moves the number to its NewSeqNo. A 36 that is missing,
  // repeated, bad or not above the 34 leaves the number one past the 34.
  function void gap_fill(alb_rx_msg m, num_t seq_number);
    num_t new_seq = number(m, 36, NUM_INT);
    if (new_seq.present && !new_seq.bad && m.count(36) == 1 && new_seq.value > seq_number.value)
    begin
      hit("gap fill to its 36");
      expected_in[m.dir][m.session] = new_seq.value;
    end else hit("gap fill without a usable 36");
  endfunction

  // A message that the hold buffer gave up storing has one outcome, from its fields alone
  function void process_abandoned(alb_rx_msg m, string msg_type, num_t seq_number);
    int d = m.dir;
    int s = m.session;
    bit application = !(msg_type == "0" || msg_type == "1" || msg_type == "2" || msg_type == "3" ||
                        msg_type == "4" || msg_type == "5" || msg_type == "A");
    counters[dir_counter(CNT_OVERFLOW, d)]++;
    hit($sformatf("abandoned %s 35=%s", d == DIR_CLIENT ? "client" : "exchange", msg_type));
    if (trace)
      $display("model %0d: cycle %0d session %0d abandoned 35=%s 34=%s", m.id, m.cycle, s,
               msg_type, m.value(34));

    // A SequenceReset in reset mode is not sequence-checked, so it only leaves a record
    if (msg_type != "4" || m.value(123) == "Y") begin
      if (!seq_number.bad && seq_number.value == expected_in[d][s]) begin
        if (d == DIR_CLIENT && application) begin
          expected_in[d][s]++;
          reject(m, msg_type, RSN_OVERFLOW);
          return;
        end
      end else if (!seq_number.bad && seq_number.value < expected_in[d][s] && m.value(
              43
          ) == "Y") begin
        hit("abandoned PossDup dropped");
        counters[dir_counter(CNT_POSS_DUP, d)]++;
        return;
      end else begin
        counters[dir_counter(CNT_SEQ_GAP, d)]++;
      end
    end
    stopped[s] = 1;
    admin_record(m, seq_number);
  endfunction

  function void process_client(alb_rx_msg m, string msg_type, longint issue_cycle);
    int s = m.session;
    if (msg_type == "D" || msg_type == "G") begin
      int reason = check_order(m, msg_type, issue_cycle);
      if (trace)
        $display(
            "model %0d: cycle %0d session %0d %s 11=%s 41=%s reason %0d",
            m.id,
            m.cycle,
            s,
            msg_type,
            m.value(
                11
            ),
            m.value(
                41
            ),
            reason
        );
      if (reason != 0) reject(m, msg_type, reason);
      else forward(m, "", last_inserted);
    end else if (msg_type == "F") begin
      if (stopped[s]) reject(m, msg_type, RSN_STOPPED);
      else if (malformed(m, msg_type)) reject(m, msg_type, RSN_MALFORMED);
      else forward(m);
    end else if (msg_type == "0" || msg_type == "1" || msg_type == "3" || msg_type == "H") begin
      forward(m);
    end else begin
      reject(m, msg_type, RSN_UNSUPPORTED);
    end
  endfunction

  // Checks of D and G, inserting the entry when every check passes
  function int check_order(alb_rx_msg m, string msg_type, longint issue_cycle);
    int s = m.session;
    bit is_replace = msg_type == "G";
    alb_order target = null;
    int account;
    int instrument_index;
    byte side;
    alb_instrument entry;
    num_t price;
    num_t quantity;
    s192_t order_notional;
    s192_t limit;

    if (is_replace) begin
      if (m.has(41)) target = find_order(s, m.value(41));
      account = target != null ? target.account : -1;
      instrument_index = target != null ? target.instrument : -1;
      // The new entry reads side 1 or 2 by its target's side
      side = target == null ? 0 : (is_buy(target.side) ? "1" : "2");
    end else begin
      account = find_slot(HT_ACCOUNT, m.value(1));
      instrument_index = find_slot(HT_SYMBOL, m.value(55));
      side = m.value(54).len() > 0 ? m.value(54) [0] : 0;
    end

    if (stopped[s]) return RSN_STOPPED;
    if (session_kill[s]) return RSN_SESSION_KILL;
    if (account >= 0 && account_kill[account]) return RSN_ACCOUNT_KILL;
    if (malformed(m, msg_type)) return RSN_MALFORMED;
    if (m.value(40) != "2") return RSN_ORD_TYPE;
    if (!is_replace && instrument_index < 0) return RSN_UNKNOWN_SYMBOL;
    if (!is_replace && account < 0) return RSN_UNKNOWN_ACCOUNT;
    if (find_order(s, m.value(11)) != null) return RSN_DUPLICATE;
    if (is_replace && target == null) return RSN_UNKNOWN_TARGET;

    entry = instrument(instrument_index);
    price = number(m, 44, NUM_PRICE);
    quantity = number(m, 38, NUM_QTY);
    // A zero tick or lot turns off the multiple test alone
    if (price.off_scale || entry.tick != 0 && abs_value(price.value) % entry.tick != 0)
      return RSN_OFF_TICK;
    if (quantity.off_scale || entry.lot != 0 && quantity.value % entry.lot != 0)
      return RSN_OFF_LOT;
    if (quantity.value > entry.max_quantity) return RSN_MAX_QTY;
    if (entry.band != 0 && s192_t'(abs_value(
            price.value - entry.reference_price
        )) * 10000 > s192_t'(abs_value(
            entry.reference_price
        )) * entry.band)
      return RSN_COLLAR;
    if (is_buy(side)) begin
      if (net(
              instrument_index
          ) + buy_open(
              instrument_index
          ) + quantity.value > entry.position_limit)
        return RSN_POSITION;
    end else begin
      if (sell_open(
              instrument_index
          ) + quantity.value - net(
              instrument_index
          ) > entry.position_limit)
        return RSN_POSITION;
    end
    order_notional = notional(price.value, quantity.value, entry.multiplier);
    if (trace)
      $display(
          "model %0d: account %0d open %0d filled %0d N %0d limits %0d %0d",
          m.id,
          account,
          open_notional[account],
          filled_notional[account],
          order_notional,
          open_limit[account],
          gross_limit[account]
      );
    if (open_notional[account] + order_notional > open_limit[account]) return RSN_OPEN_NOTIONAL;
    if (open_notional[account] + filled_notional[account] + order_notional > gross_limit[account])
      return RSN_GROSS_NOTIONAL;
    if (table_full(s, m.value(11))) return RSN_TABLE_FULL;
    if (!take_token(s, issue_cycle)) return RSN_THROTTLE;

    last_inserted = insert_order(
        s, m.value(11), account, instrument_index, side, price.value, quantity.value, is_replace, 1,
        number(m, 34, NUM_INT).value
    );
    return 0;
  endfunction

  function void process_exchange(alb_rx_msg m, string msg_type);
    int s = m.session;
    if (msg_type == "8" || msg_type == "9") begin
      if (malformed(m, msg_type)) begin
        hit("malformed report");
        counters[CNT_MALFORMED_REPORT]++;
      end else begin
        alb_order by_id = find_order(s, m.value(11));
        alb_order by_orig = m.has(41) ? find_order(s, m.value(41)) : null;
        if (by_id == null && by_orig == null) begin
          counters[CNT_X_UNKNOWN_ORDER]++;
          hit("report for an unknown order");
        end else if (msg_type == "8") apply_report(m, by_id, by_orig);
        else if (m.value(434) == "2" && by_id != null && by_id.pending) end_order(by_id);
      end
      forward(m);
    end else if (msg_type == "3" || msg_type == "j") begin
      forward(m, translate_refusal(m));
      admin_copy(m, ADM_EXCH_REJECT);
    end else begin
      forward(m);
    end
  endfunction

  function void apply_report(alb_rx_msg m, alb_order by_id, alb_order by_orig);
    alb_order order = by_id != null ? by_id : by_orig;
    string exec_type = m.value(150);
    s192_t leaves = number(m, 151, NUM_QTY).value;
    hit({"report 150=", exec_type, by_id != null ? " by 11" : " by 41"});
    if (trace)
      $display(
          "model %0d: cycle %0d session %0d report 150=%s 11=%s 41=%s 151=%s 31=%s 32=%s account %0d",
          m.id,
          m.cycle,
          m.session,
          exec_type,
          m.value(
              11
          ),
          m.value(
              41
          ),
          m.value(
              151
          ),
          m.value(
              31
          ),
          m.value(
              32
          ),
          order.account
      );
    if (by_id != null && by_id.pending) hit("report on a pending entry");
    if (exec_type == "F") begin
      s192_t last_quantity = number(m, 32, NUM_QTY).value;
      s192_t last_price = number(m, 31, NUM_PRICE).value;
      int index = order.instrument;
      if (!net_position.exists(index)) net_position[index] = 0;
      net_position[index] += is_buy(order.side) ? last_quantity : -last_quantity;
      filled_notional[order.account] += notional(
          last_price, last_quantity, instrument(index).multiplier
      );
    end
    if (exec_type == "E") begin
      if (by_orig != null) begin
        set_leaves(by_orig, leaves);
        if (leaves == 0) end_order(by_orig);
      end
    end else if (exec_type == "5" && by_id != null) begin
      by_id.pending = 0;
      set_leaves(by_id, leaves);
      if (by_orig != null && by_orig != by_id) end_order(by_orig);
      if (leaves == 0) end_order(by_id);
    end else begin
      set_leaves(order, leaves);
      if (exec_type == "4" || exec_type == "8" || exec_type == "C" || exec_type == "3" ||
          leaves == 0)
        end_order(order);
    end
  endfunction
endclass
