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

  // Turns a literal such as "|35=8|" into wire order, first character in
  // byte 0, with every '|' replaced by SOH
  function automatic logic [8*PIECE_BYTES-1:0] fix_text(input logic [8*PIECE_BYTES-1:0] text,
                                                        input int unsigned length);
    logic [7:0] char;
    fix_text = '0;
    for (int unsigned i = 0; i < length; i++) begin
      char = text[8*(length-1-i)+:8];
      fix_text[8*i+:8] = (char == "|") ? SOH : char;
    end
  endfunction

  // Text (58) of each reject reason
  typedef struct packed {
    logic [4:0] length;
    logic [8*20-1:0] chars;
  } reason_text_t;

  function automatic reason_text_t text_of(input logic [8*PIECE_BYTES-1:0] text,
                                           input int unsigned length);
    logic [8*PIECE_BYTES-1:0] wire_order;
    wire_order = fix_text(text, length);
    text_of.length = 5'(length);
    text_of.chars = wire_order[8*20-1:0];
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

endpackage
