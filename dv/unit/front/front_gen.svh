// FIX 4.4 message text for the front-end testbench, clean or damaged

typedef byte unsigned bytes_t[$];

// Damage applied to a generated message
typedef enum int {
  DMG_NONE,
  DMG_CHECKSUM,
  DMG_BODY_LENGTH,
  DMG_BODY_DIGITS,
  DMG_CHECKSUM_DIGITS,
  DMG_NO_SEQ,
  DMG_DUP_SEQ,
  DMG_ORDER,
  DMG_BAD_TAG,
  DMG_EMPTY_VALUE,
  DMG_LONG_TAG,
  DMG_EMPTY_TAG,
  DMG_NO_EQUALS,
  DMG_DUP_CAPTURED,
  DMG_LONG_STRING,
  DMG_LONG_CHAR,
  DMG_MISSING_REQUIRED,
  DMG_LONG_TYPE,
  DMG_COUNT
} damage_e;

class fix_gen;
  int dir;
  int seq;

  function new(int dir);
    this.dir = dir;
    seq = 1;
  endfunction

  static function void put(ref bytes_t q, input string text);
    for (int i = 0; i < text.len(); i++) q.push_back(text[i]);
  endfunction

  static function void field(ref bytes_t q, input string tag, input string value);
    put(q, tag);
    q.push_back("=");
    put(q, value);
    q.push_back(SOH);
  endfunction

  static function string word(int min_len, int max_len);
    string alphabet;
    string text;
    int len;
    alphabet = "ABCDEFGHIJKLMNOPQRSTUVWXYZabcdefghijklmnopqrstuvwxyz0123456789-_.";
    len = min_len + ($urandom % (max_len - min_len + 1));
    text = "";
    for (int i = 0; i < len; i++) begin
      int k;
      k = $urandom % alphabet.len();
      text = {text, alphabet.substr(k, k)};
    end
    return text;
  endfunction

  static function string one_of(string choices);
    int k;
    k = $urandom % choices.len();
    return choices.substr(k, k);
  endfunction

  static function string number_text();
    case ($urandom % 6)
      0: return $sformatf("%0d", $urandom % 1000);
      1: return $sformatf("%0d.%0d", $urandom % 10000, $urandom % 100);
      2: return $sformatf("%0d.25", 6000 + $urandom % 100);
      3: return "6012.2500000001";
      4: return $sformatf("-%0d.5", $urandom % 100);
      default: return $sformatf("%0d%0d", $urandom % 100000, $urandom % 100000);
    endcase
  endfunction

  // RefSeqNum values, valid and not, around the limits of an integer
  static function string ref_text();
    case ($urandom % 12)
      0, 1, 2: return $sformatf("%0d", 1 + $urandom % 100000);
      3: return $sformatf("%0d", $urandom);
      4: return "4294967295";
      5: return "4294967296";
      6: return $sformatf("000000000000%0d", $urandom % 10000);
      7: return "000000000000000000000000000000007";
      8: return "0000000000000000000000000000000007";
      9: return $sformatf("%0dX", $urandom % 1000);
      10: return "0";
      default: return $sformatf("%0d%0d", 1 + $urandom % 1000, $urandom);
    endcase
  endfunction

  // Optional fields that the decoder passes over
  function void extras(ref bytes_t q);
    int count;
    count = $urandom % 4;
    for (int i = 0; i < count; i++) begin
      case ($urandom % 5)
        0: field(q, "58", {"text=with ", word(0, 30), " = signs"});
        1: field(q, $sformatf("%0d", 5000 + $urandom % 5000), word(1, 12));
        2: field(q, "99999", word(1, 4));
        3: field(q, "60", "20261220-07:35:00.000");
        default: field(q, "00021", "1");
      endcase
    end
  endfunction

  // Body fields of one message after 35, chosen by direction and type
  function void body(ref bytes_t q, input string msg_type, input damage_e damage);
    string side;
    string ord_type;
    string exec_type;
    side = one_of("12");
    ord_type = ($urandom % 8 == 0) ? "1" : "2";
    extras(q);
    case (msg_type)
      "D", "G": begin
        field(q, "11", word(1, 20));
        if (msg_type == "G") field(q, "41", word(1, 20));
        if (damage != DMG_MISSING_REQUIRED) field(q, "1", word(1, 16));
        field(q, "55", word(1, 16));
        field(q, "54", (damage == DMG_LONG_CHAR) ? "12" : side);
        field(q, "38", number_text());
        field(q, "40", ord_type);
        if (ord_type == "2" || $urandom % 2) field(q, "44", number_text());
        if ($urandom % 4 == 0) field(q, "43", one_of("YN"));
      end
      "F": begin
        field(q, "11", word(1, 20));
        field(q, "41", word(1, 20));
        if (damage != DMG_MISSING_REQUIRED) field(q, "55", word(1, 16));
        field(q, "54", side);
      end
      "8": begin
        exec_type = one_of("0F45E8");
        field(q, "37", word(1, 10));
        field(q, "11", word(1, 20));
        if ($urandom % 2) field(q, "41", word(1, 20));
        field(q, "17", word(1, 10));
        field(q, "150", exec_type);
        field(q, "39", one_of("0124"));
        field(q, "55", word(1, 16));
        field(q, "54", side);
        if (damage != DMG_MISSING_REQUIRED) field(q, "151", number_text());
        if (exec_type == "F") begin
          field(q, "31", number_text());
          field(q, "32", number_text());
        end
        field(q, "14", number_text());
        field(q, "6", number_text());
      end
      "9": begin
        field(q, "37", word(1, 10));
        field(q, "11", word(1, 20));
        field(q, "41", word(1, 20));
        field(q, "39", "8");
        if (damage != DMG_MISSING_REQUIRED) field(q, "434", one_of("12"));
        field(q, "102", "0");
      end
      "4": begin
        if (damage != DMG_MISSING_REQUIRED) field(q, "36", $sformatf("%0d", 1 + $urandom % 1000));
        field(q, "123", one_of("YN"));
      end
      "A": begin
        field(q, "98", "0");
        field(q, "108", "30");
      end
      "3", "j": begin
        if ($urandom % 8 != 0) field(q, "45", ref_text());
        field(q, "58", word(1, 20));
        if ($urandom % 4 == 0) field(q, "45", ref_text());
      end
      default: if ($urandom % 8 == 0) field(q, "45", ref_text());
    endcase
    case (damage)
      DMG_DUP_CAPTURED:
      if (dir == 0) field(q, "11", word(1, 20));
      else field(q, "39", "2");
      DMG_LONG_STRING: field(q, "55", word(17, 30));
      DMG_BAD_TAG: field(q, "4a", "1");
      DMG_EMPTY_VALUE: field(q, "58", "");
      DMG_LONG_TAG: field(q, "123456", "x");
      DMG_EMPTY_TAG: field(q, "", "x");
      DMG_NO_EQUALS: begin
        put(q, "5812");
        q.push_back(SOH);
      end
      default: ;
    endcase
    extras(q);
  endfunction

  function string pick_type();
    if (dir == 0) begin
      case ($urandom % 12)
        0, 1, 2, 3: return "D";
        4, 5: return "G";
        6: return "F";
        7: return "0";
        8: return "A";
        9: return "4";
        10: return "H";
        default: return "AE";
      endcase
    end else begin
      case ($urandom % 10)
        0, 1, 2, 3, 4: return "8";
        5: return "9";
        6: return "3";
        7: return "j";
        8: return "4";
        default: return "0";
      endcase
    end
  endfunction

  // One message with the given damage, with 9 and 10 computed unless damaged
  function bytes_t message(damage_e damage);
    bytes_t head;
    bytes_t rest;
    bytes_t msg;
    string msg_type;
    int sum;
    int body_length;
    msg_type = pick_type();
    if (damage == DMG_LONG_TYPE) msg_type = "XYZ";
    if (damage != DMG_ORDER) field(rest, "35", msg_type);
    if ($urandom % 32 == 0) field(rest, "45", ref_text());
    if (damage != DMG_NO_SEQ) field(rest, "34", $sformatf("%0d", seq++));
    if (damage == DMG_DUP_SEQ) field(rest, "34", $sformatf("%0d", seq));
    field(rest, "49", "DESK7");
    field(rest, "56", "XCHG");
    if (damage == DMG_ORDER) field(rest, "35", msg_type);
    body(rest, msg_type, damage);
    body_length = rest.size();
    if (damage == DMG_BODY_LENGTH) body_length += ($urandom % 2) ? 1 : -1;
    field(head, "8", "FIX.4.4");
    field(head, "9", (damage == DMG_BODY_DIGITS) ? $sformatf("%05d", body_length) : $sformatf(
          "%0d", body_length));
    msg = {head, rest};
    sum = 0;
    foreach (msg[i]) sum += msg[i];
    sum = sum % 256;
    if (damage == DMG_CHECKSUM) sum = (sum + 1 + $urandom % 200) % 256;
    field(msg, "10", (damage == DMG_CHECKSUM_DIGITS) ? $sformatf("%02d", sum % 100) : $sformatf(
          "%03d", sum));
    return msg;
  endfunction

  // A message of more than 1,024 bytes that is otherwise clean
  function bytes_t long_message(int text_len);
    bytes_t head;
    bytes_t rest;
    bytes_t msg;
    string text;
    int sum;
    field(rest, "35", "0");
    field(rest, "34", $sformatf("%0d", seq++));
    text = "";
    for (int i = 0; i < text_len; i++) text = {text, "x"};
    field(rest, "58", text);
    field(head, "8", "FIX.4.4");
    field(head, "9", $sformatf("%0d", rest.size()));
    msg = {head, rest};
    sum = 0;
    foreach (msg[i]) sum += msg[i];
    field(msg, "10", $sformatf("%03d", sum % 256));
    return msg;
  endfunction

  // Bytes between messages, some of them close to a message start
  function bytes_t garbage();
    bytes_t q;
    int count;
    count = 1 + $urandom % 4;
    for (int i = 0; i < count; i++) begin
      case ($urandom % 9)
        0: put(q, "8=FIX.4.2");
        1: put(q, "80=1");
        2: put(q, "8=FIX.4.");
        3: put(q, "8=FIX.4.4X");
        4: put(q, "=");
        5: put(q, "88");
        6: put(q, word(1, 12));
        7: put(q, "10=123");
        default: ;
      endcase
      if ($urandom % 2) q.push_back(SOH);
    end
    return q;
  endfunction
endclass
