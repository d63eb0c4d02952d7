// Constants and helpers shared by the testbench classes

typedef bit [127:0] u128_t;
typedef bit signed [191:0] s192_t;

localparam byte SOH = 8'h01;
localparam int DIR_CLIENT = 0;
localparam int DIR_EXCHANGE = 1;
localparam int MAX_MSG_BYTES = 1024;
localparam int ACCOUNTS = 256;

// Hold buffer of each direction
localparam int HOLD_PAGES = 512;
localparam int PAGE_BYTES = 64;
localparam int HOLD_RESERVE_PAGES = 32;

// Register map
localparam int REG_ID = 'h0000;
localparam int REG_BUILD = 'h0004;
localparam int REG_CONTROL = 'h0008;
localparam int REG_STATUS = 'h000C;
localparam int REG_CMD = 'h0010;
localparam int REG_CMD_INDEX = 'h0014;
localparam int REG_CMD_RESULT = 'h0018;
localparam int REG_CMD_DATA = 'h0040;
localparam int REG_CMD_RDATA = 'h0080;
localparam int REG_SESSION_KILL = 'h0100;
localparam int REG_SESSION_STOPPED = 'h0108;
localparam int REG_SESSION_RELEASE = 'h0110;
localparam int REG_SESSION_FLUSH = 'h0114;
localparam int REG_ACCOUNT_KILL = 'h0120;
localparam int REG_REJECT_CODE = 'h0200;
localparam int REG_SENDING_TIME = 'h0300;
localparam int REG_COUNTER = 'h0400;

// Commands
localparam int CMD_INSTR_WRITE = 1;
localparam int CMD_INSTR_READ = 2;
localparam int CMD_SYMBOL_SLOT_WR = 3;
localparam int CMD_SYMBOL_SLOT_RD = 4;
localparam int CMD_ACCOUNT_SLOT_WR = 5;
localparam int CMD_ACCOUNT_SLOT_RD = 6;
localparam int CMD_ACCOUNT_WRITE = 7;
localparam int CMD_ACCOUNT_READ = 8;
localparam int CMD_GROSS_CLEAR = 9;
localparam int CMD_POSITION_READ = 10;
localparam int CMD_ORDER_INSERT = 11;
localparam int CMD_ORDER_READ = 12;
localparam int CMD_ORDER_END = 13;
localparam int CMD_SESSION_WRITE = 14;
localparam int CMD_SESSION_READ = 15;
localparam int CMD_HASH_PROBE = 16;
localparam int CMD_COMP_ID_WRITE = 17;
localparam int CMD_OUT_SEQ_WRITE = 18;
localparam int CMD_OUT_SEQ_READ = 19;

localparam int CST_OK = 0;
localparam int CST_NOT_FOUND = 1;
localparam int CST_EXISTS = 2;
localparam int CST_REFUSED = 3;

localparam int HT_ORDER = 0;
localparam int HT_SYMBOL = 1;
localparam int HT_ACCOUNT = 2;

// Reject reasons
localparam int RSN_STOPPED = 1;
localparam int RSN_SESSION_KILL = 2;
localparam int RSN_ACCOUNT_KILL = 3;
localparam int RSN_MALFORMED = 4;
localparam int RSN_ORD_TYPE = 5;
localparam int RSN_UNKNOWN_SYMBOL = 6;
localparam int RSN_UNKNOWN_ACCOUNT = 7;
localparam int RSN_DUPLICATE = 8;
localparam int RSN_UNKNOWN_TARGET = 9;
localparam int RSN_OFF_TICK = 10;
localparam int RSN_OFF_LOT = 11;
localparam int RSN_MAX_QTY = 12;
localparam int RSN_COLLAR = 13;
localparam int RSN_POSITION = 14;
localparam int RSN_OPEN_NOTIONAL = 15;
localparam int RSN_GROSS_NOTIONAL = 16;
localparam int RSN_TABLE_FULL = 17;
localparam int RSN_THROTTLE = 18;
localparam int RSN_UNSUPPORTED = 19;
localparam int RSN_OVERFLOW = 20;
localparam int REASONS = 21;

// Admin causes
localparam int ADM_SESSION_MSG = 1;
localparam int ADM_SEQ_GAP = 2;
localparam int ADM_EXCH_REJECT = 3;
localparam int ADM_ABANDONED = 4;

// Counters
localparam int COUNTERS = 64;
localparam int CNT_OPS = 0;  // + 10 for exchange
localparam int CNT_FORWARDED = 1;
localparam int CNT_C_REJECTED = 2;
localparam int CNT_GARBLED = 3;
localparam int CNT_DISCARD_BYTES = 4;
localparam int CNT_BAD_BEATS = 5;
localparam int CNT_POSS_DUP = 6;
localparam int CNT_SEQ_GAP = 7;
localparam int CNT_OVERFLOW = 8;
localparam int CNT_ADMIN_COPIES = 9;
localparam int CNT_DIR_STEP = 10;
localparam int CNT_X_UNKNOWN_ORDER = 12;
localparam int CNT_ADMIN_DROPPED = 20;
localparam int CNT_HOST_MESSAGES = 21;
localparam int CNT_REJECTS_SENT = 22;
localparam int CNT_TABLE_FULL = 23;
localparam int CNT_STASH_INSERTS = 24;
localparam int CNT_STASH_MOVES = 25;
localparam int CNT_MALFORMED_REPORT = 26;
localparam int CNT_REFSEQ_MISSES = 28;
localparam int CNT_HOST_DROPPED = 27;
localparam int CNT_REASON_BASE = 32;

function automatic int dir_counter(int base, int dir);
  return base + dir * CNT_DIR_STEP;
endfunction

function automatic int default_reject_code(int reason);
  int codes[REASONS] = '{0, 2, 2, 2, 0, 11, 1, 15, 6, 5, 99, 99, 3, 99, 3, 3, 3, 99, 99, 0, 99};
  return codes[reason];
endfunction

function automatic string reason_text(int reason);
  case (reason)
    RSN_STOPPED: return "SESSION STOPPED";
    RSN_SESSION_KILL: return "SESSION KILLED";
    RSN_ACCOUNT_KILL: return "ACCOUNT KILLED";
    RSN_MALFORMED: return "MALFORMED";
    RSN_ORD_TYPE: return "UNSUPPORTED ORDTYPE";
    RSN_UNKNOWN_SYMBOL: return "UNKNOWN SYMBOL";
    RSN_UNKNOWN_ACCOUNT: return "UNKNOWN ACCOUNT";
    RSN_DUPLICATE: return "DUPLICATE CLORDID";
    RSN_UNKNOWN_TARGET: return "UNKNOWN ORDER";
    RSN_OFF_TICK: return "OFF TICK";
    RSN_OFF_LOT: return "OFF LOT";
    RSN_MAX_QTY: return "MAX QTY";
    RSN_COLLAR: return "PRICE COLLAR";
    RSN_POSITION: return "POSITION LIMIT";
    RSN_OPEN_NOTIONAL: return "OPEN NOTIONAL LIMIT";
    RSN_GROSS_NOTIONAL: return "GROSS NOTIONAL LIMIT";
    RSN_TABLE_FULL: return "TABLE FULL";
    RSN_THROTTLE: return "THROTTLED";
    RSN_UNSUPPORTED: return "UNSUPPORTED MSGTYPE";
    RSN_OVERFLOW: return "BUFFER OVERFLOW";
    default: return "";
  endcase
endfunction

// Text helpers

function automatic string show(string text);
  string result = "";
  for (int i = 0; i < text.len(); i++) begin
    if (text[i] == SOH) result = {result, "|"};
    else if (text[i] < 8'h20 || text[i] > 8'h7e) result = {result, $sformatf("\\x%02x", text[i])};
    else result = {result, string'(text[i])};
  end
  return result;
endfunction

function automatic string dec(u128_t value);
  return $sformatf("%0d", value);
endfunction

function automatic bit is_digit(byte c);
  return c >= "0" && c <= "9";
endfunction

function automatic int checksum(string text, int upto);
  int sum = 0;
  for (int i = 0; i < upto; i++) sum += text[i];
  return sum % 256;
endfunction

`include "alb_text.svh"

function automatic u128_t abs_value(s192_t value);
  return value < 0 ? u128_t'(-value) : u128_t'(value);
endfunction

// String to 32-bit words, character i in byte i mod 4 of word i/4
function automatic void string_words(string text, int words, ref bit [31:0] data[16],
                                     input int first);
  for (int w = 0; w < words; w++) data[first+w] = 0;
  for (int i = 0; i < text.len() && i < words * 4; i++) data[first+i/4][8*(i%4)+:8] = text[i];
endfunction

function automatic bit [167:0] string_key(string text);
  bit [167:0] key = 0;
  for (int i = 0; i < text.len() && i < 20; i++) key[8*i+:8] = text[i];
  return key;
endfunction

// H3 hash over a 168-bit key, rows from a 32-bit xorshift generator
function automatic bit [15:0] h3_hash(int table_id, int way, bit [167:0] key);
  bit [31:0] seeds[6] = '{
      32'h6A09E667,
      32'hBB67AE85,
      32'h3C6EF372,
      32'hA54FF53A,
      32'h510E527F,
      32'h9B05688C
  };
  bit [31:0] state = seeds[2*table_id+way];
  bit [15:0] hash = 0;
  for (int i = 0; i < 168; i++) begin
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    if (key[i]) hash ^= state[15:0];
  end
  return hash;
endfunction

// Number conversion
typedef enum int {
  NUM_PRICE,
  NUM_QTY,
  NUM_INT
} num_kind_e;

typedef struct {
  bit present;
  bit bad;
  bit off_scale;
  s192_t value;
} num_t;

function automatic num_t convert_number(string text, num_kind_e kind, int price_scale);
  num_t result;
  int scale = kind == NUM_PRICE ? price_scale : (kind == NUM_QTY ? 4 : 0);
  bit negative = 0;
  bit seen_point = 0;
  int digits = 0;
  int fraction = 0;
  s192_t mantissa = 0;
  result.present = 1;
  result.bad = 0;
  result.off_scale = 0;
  result.value = 0;
  if (text.len() > 32) result.bad = 1;
  for (int i = 0; i < text.len(); i++) begin
    byte c = text[i];
    if (c == "-") begin
      if (kind != NUM_PRICE || i != 0) result.bad = 1;
      else negative = 1;
    end else if (c == ".") begin
      if (kind == NUM_INT || seen_point) result.bad = 1;
      seen_point = 1;
    end else if (is_digit(c)) begin
      digits++;
      if (!seen_point) mantissa = mantissa * 10 + (c - "0");
      else begin
        fraction++;
        if (fraction <= scale) mantissa = mantissa * 10 + (c - "0");
        else if (c != "0") result.off_scale = 1;
      end
    end else result.bad = 1;
  end
  if (digits == 0) result.bad = 1;
  for (int i = (fraction < scale ? fraction : scale); i < scale; i++) mantissa = mantissa * 10;
  case (kind)
    NUM_PRICE: if (mantissa >= s192_t'(64'd1000000000000000000)) result.bad = 1;
    NUM_QTY:   if (mantissa >= (s192_t'(1) << 48)) result.bad = 1;
    default:   if (mantissa >= (s192_t'(1) << 32)) result.bad = 1;
  endcase
  result.value = negative ? -mantissa : mantissa;
  return result;
endfunction
