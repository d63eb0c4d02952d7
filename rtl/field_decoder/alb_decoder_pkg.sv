// Types and tag tables of the field decoder
package alb_decoder_pkg;
  import alb_ptr_pkg::*;

  localparam int unsigned TAG_DIGITS = 5;
  localparam int unsigned TAG_BCD_W = 4 * TAG_DIGITS;
  localparam int unsigned TAG_LEN_W = 3;
  localparam int unsigned VALUE_LEN_W = 6;
  localparam int unsigned HEAD_CHARS = 4;
  localparam int unsigned BODY_LENGTH_W = 14;
  localparam int unsigned FIELD_CODES = 32;
  localparam int unsigned BYTE_W = 3;
  localparam int unsigned COUNT_W = 4;

  // "8=FIX.4.4" and its SOH, the only way a message can start
  localparam int unsigned START_LEN = 10;
  localparam logic [START_LEN*8-1:0] START_TEXT = {
    8'h01, "4", ".", "4", ".", "X", "I", "F", "=", "8"
  };

  // One run of bytes between SOH bytes, as seen in a single beat
  typedef struct packed {
    logic [BYTE_W-1:0] first;
    logic [COUNT_W-1:0] tag_count;
    logic [TAG_BCD_W-1:0] tag_bcd;
    logic tag_nondigit;
    logic equals;
    logic [BYTE_W-1:0] equals_pos;
    logic [COUNT_W-1:0] value_count;
    logic [KEEP_W-1:0] value_mask;
    logic [KEEP_W-1:0][7:0] value_chars;
  } piece_t;

  // Context-free view of one framed beat
  typedef struct packed {
    logic [SESSION_W-1:0] session;
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic seg_first;
    logic seg_last;
    logic [BYTE_W-1:0] last;
    logic [1:0] soh_count;
    logic [BYTE_W-1:0] soh_first;
    logic [BYTE_W-1:0] soh_second;
    logic [BYTE_W-1:0] soh_last;
    logic has_b;
    logic has_c;
    piece_t a;
    piece_t b;
    piece_t c;
    field_e b_code;
    logic b_tag_ok;
    logic b_is_eight;
    field_e c_code;
    logic c_tag_ok;
    logic c_is_eight;
    logic a_start_text;
    logic a_start_shifted;
    logic c_start_text;
    logic [KEEP_W-1:0][START_LEN-1:0] start_match;
    logic [7:0] sum_first;
    logic [7:0] sum_soh_last;
    logic [7:0] sum_all;
    logic [7:0] sum_tail;
  } scan_t;

  // Parse state of one session, kept in the context RAM between segments
  typedef struct packed {
    // Message
    logic in_msg;
    logic candidate;
    logic [COUNT_W-1:0] candidate_count;
    logic garbled;
    logic malformed;
    logic [2:0] field_count;
    logic [MSG_LEN_W-1:0] pos;
    logic [7:0] sum;
    logic [FIELD_CODES-1:0] seen;
    logic [MSG_LEN_W-1:0] body_start;
    logic [BODY_LENGTH_W-1:0] body_length;
    logic [OFFSET_W-1:0] body_length_offset;
    logic [FIELD_LEN_W-1:0] body_length_len;
    logic [OFFSET_W-1:0] seq_offset;
    logic [FIELD_LEN_W-1:0] seq_len;
    logic [OFFSET_W-1:0] ref_offset;
    logic [VALUE_LEN_W-1:0] ref_len;
    // Field in progress
    logic in_value;
    logic [TAG_LEN_W-1:0] tag_len;
    logic [TAG_BCD_W-1:0] tag_bcd;
    logic tag_nondigit;
    field_e field;
    logic field_bad;
    logic field_dup;
    logic [VALUE_LEN_W-1:0] value_len;
    logic [HEAD_CHARS-1:0][7:0] value_head;
    logic [MSG_LEN_W-1:0] field_pos;
    logic [7:0] field_sum;
    // Captured values
    logic [15:0] msg_type_str;
    logic msg_type_long;
    logic [7:0] side;
    logic [7:0] ord_type;
    logic [7:0] exec_type;
    logic [7:0] ord_status;
    logic [7:0] cxl_rej_to;
    logic [7:0] poss_dup;
    logic [7:0] gap_fill;
    logic [CLORDID_CHARS-1:0][7:0] cl_ord_id;
    logic [CLORDID_CHARS-1:0][7:0] orig_cl_ord_id;
    logic [SYMBOL_CHARS-1:0][7:0] symbol;
    logic [ACCOUNT_CHARS-1:0][7:0] account;
    // Low ten digits of 34 and of the first 45, and what makes a 45 unusable
    logic [SEQ_TEXT_W-1:0] seq_text;
    logic [SEQ_TEXT_W-1:0] ref_text;
    logic ref_lost;
    logic ref_nondigit;
  } context_t;

  // One field that ends in the current beat
  typedef struct packed {
    field_e code;
    logic bad;
    logic [TAG_LEN_W-1:0] tag_len;
    logic [VALUE_LEN_W-1:0] value_len;
    logic [HEAD_CHARS-1:0][7:0] head;
    logic [MSG_LEN_W-1:0] start_pos;
    logic [7:0] start_sum;
    logic [MSG_LEN_W-1:0] end_pos;
  } field_end_t;

  // Captured tags, by their BCD digits
  function automatic field_e tag_code(input logic [TAG_BCD_W-1:0] bcd);
    case (bcd)
      20'h00001: tag_code = FLD_ACCOUNT;
      20'h00008: tag_code = FLD_BEGIN_STRING;
      20'h00009: tag_code = FLD_BODY_LENGTH;
      20'h00010: tag_code = FLD_CHECKSUM;
      20'h00011: tag_code = FLD_CL_ORD_ID;
      20'h00031: tag_code = FLD_LAST_PX;
      20'h00032: tag_code = FLD_LAST_QTY;
      20'h00034: tag_code = FLD_MSG_SEQ_NUM;
      20'h00035: tag_code = FLD_MSG_TYPE;
      20'h00036: tag_code = FLD_NEW_SEQ_NO;
      20'h00038: tag_code = FLD_ORDER_QTY;
      20'h00039: tag_code = FLD_ORD_STATUS;
      20'h00040: tag_code = FLD_ORD_TYPE;
      20'h00041: tag_code = FLD_ORIG_CL_ORD;
      20'h00043: tag_code = FLD_POSS_DUP;
      20'h00044: tag_code = FLD_PRICE;
      20'h00045: tag_code = FLD_REF_SEQ_NUM;
      20'h00054: tag_code = FLD_SIDE;
      20'h00055: tag_code = FLD_SYMBOL;
      20'h00123: tag_code = FLD_GAP_FILL;
      20'h00150: tag_code = FLD_EXEC_TYPE;
      20'h00151: tag_code = FLD_LEAVES_QTY;
      20'h00434: tag_code = FLD_CXL_REJ_TO;
      default:   tag_code = FLD_OTHER;
    endcase
  endfunction

  // Numeric fields handed to the converter
  function automatic logic is_numeric(input field_e code);
    case (code)
      FLD_MSG_SEQ_NUM, FLD_NEW_SEQ_NO, FLD_PRICE, FLD_ORDER_QTY, FLD_LAST_PX, FLD_LAST_QTY,
      FLD_LEAVES_QTY:
      is_numeric = 1'b1;
      default: is_numeric = 1'b0;
    endcase
  endfunction

  function automatic num_field_e numeric_field(input field_e code);
    case (code)
      FLD_NEW_SEQ_NO: numeric_field = NUM_NEW_SEQ;
      FLD_PRICE:      numeric_field = NUM_PRICE;
      FLD_ORDER_QTY:  numeric_field = NUM_ORDER_QTY;
      FLD_LAST_PX:    numeric_field = NUM_LAST_PX;
      FLD_LAST_QTY:   numeric_field = NUM_LAST_QTY;
      FLD_LEAVES_QTY: numeric_field = NUM_LEAVES_QTY;
      default:        numeric_field = NUM_SEQ;
    endcase
  endfunction

  function automatic logic is_char_field(input field_e code);
    case (code)
      FLD_SIDE, FLD_ORD_TYPE, FLD_EXEC_TYPE, FLD_ORD_STATUS, FLD_CXL_REJ_TO, FLD_POSS_DUP,
      FLD_GAP_FILL:
      is_char_field = 1'b1;
      default: is_char_field = 1'b0;
    endcase
  endfunction

  // Longest value of a captured string, zero for other fields
  function automatic logic [VALUE_LEN_W-1:0] string_max(input field_e code);
    case (code)
      FLD_CL_ORD_ID, FLD_ORIG_CL_ORD: string_max = VALUE_LEN_W'(CLORDID_CHARS);
      FLD_SYMBOL:                     string_max = VALUE_LEN_W'(SYMBOL_CHARS);
      FLD_ACCOUNT:                    string_max = VALUE_LEN_W'(ACCOUNT_CHARS);
      default:                        string_max = '0;
    endcase
  endfunction

  // Header and captured tags that are checked for repeats
  function automatic logic is_captured(input field_e code);
    is_captured = (code != FLD_NONE) && (code != FLD_OTHER) && (code != FLD_CHECKSUM);
  endfunction

  function automatic logic is_digit(input logic [7:0] char);
    is_digit = (char >= "0") && (char <= "9");
  endfunction

  function automatic msg_type_e msg_type_of(input logic [7:0] char, input logic long);
    if (long) begin
      msg_type_of = MT_OTHER;
    end else begin
      case (char)
        "D":     msg_type_of = MT_NEW_ORDER;
        "G":     msg_type_of = MT_REPLACE;
        "F":     msg_type_of = MT_CANCEL;
        "0":     msg_type_of = MT_HEARTBEAT;
        "1":     msg_type_of = MT_TEST_REQUEST;
        "2":     msg_type_of = MT_RESEND;
        "3":     msg_type_of = MT_SESSION_REJ;
        "4":     msg_type_of = MT_SEQ_RESET;
        "5":     msg_type_of = MT_LOGOUT;
        "A":     msg_type_of = MT_LOGON;
        "8":     msg_type_of = MT_EXEC_REPORT;
        "9":     msg_type_of = MT_CANCEL_REJ;
        "j":     msg_type_of = MT_BUSINESS_REJ;
        "H":     msg_type_of = MT_STATUS_REQ;
        default: msg_type_of = MT_OTHER;
      endcase
    end
  endfunction

  // The op reads only the message type, the order and exec types and the seen tags
  /* verilator lint_off UNUSEDSIGNAL */
  // Tags that the message type requires
  function automatic logic required_missing(input logic dir, input context_t ctx);
    logic [FIELD_CODES-1:0] need;
    msg_type_e msg_type;
    need     = '0;
    msg_type = msg_type_of(ctx.msg_type_str[7:0], ctx.msg_type_long);
    if (dir == 1'b0) begin
      case (msg_type)
        MT_NEW_ORDER, MT_REPLACE: begin
          need[FLD_CL_ORD_ID] = 1'b1;
          need[FLD_ACCOUNT]   = 1'b1;
          need[FLD_SYMBOL]    = 1'b1;
          need[FLD_SIDE]      = 1'b1;
          need[FLD_ORDER_QTY] = 1'b1;
          need[FLD_ORD_TYPE]  = 1'b1;
          if (ctx.seen[FLD_ORD_TYPE] && (ctx.ord_type == "2")) need[FLD_PRICE] = 1'b1;
          if (msg_type == MT_REPLACE) need[FLD_ORIG_CL_ORD] = 1'b1;
        end
        MT_CANCEL: begin
          need[FLD_CL_ORD_ID]   = 1'b1;
          need[FLD_ORIG_CL_ORD] = 1'b1;
          need[FLD_SYMBOL]      = 1'b1;
          need[FLD_SIDE]        = 1'b1;
        end
        default: ;
      endcase
    end else begin
      case (msg_type)
        MT_EXEC_REPORT: begin
          need[FLD_CL_ORD_ID]  = 1'b1;
          need[FLD_EXEC_TYPE]  = 1'b1;
          need[FLD_ORD_STATUS] = 1'b1;
          need[FLD_LEAVES_QTY] = 1'b1;
          if (ctx.seen[FLD_EXEC_TYPE] && (ctx.exec_type == "F")) begin
            need[FLD_LAST_PX]  = 1'b1;
            need[FLD_LAST_QTY] = 1'b1;
          end
        end
        MT_CANCEL_REJ: begin
          need[FLD_CL_ORD_ID]   = 1'b1;
          need[FLD_ORIG_CL_ORD] = 1'b1;
          need[FLD_ORD_STATUS]  = 1'b1;
          need[FLD_CXL_REJ_TO]  = 1'b1;
        end
        default: ;
      endcase
    end
    if (msg_type == MT_SEQ_RESET) need[FLD_NEW_SEQ_NO] = 1'b1;
    return (need & ~ctx.seen) != '0;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
