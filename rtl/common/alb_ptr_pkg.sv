// Shared types, codes and records of the Albireo-PTR risk gate
package alb_ptr_pkg;

  // Fixed sizes
  localparam int unsigned SESSION_W = 6;
  localparam int unsigned ACCOUNTS = 256;
  localparam int unsigned ACCOUNT_W = 8;
  localparam int unsigned DATA_W = 64;
  localparam int unsigned KEEP_W = DATA_W / 8;
  localparam int unsigned MAX_MSG_BYTES = 1024;
  localparam int unsigned MSG_LEN_W = 11;
  localparam int unsigned CLORDID_CHARS = 20;
  localparam int unsigned SYMBOL_CHARS = 16;
  localparam int unsigned ACCOUNT_CHARS = 16;
  localparam int unsigned NUM_MAX_CHARS = 32;
  localparam int unsigned NUM_MAX_DIGITS = 18;
  localparam int unsigned QTY_SCALE = 4;

  localparam int unsigned PRICE_W = 64;
  localparam int unsigned QTY_W = 48;
  localparam int unsigned MULT_W = 16;
  localparam int unsigned BAND_W = 16;
  localparam int unsigned NOTIONAL_W = 128;
  localparam int unsigned POSITION_W = 64;
  localparam int unsigned SEQ_W = 32;
  localparam int unsigned RECIP_W = 64;

  // Keys and hashes
  localparam int unsigned KEY_W = 168;
  localparam int unsigned HASH_W = 16;
  localparam int unsigned ORDER_KEY_SESSION_LSB = 160;

  // Hold buffer and editor offsets
  localparam int unsigned OFFSET_W = 10;
  localparam int unsigned FIELD_LEN_W = 6;

  // Host command mailbox
  localparam int unsigned CMD_WORDS = 16;
  localparam int unsigned CMD_DATA_W = CMD_WORDS * 32;
  localparam int unsigned CMD_INDEX_W = 16;

  // RefSeqNum map: outbound numbers kept per session, and digits of a number
  localparam int unsigned REF_SLOTS = 16;
  localparam int unsigned REF_SLOT_W = 4;
  localparam int unsigned SEQ_TEXT_DIGITS = 10;
  localparam int unsigned SEQ_TEXT_W = 4 * SEQ_TEXT_DIGITS;

  // Epoch of a session: how often its expected client 34 went down, modulo
  // 2^EPOCH_W. It tells an order from a later one that repeats its 34.
  localparam int unsigned EPOCH_W = 12;

  // Reject queue credits held by the issue stage
  localparam int unsigned REJECT_CREDITS = 16;

  typedef enum logic {
    DIR_CLIENT   = 1'b0,
    DIR_EXCHANGE = 1'b1
  } dir_e;

  // MsgType (35) as seen by the checks
  typedef enum logic [3:0] {
    MT_OTHER        = 4'd0,
    MT_NEW_ORDER    = 4'd1,   // D
    MT_REPLACE      = 4'd2,   // G
    MT_CANCEL       = 4'd3,   // F
    MT_HEARTBEAT    = 4'd4,   // 0
    MT_TEST_REQUEST = 4'd5,   // 1
    MT_RESEND       = 4'd6,   // 2
    MT_SESSION_REJ  = 4'd7,   // 3
    MT_SEQ_RESET    = 4'd8,   // 4
    MT_LOGOUT       = 4'd9,   // 5
    MT_LOGON        = 4'd10,  // A
    MT_EXEC_REPORT  = 4'd11,  // 8
    MT_CANCEL_REJ   = 4'd12,  // 9
    MT_BUSINESS_REJ = 4'd13,  // j
    MT_STATUS_REQ   = 4'd14   // H
  } msg_type_e;

  // Captured tags
  typedef enum logic [4:0] {
    FLD_NONE          = 5'd0,
    FLD_BEGIN_STRING  = 5'd1,   // 8
    FLD_BODY_LENGTH   = 5'd2,   // 9
    FLD_MSG_TYPE      = 5'd3,   // 35
    FLD_MSG_SEQ_NUM   = 5'd4,   // 34
    FLD_POSS_DUP      = 5'd5,   // 43
    FLD_CL_ORD_ID     = 5'd6,   // 11
    FLD_ORIG_CL_ORD   = 5'd7,   // 41
    FLD_ACCOUNT       = 5'd8,   // 1
    FLD_SYMBOL        = 5'd9,   // 55
    FLD_SIDE          = 5'd10,  // 54
    FLD_ORDER_QTY     = 5'd11,  // 38
    FLD_ORD_TYPE      = 5'd12,  // 40
    FLD_PRICE         = 5'd13,  // 44
    FLD_EXEC_TYPE     = 5'd14,  // 150
    FLD_ORD_STATUS    = 5'd15,  // 39
    FLD_LEAVES_QTY    = 5'd16,  // 151
    FLD_LAST_PX       = 5'd17,  // 31
    FLD_LAST_QTY      = 5'd18,  // 32
    FLD_CXL_REJ_TO    = 5'd19,  // 434
    FLD_NEW_SEQ_NO    = 5'd20,  // 36
    FLD_CHECKSUM      = 5'd21,  // 10
    FLD_GAP_FILL      = 5'd22,  // 123
    FLD_REF_SEQ_NUM   = 5'd23,  // 45
    FLD_OTHER         = 5'd31
  } field_e;

  // Numeric fields converted by alb_decimal
  typedef enum logic [2:0] {
    NUM_SEQ        = 3'd0,  // 34, integer
    NUM_NEW_SEQ    = 3'd1,  // 36, integer
    NUM_PRICE      = 3'd2,  // 44, price
    NUM_ORDER_QTY  = 3'd3,  // 38, quantity
    NUM_LAST_PX    = 3'd4,  // 31, price
    NUM_LAST_QTY   = 3'd5,  // 32, quantity
    NUM_LEAVES_QTY = 3'd6   // 151, quantity
  } num_field_e;
  localparam int unsigned NUM_FIELDS = 7;

  // Reject reasons, in priority order (lowest code wins)
  typedef enum logic [4:0] {
    RSN_NONE             = 5'd0,
    RSN_SESSION_STOPPED  = 5'd1,
    RSN_SESSION_KILL     = 5'd2,
    RSN_ACCOUNT_KILL     = 5'd3,
    RSN_MALFORMED        = 5'd4,
    RSN_ORD_TYPE         = 5'd5,
    RSN_UNKNOWN_SYMBOL   = 5'd6,
    RSN_UNKNOWN_ACCOUNT  = 5'd7,
    RSN_DUP_CL_ORD_ID    = 5'd8,
    RSN_UNKNOWN_TARGET   = 5'd9,
    RSN_OFF_TICK         = 5'd10,
    RSN_OFF_LOT          = 5'd11,
    RSN_MAX_QTY          = 5'd12,
    RSN_COLLAR           = 5'd13,
    RSN_POSITION         = 5'd14,
    RSN_OPEN_NOTIONAL    = 5'd15,
    RSN_GROSS_NOTIONAL   = 5'd16,
    RSN_TABLE_FULL       = 5'd17,
    RSN_THROTTLE         = 5'd18,
    RSN_UNSUPPORTED_MSG  = 5'd19,
    RSN_OVERFLOW         = 5'd20
  } reason_e;
  localparam int unsigned REASONS = 21;

  // Reject report kinds
  typedef enum logic [1:0] {
    REJ_EXEC_REPORT  = 2'd0,  // 35=8 for D
    REJ_CANCEL_REJ   = 2'd1,  // 35=9 for G and F
    REJ_BUSINESS_REJ = 2'd2   // 35=j for unsupported MsgType
  } reject_kind_e;

  // What the egress does with a held message
  typedef enum logic [1:0] {
    ACT_DISCARD       = 2'd0,
    ACT_FORWARD       = 2'd1,
    ACT_ADMIN         = 2'd2,
    ACT_FORWARD_ADMIN = 2'd3
  } action_e;

  // Admin queue causes
  typedef enum logic [7:0] {
    ADM_SESSION_MSG = 8'd1,  // A, 2, 4, 5
    ADM_SEQ_GAP     = 8'd2,  // MsgSeqNum mismatch
    ADM_EXCH_REJECT = 8'd3,  // exchange 3 or j, forwarded as well
    ADM_ABANDONED   = 8'd4   // message abandoned by the hold writer, record only
  } admin_cause_e;

  // Host mailbox commands
  typedef enum logic [4:0] {
    CMD_NOP              = 5'd0,
    CMD_INSTR_WRITE      = 5'd1,
    CMD_INSTR_READ       = 5'd2,
    CMD_SYMBOL_SLOT_WR   = 5'd3,
    CMD_SYMBOL_SLOT_RD   = 5'd4,
    CMD_ACCOUNT_SLOT_WR  = 5'd5,
    CMD_ACCOUNT_SLOT_RD  = 5'd6,
    CMD_ACCOUNT_WRITE    = 5'd7,
    CMD_ACCOUNT_READ     = 5'd8,
    CMD_GROSS_CLEAR      = 5'd9,
    CMD_POSITION_READ    = 5'd10,
    CMD_ORDER_INSERT     = 5'd11,
    CMD_ORDER_READ       = 5'd12,
    CMD_ORDER_END        = 5'd13,
    CMD_SESSION_WRITE    = 5'd14,
    CMD_SESSION_READ     = 5'd15,
    CMD_HASH_PROBE       = 5'd16,
    CMD_COMP_ID_WRITE    = 5'd17,
    CMD_OUT_SEQ_WRITE    = 5'd18,
    CMD_OUT_SEQ_READ     = 5'd19
  } cmd_e;

  // Command status
  typedef enum logic [1:0] {
    CST_OK        = 2'd0,
    CST_NOT_FOUND = 2'd1,
    CST_EXISTS    = 2'd2,
    CST_REFUSED   = 2'd3
  } cmd_status_e;

  // Counters, each owned by one unit instance
  typedef enum logic [6:0] {
    CNT_C_MESSAGES      = 7'd0,
    CNT_C_FORWARDED     = 7'd1,
    CNT_C_REJECTED      = 7'd2,
    CNT_C_GARBLED       = 7'd3,
    CNT_C_DISCARD_BYTES = 7'd4,
    CNT_C_BAD_BEATS     = 7'd5,
    CNT_C_POSS_DUP      = 7'd6,
    CNT_C_SEQ_GAP       = 7'd7,
    CNT_C_OVERFLOW      = 7'd8,
    CNT_C_ADMIN         = 7'd9,
    CNT_X_MESSAGES      = 7'd10,
    CNT_X_FORWARDED     = 7'd11,
    CNT_X_UNKNOWN_ORDER = 7'd12,
    CNT_X_GARBLED       = 7'd13,
    CNT_X_DISCARD_BYTES = 7'd14,
    CNT_X_BAD_BEATS     = 7'd15,
    CNT_X_POSS_DUP      = 7'd16,
    CNT_X_SEQ_GAP       = 7'd17,
    CNT_X_OVERFLOW      = 7'd18,
    CNT_X_ADMIN         = 7'd19,
    CNT_ADMIN_DROPPED   = 7'd20,
    CNT_HOST_MESSAGES   = 7'd21,
    CNT_REJECTS_SENT    = 7'd22,
    CNT_TABLE_FULL      = 7'd23,
    CNT_STASH_INSERTS   = 7'd24,
    CNT_RELOCATIONS     = 7'd25,
    CNT_MALFORMED_REPORT = 7'd26,
    CNT_HOST_DROPPED    = 7'd27,
    CNT_REF_NOT_FOUND   = 7'd28,
    CNT_REASON_BASE     = 7'd32   // 32 + reason, one per reject reason
  } counter_e;
  localparam int unsigned COUNTERS = 64;
  localparam int unsigned COUNTER_W = 48;

  // Framer to decoder, one input beat with its byte classes
  typedef struct packed {
    logic [SESSION_W-1:0] session;
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic seg_first;
    logic seg_last;
    logic [KEEP_W-1:0] soh;
    logic [KEEP_W-1:0] equals;
    logic [KEEP_W-1:0] tag;
    logic [KEEP_W-1:0] value;
  } framed_beat_t;

  // Decoder to converter, up to two numeric value pieces per beat
  typedef struct packed {
    logic start;
    logic finish;
    num_field_e field;
    logic [KEEP_W-1:0] bytes;
  } num_lane_t;

  typedef struct packed {
    logic [SESSION_W-1:0] session;
    logic [DATA_W-1:0] data;
    logic seg_first;
    logic seg_last;
    num_lane_t [1:0] lane;
    logic msg_start;
    logic msg_end;
    logic msg_drop;
  } num_beat_t;

  // Converter to risk, one record per message end
  typedef struct packed {
    logic present;
    logic bad;
    logic off_scale;
  } num_status_t;

  typedef struct packed {
    logic [SESSION_W-1:0] session;
    logic [SEQ_W-1:0] seq;
    logic [SEQ_W-1:0] new_seq;
    logic signed [PRICE_W-1:0] price;
    logic [QTY_W-1:0] order_qty;
    logic signed [PRICE_W-1:0] last_px;
    logic [QTY_W-1:0] last_qty;
    logic [QTY_W-1:0] leaves_qty;
    num_status_t [NUM_FIELDS-1:0] status;
  } num_record_t;

  // Decoder to hold writer, message bytes with boundaries
  typedef struct packed {
    logic [MSG_LEN_W-1:0] body_length;
    logic [OFFSET_W-1:0] body_length_offset;
    logic [FIELD_LEN_W-1:0] body_length_len;
    logic [OFFSET_W-1:0] seq_offset;
    logic [FIELD_LEN_W-1:0] seq_len;
    logic [OFFSET_W-1:0] checksum_offset;
    logic [MSG_LEN_W-1:0] msg_len;
    // Decoded messages only, with their own 34 in BCD
    logic from_client;
    logic [SEQ_TEXT_W-1:0] seq_text;
    // Exchange 3 or j, its first 45, and the client's 34 that replaces it
    logic refusal;
    logic [OFFSET_W-1:0] ref_offset;
    logic [FIELD_LEN_W-1:0] ref_len;
    logic ref_found;
    logic [SEQ_TEXT_W-1:0] ref_text;
    // Client D or G, and its 11, for the map entry it writes on exchange out
    logic order;
    logic [CLORDID_CHARS*8-1:0] cl_ord_id;
    // Epoch of the session when the risk unit checked the message
    logic [EPOCH_W-1:0] epoch;
  } edit_marks_t;

  typedef struct packed {
    logic [SESSION_W-1:0] session;
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] store;
    logic msg_start;
    logic [2:0] start_byte;
    // New message begins with the "8=" stored by the ending one
    logic start_tag8;
    logic msg_end;
    logic [2:0] end_byte;
    logic msg_garbled;
    logic seg_last;
    edit_marks_t marks;
  } hold_beat_t;

  // Decoder to issue stage, one op per message end
  typedef struct packed {
    dir_e dir;
    logic [SESSION_W-1:0] session;
    msg_type_e msg_type;
    logic garbled;
    logic malformed;
    logic poss_dup;
    logic gap_fill;
    logic [7:0] side;
    logic [7:0] ord_type;
    logic [7:0] exec_type;
    logic [7:0] ord_status;
    logic [7:0] cxl_rej_to;
    logic [15:0] msg_type_str;
    logic [CLORDID_CHARS*8-1:0] cl_ord_id;
    logic [CLORDID_CHARS*8-1:0] orig_cl_ord_id;
    logic [SYMBOL_CHARS*8-1:0] symbol;
    logic [ACCOUNT_CHARS*8-1:0] account;
    logic [1:0][HASH_W-1:0] cl_ord_id_hash;
    logic [1:0][HASH_W-1:0] orig_cl_ord_id_hash;
    logic [1:0][HASH_W-1:0] symbol_hash;
    logic [1:0][HASH_W-1:0] account_hash;
    // Exchange 3 or j whose 45 is looked up; the op waits for its result
    logic ref_wait;
  } op_t;

  // Decoder to RefSeqNum map, beside each op: its first 45 as ten BCD
  // digits. ref_ok means a refusal whose 45 is digits only and converts
  // below 2^32.
  typedef struct packed {
    logic [SESSION_W-1:0] session;
    logic ref_ok;
    logic [SEQ_TEXT_W-1:0] ref_text;
  } ref_op_t;

  // RefSeqNum map to issue, one record per op with ref_wait, in op order.
  // found_order: the 45 names a forwarded D or G, whose 11 and client 34
  // follow.
  typedef struct packed {
    logic found_order;
    logic [CLORDID_CHARS*8-1:0] cl_ord_id;
    logic [1:0][HASH_W-1:0] cl_ord_id_hash;
    logic [SEQ_TEXT_W-1:0] seq_text;
    logic [EPOCH_W-1:0] epoch;
  } ref_result_t;

  // Risk to egress, one decision per held message, in order per direction
  typedef struct packed {
    logic [SESSION_W-1:0] session;
    action_e action;
    admin_cause_e cause;
    // Inbound 34 and MsgType, for the admin record of an abandoned message
    logic [SEQ_W-1:0] seq;
    logic [15:0] msg_type_str;
    // Session epoch at the check of a client message
    logic [EPOCH_W-1:0] epoch;
  } decision_t;

  // Risk to reject generator
  typedef struct packed {
    logic [SESSION_W-1:0] session;
    reject_kind_e kind;
    reason_e reason;
    logic [SEQ_W-1:0] ref_seq;
    logic [15:0] ref_msg_type;
    logic [7:0] side;
    logic [CLORDID_CHARS*8-1:0] cl_ord_id;
    logic [CLORDID_CHARS*8-1:0] orig_cl_ord_id;
    logic [SYMBOL_CHARS*8-1:0] symbol;
  } reject_t;

  // Message stream into an editor; session and seg_end on every beat, the
  // rest of the descriptor on the first beat of a message
  typedef struct packed {
    logic [SESSION_W-1:0] session;
    logic renumber;
    edit_marks_t marks;
  } edit_desc_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic first;
    logic last;
    logic seg_end;
    edit_desc_t desc;
  } edit_beat_t;

  // Host mailbox command, broadcast to every unit that owns state
  typedef struct packed {
    cmd_e op;
    logic [CMD_INDEX_W-1:0] index;
    logic [CMD_DATA_W-1:0] data;
  } host_cmd_t;

  typedef struct packed {
    cmd_status_e status;
    logic [CMD_DATA_W-1:0] data;
  } host_rsp_t;

  // Instrument entry as written by the host
  typedef struct packed {
    logic [PRICE_W-1:0] tick;
    logic [QTY_W-1:0] lot;
    logic [MULT_W-1:0] multiplier;
    logic signed [PRICE_W-1:0] ref_price;
    logic [BAND_W-1:0] band;
    logic [QTY_W-1:0] max_qty;
    logic [QTY_W-1:0] position_limit;
  } instr_entry_t;

  // H3 hash tables
  typedef enum logic [1:0] {
    HT_ORDER   = 2'd0,
    HT_SYMBOL  = 2'd1,
    HT_ACCOUNT = 2'd2
  } hash_table_e;

  function automatic logic [31:0] h3_seed(input hash_table_e table_id, input logic way);
    case ({table_id, way})
      3'b000:  h3_seed = 32'h6A09_E667;
      3'b001:  h3_seed = 32'hBB67_AE85;
      3'b010:  h3_seed = 32'h3C6E_F372;
      3'b011:  h3_seed = 32'hA54F_F53A;
      3'b100:  h3_seed = 32'h510E_527F;
      default: h3_seed = 32'h9B05_688C;
    endcase
  endfunction

  // Row i of the matrix is the low half of the (i+1)th xorshift32 state
  function automatic logic [HASH_W-1:0] h3_hash(input hash_table_e table_id, input logic way,
                                                input logic [KEY_W-1:0] key);
    logic [31:0] state;
    logic [HASH_W-1:0] hash;
    state = h3_seed(table_id, way);
    hash  = '0;
    for (int i = 0; i < KEY_W; i++) begin
      state = state ^ (state << 13);
      state = state ^ (state >> 17);
      state = state ^ (state << 5);
      if (key[i]) hash = hash ^ state[HASH_W-1:0];
    end
    return hash;
  endfunction

  // ClOrdID key: the session above the 20 characters
  function automatic logic [KEY_W-1:0] order_key_of(input logic [SESSION_W-1:0] session,
                                                    input logic [CLORDID_CHARS*8-1:0] cl_ord_id);
    return KEY_W'({session, cl_ord_id});
  endfunction

  // Side (54): Buy (1) and Buy minus (3) are buys, every other value a sell
  function automatic logic side_is_buy(input logic [7:0] side);
    return (side == "1") || (side == "3");
  endfunction

  // Default OrdRejReason (103) of each reason after reset
  function automatic logic [7:0] default_rej_code(input reason_e reason);
    case (reason)
      RSN_UNKNOWN_SYMBOL:  default_rej_code = 8'd1;
      RSN_SESSION_STOPPED: default_rej_code = 8'd2;
      RSN_SESSION_KILL:    default_rej_code = 8'd2;
      RSN_ACCOUNT_KILL:    default_rej_code = 8'd2;
      RSN_MAX_QTY:         default_rej_code = 8'd3;
      RSN_POSITION:        default_rej_code = 8'd3;
      RSN_OPEN_NOTIONAL:   default_rej_code = 8'd3;
      RSN_GROSS_NOTIONAL:  default_rej_code = 8'd3;
      RSN_UNKNOWN_TARGET:  default_rej_code = 8'd5;
      RSN_DUP_CL_ORD_ID:   default_rej_code = 8'd6;
      RSN_UNKNOWN_ACCOUNT: default_rej_code = 8'd15;
      RSN_ORD_TYPE:        default_rej_code = 8'd11;
      RSN_OFF_TICK:        default_rej_code = 8'd99;
      RSN_OFF_LOT:         default_rej_code = 8'd99;
      RSN_COLLAR:          default_rej_code = 8'd99;
      RSN_TABLE_FULL:      default_rej_code = 8'd99;
      RSN_THROTTLE:        default_rej_code = 8'd99;
      RSN_OVERFLOW:        default_rej_code = 8'd99;
      default:             default_rej_code = 8'd0;
    endcase
  endfunction

  // Decision pipeline sizes, at the largest build
  localparam int unsigned PIPE_TAG_W = 5;
  localparam int unsigned ORDER_INDEX_W = 13;
  localparam int unsigned ORDER_BUCKET_W = 12;
  localparam int unsigned INSTR_INDEX_W = 12;
  localparam int unsigned STASH_ENTRIES = 8;
  localparam int unsigned STASH_INDEX_W = 3;
  localparam int unsigned ORDER_KEY_W = ORDER_KEY_SESSION_LSB + SESSION_W;

  // Where a ClOrdID key lives: a slot of the two ways, or the stash
  typedef struct packed {
    logic in_stash;
    logic [STASH_INDEX_W-1:0] stash_index;
    logic way;
    logic [ORDER_BUCKET_W-1:0] bucket;
    logic slot;
  } order_loc_t;

  // Fields of an order that never change while it is in the index
  typedef struct packed {
    logic [ORDER_INDEX_W-1:0] order_index;
    logic [ACCOUNT_W-1:0] account;
    logic [INSTR_INDEX_W-1:0] instrument;
    logic buy;
  } order_attr_t;

  // One slot of the ClOrdID index RAMs
  typedef struct packed {
    logic valid;
    logic [ORDER_KEY_W-1:0] key;
    order_attr_t attr;
  } slot_state_t;

  // Result of one ClOrdID probe; tentative means found only as the undecided
  // insert of the op with tag owner_tag
  typedef struct packed {
    logic found;
    logic tentative;
    logic [PIPE_TAG_W-1:0] owner_tag;
    order_loc_t loc;
    order_attr_t attr;
  } order_probe_t;

  // Lookup to risk records (decision pipeline internal)
  typedef struct packed {
    logic [PIPE_TAG_W-1:0] tag;
    logic host;
    cmd_e cmd;
    dir_e dir;
    logic [SESSION_W-1:0] session;
    msg_type_e msg_type;
    logic malformed;
    logic poss_dup;
    logic gap_fill;
    logic [7:0] side;
    logic [7:0] ord_type;
    logic [7:0] exec_type;
    logic [7:0] cxl_rej_to;
    logic [15:0] msg_type_str;
    logic [CLORDID_CHARS*8-1:0] cl_ord_id;
    logic [CLORDID_CHARS*8-1:0] orig_cl_ord_id;
    logic [SYMBOL_CHARS*8-1:0] symbol;
    logic credit;
    logic instr_found;
    logic [INSTR_INDEX_W-1:0] instrument;
    logic account_found;
    logic [ACCOUNT_W-1:0] account;
    logic buy;
    order_probe_t ord;
    order_probe_t orig;
    logic claim;
    instr_entry_t entry;
    logic [RECIP_W-1:0] tick_recip;
    logic [RECIP_W-1:0] lot_recip;
    // Multiplier of the instrument of the 41's entry, for a report that
    // acts on the 41 when it was issued on the 11's instrument
    logic [MULT_W-1:0] orig_multiplier;
    // The slot behind is left empty for the second variant of a report
    logic variant_slot;
    // Refusal that ends the entry of its named order: the client 34 of the
    // D or G that the map found, in binary, and its session epoch
    logic ref_end;
    logic [SEQ_W-1:0] ref_seq;
    logic [EPOCH_W-1:0] ref_epoch;
  } issue_t;

  typedef struct packed {
    logic valid;
    logic [PIPE_TAG_W-1:0] tag;
    logic commit;
    logic [ORDER_INDEX_W-1:0] order_index;
    logic [1:0] del_valid;
    order_loc_t [1:0] del_loc;
    logic credit_return;
  } risk_feedback_t;

  // Risk unit records (decision pipeline internal)
  localparam int unsigned RISK_SUM_W = NOTIONAL_W + 5;
  localparam int unsigned RISK_QSUM_W = POSITION_W + 5;

  // Number record as kept in the per-direction queue
  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic seq_ok;
    logic [SEQ_W-1:0] new_seq;
    logic new_seq_ok;
    logic signed [PRICE_W-1:0] price;
    logic [PRICE_W-1:0] price_abs;
    num_status_t price_status;
    logic [QTY_W-1:0] qty;
    num_status_t qty_status;
    logic [PRICE_W-1:0] last_px_abs;
    num_status_t last_px_status;
    logic [QTY_W-1:0] last_qty;
    num_status_t last_qty_status;
    logic [QTY_W-1:0] leaves;
    num_status_t leaves_status;
  } risk_num_t;

  // Open-order table entry
  typedef struct packed {
    logic signed [PRICE_W-1:0] price;
    logic [QTY_W-1:0] open_qty;
    logic [NOTIONAL_W-1:0] reservation;
    logic [7:0] side;
    logic [ACCOUNT_W-1:0] account;
    logic [INSTR_INDEX_W-1:0] instrument;
    logic pending;
    // Client 34 and session epoch of the D or G that inserted the entry;
    // clear for ORDER_INSERT
    logic origin_valid;
    logic [SEQ_W-1:0] origin_seq;
    logic [EPOCH_W-1:0] origin_epoch;
  } order_entry_t;

  // One op as it moves down the pipeline. orig_end marks the slot behind a
  // replaced report, which ends the entry of its 41 on that entry's own
  // account and instrument.
  // alt_b marks the slot behind a report with two variants, which carries
  // the variant without the undecided op (variant_tag) on the report's entry.
  typedef struct packed {
    logic valid;
    logic orig_end;
    logic alt_b;
    logic variant_slot;
    logic variant;
    logic [PIPE_TAG_W-1:0] variant_tag;
    logic ref_end;
    logic [SEQ_W-1:0] ref_seq;
    logic [EPOCH_W-1:0] ref_epoch;
    logic acting_orig;
    logic [PIPE_TAG_W-1:0] tag;
    logic host;
    cmd_e cmd;
    dir_e dir;
    logic [SESSION_W-1:0] session;
    msg_type_e msg_type;
    logic malformed;
    logic poss_dup;
    logic gap_fill;
    logic [7:0] side;
    logic [7:0] ord_type;
    logic [7:0] exec_type;
    logic [7:0] cxl_rej_to;
    logic credit;
    logic instr_found;
    logic [INSTR_INDEX_W-1:0] instrument;
    logic account_found;
    logic [ACCOUNT_W-1:0] account;
    logic buy;
    order_probe_t ord;
    order_probe_t orig;
    logic claim;
    logic no_slot;
    logic [QTY_W-1:0] max_qty;
    logic [QTY_W-1:0] position_limit;
    logic [BAND_W-1:0] band;
    logic [MULT_W-1:0] multiplier;
    logic [MULT_W-1:0] orig_multiplier;
    logic session_kill;
    logic account_kill;
    logic overflow;
    risk_num_t num;
    order_entry_t entry_ord;
    order_entry_t entry_orig;
    order_entry_t entry_new;
    logic [NOTIONAL_W-1:0] notional;
    logic collar_ok;
    logic tick_ok;
    logic lot_ok;
    // Changes worked out before the decision
    logic touch;
    logic clear_filled;
    logic signed [RISK_SUM_W-1:0] d_open;
    logic signed [RISK_SUM_W-1:0] d_filled;
    logic signed [RISK_SUM_W-1:0] d_gross;
    logic signed [RISK_QSUM_W-1:0] d_net;
    logic signed [RISK_QSUM_W-1:0] d_open_buy;
    logic signed [RISK_QSUM_W-1:0] d_open_sell;
    logic entry_write;
    logic [ORDER_INDEX_W-1:0] entry_index;
    logic [1:0] del_valid;
    logic [1:0][ORDER_INDEX_W-1:0] free_index;
    logic report_unknown;
    logic report_malformed;
  } risk_op_t;


  // What the decision stage hands to W
  typedef struct packed {
    logic valid;
    logic dec_valid;
    decision_t dec;
    dir_e dir;
    logic reject;
    reject_kind_e kind;
    reason_e reason;
    logic [SEQ_W-1:0] ref_seq;
    logic seq_ok;
    logic commit_insert;
    logic present_before;
    logic [ORDER_INDEX_W-1:0] index_before;
    logic apply;
    logic limit_we;
    logic rsp_valid;
    host_rsp_t rsp;
    logic [COUNTERS-1:0] cnt;
    logic credit_return;
  } risk_decision_t;

endpackage
