// Register map, report text and decimal helpers of the host unit
package alb_host_pkg;

  import alb_ptr_pkg::*;

  // Register addresses
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_BUILD = 16'h0004;
  localparam logic [15:0] REG_CONTROL = 16'h0008;
  localparam logic [15:0] REG_STATUS = 16'h000C;
  localparam logic [15:0] REG_CMD = 16'h0010;
  localparam logic [15:0] REG_CMD_INDEX = 16'h0014;
  localparam logic [15:0] REG_CMD_RESULT = 16'h0018;
  localparam logic [15:0] REG_CMD_DATA = 16'h0040;
  localparam logic [15:0] REG_CMD_RDATA = 16'h0080;
  localparam logic [15:0] REG_SESSION_KILL = 16'h0100;
  localparam logic [15:0] REG_SESSION_STOPPED = 16'h0108;
  localparam logic [15:0] REG_SESSION_RELEASE = 16'h0110;
  localparam logic [15:0] REG_SESSION_FLUSH = 16'h0114;
  localparam logic [15:0] REG_ACCOUNT_KILL = 16'h0120;
  localparam logic [15:0] REG_REJECT_CODE = 16'h0200;
  localparam logic [15:0] REG_SENDING_TIME = 16'h0300;
  localparam logic [15:0] REG_COUNTER = 16'h0400;

  localparam logic [31:0] ID_VALUE = 32'h414C_4231;

  localparam int unsigned ACCOUNT_KILL_WORDS = ACCOUNTS / 32;
  localparam int unsigned TIME_CHARS = 21;
  localparam int unsigned TIME_WORDS = 6;
  localparam int unsigned COMP_ID_CHARS = 16;

  // AXI responses
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  localparam logic [7:0] SOH = 8'h01;

  // Report pieces are at most this many bytes
  localparam int unsigned PIECE_BYTES = 32;
  localparam int unsigned PIECE_LEN_W = 6;

  // Decimal strings sent in reports
  localparam int unsigned EXEC_ID_DIGITS = 16;
  localparam int unsigned SEQ_DIGITS = 10;

  // Literals such as "|35=8|" are turned into wire order, first character in
  // byte 0, with every '|' replaced by SOH
  function automatic logic [7:0] fix_char(input logic [8*PIECE_BYTES-1:0] text,
                                          input int unsigned length, input int unsigned i);
    logic [7:0] char;
    if (i >= length) return 8'd0;
    char = text[8*(length-1-i)+:8];
    return (char == "|") ? SOH : char;
  endfunction

  function automatic logic [8*PIECE_BYTES-1:0] fix_text(input logic [8*PIECE_BYTES-1:0] text,
                                                        input int unsigned length);
    for (int unsigned i = 0; i < PIECE_BYTES; i++) begin
      fix_text[8*i+:8] = fix_char(text, length, i);
    end
  endfunction

  // Text (58) of each reject reason
  localparam int unsigned TEXT_CHARS = 20;

  typedef struct packed {
    logic [4:0] length;
    logic [8*TEXT_CHARS-1:0] chars;
  } reason_text_t;

  function automatic reason_text_t text_of(input logic [8*PIECE_BYTES-1:0] text,
                                           input int unsigned length);
    text_of.length = 5'(length);
    for (int unsigned i = 0; i < TEXT_CHARS; i++) begin
      text_of.chars[8*i+:8] = fix_char(text, length, i);
    end
  endfunction

  function automatic reason_text_t reason_text(input reason_e reason);
    case (reason)
      RSN_SESSION_STOPPED: reason_text = text_of("SESSION STOPPED", 15);
      RSN_SESSION_KILL:    reason_text = text_of("SESSION KILLED", 14);
      RSN_ACCOUNT_KILL:    reason_text = text_of("ACCOUNT KILLED", 14);
      RSN_MALFORMED:       reason_text = text_of("MALFORMED", 9);
      RSN_ORD_TYPE:        reason_text = text_of("UNSUPPORTED ORDTYPE", 19);
      RSN_UNKNOWN_SYMBOL:  reason_text = text_of("UNKNOWN SYMBOL", 14);
      RSN_UNKNOWN_ACCOUNT: reason_text = text_of("UNKNOWN ACCOUNT", 15);
      RSN_DUP_CL_ORD_ID:   reason_text = text_of("DUPLICATE CLORDID", 17);
      RSN_UNKNOWN_TARGET:  reason_text = text_of("UNKNOWN ORDER", 13);
      RSN_OFF_TICK:        reason_text = text_of("OFF TICK", 8);
      RSN_OFF_LOT:         reason_text = text_of("OFF LOT", 7);
      RSN_MAX_QTY:         reason_text = text_of("MAX QTY", 7);
      RSN_COLLAR:          reason_text = text_of("PRICE COLLAR", 12);
      RSN_POSITION:        reason_text = text_of("POSITION LIMIT", 14);
      RSN_OPEN_NOTIONAL:   reason_text = text_of("OPEN NOTIONAL LIMIT", 19);
      RSN_GROSS_NOTIONAL:  reason_text = text_of("GROSS NOTIONAL LIMIT", 20);
      RSN_TABLE_FULL:      reason_text = text_of("TABLE FULL", 10);
      RSN_THROTTLE:        reason_text = text_of("THROTTLED", 9);
      RSN_UNSUPPORTED_MSG: reason_text = text_of("UNSUPPORTED MSGTYPE", 19);
      RSN_OVERFLOW:        reason_text = text_of("BUFFER OVERFLOW", 15);
      default:             reason_text = '0;
    endcase
  endfunction

  // Binary to BCD by shift and add 3, unrolled for short values
  function automatic logic [11:0] bcd_of_byte(input logic [7:0] value);
    logic [19:0] work;
    work = {12'd0, value};
    for (int step = 0; step < 8; step++) begin
      for (int digit = 0; digit < 3; digit++) begin
        if (work[8+4*digit+:4] >= 4'd5) work[8+4*digit+:4] = work[8+4*digit+:4] + 4'd3;
      end
      work = work << 1;
    end
    return work[19:8];
  endfunction

  function automatic logic [11:0] bcd_of_short(input logic [9:0] value);
    logic [21:0] work;
    work = {12'd0, value};
    for (int step = 0; step < 10; step++) begin
      for (int digit = 0; digit < 3; digit++) begin
        if (work[10+4*digit+:4] >= 4'd5) work[10+4*digit+:4] = work[10+4*digit+:4] + 4'd3;
      end
      work = work << 1;
    end
    return work[21:10];
  endfunction

  // Variable parts of a reject report
  typedef enum logic [3:0] {
    V_NONE      = 4'd0,
    V_BODY      = 4'd1,
    V_SENDER    = 4'd2,
    V_TARGET    = 4'd3,
    V_TIME      = 4'd4,
    V_CL_ORD_ID = 4'd5,
    V_ORIG      = 4'd6,
    V_EXEC_ID   = 4'd7,
    V_SYMBOL    = 4'd8,
    V_SIDE      = 4'd9,
    V_CODE      = 4'd10,
    V_TEXT      = 4'd11,
    V_REF_SEQ   = 4'd12,
    V_REF_TYPE  = 4'd13,
    V_CXL_REJ   = 4'd14,
    V_CHECKSUM  = 4'd15
  } part_e;

  // A report is a list of pieces, each a fixed prefix and one variable part
  localparam int unsigned PREFIX_BYTES = 20;
  localparam int unsigned PIECES_MAX = 11;
  localparam int unsigned PIECE_INDEX_W = 4;

  typedef struct packed {
    logic [8*PREFIX_BYTES-1:0] prefix;
    logic [4:0] prefix_len;
    part_e part;
    logic last;
  } piece_def_t;

  function automatic piece_def_t piece_of(input logic [8*PIECE_BYTES-1:0] text,
                                          input int unsigned length, input part_e part,
                                          input logic last);
    for (int unsigned i = 0; i < PREFIX_BYTES; i++) begin
      piece_of.prefix[8*i+:8] = fix_char(text, length, i);
    end
    piece_of.prefix_len = 5'(length);
    piece_of.part = part;
    piece_of.last = last;
  endfunction

  function automatic piece_def_t piece_def(input reject_kind_e kind,
                                           input logic [PIECE_INDEX_W-1:0] index);
    piece_def = '0;
    case (kind)
      REJ_EXEC_REPORT: begin
        case (index)
          4'd0: piece_def = piece_of("8=FIX.4.4|9=", 12, V_BODY, 1'b0);
          4'd1: piece_def = piece_of("|35=8|34=1|49=", 14, V_SENDER, 1'b0);
          4'd2: piece_def = piece_of("|56=", 4, V_TARGET, 1'b0);
          4'd3: piece_def = piece_of("|52=", 4, V_TIME, 1'b0);
          4'd4: piece_def = piece_of("|37=NONE|11=", 12, V_CL_ORD_ID, 1'b0);
          4'd5: piece_def = piece_of("|17=", 4, V_EXEC_ID, 1'b0);
          4'd6: piece_def = piece_of("|150=8|39=8|55=", 15, V_SYMBOL, 1'b0);
          4'd7: piece_def = piece_of("|54=", 4, V_SIDE, 1'b0);
          4'd8: piece_def = piece_of("|151=0|14=0|6=0|103=", 20, V_CODE, 1'b0);
          4'd9: piece_def = piece_of("|58=", 4, V_TEXT, 1'b0);
          default: piece_def = piece_of("|10=", 4, V_CHECKSUM, 1'b1);
        endcase
      end
      REJ_CANCEL_REJ: begin
        case (index)
          4'd0: piece_def = piece_of("8=FIX.4.4|9=", 12, V_BODY, 1'b0);
          4'd1: piece_def = piece_of("|35=9|34=1|49=", 14, V_SENDER, 1'b0);
          4'd2: piece_def = piece_of("|56=", 4, V_TARGET, 1'b0);
          4'd3: piece_def = piece_of("|52=", 4, V_TIME, 1'b0);
          4'd4: piece_def = piece_of("|37=NONE|11=", 12, V_CL_ORD_ID, 1'b0);
          4'd5: piece_def = piece_of("|41=", 4, V_ORIG, 1'b0);
          4'd6: piece_def = piece_of("|39=8|434=", 10, V_CXL_REJ, 1'b0);
          4'd7: piece_def = piece_of("|102=", 5, V_CODE, 1'b0);
          4'd8: piece_def = piece_of("|58=", 4, V_TEXT, 1'b0);
          default: piece_def = piece_of("|10=", 4, V_CHECKSUM, 1'b1);
        endcase
      end
      default: begin
        case (index)
          4'd0: piece_def = piece_of("8=FIX.4.4|9=", 12, V_BODY, 1'b0);
          4'd1: piece_def = piece_of("|35=j|34=1|49=", 14, V_SENDER, 1'b0);
          4'd2: piece_def = piece_of("|56=", 4, V_TARGET, 1'b0);
          4'd3: piece_def = piece_of("|52=", 4, V_TIME, 1'b0);
          4'd4: piece_def = piece_of("|45=", 4, V_REF_SEQ, 1'b0);
          4'd5: piece_def = piece_of("|372=", 5, V_REF_TYPE, 1'b0);
          4'd6: piece_def = piece_of("|380=3|58=", 10, V_TEXT, 1'b0);
          default: piece_def = piece_of("|10=", 4, V_CHECKSUM, 1'b1);
        endcase
      end
    endcase
  endfunction

  // Report layout: the 1 of 34 is nine bytes after the BodyLength digits
  // ("|35=8|34="), and the trailer is "|10=nnn|"
  localparam int unsigned BODY_LENGTH_OFFSET = 12;
  localparam int unsigned SEQ_AFTER_BODY_LENGTH = 9;
  localparam int unsigned TRAILER_BYTES = 8;
  localparam int unsigned CHECKSUM_FROM_END = 7;

  // A report ready to be sent, with every decimal already in text
  typedef struct packed {
    reject_kind_e kind;
    logic [SESSION_W-1:0] session;
    reason_e reason;
    edit_marks_t marks;
    logic [1:0] body_len;
    logic [8*3-1:0] body;
    logic [4:0] sender_len;
    logic [8*COMP_ID_CHARS-1:0] sender;
    logic [4:0] target_len;
    logic [8*COMP_ID_CHARS-1:0] target;
    logic [8*TIME_CHARS-1:0] sending_time;
    logic [4:0] cl_ord_id_len;
    logic [8*CLORDID_CHARS-1:0] cl_ord_id;
    logic [4:0] orig_len;
    logic [8*CLORDID_CHARS-1:0] orig;
    logic [4:0] exec_id_len;
    logic [8*EXEC_ID_DIGITS-1:0] exec_id;
    logic [4:0] symbol_len;
    logic [8*SYMBOL_CHARS-1:0] symbol;
    logic side_len;
    logic [7:0] side;
    logic [1:0] code_len;
    logic [8*3-1:0] code;
    logic [3:0] ref_seq_len;
    logic [8*SEQ_DIGITS-1:0] ref_seq;
    logic [1:0] ref_type_len;
    logic [15:0] ref_type;
    logic [7:0] cxl_rej;
  } report_t;

  // Decimal text of a BCD value, without leading zeros
  typedef struct packed {
    logic [4:0] length;
    logic [8*EXEC_ID_DIGITS-1:0] chars;
  } decimal_text_t;

  function automatic decimal_text_t decimal_text(input logic [4*EXEC_ID_DIGITS-1:0] bcd);
    int unsigned digits;
    digits = 1;
    for (int unsigned d = 1; d < EXEC_ID_DIGITS; d++) begin
      if (bcd[4*d+:4] != 4'd0) digits = d + 1;
    end
    decimal_text = '0;
    decimal_text.length = 5'(digits);
    for (int unsigned i = 0; i < EXEC_ID_DIGITS; i++) begin
      for (int unsigned d = 0; d < EXEC_ID_DIGITS; d++) begin
        if (i < digits && d == digits - 1 - i) decimal_text.chars[8*i+:8] = {4'h3, bcd[4*d+:4]};
      end
    end
  endfunction

  function automatic logic [4*EXEC_ID_DIGITS-1:0] bcd_increment(
      input logic [4*EXEC_ID_DIGITS-1:0] bcd);
    logic carry;
    carry = 1'b1;
    for (int d = 0; d < EXEC_ID_DIGITS; d++) begin
      if (carry) begin
        if (bcd[4*d+:4] == 4'd9) begin
          bcd_increment[4*d+:4] = 4'd0;
        end else begin
          bcd_increment[4*d+:4] = bcd[4*d+:4] + 4'd1;
          carry = 1'b0;
        end
      end else begin
        bcd_increment[4*d+:4] = bcd[4*d+:4];
      end
    end
  endfunction

  // Length of a left-aligned, zero-padded string
  function automatic logic [4:0] string_length(input logic [8*CLORDID_CHARS-1:0] text);
    string_length = 5'(CLORDID_CHARS);
    for (int i = CLORDID_CHARS - 1; i >= 0; i--) begin
      if (text[8*i+:8] == 8'd0) string_length = 5'(i);
    end
  endfunction

endpackage
