// Message framing of one input direction, from the specification's rules

class alb_parser;
  int dir;
  int sessions;
  longint discard_bytes;
  int next_id;

  // Framer and decoder state per session
  bit in_value[64];
  bit has_equals[64];
  string tag_text[64];
  string value_text[64];
  int field_bytes[64];
  int field_outside[64];
  bit in_message[64];
  int message_bytes[64];
  int body_start[64];
  int body_length[64];
  bit body_length_ok[64];
  int sequence_count[64];
  alb_rx_msg current[64];

  alb_rx_msg done[$];

  // Hold-buffer pages of unfinished messages
  int pages[64];
  int pages_used;
  int abandoned_count;

  function new(int dir, int sessions);
    this.dir = dir;
    this.sessions = sessions;
    reset();
  endfunction

  function void reset();
    discard_bytes = 0;
    done.delete();
    pages_used = 0;
    foreach (pages[s]) pages[s] = 0;
    for (int s = 0; s < 64; s++) flush(s);
  endfunction

  function void flush(int session);
    pages_used -= pages[session];
    pages[session] = 0;
    in_value[session] = 0;
    has_equals[session] = 0;
    tag_text[session] = "";
    value_text[session] = "";
    field_bytes[session] = 0;
    field_outside[session] = 0;
    in_message[session] = 0;
    current[session] = null;
  endfunction

  function void push_byte(int session, byte data, longint cycle);
    field_bytes[session]++;

    // Size limit. A field that can still turn out to be a tag-8 field keeps the message open,
    // since such a field ends the message before itself.
    if (in_message[session]) begin
      message_bytes[session]++;
      current[session].text = {current[session].text, string'(data)};
      if (message_bytes[session] > MAX_MSG_BYTES && !may_be_tag8(session, data)) begin
        // The byte that passes the limit is the garbled message's last
        discard_bytes += message_bytes[session] - MAX_MSG_BYTES - 1;
        current[session].text = current[session].text.substr(0, MAX_MSG_BYTES - 1);
        end_message(session, "over 1024 bytes", cycle);
        field_outside[session] = field_bytes[session];
      end
    end else if (field_outside[session] > 0) begin
      discard_bytes++;
    end

    // Field split
    if (data == SOH) begin
      end_field(session, cycle);
    end else if (!in_value[session] && data == "=") begin
      in_value[session]   = 1;
      has_equals[session] = 1;
    end else if (in_value[session]) begin
      value_text[session] = {value_text[session], string'(data)};
    end else begin
      tag_text[session] = {tag_text[session], string'(data)};
    end

    if (in_message[session] && !current[session].abandoned) hold_pages(session);
  endfunction

  // Whether the field that this byte belongs to is or can still become a tag-8 field
  local function bit may_be_tag8(int session, byte data);
    if (in_value[session] || data == SOH || data == "=") return tag_text[session] == "8";
    return tag_text[session] == "" && data == "8";
  endfunction

  // Pages of unfinished messages. Completed messages free their pages at times that the
  // egress decides, but a message is abandoned only while every used page is unfinished, so
  // the pages of unfinished messages alone decide when and which.
  local function void hold_pages(int session);
    int need = (message_bytes[session] + PAGE_BYTES - 1) / PAGE_BYTES;
    if (need <= pages[session]) return;
    pages_used += need - pages[session];
    pages[session] = need;
    while (pages_used > HOLD_PAGES - HOLD_RESERVE_PAGES) abandon_largest();
  endfunction

  // Ties go to the lowest session
  local function void abandon_largest();
    int largest = -1;
    for (int s = 0; s < 64; s++) begin
      if (!in_message[s] || current[s].abandoned) continue;
      if (largest < 0 || message_bytes[s] > message_bytes[largest]) largest = s;
    end
    current[largest].abandoned = 1;
    abandoned_count++;
    pages_used -= pages[largest];
    pages[largest] = 0;
  endfunction

  local function int tag_number(string text);
    if (text.len() == 0 || text.len() > 5) return -1;
    for (int i = 0; i < text.len(); i++) if (!is_digit(text[i])) return -1;
    return text.atoi();
  endfunction

  local function void end_message(int session, string cause, longint cycle);
    alb_rx_msg message = current[session];
    if (cause != "") begin
      message.garbled = 1;
      if (message.garble_cause == "") message.garble_cause = cause;
    end
    message.cycle = cycle;
    done.push_back(message);
    pages_used -= pages[session];
    pages[session] = 0;
    current[session] = null;
    in_message[session] = 0;
  endfunction

  local function void garble(int session, string cause);
    current[session].garbled = 1;
    if (current[session].garble_cause == "") current[session].garble_cause = cause;
  endfunction

  local function void end_field(int session, longint cycle);
    string tag = tag_text[session];
    string value = value_text[session];
    int bytes = field_bytes[session];
    int outside = field_outside[session];
    int tag_value = tag_number(tag);
    int position;
    tag_text[session] = "";
    value_text[session] = "";
    in_value[session] = 0;
    field_bytes[session] = 0;
    field_outside[session] = 0;

    // Tail of a field cut by the size limit
    if (outside > 0) return;

    // A tag-8 field ends the current message
    if (in_message[session] && tag_value == 8) begin
      current[session].text =
          current[session].text.substr(0, current[session].text.len() - bytes - 1);
      end_message(session, "tag 8 inside a message", cycle);
    end

    if (!in_message[session]) begin
      if (tag_value == 8 && has_equals[session] && value == "FIX.4.4") begin
        current[session] = new();
        current[session].dir = dir;
        current[session].session = session;
        current[session].id = next_id++;
        current[session].text = {"8=FIX.4.4", string'(SOH)};
        in_message[session] = 1;
        message_bytes[session] = bytes;
        body_length_ok[session] = 0;
        sequence_count[session] = 0;
        current[session].field_tags.push_back(8);
        current[session].field_values.push_back(value);
      end else begin
        discard_bytes += bytes;
      end
      has_equals[session] = 0;
      return;
    end

    // Field inside a message
    position = current[session].field_tags.size();
    if (tag_value < 0) garble(session, "bad tag");
    if (!has_equals[session] || value.len() == 0) garble(session, "empty value");
    has_equals[session] = 0;
    if (position == 1) begin
      if (tag_value != 9) garble(session, "second field not 9");
      else if (value.len() < 1 || value.len() > 4 || tag_number(value) < 0)
        garble(session, "bad 9 value");
      else begin
        body_length_ok[session] = 1;
        body_length[session] = value.atoi();
      end
      body_start[session] = current[session].text.len();
    end else if (position == 2) begin
      if (tag_value != 35) garble(session, "third field not 35");
    end else if (tag_value == 9 || tag_value == 35) begin
      garble(session, "duplicate header tag");
    end
    if (tag_value == 34) sequence_count[session]++;

    if (tag_value == 10) begin
      int prefix_length = current[session].text.len() - bytes;
      int sum = checksum(current[session].text, prefix_length);
      if (value.len() != 3 || tag_number(value) < 0) garble(session, "bad 10 value");
      else if (value.atoi() != sum) garble(session, "checksum");
      if (!body_length_ok[session] || body_length[session] != prefix_length - body_start[session])
        garble(session, "body length");
      if (sequence_count[session] != 1) garble(session, "34 missing or repeated");
      current[session].field_tags.push_back(tag_value);
      current[session].field_values.push_back(value);
      end_message(session, "", cycle);
      return;
    end
    current[session].field_tags.push_back(tag_value);
    current[session].field_values.push_back(value);
  endfunction
endclass
