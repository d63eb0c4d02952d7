// Transaction-level model of the decision pipeline, applied in issue order

typedef bit [ORDER_KEY_W-1:0] order_key_t;
typedef bit [SYMBOL_CHARS*8-1:0] name_t;

typedef struct {
  bit valid;
  dir_e dir;
  decision_t dec;
  bit reject;
  reject_t rej;
} expect_t;

typedef struct {
  bit signed [63:0] price;
  bit [47:0] qty;
  bit [127:0] reservation;
  bit buy;
  bit [7:0] side;
  int account;
  int instrument;
  bit pending;
  // Client 34 and session epoch of the D or G that inserted the order, and
  // its issue cycle; clear for ORDER_INSERT
  bit origin_valid;
  bit [31:0] origin_seq;
  bit [EPOCH_W-1:0] origin_epoch;
  longint origin_cycle;
  bit in_stash;
  int way;
  int bucket;
  int slot;
  int stash_index;
} model_order_t;

typedef struct {
  bit [63:0] tick;
  bit [47:0] lot;
  bit [15:0] mult;
  bit [15:0] band;
  bit signed [63:0] ref_price;
  bit [47:0] max_qty;
  bit [47:0] position_limit;
} model_instr_t;

class pipe_model;
  int sessions;
  int orders;
  int instruments;
  int buckets;

  // Pipeline timing that the model needs: an op's token refill is stamped
  // REFILL_OFFSET cycles after issue, a host token write as well.
  int refill_offset = 12;
  // An op stays in flight for IN_FLIGHT cycles after issue
  int in_flight = 14;

  // Sessions, and the client epoch as the op being processed found it
  bit [31:0] expected[2][64];
  bit [EPOCH_W-1:0] epoch[64];
  bit [EPOCH_W-1:0] op_epoch;
  bit stopped[64];
  longint unsigned tokens[64];
  longint unsigned last[64];
  int unsigned rate[64];
  int unsigned depth[64];

  // Tables
  model_instr_t instr[int];
  bit [127:0] open_limit[256];
  bit [127:0] gross_limit[256];
  bit [131:0] open_notional[256];
  bit [131:0] filled_notional[256];
  longint signed net[int];
  longint unsigned open_buy[int];
  longint unsigned open_sell[int];

  // Orders and where their keys sit
  model_order_t book[order_key_t];
  bit slot_live[2][][2];
  bit stash_live[8];

  longint unsigned counters[COUNTERS];

  // Refusals that ended an order, and those that named one and changed nothing
  int refusal_ends;
  int refusal_misses;

  function new(int sessions, int orders, int instruments);
    this.sessions = sessions;
    this.orders = orders;
    this.instruments = instruments;
    this.buckets = orders / 2;
    for (int way = 0; way < 2; way++) begin
      slot_live[way] = new[buckets];
    end
    reset();
  endfunction

  function void reset();
    for (int s = 0; s < 64; s++) begin
      expected[0][s] = 1;
      expected[1][s] = 1;
      epoch[s] = 0;
      stopped[s] = 1;
      tokens[s] = 0;
      last[s] = 0;
      rate[s] = 0;
      depth[s] = 0;
    end
    key_valid.delete();
    key_index.delete();
    key_name.delete();
    instr.delete();
    for (int a = 0; a < 256; a++) begin
      open_limit[a] = 0;
      gross_limit[a] = 0;
      open_notional[a] = 0;
      filled_notional[a] = 0;
    end
    net.delete();
    open_buy.delete();
    open_sell.delete();
    book.delete();
    for (int way = 0; way < 2; way++) begin
      for (int b = 0; b < buckets; b++) begin
        for (int slot = 0; slot < 2; slot++) begin
          slot_live[way][b][slot] = 0;
        end
      end
    end
    for (int e = 0; e < 8; e++) begin
      stash_live[e] = 0;
    end
    for (int c = 0; c < COUNTERS; c++) counters[c] = 0;
    refusal_ends = 0;
    refusal_misses = 0;
  endfunction

  function model_instr_t get_instr(int index);
    model_instr_t zero;
    zero = '{default: 0};
    if (instr.exists(index)) return instr[index];
    return zero;
  endfunction

  // Wide helpers
  function bit [127:0] notional(bit signed [63:0] price, bit [47:0] qty, bit [15:0] mult);
    bit [63:0] magnitude;
    magnitude = price < 0 ? -price : price;
    return 128'(magnitude) * 128'(qty) * 128'(mult);
  endfunction

  function bit collar_ok(bit signed [63:0] price, bit signed [63:0] ref_price, bit [15:0] band);
    bit signed [131:0] diff;
    bit signed [131:0] ref_abs;
    if (band == 0) return 1;
    diff = 132'(price) - 132'(ref_price);
    if (diff < 0) diff = -diff;
    ref_abs = ref_price < 0 ? -132'(ref_price) : 132'(ref_price);
    return (diff * 10000) <= (132'(band) * ref_abs);
  endfunction

  function longint unsigned refilled(int s, longint unsigned stamp);
    longint unsigned cap;
    bit [127:0] total;
    cap   = longint'(depth[s]) << 16;
    total = 128'(tokens[s]) + 128'(stamp - last[s]) * 128'(rate[s]);
    return (total > 128'(cap)) ? cap : longint'(total);
  endfunction

  // Where an insert goes, after every op issued before it
  function bit find_place(order_key_t key, output bit in_stash, output int way,
                          output int bucket, output int slot, output int stash_index);
    in_stash = 0;
    way = 0;
    bucket = 0;
    slot = 0;
    stash_index = 0;
    for (int w = 0; w < 2; w++) begin
      int b;
      b = h3_hash(HT_ORDER, 1'(w), KEY_W'(key)) % buckets;
      for (int s = 0; s < 2; s++) begin
        if (!slot_live[w][b][s]) begin
          way = w;
          bucket = b;
          slot = s;
          return 1;
        end
      end
    end
    for (int e = 0; e < 8; e++) begin
      if (!stash_live[e]) begin
        in_stash = 1;
        stash_index = e;
        return 1;
      end
    end
    return 0;
  endfunction

  function void hold_place(bit in_stash, int way, int bucket, int slot, int stash_index, bit live);
    if (in_stash) stash_live[stash_index] = live;
    else slot_live[way][bucket][slot] = live;
  endfunction

  function void add_order(order_key_t key, model_order_t order);
    book[key] = order;
    hold_place(order.in_stash, order.way, order.bucket, order.slot, order.stash_index, 1);
    if (order.in_stash) counters[CNT_STASH_INSERTS]++;
  endfunction

  function void reserve(model_order_t order, int sign);
    if (!net.exists(order.instrument)) begin
      net[order.instrument] = 0;
      open_buy[order.instrument] = 0;
      open_sell[order.instrument] = 0;
    end
    if (sign > 0) open_notional[order.account] += 132'(order.reservation);
    else open_notional[order.account] -= 132'(order.reservation);
    if (order.buy && sign > 0) open_buy[order.instrument] += longint'(order.qty);
    if (order.buy && sign < 0) open_buy[order.instrument] -= longint'(order.qty);
    if (!order.buy && sign > 0) open_sell[order.instrument] += longint'(order.qty);
    if (!order.buy && sign < 0) open_sell[order.instrument] -= longint'(order.qty);
  endfunction

  function void end_order(order_key_t key);
    model_order_t order;
    order = book[key];
    reserve(order, -1);
    hold_place(order.in_stash, order.way, order.bucket, order.slot, order.stash_index, 0);
    book.delete(key);
  endfunction

  function longint signed get_net(int index);
    return net.exists(index) ? net[index] : 0;
  endfunction

  function longint unsigned get_open_buy(int index);
    return open_buy.exists(index) ? open_buy[index] : 0;
  endfunction

  function longint unsigned get_open_sell(int index);
    return open_sell.exists(index) ? open_sell[index] : 0;
  endfunction

  // MsgTypes 0, 1, 2, 3, 4, 5 and A
  function bit session_level(msg_type_e msg_type);
    return msg_type inside {MT_HEARTBEAT, MT_TEST_REQUEST, MT_RESEND, MT_SESSION_REJ, MT_SEQ_RESET,
                            MT_LOGOUT, MT_LOGON};
  endfunction

  function bit quantity_ok(num_status_t status);
    return status.present && !status.bad && !status.off_scale;
  endfunction

  // Ten BCD digits, lowest digit in the lowest nibble
  function longint unsigned bcd_value(logic [SEQ_TEXT_W-1:0] text);
    longint unsigned value;
    value = 0;
    for (int digit = SEQ_TEXT_DIGITS - 1; digit >= 0; digit--) begin
      value = value * 10 + longint'(text[4*digit+:4]);
    end
    return value;
  endfunction

  // Every lowering of the expected client 34, a wrap included, starts a new
  // epoch of the session
  function void set_expected(int d, int s, bit [31:0] value);
    if (d == DIR_CLIENT && value < expected[d][s]) epoch[s]++;
    expected[d][s] = value;
  endfunction

  // A refusal of a forwarded D or G ends the order that this very message
  // inserted, found by its key, the client 34 it carried and its epoch. A
  // refused D or G decided before it left, so an insert that the refusal's
  // probe finds only as a claim in flight is a later order. From IN_FLIGHT
  // cycles after its issue the probe finds the key itself.
  function void refusal_end(op_t op, ref_result_t rec, longint cyc);
    order_key_t named;
    if (!op.ref_wait || !rec.found_order) return;
    named = {op.session, rec.cl_ord_id};
    if (book.exists(named) && book[named].origin_valid &&
        longint'(book[named].origin_seq) == longint'(bcd_value(rec.seq_text)) &&
        book[named].origin_epoch == rec.epoch && cyc - book[named].origin_cycle >= in_flight) begin
      end_order(named);
      refusal_ends++;
    end else begin
      refusal_misses++;
    end
  endfunction

  // One op at its issue cycle
  function expect_t process(op_t op, num_record_t num, bit overflow, longint cyc,
                            bit [63:0] session_kill, bit [255:0] account_kill, ref_result_t rec);
    expect_t result;
    int s;
    int d;
    bit seq_ok;
    bit pass;
    action_e action;
    admin_cause_e cause;
    reason_e reason;
    bit new_seq_ok;
    order_key_t key;
    order_key_t orig_key;

    result.valid = 0;
    result.dir = DIR_CLIENT;
    result.dec = '0;
    result.reject = 0;
    result.rej = '0;
    s = op.session;
    d = op.dir;
    op_epoch = epoch[s];
    key = {op.session, op.cl_ord_id};
    orig_key = {op.session, op.orig_cl_ord_id};
    result.valid = 1;
    result.dir = op.dir;
    action = ACT_FORWARD;
    cause = ADM_SESSION_MSG;
    reason = RSN_NONE;
    pass = 0;
    seq_ok = num.status[NUM_SEQ].present && !num.status[NUM_SEQ].bad;

    counters[d==0?CNT_C_MESSAGES : CNT_X_MESSAGES]++;

    // Sequence; a SequenceReset in reset mode is not checked
    new_seq_ok = num.status[NUM_NEW_SEQ].present && !num.status[NUM_NEW_SEQ].bad;
    if (op.msg_type == MT_SEQ_RESET && !op.gap_fill) begin
      pass = 1;
      if (!overflow && new_seq_ok) set_expected(d, s, num.new_seq);
    end else if (seq_ok && num.seq == expected[d][s]) begin
      pass = 1;
      if (!overflow || (d == DIR_CLIENT && !session_level(op.msg_type))) begin
        // A gap fill goes on at its 36 when that is above its 34
        if (op.msg_type == MT_SEQ_RESET && new_seq_ok && num.new_seq > num.seq) begin
          set_expected(d, s, num.new_seq);
        end else begin
          set_expected(d, s, expected[d][s] + 1);
        end
      end
    end else if (seq_ok && num.seq < expected[d][s] && op.poss_dup) begin
      action = ACT_DISCARD;
      counters[d==0?CNT_C_POSS_DUP : CNT_X_POSS_DUP]++;
    end else begin
      action = ACT_ADMIN;
      cause = overflow ? ADM_ABANDONED : ADM_SEQ_GAP;
      stopped[s] = 1;
      counters[d==0?CNT_C_SEQ_GAP : CNT_X_SEQ_GAP]++;
    end

    // Abandoned: client application messages are rejected, others leave a record
    if (overflow) begin
      counters[d==0?CNT_C_OVERFLOW : CNT_X_OVERFLOW]++;
      if (pass) begin
        pass = 0;
        if (d == DIR_CLIENT && !session_level(op.msg_type)) begin
          reason = RSN_OVERFLOW;
          result.reject = 1;
          result.rej.kind = (op.msg_type == MT_NEW_ORDER) ? REJ_EXEC_REPORT :
              (op.msg_type inside {MT_REPLACE, MT_CANCEL}) ? REJ_CANCEL_REJ : REJ_BUSINESS_REJ;
        end else begin
          action = ACT_ADMIN;
          cause = ADM_ABANDONED;
          stopped[s] = 1;
        end
      end
    end

    if (pass) begin
      if (op.msg_type inside {MT_LOGON, MT_RESEND, MT_SEQ_RESET, MT_LOGOUT}) begin
        action = ACT_ADMIN;
        cause = ADM_SESSION_MSG;
        stopped[s] = 1;
      end else if (op.dir == DIR_EXCHANGE) begin
        if (op.msg_type inside {MT_SESSION_REJ, MT_BUSINESS_REJ}) begin
          action = ACT_FORWARD_ADMIN;
          cause  = ADM_EXCH_REJECT;
          refusal_end(op, rec, cyc);
        end else if (op.msg_type inside {MT_EXEC_REPORT, MT_CANCEL_REJ}) begin
          report(op, num, key, orig_key);
        end
      end else if (op.msg_type inside {MT_NEW_ORDER, MT_REPLACE}) begin
        reason = check_order(op, num, key, orig_key, cyc, session_kill, account_kill);
        if (reason != RSN_NONE) begin
          result.reject   = 1;
          result.rej.kind = (op.msg_type == MT_REPLACE) ? REJ_CANCEL_REJ : REJ_EXEC_REPORT;
        end
      end else if (op.msg_type == MT_CANCEL) begin
        if (stopped[s]) reason = RSN_SESSION_STOPPED;
        else if (op.malformed) reason = RSN_MALFORMED;
        if (reason != RSN_NONE) begin
          result.reject   = 1;
          result.rej.kind = REJ_CANCEL_REJ;
        end
      end else if (!(op.msg_type inside {MT_HEARTBEAT, MT_TEST_REQUEST, MT_SESSION_REJ,
                                          MT_STATUS_REQ})) begin
        reason = RSN_UNSUPPORTED_MSG;
        result.reject = 1;
        result.rej.kind = REJ_BUSINESS_REJ;
      end
    end

    if (result.reject) begin
      action = ACT_DISCARD;
      counters[CNT_C_REJECTED]++;
      counters[CNT_REASON_BASE+reason]++;
      if (reason == RSN_TABLE_FULL) counters[CNT_TABLE_FULL]++;
      result.rej.session = op.session;
      result.rej.reason = reason;
      result.rej.ref_seq = num.seq;
      result.rej.ref_msg_type = op.msg_type_str;
      result.rej.side = op.side;
      result.rej.cl_ord_id = op.cl_ord_id;
      result.rej.orig_cl_ord_id = op.orig_cl_ord_id;
      result.rej.symbol = op.symbol;
    end
    if (action inside {ACT_ADMIN, ACT_FORWARD_ADMIN}) counters[d==0?CNT_C_ADMIN : CNT_X_ADMIN]++;
    if (action inside {ACT_FORWARD, ACT_FORWARD_ADMIN}) begin
      counters[d==0?CNT_C_FORWARDED : CNT_X_FORWARDED]++;
    end
    result.dec.session = op.session;
    result.dec.action  = action;
    result.dec.cause   = cause;
    result.dec.seq     = seq_ok ? num.seq : 0;
    result.dec.msg_type_str = op.msg_type_str;
    if (d == DIR_CLIENT) result.dec.epoch = op_epoch;
    return result;
  endfunction

  function reason_e check_order(op_t op, num_record_t num, order_key_t key, order_key_t orig_key,
                                longint cyc, bit [63:0] session_kill, bit [255:0] account_kill);
    bit replace;
    bit instr_known;
    bit account_known;
    int instrument;
    int account;
    bit buy;
    bit malformed;
    bit dup;
    model_instr_t entry;
    bit [127:0] n;
    bit signed [131:0] position;
    bit [131:0] open_sum;
    bit [131:0] gross_sum;
    bit [63:0] magnitude;
    longint unsigned bucket_tokens;
    longint unsigned stamp;
    bit place_ok;
    bit in_stash;
    int way;
    int bucket;
    int slot;
    int stash_index;
    int s;
    model_order_t order;
    reason_e reason;

    s = op.session;
    replace = (op.msg_type == MT_REPLACE);
    if (replace) begin
      instr_known = book.exists(orig_key);
      account_known = instr_known;
      instrument = instr_known ? book[orig_key].instrument : 0;
      account = instr_known ? book[orig_key].account : 0;
      buy = instr_known ? book[orig_key].buy : 0;
    end else begin
      instr_known = find_key(HT_SYMBOL, name_t'(op.symbol), instrument);
      account_known = find_key(HT_ACCOUNT, name_t'(op.account), account);
      buy = op.side inside {"1", "3"};
    end
    entry = get_instr(instrument);
    malformed = op.malformed || !num.status[NUM_ORDER_QTY].present ||
        num.status[NUM_ORDER_QTY].bad ||
        (op.ord_type == "2" && (!num.status[NUM_PRICE].present || num.status[NUM_PRICE].bad));
    dup = book.exists(key);
    n = notional(num.price, num.order_qty, entry.mult);
    magnitude = num.price < 0 ? -num.price : num.price;
    if (buy) begin
      position = 132'(get_net(instrument)) + 132'(get_open_buy(instrument)) + 132'(num.order_qty);
    end else begin
      position = 132'(get_open_sell(instrument)) + 132'(num.order_qty) - 132'(get_net(instrument));
    end
    open_sum = open_notional[account] + 132'(n);
    gross_sum = open_notional[account] + filled_notional[account] + 132'(n);
    stamp = cyc + refill_offset;
    bucket_tokens = refilled(s, stamp);
    place_ok = !dup && find_place(key, in_stash, way, bucket, slot, stash_index);

    reason = RSN_NONE;
    if (stopped[s]) reason = RSN_SESSION_STOPPED;
    else if (session_kill[s]) reason = RSN_SESSION_KILL;
    else if (account_known && account_kill[account]) reason = RSN_ACCOUNT_KILL;
    else if (malformed) reason = RSN_MALFORMED;
    else if (op.ord_type != "2") reason = RSN_ORD_TYPE;
    else if (!replace && !instr_known) reason = RSN_UNKNOWN_SYMBOL;
    else if (!replace && !account_known) reason = RSN_UNKNOWN_ACCOUNT;
    else if (dup) reason = RSN_DUP_CL_ORD_ID;
    else if (replace && !instr_known) reason = RSN_UNKNOWN_TARGET;
    else if (num.status[NUM_PRICE].off_scale || (entry.tick != 0 && (magnitude % entry.tick) != 0))
      reason = RSN_OFF_TICK;
    else if (num.status[NUM_ORDER_QTY].off_scale ||
             (entry.lot != 0 && (num.order_qty % entry.lot) != 0))
      reason = RSN_OFF_LOT;
    else if (num.order_qty > entry.max_qty) reason = RSN_MAX_QTY;
    else if (!collar_ok(num.price, entry.ref_price, entry.band)) reason = RSN_COLLAR;
    else if (position > $signed(132'(entry.position_limit))) reason = RSN_POSITION;
    else if (open_sum > 132'(open_limit[account])) reason = RSN_OPEN_NOTIONAL;
    else if (gross_sum > 132'(gross_limit[account])) reason = RSN_GROSS_NOTIONAL;
    else if (!place_ok || book.size() >= orders) reason = RSN_TABLE_FULL;
    else if (depth[s] != 0 && bucket_tokens < 65536) reason = RSN_THROTTLE;

    if (reason != RSN_NONE) return reason;

    if (depth[s] != 0) begin
      tokens[s] = bucket_tokens - 65536;
      last[s]   = stamp;
    end
    order.price = num.price;
    order.qty = num.order_qty;
    order.reservation = n;
    order.buy = buy;
    order.side = replace ? (buy ? "1" : "2") : op.side;
    order.account = account;
    order.instrument = instrument;
    order.pending = replace;
    order.origin_valid = 1;
    order.origin_seq = num.seq;
    order.origin_epoch = op_epoch;
    order.origin_cycle = cyc;
    order.in_stash = in_stash;
    order.way = way;
    order.bucket = bucket;
    order.slot = slot;
    order.stash_index = stash_index;
    add_order(key, order);
    reserve(order, 1);
    return RSN_NONE;
  endfunction

  // Host-placed Symbol and Account slots
  function bit find_key(hash_table_e table_id, name_t name, output int index);
    index = 0;
    for (int way = 0; way < 2; way++) begin
      int b;
      b = h3_hash(table_id, 1'(way), KEY_W'(name)) % key_buckets(table_id);
      for (int slot = 0; slot < 2; slot++) begin
        int code;
        code = slot_code(table_id, way, b, slot);
        if (key_valid.exists(code) && key_valid[code] && key_name[code] == name) begin
          index = key_index[code];
          return 1;
        end
      end
    end
    return 0;
  endfunction

  function int key_buckets(hash_table_e table_id);
    return (table_id == HT_SYMBOL) ? instruments / 2 : 128;
  endfunction

  function int slot_code(hash_table_e table_id, int way, int bucket, int slot);
    return ((int'(table_id) * 2 + way) * 4096 + bucket) * 2 + slot;
  endfunction

  bit key_valid[int];
  int key_index[int];
  name_t key_name[int];

  function void report(op_t op, num_record_t num, order_key_t key, order_key_t orig_key);
    bit report8;
    bit fill;
    bit well_formed;
    bit found_ord;
    bit found_orig;
    bit use_orig;
    order_key_t acting_key;
    model_order_t acting;
    bit ends;
    model_instr_t entry;

    report8 = (op.msg_type == MT_EXEC_REPORT);
    fill = (op.exec_type == "F");
    well_formed = !op.malformed &&
        (!report8 || (quantity_ok(num.status[NUM_LEAVES_QTY]) &&
                      (!fill || (quantity_ok(num.status[NUM_LAST_PX]) &&
                                 quantity_ok(num.status[NUM_LAST_QTY])))));
    found_ord = book.exists(key);
    found_orig = book.exists(orig_key);
    if (!well_formed) begin
      counters[CNT_MALFORMED_REPORT]++;
      return;
    end
    if (!found_ord && !found_orig) begin
      counters[CNT_X_UNKNOWN_ORDER]++;
      return;
    end
    if (!report8) begin
      if (found_ord && op.cxl_rej_to == "2" && book[key].pending) end_order(key);
      return;
    end
    if (op.exec_type == "E" && !found_orig) return;
    use_orig = (op.exec_type == "E") || !found_ord;
    acting_key = use_orig ? orig_key : key;
    acting = book[acting_key];
    entry = get_instr(acting.instrument);
    if (fill && op.exec_type != "E") begin
      if (acting.buy) net[acting.instrument] = get_net(acting.instrument) + longint'(num.last_qty);
      else net[acting.instrument] = get_net(acting.instrument) - longint'(num.last_qty);
      filled_notional[acting.account] += 132'(notional(num.last_px, num.last_qty, entry.mult));
    end
    ends = (op.exec_type inside {"4", "8", "C", "3"}) || (num.leaves_qty == 0);
    if (ends) begin
      end_order(acting_key);
    end else begin
      reserve(acting, -1);
      acting.qty = num.leaves_qty;
      acting.reservation = notional(acting.price, num.leaves_qty, entry.mult);
      if (op.exec_type == "5" && !use_orig) acting.pending = 0;
      book[acting_key] = acting;
      reserve(acting, 1);
    end
    if (op.exec_type == "5" && found_ord && found_orig && key != orig_key) begin
      end_order(orig_key);
    end
  endfunction

  // Host commands at their issue; care marks the answer bits to compare
  function host_rsp_t command(host_cmd_t cmd, longint cyc, output bit [CMD_DATA_W-1:0] care);
    host_rsp_t rsp;
    int index;
    model_instr_t entry;
    order_key_t key;
    model_order_t order;
    bit in_stash;
    int way;
    int bucket;
    int slot;
    int stash_index;
    hash_table_e table_id;

    rsp = '0;
    care = '0;
    index = cmd.index;
    rsp.status = CST_OK;
    key = {cmd.index[SESSION_W-1:0], cmd.data[CLORDID_CHARS*8-1:0]};
    case (cmd.op)
      CMD_INSTR_WRITE: begin
        if (index >= instruments) begin
          rsp.status = CST_REFUSED;
        end else begin
          entry.tick = cmd.data[0+:64];
          entry.lot = cmd.data[64+:48];
          entry.mult = cmd.data[128+:16];
          entry.band = cmd.data[144+:16];
          entry.ref_price = cmd.data[160+:64];
          entry.max_qty = cmd.data[224+:48];
          entry.position_limit = cmd.data[288+:48];
          instr[index] = entry;
        end
      end
      CMD_INSTR_READ: begin
        if (index >= instruments) begin
          rsp.status = CST_REFUSED;
        end else begin
          entry = get_instr(index);
          rsp.data[0+:64] = entry.tick;
          rsp.data[64+:48] = entry.lot;
          rsp.data[128+:16] = entry.mult;
          rsp.data[144+:16] = entry.band;
          rsp.data[160+:64] = entry.ref_price;
          rsp.data[224+:48] = entry.max_qty;
          rsp.data[288+:48] = entry.position_limit;
          rsp.data[352+:64] = (entry.tick == 0) ? 64'd0 : (64'h8000_0000_0000_0000 / entry.tick);
          rsp.data[416+:64] = (entry.lot == 0) ? 64'd0 : (64'h8000_0000_0000_0000 / 64'(entry.lot));
          care = '1;
        end
      end
      CMD_SYMBOL_SLOT_WR, CMD_ACCOUNT_SLOT_WR, CMD_SYMBOL_SLOT_RD, CMD_ACCOUNT_SLOT_RD: begin
        int code;
        table_id = (cmd.op inside {CMD_SYMBOL_SLOT_WR, CMD_SYMBOL_SLOT_RD}) ? HT_SYMBOL :
                                                                             HT_ACCOUNT;
        code = slot_code(table_id, cmd.data[0], index, cmd.data[1]);
        if (index >= key_buckets(table_id)) begin
          rsp.status = CST_REFUSED;
        end else if (cmd.op inside {CMD_SYMBOL_SLOT_WR, CMD_ACCOUNT_SLOT_WR}) begin
          if (cmd.data[32+:32] >= ((table_id == HT_SYMBOL) ? instruments : 256)) begin
            rsp.status = CST_REFUSED;
          end else begin
            key_valid[code] = cmd.data[2];
            key_index[code] = cmd.data[32+:32];
            key_name[code]  = cmd.data[64+:128];
          end
        end else begin
          if (key_valid.exists(code)) begin
            rsp.data[2] = key_valid[code];
            rsp.data[32+:32] = key_index[code];
            rsp.data[64+:128] = key_name[code];
          end
          care = '1;
        end
      end
      CMD_ACCOUNT_WRITE: begin
        if (index >= 256) rsp.status = CST_REFUSED;
        else {gross_limit[index], open_limit[index]} = cmd.data[0+:256];
      end
      CMD_ACCOUNT_READ: begin
        if (index >= 256) begin
          rsp.status = CST_REFUSED;
        end else begin
          rsp.data[0+:128] = open_limit[index];
          rsp.data[128+:128] = gross_limit[index];
          rsp.data[256+:128] = 128'(open_notional[index]);
          rsp.data[384+:128] = 128'(open_notional[index] + filled_notional[index]);
          care = '1;
        end
      end
      CMD_GROSS_CLEAR: begin
        if (index >= 256) rsp.status = CST_REFUSED;
        else filled_notional[index] = 0;
      end
      CMD_POSITION_READ: begin
        if (index >= instruments) begin
          rsp.status = CST_REFUSED;
        end else begin
          rsp.data[0+:64] = get_net(index);
          rsp.data[64+:64] = get_open_buy(index);
          rsp.data[128+:64] = get_open_sell(index);
          care = '1;
        end
      end
      CMD_ORDER_INSERT: begin
        if (index >= sessions || cmd.data[6*32+:32] >= instruments || cmd.data[5*32+8+:24] != 0)
        begin
          rsp.status = CST_REFUSED;
        end else if (book.exists(key)) begin
          rsp.status = CST_EXISTS;
        end else if (!find_place(
                key, in_stash, way, bucket, slot, stash_index
            ) || book.size() >= orders) begin
          rsp.status = CST_REFUSED;
          counters[CNT_TABLE_FULL]++;
        end else begin
          order.price = cmd.data[256+:64];
          order.qty = cmd.data[320+:48];
          order.side = cmd.data[224+:8];
          order.buy = order.side inside {"1", "3"};
          order.account = cmd.data[160+:8];
          order.instrument = cmd.data[192+:32];
          order.reservation = notional(order.price, order.qty, get_instr(order.instrument).mult);
          order.pending = 0;
          order.origin_valid = 0;
          order.origin_seq = 0;
          order.origin_epoch = 0;
          order.origin_cycle = cyc;
          order.in_stash = in_stash;
          order.way = way;
          order.bucket = bucket;
          order.slot = slot;
          order.stash_index = stash_index;
          add_order(key, order);
          reserve(order, 1);
        end
      end
      CMD_ORDER_READ: begin
        if (index >= sessions) begin
          rsp.status = CST_REFUSED;
        end else if (!book.exists(key)) begin
          rsp.status = CST_NOT_FOUND;
        end else begin
          order = book[key];
          rsp.data[160+:32] = order.account;
          rsp.data[192+:32] = order.instrument;
          rsp.data[224+:8] = order.side;
          rsp.data[232] = order.pending;
          rsp.data[256+:64] = order.price;
          rsp.data[320+:48] = order.qty;
          care = '1;
          care[384+:32] = '0;
        end
      end
      CMD_ORDER_END: begin
        if (index >= sessions) rsp.status = CST_REFUSED;
        else if (!book.exists(key)) rsp.status = CST_NOT_FOUND;
        else end_order(key);
      end
      CMD_SESSION_WRITE: begin
        if (index >= sessions) begin
          rsp.status = CST_REFUSED;
        end else begin
          if (cmd.data[0]) set_expected(DIR_CLIENT, index, cmd.data[32+:32]);
          if (cmd.data[1]) expected[1][index] = cmd.data[64+:32];
          if (cmd.data[2]) begin
            rate[index]   = cmd.data[96+:16];
            depth[index]  = cmd.data[128+:16];
            tokens[index] = longint'(cmd.data[128+:16]) << 16;
            last[index]   = cyc + refill_offset;
          end
        end
      end
      CMD_SESSION_READ: begin
        if (index >= sessions) begin
          rsp.status = CST_REFUSED;
        end else begin
          rsp.data[32+:32] = expected[0][index];
          rsp.data[64+:32] = expected[1][index];
          rsp.data[96+:16] = rate[index];
          rsp.data[128+:16] = depth[index];
          rsp.data[160+:16] = refilled(index, cyc + refill_offset) >> 16;
          care = '1;
        end
      end
      default: rsp.status = CST_REFUSED;
    endcase
    return rsp;
  endfunction

  // The mover chose to move a key: follow it, so later placements match
  function void relocate(order_key_t key, int way, int bucket, int slot);
    model_order_t order;
    if (!book.exists(key)) return;
    order = book[key];
    if (order.in_stash) stash_live[order.stash_index] = 0;
    else if (slot_live[order.way][order.bucket][order.slot]) begin
      // The old slot is reused by the stash key in the same move
      slot_live[order.way][order.bucket][order.slot] = 0;
    end
    order.in_stash = 0;
    order.way = way;
    order.bucket = bucket;
    order.slot = slot;
    slot_live[way][bucket][slot] = 1;
    book[key] = order;
  endfunction
endclass
