// Types and digit helpers shared by the field editor modules
package alb_editor_pkg;

  import alb_ptr_pkg::*;

  // Digit strings
  localparam int unsigned BCD_W = 4;
  localparam int unsigned SEQ_DIGITS = 10;
  localparam int unsigned SEQ_BCD_W = SEQ_DIGITS * BCD_W;
  localparam int unsigned BODY_DIGITS = 4;
  localparam int unsigned BODY_BCD_W = BODY_DIGITS * BCD_W;
  localparam int unsigned BODY_BIN_W = 12;
  localparam int unsigned CHECKSUM_DIGITS = 3;
  localparam int unsigned SEQ_LEN_W = 4;
  localparam int unsigned BODY_LEN_W = 3;

  // Beats and lanes
  localparam int unsigned LANE_W = $clog2(KEEP_W);
  localparam int unsigned LANE_COUNT_W = LANE_W + 1;
  localparam int unsigned POS_W = $clog2(MAX_MSG_BYTES);
  localparam int unsigned BEAT_INDEX_W = POS_W - LANE_W;

  // Largest chunk of one pass, and the packer buffer
  localparam int unsigned CHUNK_BYTES = KEEP_W + SEQ_DIGITS;
  localparam int unsigned BUFFER_BYTES = 32;
  localparam int unsigned BUFFER_COUNT_W = $clog2(BUFFER_BYTES + 1);
  localparam int unsigned TAKE_LIMIT = BUFFER_BYTES - CHUNK_BYTES;

  localparam logic [7:0] ASCII_ZERO = 8'h30;

  // Fields whose value is rewritten, in message order. EDIT_SEQ and EDIT_REF
  // name the first and second of 34 and a translated 45.
  typedef enum logic [1:0] {
    EDIT_BODY_LENGTH = 2'd0,
    EDIT_SEQ         = 2'd1,
    EDIT_REF         = 2'd2,
    EDIT_CHECKSUM    = 2'd3
  } edit_field_e;
  localparam int unsigned EDIT_FIELDS = 4;

  // Positions of the rewritten values in a message of at most 1,024 bytes.
  // Each range runs from the first digit to the SOH after the last.
  typedef struct packed {
    logic [POS_W-1:0] body_start;
    logic [POS_W-1:0] body_end;
    logic [POS_W-1:0] seq_start;
    logic [POS_W-1:0] seq_end;
    logic [POS_W-1:0] ref_start;
    logic [POS_W-1:0] ref_end;
    logic [POS_W-1:0] checksum_start;
    logic [POS_W-1:0] checksum_end;
  } edit_positions_t;

  // Lanes of one beat: old digits to drop, bytes that count in the
  // checksum, and the first old digit of each rewritten field. The digits of
  // 10 go back where the old ones were, so a 10 split over two beats has an
  // anchor in each and checksum_digits names the digits of this beat.
  typedef struct packed {
    logic [KEEP_W-1:0] removed;
    logic [KEEP_W-1:0] summed;
    logic [EDIT_FIELDS-1:0][KEEP_W-1:0] anchor;
    logic [CHECKSUM_DIGITS-1:0] checksum_digits;
  } lane_classes_t;

  // One input beat with the old digits squeezed out. The new digits of a
  // field go in where its first old digit was (anchor_index counts the bytes
  // kept before it), so an output never waits for bytes that follow.
  // next_removed marks a beat whose successor in the message is all old
  // digits.
  typedef struct packed {
    logic [SESSION_W-1:0] session;
    logic [KEEP_W-1:0][7:0] bytes;
    logic [LANE_COUNT_W-1:0] count;
    logic [EDIT_FIELDS-1:0] anchor;
    logic [EDIT_FIELDS-1:0][LANE_W-1:0] anchor_index;
    logic [7:0] checksum;
    logic [CHECKSUM_DIGITS-1:0] checksum_digits;
    logic flush;
    logic next_removed;
    logic start;
    logic start_renumber;
  } compact_beat_t;

  // Positions of a message from its marks
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic edit_positions_t positions_from_marks(input edit_marks_t marks);
    edit_positions_t positions;
    positions.body_start = POS_W'(marks.body_length_offset);
    positions.body_end = POS_W'(marks.body_length_offset) + POS_W'(marks.body_length_len);
    positions.seq_start = POS_W'(marks.seq_offset);
    positions.seq_end = POS_W'(marks.seq_offset) + POS_W'(marks.seq_len);
    positions.ref_start = '0;
    positions.ref_end = '0;
    if (marks.ref_found) begin
      positions.ref_start = POS_W'(marks.ref_offset);
      positions.ref_end = POS_W'(marks.ref_offset) + POS_W'(marks.ref_len);
    end
    // The packer fills anchors in field order, so a 45 ahead of 34 takes the
    // first of the two middle anchors, and the editor swaps the digits to match
    if (marks.ref_found && (marks.ref_offset < marks.seq_offset)) begin
      {positions.seq_start, positions.ref_start} = {positions.ref_start, positions.seq_start};
      {positions.seq_end, positions.ref_end} = {positions.ref_end, positions.seq_end};
    end
    positions.checksum_start = POS_W'(marks.checksum_offset) + POS_W'(3);
    positions.checksum_end = POS_W'(marks.msg_len - MSG_LEN_W'(1));
    return positions;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Lanes of beat beat_index that lie before message position limit
  function automatic logic [KEEP_W-1:0] lanes_below(input logic [POS_W-1:0] limit,
                                                    input logic [BEAT_INDEX_W-1:0] beat_index);
    logic [BEAT_INDEX_W-1:0] limit_beat;
    limit_beat = limit[POS_W-1:LANE_W];
    if (limit_beat > beat_index) begin
      return '1;
    end else if (limit_beat == beat_index) begin
      return KEEP_W'((1 << limit[LANE_W-1:0]) - 1);
    end
    return '0;
  endfunction

  // The lane of beat beat_index that holds message position limit
  function automatic logic [KEEP_W-1:0] lane_at(input logic [POS_W-1:0] limit,
                                                input logic [BEAT_INDEX_W-1:0] beat_index);
    if (limit[POS_W-1:LANE_W] == beat_index) begin
      return KEEP_W'(1 << limit[LANE_W-1:0]);
    end
    return '0;
  endfunction

  // Lane classes of beat beat_index of a message
  function automatic lane_classes_t classify(input edit_positions_t positions,
                                             input logic [BEAT_INDEX_W-1:0] beat_index,
                                             input logic renumber);
    lane_classes_t classes;
    logic [BEAT_INDEX_W-1:0] digit_beat;
    classes = '0;
    classes.summed = lanes_below(positions.checksum_start, beat_index);
    if (renumber) begin
      classes.removed = (lanes_below(positions.body_end, beat_index) & ~lanes_below(
                         positions.body_start, beat_index)) | (
          lanes_below(positions.seq_end, beat_index) & ~lanes_below(positions.seq_start, beat_index)
          ) | (lanes_below(positions.ref_end, beat_index) & ~lanes_below(
          positions.ref_start, beat_index)) | (lanes_below(positions.checksum_end,
                                                          beat_index) & ~lanes_below(
          positions.checksum_start, beat_index));
      classes.anchor[EDIT_BODY_LENGTH] = lane_at(positions.body_start, beat_index);
      classes.anchor[EDIT_SEQ] = lane_at(positions.seq_start, beat_index);
      if (positions.ref_end != positions.ref_start) begin
        classes.anchor[EDIT_REF] = lane_at(positions.ref_start, beat_index);
      end
      for (int digit = 0; digit < CHECKSUM_DIGITS; digit++) begin
        digit_beat = BEAT_INDEX_W'((positions.checksum_start + POS_W'(digit)) >> LANE_W);
        classes.checksum_digits[digit] = (digit_beat == beat_index);
      end
      classes.anchor[EDIT_CHECKSUM] = lane_at(positions.checksum_start, beat_index);
      classes.anchor[EDIT_CHECKSUM][0] |= (classes.checksum_digits[0] == 1'b0) &&
          (classes.checksum_digits != '0);
    end
    classes.summed = classes.summed & ~classes.removed;
    return classes;
  endfunction

  // Digits in a BCD string, at least one
  function automatic logic [SEQ_LEN_W-1:0] seq_digit_count(input logic [SEQ_BCD_W-1:0] value);
    logic [SEQ_LEN_W-1:0] count;
    count = SEQ_LEN_W'(1);
    for (int digit = 1; digit < SEQ_DIGITS; digit++) begin
      if (value[digit*BCD_W+:BCD_W] != '0) begin
        count = SEQ_LEN_W'(digit + 1);
      end
    end
    return count;
  endfunction

  function automatic logic [BODY_LEN_W-1:0] body_digit_count(input logic [BODY_BCD_W-1:0] value);
    logic [BODY_LEN_W-1:0] count;
    count = BODY_LEN_W'(1);
    for (int digit = 1; digit < BODY_DIGITS; digit++) begin
      if (value[digit*BCD_W+:BCD_W] != '0) begin
        count = BODY_LEN_W'(digit + 1);
      end
    end
    return count;
  endfunction

  // One double-dabble step, which corrects every digit and shifts in one bit.
  // The bit shifted out is always zero, since the value never exceeds 32 bits.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SEQ_BCD_W-1:0] dabble_step(input logic [SEQ_BCD_W-1:0] value,
                                                       input logic bit_in);
    logic [SEQ_BCD_W-1:0] corrected;
    for (int digit = 0; digit < SEQ_DIGITS; digit++) begin
      if (value[digit*BCD_W+:BCD_W] >= BCD_W'(5)) begin
        corrected[digit*BCD_W+:BCD_W] = value[digit*BCD_W+:BCD_W] + BCD_W'(3);
      end else begin
        corrected[digit*BCD_W+:BCD_W] = value[digit*BCD_W+:BCD_W];
      end
    end
    return {corrected[SEQ_BCD_W-2:0], bit_in};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // BodyLength to four BCD digits, unrolled double dabble
  function automatic logic [BODY_BCD_W-1:0] body_to_bcd(input logic [BODY_BIN_W-1:0] value);
    logic [BODY_BCD_W-1:0] bcd;
    bcd = '0;
    for (int bit_index = BODY_BIN_W - 1; bit_index >= 0; bit_index--) begin
      for (int digit = 0; digit < BODY_DIGITS; digit++) begin
        if (bcd[digit*BCD_W+:BCD_W] >= BCD_W'(5)) begin
          bcd[digit*BCD_W+:BCD_W] = bcd[digit*BCD_W+:BCD_W] + BCD_W'(3);
        end
      end
      bcd = {bcd[BODY_BCD_W-2:0], value[bit_index]};
    end
    return bcd;
  endfunction

  // Checksum to three BCD digits
  function automatic logic [CHECKSUM_DIGITS*BCD_W-1:0] checksum_to_bcd(input logic [7:0] value);
    logic [CHECKSUM_DIGITS*BCD_W-1:0] bcd;
    bcd = '0;
    for (int bit_index = 7; bit_index >= 0; bit_index--) begin
      for (int digit = 0; digit < CHECKSUM_DIGITS; digit++) begin
        if (bcd[digit*BCD_W+:BCD_W] >= BCD_W'(5)) begin
          bcd[digit*BCD_W+:BCD_W] = bcd[digit*BCD_W+:BCD_W] + BCD_W'(3);
        end
      end
      bcd = {bcd[CHECKSUM_DIGITS*BCD_W-2:0], value[bit_index]};
    end
    return bcd;
  endfunction

  // Sum of the digits of a BCD string, mod 256
  function automatic logic [7:0] bcd_digit_sum(input logic [SEQ_BCD_W-1:0] value);
    logic [7:0] sum;
    sum = '0;
    for (int digit = 0; digit < SEQ_DIGITS; digit++) begin
      sum = sum + 8'(value[digit*BCD_W+:BCD_W]);
    end
    return sum;
  endfunction

endpackage
