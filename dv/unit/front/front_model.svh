// Reference model of the front end: a byte-serial parser per session

localparam byte unsigned SOH = 8'h01;
localparam int MAX_SESSIONS_TB = 64;

// Tag numbers of the captured fields
localparam int TAG_ACCOUNT = 1;
localparam int TAG_BEGIN = 8;
localparam int TAG_BODY = 9;
localparam int TAG_CHECKSUM = 10;
localparam int TAG_CL_ORD_ID = 11;
localparam int TAG_LAST_PX = 31;
localparam int TAG_LAST_QTY = 32;
localparam int TAG_SEQ = 34;
localparam int TAG_MSG_TYPE = 35;
localparam int TAG_NEW_SEQ = 36;
localparam int TAG_ORDER_QTY = 38;
localparam int TAG_ORD_STATUS = 39;
localparam int TAG_ORD_TYPE = 40;
localparam int TAG_ORIG = 41;
localparam int TAG_POSS_DUP = 43;
localparam int TAG_PRICE = 44;
localparam int TAG_REF_SEQ = 45;
localparam int TAG_SIDE = 54;
localparam int TAG_SYMBOL = 55;
localparam int TAG_GAP_FILL = 123;
localparam int TAG_EXEC_TYPE = 150;
localparam int TAG_LEAVES = 151;
localparam int TAG_CXL_REJ_TO = 434;

// Numeric field codes as the converter lanes name them
function automatic int numeric_code(int tag);
  case (tag)
    TAG_SEQ:       return 0;
    TAG_NEW_SEQ:   return 1;
    TAG_PRICE:     return 2;
    TAG_ORDER_QTY: return 3;
    TAG_LAST_PX:   return 4;
    TAG_LAST_QTY:  return 5;
    TAG_LEAVES:    return 6;
    default:       return -1;
  endcase
endfunction

function automatic bit is_char_tag(int tag);
  return tag inside {TAG_SIDE, TAG_ORD_TYPE, TAG_EXEC_TYPE, TAG_ORD_STATUS, TAG_CXL_REJ_TO,
                     TAG_POSS_DUP, TAG_GAP_FILL};
endfunction

function automatic int string_limit(int tag);
  case (tag)
    TAG_CL_ORD_ID, TAG_ORIG: return 20;
    TAG_SYMBOL, TAG_ACCOUNT: return 16;
    default:                 return 0;
  endcase
endfunction

function automatic bit is_captured_tag(int tag);
  return tag inside {TAG_ACCOUNT, TAG_BEGIN, TAG_BODY, TAG_CL_ORD_ID, TAG_LAST_PX, TAG_LAST_QTY,
                     TAG_SEQ, TAG_MSG_TYPE, TAG_NEW_SEQ, TAG_ORDER_QTY, TAG_ORD_STATUS,
                     TAG_ORD_TYPE, TAG_ORIG, TAG_POSS_DUP, TAG_PRICE, TAG_SIDE, TAG_SYMBOL,
                     TAG_GAP_FILL, TAG_EXEC_TYPE, TAG_LEAVES, TAG_CXL_REJ_TO};
endfunction

// MsgType codes of the op, written out from the specification's table
function automatic int msg_type_code(byte unsigned c);
  case (c)
    "D":     return 1;
    "G":     return 2;
    "F":     return 3;
    "0":     return 4;
    "1":     return 5;
    "2":     return 6;
    "3":     return 7;
    "4":     return 8;
    "5":     return 9;
    "A":     return 10;
    "8":     return 11;
    "9":     return 12;
    "j":     return 13;
    "H":     return 14;
    default: return 0;
  endcase
endfunction

// H3 hash from the specification: row i is the low half of the (i+1)th
// xorshift32 state from the table and way's seed
function automatic bit [15:0] tb_h3(int table_id, int way, bit [167:0] key);
  bit [31:0] seeds[6] = '{
      32'h6A09E667,
      32'hBB67AE85,
      32'h3C6EF372,
      32'hA54FF53A,
      32'h510E527F,
      32'h9B05688C
  };
  bit [31:0] x;
  bit [15:0] h;
  x = seeds[2*table_id+way];
  h = 0;
  for (int i = 0; i < 168; i++) begin
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    if (key[i]) h = h ^ x[15:0];
  end
  return h;
endfunction

// One clean message as the model expects it at the decoder outputs
class expected_msg;
  int session;
  byte unsigned text[$];
  int body_length;
  int body_length_offset;
  int body_length_len;
  int seq_offset;
  int seq_len;
  int checksum_offset;
  int msg_len;
  int msg_type;
  bit [15:0] msg_type_str;
  bit malformed;
  bit poss_dup;
  bit gap_fill;
  byte unsigned side;
  byte unsigned ord_type;
  byte unsigned exec_type;
  byte unsigned ord_status;
  byte unsigned cxl_rej_to;
  bit [159:0] cl_ord_id;
  bit [159:0] orig_cl_ord_id;
  bit [127:0] symbol;
  bit [127:0] account;
  // numeric fields: code, length, characters, repeated
  int numbers[$];
  // 34 as BCD, and the first 45 of a refusal
  bit [39:0] seq_text;
  bit refusal;
  int ref_offset;
  int ref_len;
  bit ref_ok;
  bit [39:0] ref_text;
endclass

class front_model;
  int dir;
  int garbled_count;
  int discard_count;
  int clean_count;
  // Events seen, for the coverage summary
  int restarts;
  int edge_restarts;
  int crowded_ends;
  int limit_ends;
  int limit_eights;
  int limit_waits;
  int spanning_aborts;
  // Per-session parse state
  bit in_value[MAX_SESSIONS_TB];
  int tag_len[MAX_SESSIONS_TB];
  byte unsigned tag_text[MAX_SESSIONS_TB][$];
  bit in_msg[MAX_SESSIONS_TB];
  bit candidate[MAX_SESSIONS_TB];
  bit limit_wait[MAX_SESSIONS_TB];
  // The last beat ended a message with none of its own bytes
  bit cut_before;
  byte unsigned msg[MAX_SESSIONS_TB][$];
  expected_msg clean[MAX_SESSIONS_TB][$];

  function new(int dir);
    this.dir = dir;
    garbled_count = 0;
    discard_count = 0;
    clean_count = 0;
    restarts = 0;
    edge_restarts = 0;
    crowded_ends = 0;
    limit_ends = 0;
    limit_eights = 0;
    limit_waits = 0;
    spanning_aborts = 0;
    for (int s = 0; s < MAX_SESSIONS_TB; s++) flush(s);
  endfunction

  function void flush(int s);
    in_value[s] = 0;
    tag_text[s].delete();
    in_msg[s] = 0;
    candidate[s] = 0;
    limit_wait[s] = 0;
    msg[s].delete();
  endfunction

  static function bit tag_is(byte unsigned t[$], output int number);
    number = 0;
    if (t.size() < 1 || t.size() > 5) return 0;
    foreach (t[i]) begin
      if (t[i] < "0" || t[i] > "9") return 0;
      number = number * 10 + (t[i] - "0");
    end
    return 1;
  endfunction

  // Message end at the SOH of its tag-10 field
  function void finish(int s);
    expected_msg e;
    e = evaluate(s, msg[s]);
    if (e == null) garbled_count++;
    else begin
      clean[s].push_back(e);
      clean_count++;
    end
    in_msg[s] = 0;
    msg[s].delete();
  endfunction

  function void process_beat(int s, byte unsigned b[$]);
    int sohs;
    int field_first;
    bit candidate_before;
    byte unsigned start_text[10];
    start_text = '{"8", "=", "F", "I", "X", ".", "4", ".", "4", SOH};
    sohs = 0;
    foreach (b[i]) if (b[i] == SOH) sohs++;

    // Three SOH bytes in one beat end whatever is in progress at the last byte
    candidate_before = in_msg[s] && candidate[s];
    cut_before = in_msg[s] && limit_wait[s];
    if (sohs >= 3) begin
      if (in_msg[s]) crowded_ends++;
      if (in_msg[s] && candidate[s]) begin
        discard_count += msg[s].size() + b.size();
      end else if (in_msg[s]) begin
        foreach (b[i]) begin
          if (msg[s].size() < 1025) msg[s].push_back(b[i]);
          else discard_count++;
        end
        garbled_count++;
      end else begin
        discard_count += b.size();
      end
      in_msg[s] = 0;
      candidate[s] = 0;
      limit_wait[s] = 0;
      msg[s].delete();
      foreach (b[i]) step_framer(s, b[i]);
      return;
    end

    field_first = -1;
    foreach (b[i]) begin
      byte unsigned c;
      bit at_field_start;
      c = b[i];
      at_field_start = !in_value[s] && (tag_text[s].size() == 0);
      if (at_field_start) field_first = i;

      // Message membership
      if (in_msg[s]) begin
        msg[s].push_back(c);
      end else if (at_field_start && c == "8") begin
        in_msg[s] = 1;
        candidate[s] = 1;
        msg[s].delete();
        msg[s].push_back(c);
      end else begin
        discard_count++;
      end

      if (in_msg[s] && candidate[s]) begin
        int k;
        k = msg[s].size() - 1;
        if (c != start_text[k]) begin
          if (candidate_before && k >= i + 1) spanning_aborts++;
          discard_count += msg[s].size();
          in_msg[s] = 0;
          candidate[s] = 0;
          msg[s].delete();
        end else if (k == 9) begin
          candidate[s] = 0;
        end
      end else if (in_msg[s] && limit_wait[s]) begin
        // The byte past the limit was an '8' opening a field. Followed by
        // '=' it is a tag-8 field, which ends the message before it and
        // starts the next. Otherwise the message ended at that '8'.
        limit_wait[s] = 0;
        if (c == "=") begin
          limit_eights++;
          cut_before = 0;
        end else begin
          void'(msg[s].pop_back());
          discard_count++;
          limit_ends++;
          garbled_count++;
          in_msg[s] = 0;
          msg[s].delete();
        end
      end else if (in_msg[s] && msg[s].size() == 1025) begin
        if (c == "8" && at_field_start) begin
          limit_wait[s] = 1;
          limit_waits++;
        end else if (c == "=" && !in_value[s] && tag_text[s].size() == 1 && tag_text[s][0] == "8") begin
          // A tag-8 field whose '8' was the last byte within the limit
          limit_eights++;
        end else begin
          limit_ends++;
          garbled_count++;
          in_msg[s] = 0;
          msg[s].delete();
        end
      end

      // Field boundaries of a message
      if (in_value[s]) begin
        if (c == SOH) begin
          int number;
          if (in_msg[s] && !candidate[s] && tag_is(
                  tag_text[s], number
              ) && number == TAG_CHECKSUM) begin
            finish(s);
          end
        end
      end else if (c == "=") begin
        if (in_msg[s] && !candidate[s] && tag_text[s].size() == 1 && tag_text[s][0] == "8") begin
          // The new message starts at the '8' already counted in the old one,
          // wherever that '8' was
          garbled_count++;
          if (field_first >= 1) restarts++;
          else edge_restarts++;
          msg[s].delete();
          msg[s].push_back("8");
          msg[s].push_back("=");
          candidate[s] = 1;
        end
      end
      step_framer(s, c);
    end
  endfunction

  function void step_framer(int s, byte unsigned c);
    if (in_value[s]) begin
      if (c == SOH) begin
        in_value[s] = 0;
        tag_text[s].delete();
      end
    end else if (c == "=") begin
      in_value[s] = 1;
    end else if (c == SOH) begin
      tag_text[s].delete();
    end else begin
      tag_text[s].push_back(c);
    end
  endfunction

  // Whole-message checks, from the message text alone
  function expected_msg evaluate(int s, byte unsigned m[$]);
    expected_msg e;
    int starts[$];
    int equals[$];
    int ends[$];
    int n;
    bit garbled;
    bit malformed;
    bit seen[int];
    int body_length;
    int body_start;
    int last;
    int start;
    int sum;
    int check;
    bit [15:0] type_str;
    int type_len;
    byte unsigned first_char[int];

    e = new();
    e.session = s;
    e.text = m;
    start = 0;
    foreach (m[i]) begin
      if (m[i] == SOH) begin
        int eq;
        eq = -1;
        for (int j = start; j < i; j++) begin
          if (m[j] == "=") begin
            eq = j;
            break;
          end
        end
        starts.push_back(start);
        equals.push_back(eq);
        ends.push_back(i);
        start = i + 1;
      end
    end
    n = starts.size();
    garbled = 0;
    malformed = 0;
    body_length = -1;
    body_start = 0;
    type_str = 0;
    type_len = 0;
    seen[TAG_BEGIN] = 1;
    e.side = 0;
    e.ord_type = 0;
    e.exec_type = 0;
    e.ord_status = 0;
    e.cxl_rej_to = 0;
    e.cl_ord_id = 0;
    e.orig_cl_ord_id = 0;
    e.symbol = 0;
    e.account = 0;
    e.seq_offset = 0;
    e.seq_len = 0;
    e.seq_text = 0;
    e.ref_offset = 0;
    e.ref_len = 0;
    e.ref_ok = 0;
    e.ref_text = 0;
    e.body_length_offset = 0;
    e.body_length_len = 0;

    for (int k = 1; k < n - 1; k++) begin
      byte unsigned t[$];
      byte unsigned v[$];
      int number;
      bit ok;
      int tag_end;
      tag_end = (equals[k] >= 0) ? equals[k] : ends[k];
      for (int j = starts[k]; j < tag_end; j++) t.push_back(m[j]);
      if (equals[k] >= 0) for (int j = equals[k] + 1; j < ends[k]; j++) v.push_back(m[j]);
      ok = tag_is(t, number) && (equals[k] >= 0);
      if (!ok || v.size() == 0) garbled = 1;
      if (k == 1 && !(ok && number == TAG_BODY)) garbled = 1;
      if (k == 2 && !(ok && number == TAG_MSG_TYPE)) garbled = 1;
      if (!ok) continue;
      if (number == TAG_BEGIN) garbled = 1;
      if (number == TAG_BODY) begin
        if (seen.exists(TAG_BODY)) garbled = 1;
        if (v.size() > 4) garbled = 1;
        body_length = 0;
        foreach (v[j]) begin
          if (v[j] < "0" || v[j] > "9") garbled = 1;
          body_length = body_length * 10 + (v[j] & 15);
        end
        body_start = ends[k] + 1;
        e.body_length_offset = starts[k] + t.size() + 1;
        e.body_length_len = v.size();
      end else if (number == TAG_MSG_TYPE) begin
        if (seen.exists(TAG_MSG_TYPE)) garbled = 1;
        if (v.size() > 2) malformed = 1;
        if (!seen.exists(TAG_MSG_TYPE)) begin
          type_len = v.size();
          type_str = (v.size() == 1) ? {8'h00, v[0]} : {v[1], v[0]};
        end
      end else if (number == TAG_SEQ) begin
        if (seen.exists(TAG_SEQ)) garbled = 1;
        else begin
          e.seq_offset = starts[k] + t.size() + 1;
          e.seq_len = v.size();
          foreach (v[j]) e.seq_text = {e.seq_text[35:0], v[j][3:0]};
        end
      end else if (number == TAG_REF_SEQ) begin
        // The first 45 counts, a repeat is passed over
        if (!seen.exists(TAG_REF_SEQ)) begin
          longint value;
          bit digits;
          seen[TAG_REF_SEQ] = 1;
          e.ref_offset = starts[k] + t.size() + 1;
          e.ref_len = (v.size() > 63) ? 63 : v.size();
          value = 0;
          digits = (v.size() >= 1) && (v.size() <= 32);
          foreach (v[j]) begin
            if (v[j] < "0" || v[j] > "9") digits = 0;
            else if (value < 64'h1_0000_0000) value = value * 10 + (v[j] & 15);
          end
          e.ref_ok = digits && (value < 64'h1_0000_0000);
          for (int j = 0; j < 10; j++) begin
            e.ref_text[4*j+:4] = 4'(value % 10);
            value = value / 10;
          end
        end
      end else if (is_captured_tag(number) && seen.exists(number)) begin
        malformed = 1;
      end
      if (is_char_tag(number)) begin
        if (v.size() != 1) malformed = 1;
        if (!seen.exists(number)) first_char[number] = (v.size() == 1) ? v[0] : 0;
      end
      if (string_limit(number) > 0) begin
        if (v.size() > string_limit(number)) malformed = 1;
        if (!seen.exists(number)) begin
          bit [159:0] text;
          text = 0;
          foreach (v[j]) if (j < string_limit(number)) text[8*j+:8] = v[j];
          case (number)
            TAG_CL_ORD_ID: e.cl_ord_id = text;
            TAG_ORIG:      e.orig_cl_ord_id = text;
            TAG_SYMBOL:    e.symbol = text[127:0];
            default:       e.account = text[127:0];
          endcase
        end
      end
      if (numeric_code(number) >= 0 && !seen.exists(number)) begin
        e.numbers.push_back(numeric_code(number));
        e.numbers.push_back(v.size());
        foreach (v[j]) e.numbers.push_back(v[j]);
      end
      if (is_captured_tag(number)) seen[number] = 1;
    end

    // The tag-10 field
    last = n - 1;
    sum  = 0;
    for (int j = 0; j < starts[last]; j++) sum += m[j];
    sum   = sum % 256;
    check = 0;
    for (int j = equals[last] + 1; j < ends[last]; j++) begin
      if (m[j] < "0" || m[j] > "9") garbled = 1;
      check = check * 10 + (m[j] & 15);
    end
    if (ends[last] - equals[last] - 1 != 3) garbled = 1;
    if (check != sum) garbled = 1;
    if (n - 1 < 3) garbled = 1;
    if (!seen.exists(TAG_SEQ)) garbled = 1;
    if (body_length != starts[last] - body_start) garbled = 1;
    if (garbled) return null;

    // Required tags of the message type
    e.msg_type = (type_len == 1) ? msg_type_code(type_str[7:0]) : 0;
    e.refusal = (dir == 1) && (type_len == 1) && (type_str[7:0] inside {"3", "j"});
    e.ref_ok = e.ref_ok && e.refusal;
    e.msg_type_str = type_str;
    if (first_char.exists(TAG_SIDE)) e.side = first_char[TAG_SIDE];
    if (first_char.exists(TAG_ORD_TYPE)) e.ord_type = first_char[TAG_ORD_TYPE];
    if (first_char.exists(TAG_EXEC_TYPE)) e.exec_type = first_char[TAG_EXEC_TYPE];
    if (first_char.exists(TAG_ORD_STATUS)) e.ord_status = first_char[TAG_ORD_STATUS];
    if (first_char.exists(TAG_CXL_REJ_TO)) e.cxl_rej_to = first_char[TAG_CXL_REJ_TO];
    e.poss_dup = first_char.exists(TAG_POSS_DUP) && first_char[TAG_POSS_DUP] == "Y";
    e.gap_fill = first_char.exists(TAG_GAP_FILL) && first_char[TAG_GAP_FILL] == "Y";
    begin
      int need[$];
      if (dir == 0 && (e.msg_type == 1 || e.msg_type == 2)) begin
        need = '{TAG_CL_ORD_ID, TAG_ACCOUNT, TAG_SYMBOL, TAG_SIDE, TAG_ORDER_QTY, TAG_ORD_TYPE};
        if (e.ord_type == "2") need.push_back(TAG_PRICE);
        if (e.msg_type == 2) need.push_back(TAG_ORIG);
      end else if (dir == 0 && e.msg_type == 3) begin
        need = '{TAG_CL_ORD_ID, TAG_ORIG, TAG_SYMBOL, TAG_SIDE};
      end else if (dir == 1 && e.msg_type == 11) begin
        need = '{TAG_CL_ORD_ID, TAG_EXEC_TYPE, TAG_ORD_STATUS, TAG_LEAVES};
        if (e.exec_type == "F") begin
          need.push_back(TAG_LAST_PX);
          need.push_back(TAG_LAST_QTY);
        end
      end else if (dir == 1 && e.msg_type == 12) begin
        need = '{TAG_CL_ORD_ID, TAG_ORIG, TAG_ORD_STATUS, TAG_CXL_REJ_TO};
      end
      if (e.msg_type == 8) need.push_back(TAG_NEW_SEQ);
      foreach (need[j]) if (!seen.exists(need[j])) malformed = 1;
    end
    e.malformed = malformed;
    e.body_length = body_length;
    e.checksum_offset = starts[last];
    e.msg_len = m.size();
    return e;
  endfunction
endclass
