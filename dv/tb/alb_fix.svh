// FIX message builder and received-message record

class alb_fix_msg;
  string tags[$];
  string values[$];

  // Corruption knobs
  int body_length_delta = 0;
  int checksum_delta = 0;
  string body_length_text = "";
  string checksum_text = "";
  bit omit_checksum = 0;

  function void add(string tag, string value);
    tags.push_back(tag);
    values.push_back(value);
  endfunction

  function int index_of(string tag);
    foreach (tags[i]) if (tags[i] == tag) return i;
    return -1;
  endfunction

  function string get(string tag);
    int i = index_of(tag);
    return i < 0 ? "" : values[i];
  endfunction

  function void set(string tag, string value);
    int i = index_of(tag);
    if (i < 0) add(tag, value);
    else values[i] = value;
  endfunction

  function void remove(string tag);
    int i = index_of(tag);
    if (i >= 0) begin
      tags.delete(i);
      values.delete(i);
    end
  endfunction

  // Shuffle the fields after 35 and 34
  function void shuffle_body();
    for (int i = tags.size() - 1; i > 2; i--) begin
      int j = 2 + $urandom_range(i - 2, 1);
      string tag = tags[i];
      string value = values[i];
      tags[i]   = tags[j];
      values[i] = values[j];
      tags[j]   = tag;
      values[j] = value;
    end
  endfunction

  function alb_fix_msg copy();
    alb_fix_msg other = new();
    other.tags   = tags;
    other.values = values;
    return other;
  endfunction

  // Fields go out in order, with 8, 9 and 10 added here
  function string build();
    string body = "";
    string head;
    string length_text;
    int sum;
    foreach (tags[i]) body = {body, tags[i], "=", values[i], string'(SOH)};
    length_text = body_length_text != "" ? body_length_text :
        $sformatf("%0d", body.len() + body_length_delta);
    head = {"8=FIX.4.4", string'(SOH), "9=", length_text, string'(SOH), body};
    if (omit_checksum) return head;
    sum = (checksum(head, head.len()) + checksum_delta) & 255;
    return {
      head, "10=", checksum_text != "" ? checksum_text : $sformatf("%03d", sum), string'(SOH)
    };
  endfunction
endclass

// A message as the gate's decoder sees it
class alb_rx_msg;
  int dir;
  int session;
  string text;
  bit garbled;
  string garble_cause;
  longint cycle;
  int field_tags[$];
  string field_values[$];
  int id;
  // Set when the hold buffer gave up storing it
  bit abandoned;
  // Cycle of its decision on the probe, -1 before
  longint decided = -1;
  // A rejected client op holds its reject credit until the last beat of its report, which
  // leaves client out in cycle report_out (-1 before)
  bit rejected;
  longint report_out = -1;

  function bit has(int tag);
    foreach (field_tags[i]) if (field_tags[i] == tag) return 1;
    return 0;
  endfunction

  function int count(int tag);
    int n = 0;
    foreach (field_tags[i]) if (field_tags[i] == tag) n++;
    return n;
  endfunction

  // Last occurrence wins, as for a second number field
  function string value(int tag);
    string result = "";
    foreach (field_tags[i]) if (field_tags[i] == tag) result = field_values[i];
    return result;
  endfunction
endclass

// Replaces the value of the first field with this tag after the header
function automatic string replace_field(string text, string tag, string value);
  int start = find_text(text, {string'(SOH), tag, "="});
  int stop;
  if (start < 0) return text;
  start += tag.len() + 2;
  stop = find_text(text, string'(SOH), start);
  return {text.substr(0, start - 1), value, text.substr(stop, text.len() - 1)};
endfunction

// Sets 9 and 10 to match the bytes of a well-framed message
function automatic string frame_message(string text);
  int nine_start = find_text(text, {string'(SOH), "9="}) + 3;
  int nine_end = find_text(text, string'(SOH), nine_start);
  int ten_start = find_text(text, {string'(SOH), "10="}) + 1;
  string result = {
    text.substr(0, nine_start - 1),
    $sformatf("%0d", ten_start - nine_end - 1),
    text.substr(nine_end, ten_start - 1)
  };
  return {result, $sformatf("10=%03d", checksum(result, result.len())), string'(SOH)};
endfunction

// Rewrites 34 to the outbound number and recomputes 9 and 10, as the editor does
function automatic string renumber_message(string text, longint unsigned number);
  int nine_start = find_text(text, {string'(SOH), "9="}) + 3;
  int nine_end = find_text(text, string'(SOH), nine_start);
  int seq_start = find_text(text, {string'(SOH), "34="}) + 4;
  int seq_end = find_text(text, string'(SOH), seq_start);
  int ten_start = find_text(text, {string'(SOH), "10="}) + 1;
  string new_seq = $sformatf("%0d", number);
  int old_length = text.substr(nine_start, nine_end - 1).atoi();
  int new_length = old_length + new_seq.len() - (seq_end - seq_start);
  string result;
  if (nine_start < 3 || seq_start < 4 || ten_start < 1) return "";
  result = {
    text.substr(0, nine_start - 1),
    $sformatf("%0d", new_length),
    text.substr(nine_end, seq_start - 1),
    new_seq,
    text.substr(seq_end, ten_start - 1)
  };
  return {result, $sformatf("10=%03d", checksum(result, result.len())), string'(SOH)};
endfunction
