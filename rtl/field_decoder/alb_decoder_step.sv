// One beat of field decoding against the session's context.
// The message in progress can end in the beat (its tag-10 SOH, a tag-8 field,
// the 1,024-byte limit, or a failed start text) and a new candidate message
// can start at the last field that begins in the beat, or at a tag-8 field
// that piece A ends inside a message. Up to two fields end per beat (pieces A
// and B), and their checks are applied in byte order.
module alb_decoder_step
  import alb_ptr_pkg::*;
  import alb_decoder_pkg::*;
(
    input  scan_t            i_scan,
    input  context_t         i_ctx,
    output context_t         o_ctx,
    output hold_beat_t       o_hold,
    output num_beat_t        o_num,
    output logic             o_op_valid,
    output context_t         o_msg,
    output logic             o_abort,
    output logic             o_carry_lost,
    output logic       [3:0] o_prior,
    output logic             o_garbled
);

  localparam logic [MSG_LEN_W-1:0] MSG_LIMIT = MSG_LEN_W'(MAX_MSG_BYTES);
  localparam int unsigned TEXT_W = CLORDID_CHARS * 8;
  localparam int unsigned SYMBOL_TEXT_W = SYMBOL_CHARS * 8;
  localparam int unsigned ACCOUNT_TEXT_W = ACCOUNT_CHARS * 8;

  // End causes of the message in progress, in byte order
  typedef enum logic [2:0] {
    END_NONE,
    END_ABORT,
    END_LIMIT,
    END_EIGHT,
    END_CHECKSUM,
    END_CROWDED
  } end_e;

  function automatic logic [VALUE_LEN_W-1:0] add_len(input logic [VALUE_LEN_W-1:0] base,
                                                     input logic [COUNT_W-1:0] count);
    logic [VALUE_LEN_W:0] sum;
    sum = {1'b0, base} + (VALUE_LEN_W + 1)'(count);
    add_len = sum[VALUE_LEN_W] ? '1 : sum[VALUE_LEN_W-1:0];
  endfunction

  function automatic logic [CLORDID_CHARS-1:0][7:0] write_text(
      input logic [CLORDID_CHARS-1:0][7:0] text, input logic [KEEP_W-1:0][7:0] chars,
      input logic [COUNT_W-1:0] count, input logic [VALUE_LEN_W-1:0] base);
    for (int c = 0; c < CLORDID_CHARS; c++) begin
      for (int r = 0; r < KEEP_W; r++) begin
        if ((COUNT_W'(r) < count) && (32'(base) + r == c)) text[c] = chars[r];
      end
    end
    return text;
  endfunction

  function automatic logic [HEAD_CHARS-1:0][7:0] write_head(
      input logic [HEAD_CHARS-1:0][7:0] head, input logic [KEEP_W-1:0][7:0] chars,
      input logic [COUNT_W-1:0] count, input logic [VALUE_LEN_W-1:0] base);
    for (int c = 0; c < HEAD_CHARS; c++) begin
      for (int r = 0; r < KEEP_W; r++) begin
        if ((COUNT_W'(r) < count) && (32'(base) + r == c)) head[c] = chars[r];
      end
    end
    return head;
  endfunction

  // Digits of a short value, or a flag when it is not all digits
  function automatic logic [BODY_LENGTH_W:0] head_number(input logic [HEAD_CHARS-1:0][7:0] head,
                                                         input logic [VALUE_LEN_W-1:0] len);
    logic [BODY_LENGTH_W-1:0] value;
    logic bad;
    value = '0;
    bad   = 1'b0;
    for (int k = 0; k < HEAD_CHARS; k++) begin
      if (32'(len) > k) begin
        if (!is_digit(head[k])) bad = 1'b1;
        value = value * 10 + BODY_LENGTH_W'(head[k][3:0]);
      end
    end
    return {bad, value};
  endfunction

  // Low ten digits of a number, each new character shifted in as BCD
  function automatic logic [SEQ_TEXT_W-1:0] shift_digits(input logic [SEQ_TEXT_W-1:0] text,
                                                         input logic [KEEP_W-1:0][7:0] chars,
                                                         input logic [COUNT_W-1:0] count);
    for (int r = 0; r < KEEP_W; r++) begin
      if (COUNT_W'(r) < count) text = {text[SEQ_TEXT_W-5:0], chars[r][3:0]};
    end
    return text;
  endfunction

  // A nonzero digit leaves the top of the ten kept
  function automatic logic digits_lost(input logic [SEQ_TEXT_W-1:0] text,
                                       input logic [COUNT_W-1:0] count);
    digits_lost = 1'b0;
    for (int r = 0; r < KEEP_W; r++) begin
      if ((COUNT_W'(r) < count) && (text[SEQ_TEXT_W-4*r-1-:4] != '0)) digits_lost = 1'b1;
    end
  endfunction

  function automatic logic all_digits(input logic [KEEP_W-1:0][7:0] chars,
                                      input logic [COUNT_W-1:0] count);
    all_digits = 1'b1;
    for (int r = 0; r < KEEP_W; r++) begin
      if ((COUNT_W'(r) < count) && !is_digit(chars[r])) all_digits = 1'b0;
    end
  endfunction

  // The helpers below take whole records and each reads only some fields
  /* verilator lint_off UNUSEDSIGNAL */

  // Checks and captures at the SOH of one field inside a message
  function automatic context_t field_end(input context_t ctx, input field_end_t f);
    context_t next;
    logic [2:0] index;
    logic [BODY_LENGTH_W:0] number;
    logic first;
    logic [7:0] char;
    next   = ctx;
    index  = (ctx.field_count == 3'd4) ? 3'd4 : ctx.field_count + 1'b1;
    number = head_number(f.head, f.value_len);
    first  = !ctx.seen[f.code];
    if (f.bad || (f.value_len == '0)) next.garbled = 1'b1;
    if ((index == 3'd2) && (f.code != FLD_BODY_LENGTH)) next.garbled = 1'b1;
    if ((index == 3'd3) && (f.code != FLD_MSG_TYPE)) next.garbled = 1'b1;
    case (f.code)
      FLD_BEGIN_STRING: next.garbled = 1'b1;
      FLD_BODY_LENGTH: begin
        if (!first) next.garbled = 1'b1;
        if (number[BODY_LENGTH_W] || (f.value_len > VALUE_LEN_W'(4))) next.garbled = 1'b1;
        next.body_length        = number[BODY_LENGTH_W-1:0];
        next.body_start         = f.end_pos + 1'b1;
        next.body_length_offset = OFFSET_W'(f.start_pos + MSG_LEN_W'(f.tag_len) + 1'b1);
        next.body_length_len    = FIELD_LEN_W'(f.value_len);
      end
      FLD_MSG_TYPE: begin
        if (!first) next.garbled = 1'b1;
        if (f.value_len > VALUE_LEN_W'(2)) next.malformed = 1'b1;
        if (first) begin
          next.msg_type_str  = (f.value_len == VALUE_LEN_W'(1)) ? {8'h00, f.head[0]} :
              {f.head[1], f.head[0]};
          next.msg_type_long = (f.value_len != VALUE_LEN_W'(1));
        end
      end
      FLD_MSG_SEQ_NUM: begin
        if (!first) next.garbled = 1'b1;
        if (first) begin
          next.seq_offset = OFFSET_W'(f.start_pos + MSG_LEN_W'(f.tag_len) + 1'b1);
          next.seq_len    = FIELD_LEN_W'(f.value_len);
        end
      end
      // Only the first 45 is translated, and a repeat is not malformed
      FLD_REF_SEQ_NUM: begin
        if (first) begin
          next.ref_offset = OFFSET_W'(f.start_pos + MSG_LEN_W'(f.tag_len) + 1'b1);
          next.ref_len    = f.value_len;
        end
      end
      default: begin
        if (is_captured(f.code) && !first) next.malformed = 1'b1;
      end
    endcase
    // A character field of any other length than one is kept as zero, so a
    // reject report never echoes part of it as a valid value
    if (is_char_field(f.code)) begin
      if (f.value_len != VALUE_LEN_W'(1)) next.malformed = 1'b1;
      if (first) begin
        char = (f.value_len == VALUE_LEN_W'(1)) ? f.head[0] : 8'h00;
        case (f.code)
          FLD_SIDE:       next.side = char;
          FLD_ORD_TYPE:   next.ord_type = char;
          FLD_EXEC_TYPE:  next.exec_type = char;
          FLD_ORD_STATUS: next.ord_status = char;
          FLD_CXL_REJ_TO: next.cxl_rej_to = char;
          FLD_POSS_DUP:   next.poss_dup = char;
          default:        next.gap_fill = char;
        endcase
      end
    end
    if (f.value_len > string_max(f.code) && (string_max(f.code) != '0)) next.malformed = 1'b1;
    if (is_captured(f.code)) next.seen[f.code] = 1'b1;
    next.field_count = index;
    return next;
  endfunction

  // Header checks at the SOH of the tag-10 field, all but the checksum. The
  // body length is checked as the expected start of the field, which needs
  // no add after the field's position is known.
  function automatic logic header_garbled(input context_t ctx, input field_end_t f,
                                          input context_t body);
    logic [MSG_LEN_W-1:0] body_end;
    body_end = MSG_LEN_W'(body.body_length) + body.body_start;
    header_garbled = ctx.garbled || f.bad || (ctx.field_count < 3'd3) ||
        !ctx.seen[FLD_MSG_SEQ_NUM] || (f.value_len != VALUE_LEN_W'(3)) ||
        (body.body_length >= BODY_LENGTH_W'(1 << MSG_LEN_W)) || (body_end != f.start_pos);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // The three digits of a byte sum, hundreds first
  function automatic logic [2:0][7:0] sum_text(input logic [7:0] sum);
    logic [7:0] rest;
    logic [1:0] hundreds;
    logic [3:0] tens;
    hundreds = (sum >= 8'd200) ? 2'd2 : (sum >= 8'd100) ? 2'd1 : 2'd0;
    rest = sum - 8'(hundreds) * 8'd100;
    tens = '0;
    for (int k = 1; k < 10; k++) begin
      if (rest >= 8'(10 * k)) tens = 4'(k);
    end
    rest = rest - 8'(tens) * 8'd10;
    sum_text[0] = 8'h30 | 8'(hundreds);
    sum_text[1] = 8'h30 | 8'(tens);
    sum_text[2] = 8'h30 | rest;
  endfunction

  // Empty message state for a new candidate
  function automatic context_t message_reset(input context_t ctx);
    context_t next;
    next                    = ctx;
    next.in_msg             = 1'b0;
    next.candidate          = 1'b0;
    next.candidate_count    = '0;
    next.garbled            = 1'b0;
    next.malformed          = 1'b0;
    next.field_count        = '0;
    next.pos                = '0;
    next.sum                = '0;
    next.seen               = '0;
    next.body_start         = '0;
    next.body_length        = '0;
    next.body_length_offset = '0;
    next.body_length_len    = '0;
    next.seq_offset         = '0;
    next.seq_len            = '0;
    next.ref_offset         = '0;
    next.ref_len            = '0;
    next.msg_type_str       = '0;
    next.msg_type_long      = 1'b0;
    next.side               = '0;
    next.ord_type           = '0;
    next.exec_type          = '0;
    next.ord_status         = '0;
    next.cxl_rej_to         = '0;
    next.poss_dup           = '0;
    next.gap_fill           = '0;
    return next;
  endfunction

  // Captured string that a piece of value writes. The first piece of a value
  // clears the string, and the op masks strings whose tag was not seen, so a
  // message end never has to clear them.
  function automatic context_t capture(
      input context_t ctx, input field_e code, input logic dup, input logic [KEEP_W-1:0][7:0] chars,
      input logic [COUNT_W-1:0] count, input logic [VALUE_LEN_W-1:0] base);
    context_t next;
    logic first;
    next  = ctx;
    first = (base == '0);
    if (!dup) begin
      case (code)
        FLD_CL_ORD_ID: next.cl_ord_id = write_text(first ? '0 : ctx.cl_ord_id, chars, count, base);
        FLD_ORIG_CL_ORD:
        next.orig_cl_ord_id = write_text(first ? '0 : ctx.orig_cl_ord_id, chars, count, base);
        FLD_SYMBOL:
        next.symbol =
            SYMBOL_TEXT_W'(write_text(first ? '0 : TEXT_W'(ctx.symbol), chars, count, base));
        FLD_ACCOUNT:
        next.account =
            ACCOUNT_TEXT_W'(write_text(first ? '0 : TEXT_W'(ctx.account), chars, count, base));
        FLD_MSG_SEQ_NUM: next.seq_text = shift_digits(first ? '0 : ctx.seq_text, chars, count);
        FLD_REF_SEQ_NUM: begin
          next.ref_text = shift_digits(first ? '0 : ctx.ref_text, chars, count);
          next.ref_lost = (!first && ctx.ref_lost) || digits_lost(first ? '0 : ctx.ref_text, count);
          next.ref_nondigit = (!first && ctx.ref_nondigit) || !all_digits(chars, count);
        end
        default: ;
      endcase
    end
    return next;
  endfunction

  // Piece A, continuing the field of the context
  logic                         fresh;
  logic       [  TAG_LEN_W-1:0] a_tag_len;
  logic       [  TAG_BCD_W-1:0] a_tag_bcd;
  logic                         a_tag_bad;
  field_e                       a_code;
  logic                         a_is_eight;
  logic                         a_has_value;
  field_e                       a_field;
  logic                         a_field_bad;
  logic                         a_dup;
  logic       [VALUE_LEN_W-1:0] a_base;
  field_end_t                   end_a;
  field_end_t                   end_b;

  always_comb begin
    logic [COUNT_W:0] len;
    fresh     = !i_ctx.in_value && (i_ctx.tag_len == '0);
    len       = (COUNT_W + 1)'(i_ctx.tag_len) + (COUNT_W + 1)'(i_scan.a.tag_count);
    a_tag_len = (len > 7) ? 3'd7 : TAG_LEN_W'(len);
    a_tag_bcd = TAG_BCD_W'(i_ctx.tag_bcd << (4 * i_scan.a.tag_count)) | i_scan.a.tag_bcd;
    if (i_scan.a.tag_count > COUNT_W'(TAG_DIGITS)) a_tag_bcd = i_scan.a.tag_bcd;
    a_tag_bad   = i_ctx.tag_nondigit || i_scan.a.tag_nondigit || (len == '0) ||
        (len > (COUNT_W + 1)'(TAG_DIGITS));
    a_code = a_tag_bad ? FLD_NONE : tag_code(a_tag_bcd);
    a_is_eight  = !i_ctx.in_value && i_scan.a.equals && !a_tag_bad && (len == 1) &&
        (a_tag_bcd[3:0] == 4'd8);
    a_has_value = i_ctx.in_value || i_scan.a.equals;
    a_field = i_ctx.in_value ? i_ctx.field : a_code;
    a_field_bad = i_ctx.in_value ? i_ctx.field_bad : (!i_scan.a.equals || a_tag_bad);
    a_dup = i_ctx.in_value ? i_ctx.field_dup : i_ctx.seen[a_code];
    a_base = i_ctx.in_value ? i_ctx.value_len : '0;

    end_a.code = a_has_value ? a_field : FLD_NONE;
    end_a.bad = !a_has_value || a_field_bad;
    end_a.tag_len = i_ctx.in_value ? i_ctx.tag_len : a_tag_len;
    end_a.value_len = add_len(a_base, i_scan.a.value_count);
    end_a.head = write_head(i_ctx.in_value ? i_ctx.value_head : '0, i_scan.a.value_chars,
                            i_scan.a.value_count, a_base);
    end_a.start_pos = fresh ? i_ctx.pos : i_ctx.field_pos;
    end_a.start_sum = fresh ? i_ctx.sum : i_ctx.field_sum;
    end_a.end_pos = i_ctx.pos + MSG_LEN_W'(i_scan.soh_first);

    end_b.code = i_scan.b_code;
    end_b.bad = !i_scan.b_tag_ok || !i_scan.b.equals;
    end_b.tag_len = TAG_LEN_W'(i_scan.b.tag_count);
    end_b.value_len = VALUE_LEN_W'(i_scan.b.value_count);
    end_b.head = i_scan.b.value_chars[HEAD_CHARS-1:0];
    end_b.start_pos = i_ctx.pos + MSG_LEN_W'(i_scan.soh_first) + 1'b1;
    end_b.start_sum = i_ctx.sum + i_scan.sum_first;
    end_b.end_pos = i_ctx.pos + MSG_LEN_W'(i_scan.soh_second);
  end

  // Message boundaries
  logic              real_at_start;
  logic              candidate_at_start;
  logic              crowded;
  logic              confirm;
  logic              abort;
  logic [BYTE_W-1:0] abort_pos;
  logic              limit_hit;
  logic              limit_passed;
  logic              limit_eight;
  logic [BYTE_W-1:0] limit_pos;
  logic              a_eight_end;
  logic              real_after_a;
  logic              eight_inside;
  logic              eight_restart;
  logic              eight_split;
  end_e              end_kind;
  logic [BYTE_W-1:0] end_pos;
  logic              end_on_a;
  logic              new_start;
  logic [BYTE_W-1:0] new_pos;
  logic [KEEP_W-1:0] old_mask;
  logic [KEEP_W-1:0] new_mask;

  always_comb begin
    logic found;
    real_at_start      = i_ctx.in_msg && !i_ctx.candidate;
    candidate_at_start = i_ctx.in_msg && i_ctx.candidate;
    crowded            = (i_scan.soh_count == 2'd3);
    a_eight_end        = real_at_start && a_is_eight && !crowded;

    // Start text of a candidate that began in an earlier beat
    confirm            = 1'b0;
    abort              = 1'b0;
    abort_pos          = '0;
    found              = 1'b0;
    for (int i = 0; i < KEEP_W; i++) begin
      logic expected;
      expected = 1'b0;
      for (int k = 0; k < START_LEN; k++) begin
        if (32'(i_ctx.candidate_count) + i == k) expected = i_scan.start_match[i][k];
      end
      if (candidate_at_start && !found && (BYTE_W'(i) <= i_scan.last) &&
          (32'(i_ctx.candidate_count) + i < START_LEN)) begin
        if (!expected) begin
          abort     = 1'b1;
          abort_pos = BYTE_W'(i);
          found     = 1'b1;
        end else if (32'(i_ctx.candidate_count) + i == START_LEN - 1) begin
          confirm = 1'b1;
          found   = 1'b1;
        end
      end
    end

    // Byte that makes a message longer than the limit. An '8' there that
    // begins a field may be a tag-8 field, which ends the message before it,
    // so when it is the last byte of the beat the cut waits for the next beat.
    // It then ends the message with none of that beat's bytes, or yields to
    // the tag-8 field.
    limit_passed = real_at_start && (i_ctx.pos > MSG_LIMIT);
    limit_pos = limit_passed ? '0 : BYTE_W'(MSG_LIMIT - i_ctx.pos);
    limit_eight  = (limit_pos == i_scan.last) && (i_scan.data[8*i_scan.last+:8] == "8") &&
        ((i_scan.has_c && (i_scan.c.first == i_scan.last)) ||
         ((i_scan.soh_count == 2'd0) && fresh && (i_scan.last == '0)));
    limit_hit    = real_at_start && (i_ctx.pos + MSG_LEN_W'(i_scan.last) >= MSG_LIMIT) &&
        !(limit_eight && !limit_passed);

    real_after_a = real_at_start || confirm;
    end_kind = END_NONE;
    end_pos = i_scan.last;
    end_on_a = 1'b0;
    if (crowded) begin
      if (i_ctx.in_msg) begin
        end_kind = candidate_at_start ? END_ABORT : END_CROWDED;
        end_pos  = i_scan.last;
      end
    end else if (candidate_at_start && abort) begin
      end_kind = END_ABORT;
      end_pos  = abort_pos;
    end else begin
      if (a_eight_end) begin
        end_kind = END_EIGHT;
        end_pos  = i_scan.a.equals_pos;
      end else if (real_at_start && (i_scan.soh_count != 2'd0) && a_has_value &&
                   (a_field == FLD_CHECKSUM) && !a_field_bad) begin
        end_kind = END_CHECKSUM;
        end_pos  = i_scan.soh_first;
        end_on_a = 1'b1;
      end else if (real_after_a && i_scan.has_b && i_scan.b_is_eight) begin
        end_kind = END_EIGHT;
        end_pos  = i_scan.soh_first;
      end else if (real_after_a && i_scan.has_b && (i_scan.b_code == FLD_CHECKSUM) &&
                   i_scan.b.equals) begin
        end_kind = END_CHECKSUM;
        end_pos  = i_scan.soh_second;
      end else if (real_after_a && i_scan.has_c && i_scan.c_is_eight) begin
        end_kind = END_EIGHT;
        end_pos  = i_scan.soh_last;
      end
    end
    // A tag-8 field in piece A has its '8' at or before the limit byte
    if (limit_hit && !a_eight_end && ((end_kind == END_NONE) || (limit_pos <= end_pos))) begin
      end_kind = END_LIMIT;
      end_pos  = limit_pos;
      end_on_a = 1'b0;
    end

    // Tag-8 field in piece A. Its '8' is byte 0 or the last byte of an
    // earlier beat and already belongs to the ending message, so the ending
    // message keeps the "8=" and the new candidate starts after the '=' with
    // those two bytes carried in. A beat with an SOH can't hold the rest of a
    // start text, and neither can one whose bytes fail it.
    eight_inside = real_at_start && a_is_eight && (end_kind == END_EIGHT);
    eight_restart = eight_inside && (i_scan.soh_count == 2'd0) &&
        (i_scan.a_start_text || i_scan.a_start_shifted);
    eight_split = (i_scan.a.equals_pos == '0);

    // New candidate at the last field that starts in the beat
    new_start = 1'b0;
    new_pos = '0;
    if (!crowded) begin
      if (i_scan.has_c && i_scan.c_start_text &&
          (!i_ctx.in_msg || ((end_kind != END_NONE) && (end_pos < i_scan.c.first)))) begin
        new_start = 1'b1;
        new_pos   = i_scan.c.first;
      end else if ((i_scan.soh_count == 2'd0) && fresh && !i_ctx.in_msg && i_scan.a_start_text) begin
        new_start = 1'b1;
        new_pos   = '0;
      end else if (eight_restart) begin
        new_start = 1'b1;
        new_pos   = i_scan.a.equals_pos + 1'b1;
      end
    end

    // Bytes of the old and the new message
    for (int i = 0; i < KEEP_W; i++) begin
      old_mask[i] = i_ctx.in_msg && i_scan.keep[i] &&
          ((end_kind == END_NONE) || (BYTE_W'(i) <= end_pos)) &&
          !((end_kind == END_LIMIT) && limit_passed);
      new_mask[i] = new_start && i_scan.keep[i] && (BYTE_W'(i) >= new_pos);
    end
  end

  // Fields, captures and numeric pieces
  context_t       ctx_a;
  context_t       ctx_b;
  context_t       ctx_c;
  logic           a_in_msg;
  logic           b_in_msg;
  logic           c_in_msg;
  logic           a_checksum;
  logic           b_checksum;
  logic           b_live;
  logic           c_live;
  logic     [9:0] b_number;
  logic           b_digits;
  logic           b_dup;
  logic           c_dup;
  logic           message_continues;
  logic           normal_end;
  logic           garbled_a;
  logic           garbled_b;
  logic           end_garbled;

  always_comb begin
    a_in_msg = real_at_start;
    b_in_msg = real_after_a && i_scan.has_b && !((end_kind != END_NONE) && (end_pos <= i_scan.soh_first));
    c_in_msg = real_after_a && i_scan.has_c && (end_kind == END_NONE);

    // The context only has to be right for a message that goes on, and the
    // op for one that ends at its tag-10 field, so pieces B and C update it
    // unless a tag-10 field ends before them. Any other end of the message
    // discards what they wrote, and this keeps the end cause out of the loop.
    a_checksum = real_at_start && (i_scan.soh_count != 2'd0) && a_has_value &&
        (a_field == FLD_CHECKSUM) && !a_field_bad;
    b_checksum = i_scan.has_b && (i_scan.b_code == FLD_CHECKSUM) && i_scan.b.equals;
    b_live = real_after_a && i_scan.has_b && !a_checksum;
    c_live = real_after_a && i_scan.has_c && !a_checksum && !b_checksum;

    // Piece A and its field end
    ctx_a = i_ctx;
    if (a_in_msg && a_has_value) begin
      ctx_a = capture(ctx_a, a_field, a_dup, i_scan.a.value_chars, i_scan.a.value_count, a_base);
    end
    if (a_in_msg && (i_scan.soh_count != 2'd0) && !a_checksum) ctx_a = field_end(ctx_a, end_a);
    if (confirm) begin
      ctx_a.candidate = 1'b0;
      ctx_a.field_count = 3'd1;
      ctx_a.seen[FLD_BEGIN_STRING] = 1'b1;
    end

    // Piece B
    b_dup = ctx_a.seen[i_scan.b_code];
    ctx_b = ctx_a;
    if (b_live && i_scan.b.equals) begin
      ctx_b = capture(ctx_b, i_scan.b_code, b_dup, i_scan.b.value_chars, i_scan.b.value_count, '0);
    end
    if (b_live && !b_checksum) ctx_b = field_end(ctx_b, end_b);

    // Piece C
    c_dup = ctx_b.seen[i_scan.c_code];
    ctx_c = ctx_b;
    if (c_live && i_scan.c.equals) begin
      ctx_c = capture(ctx_c, i_scan.c_code, c_dup, i_scan.c.value_chars, i_scan.c.value_count, '0);
    end

    // A tag-10 field that ends in piece A left every header field in the
    // context, and one that ends in piece B sees only piece A's field end.
    // When piece A is the 9 field, a 10 field in piece B is garbled by the
    // field count, so the body length is taken from the context alone.
    normal_end = (end_kind == END_CHECKSUM);
    garbled_a = header_garbled(i_ctx, end_a, i_ctx) ||
        (end_a.head[2:0] != sum_text(end_a.start_sum));
    b_number = '0;
    b_digits = 1'b1;
    for (int k = 0; k < 3; k++) begin
      b_number = b_number * 10 + 10'(i_scan.b.value_chars[k][3:0]);
      if (!is_digit(i_scan.b.value_chars[k])) b_digits = 1'b0;
    end
    garbled_b = header_garbled(ctx_a, end_b, i_ctx) || !b_digits ||
        (b_number != 10'(end_b.start_sum));
    end_garbled = !normal_end || (end_on_a ? garbled_a : garbled_b);
    message_continues = i_ctx.in_msg && (end_kind == END_NONE);
  end

  // Context for the next beat of the session
  always_comb begin
    o_ctx = ctx_c;
    if (new_start) begin
      o_ctx = message_reset(ctx_c);
      o_ctx.in_msg = 1'b1;
      o_ctx.candidate = 1'b1;
      o_ctx.candidate_count = COUNT_W'(i_scan.last - new_pos) + 1'b1;
      o_ctx.pos = MSG_LEN_W'(i_scan.last - new_pos) + 1'b1;
      o_ctx.sum = i_scan.sum_tail;

      // Every byte of the beat, and an '8' that ended the previous one
      if (eight_restart) begin
        o_ctx.candidate_count = COUNT_W'(i_scan.last) + 1'b1 + COUNT_W'(eight_split);
        o_ctx.pos = MSG_LEN_W'(i_scan.last) + 1'b1 + MSG_LEN_W'(eight_split);
        o_ctx.sum = i_scan.sum_all + (eight_split ? 8'h38 : 8'h00);
      end
    end else if (message_continues) begin
      o_ctx.pos = i_ctx.pos + MSG_LEN_W'(i_scan.last) + 1'b1;
      o_ctx.sum = i_ctx.sum + i_scan.sum_all;
      if (candidate_at_start && !confirm) begin
        o_ctx.candidate_count = i_ctx.candidate_count + COUNT_W'(i_scan.last) + 1'b1;
      end
    end else begin
      o_ctx = message_reset(ctx_c);
    end

    // Field state follows the framer's byte classes
    if (i_scan.soh_count != 2'd0) begin
      o_ctx.in_value     = i_scan.c.equals;
      o_ctx.tag_len      = (i_scan.c.tag_count > 7) ? 3'd7 : TAG_LEN_W'(i_scan.c.tag_count);
      o_ctx.tag_bcd      = i_scan.c.tag_bcd;
      o_ctx.tag_nondigit = i_scan.c.tag_nondigit;
      o_ctx.field        = i_scan.c_code;
      o_ctx.field_bad    = !i_scan.c_tag_ok;
      o_ctx.field_dup    = c_dup;
      o_ctx.value_len    = VALUE_LEN_W'(i_scan.c.value_count);
      o_ctx.value_head   = i_scan.c.value_chars[HEAD_CHARS-1:0];
      o_ctx.field_pos    = new_start ? '0 : i_ctx.pos + MSG_LEN_W'(i_scan.soh_last) + 1'b1;
      o_ctx.field_sum    = new_start ? '0 : i_ctx.sum + i_scan.sum_soh_last;
    end else begin
      o_ctx.in_value     = a_has_value;
      o_ctx.tag_len      = i_ctx.in_value ? i_ctx.tag_len : a_tag_len;
      o_ctx.tag_bcd      = i_ctx.in_value ? i_ctx.tag_bcd : a_tag_bcd;
      o_ctx.tag_nondigit = i_ctx.tag_nondigit || (!i_ctx.in_value && i_scan.a.tag_nondigit);
      o_ctx.field        = a_field;
      o_ctx.field_bad    = a_field_bad;
      o_ctx.field_dup    = a_dup;
      o_ctx.value_len    = a_has_value ? end_a.value_len : '0;
      o_ctx.value_head   = end_a.head;
      o_ctx.field_pos    = new_start ? '0 : (fresh ? i_ctx.pos : i_ctx.field_pos);
      o_ctx.field_sum    = new_start ? '0 : (fresh ? i_ctx.sum : i_ctx.field_sum);
    end
  end

  // Hold beat
  always_comb begin
    o_hold                          = '0;
    o_hold.session                  = i_scan.session;
    o_hold.data                     = i_scan.data;
    o_hold.store                    = old_mask | new_mask;
    o_hold.msg_start                = new_start;
    o_hold.start_byte               = new_pos;
    o_hold.start_tag8               = eight_restart;
    o_hold.msg_end                  = (end_kind != END_NONE);
    o_hold.end_byte                 = end_pos;
    o_hold.msg_garbled              = end_garbled;
    o_hold.seg_last                 = i_scan.seg_last;
    o_hold.marks.body_length        = MSG_LEN_W'(ctx_c.body_length);
    o_hold.marks.body_length_offset = ctx_c.body_length_offset;
    o_hold.marks.body_length_len    = ctx_c.body_length_len;
    o_hold.marks.seq_offset         = ctx_c.seq_offset;
    o_hold.marks.seq_len            = ctx_c.seq_len;
    o_hold.marks.checksum_offset    = OFFSET_W'(end_on_a ? end_a.start_pos : end_b.start_pos);
    o_hold.marks.msg_len            = i_ctx.pos + MSG_LEN_W'(end_pos) + 1'b1;
    o_hold.marks.from_client        = 1'b1;
    o_hold.marks.seq_text           = ctx_c.seq_text;
    o_hold.marks.ref_offset         = ctx_c.ref_offset;
    o_hold.marks.ref_len            = FIELD_LEN_W'(ctx_c.ref_len);
  end

  // Numeric pieces, in byte order
  always_comb begin
    num_lane_t piece_a;
    num_lane_t piece_b;
    num_lane_t piece_c;
    logic use_a;
    logic use_b;
    logic use_c;
    piece_a = '0;
    piece_b = '0;
    piece_c = '0;
    piece_a.start = i_scan.a.equals || (i_ctx.value_len == '0);
    piece_a.finish = (i_scan.soh_count != 2'd0) && old_mask[i_scan.soh_first];
    piece_a.field = numeric_field(a_field);
    piece_a.bytes = i_scan.a.value_mask & old_mask;
    piece_b.start = 1'b1;
    piece_b.finish = old_mask[i_scan.soh_second];
    piece_b.field = numeric_field(i_scan.b_code);
    piece_b.bytes = i_scan.b.value_mask & old_mask;
    piece_c.start = 1'b1;
    piece_c.field = numeric_field(i_scan.c_code);
    piece_c.bytes = i_scan.c.value_mask & old_mask;
    use_a = a_in_msg && a_has_value && !a_field_bad && is_numeric(a_field) && !a_dup &&
        ((piece_a.bytes != '0) || piece_a.finish);
    use_b = b_in_msg && i_scan.b.equals && is_numeric(i_scan.b_code) && !b_dup;
    use_c = c_in_msg && i_scan.c.equals && is_numeric(i_scan.c_code) && !c_dup &&
        (piece_c.bytes != '0);

    o_num = '0;
    o_num.session = i_scan.session;
    o_num.data = i_scan.data;
    o_num.seg_first = i_scan.seg_first;
    o_num.seg_last = i_scan.seg_last;
    o_num.msg_start = new_start;
    o_num.msg_end = (end_kind != END_NONE);
    o_num.msg_drop = end_garbled;
    if (use_a) begin
      o_num.lane[0] = piece_a;
      if (use_b) o_num.lane[1] = piece_b;
      else if (use_c) o_num.lane[1] = piece_c;
    end else if (use_b) begin
      o_num.lane[0] = piece_b;
      if (use_c) o_num.lane[1] = piece_c;
    end else if (use_c) begin
      o_num.lane[0] = piece_c;
    end
  end

  // Captured fields of a message that ends well formed; the op is built from
  // them after the output register
  assign o_op_valid   = normal_end && !end_garbled;
  assign o_msg        = ctx_c;

  // Failed start texts and garbled messages. The discarded bytes are counted
  // after the output register; a failed start text also discards the bytes
  // of the candidate in earlier beats. The "8=" that a tag-8 field inside a
  // message leaves with the ending one counts too when its start text fails
  // in the same beat, as it does when the failure comes in a later beat.
  assign o_abort      = (end_kind == END_ABORT);
  assign o_carry_lost = eight_inside && !eight_restart;
  assign o_prior      = 4'(i_ctx.pos);
  assign o_garbled    = (end_kind != END_NONE) && (end_kind != END_ABORT) && end_garbled;

endmodule
