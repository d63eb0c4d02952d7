// Context-free part of field decoding: splits a framed beat at its SOH bytes
// into the piece that continues the previous field (A), a field that lies
// wholly inside the beat (B) and the piece that starts the next field (C), and
// gathers their tag digits, value bytes and running byte sums.
module alb_decoder_scan
  import alb_ptr_pkg::*;
  import alb_decoder_pkg::*;
(
    input  framed_beat_t i_beat,
    output scan_t        o_scan
);

  logic [KEEP_W-1:0] mask_a;
  logic [KEEP_W-1:0] mask_b;
  logic [KEEP_W-1:0] mask_c;
  logic [KEEP_W-1:0][7:0] bytes;
  logic [1:0] soh_count;
  logic [BYTE_W-1:0] soh_first;
  logic [BYTE_W-1:0] soh_second;
  logic [BYTE_W-1:0] soh_last;
  logic [BYTE_W-1:0] last;
  piece_t piece_a;
  piece_t piece_b;
  piece_t piece_c;
  logic b_tag_ok;
  logic c_tag_ok;
  logic [KEEP_W-1:0][START_LEN-1:0] start_match;
  logic a_start_text;
  logic a_start_shifted;
  logic c_start_text;
  logic [KEEP_W-1:0][7:0] prefix_sum;

  for (genvar i = 0; i < KEEP_W; i++) begin : g_bytes
    assign bytes[i] = i_beat.data[8*i+:8];
  end

  // Gather the tag digits, '=' and value bytes of one piece
  function automatic piece_t gather(input logic [KEEP_W-1:0] mask, input logic [KEEP_W-1:0] tag,
                                    input logic [KEEP_W-1:0] equals, input logic [KEEP_W-1:0] value,
                                    input logic [KEEP_W-1:0][7:0] data);
    piece_t piece;
    logic   found;
    piece = '0;
    found = 1'b0;
    for (int i = 0; i < KEEP_W; i++) begin
      if (mask[i] && !found) begin
        piece.first = BYTE_W'(i);
        found       = 1'b1;
      end
      if (mask[i] && tag[i]) begin
        piece.tag_count = piece.tag_count + 1'b1;
        piece.tag_bcd   = {piece.tag_bcd[TAG_BCD_W-5:0], data[i][3:0]};
        if (!is_digit(data[i])) piece.tag_nondigit = 1'b1;
      end
      if (mask[i] && equals[i]) begin
        piece.equals     = 1'b1;
        piece.equals_pos = BYTE_W'(i);
      end
      if (mask[i] && value[i]) begin
        piece.value_chars[piece.value_count[BYTE_W-1:0]] = data[i];
        piece.value_count = piece.value_count + 1'b1;
        piece.value_mask[i] = 1'b1;
      end
    end
    return piece;
  endfunction

  // SOH positions
  always_comb begin
    logic [1:0] count;
    logic [BYTE_W-1:0] first;
    logic [BYTE_W-1:0] second;
    logic [BYTE_W-1:0] last_soh;
    count    = '0;
    first    = '0;
    second   = '0;
    last_soh = '0;
    for (int i = 0; i < KEEP_W; i++) begin
      if (i_beat.soh[i]) begin
        if (count == 2'd0) first = BYTE_W'(i);
        if (count == 2'd1) second = BYTE_W'(i);
        last_soh = BYTE_W'(i);
        if (count != 2'd3) count = count + 1'b1;
      end
    end
    soh_count  = count;
    soh_first  = first;
    soh_second = second;
    soh_last   = last_soh;
  end

  always_comb begin
    last = '0;
    for (int i = 0; i < KEEP_W; i++) begin
      if (i_beat.keep[i]) last = BYTE_W'(i);
    end
  end

  // Piece masks: A runs to the first SOH, B to the second, and C holds the
  // bytes after the last one, which need not be the third
  always_comb begin
    logic [1:0] sohs_seen;
    logic soh_later;
    sohs_seen = '0;
    for (int i = 0; i < KEEP_W; i++) begin
      mask_a[i] = i_beat.keep[i] && (sohs_seen == 2'd0);
      mask_b[i] = i_beat.keep[i] && (soh_count == 2'd2) && (sohs_seen == 2'd1);
      if (i_beat.soh[i] && (sohs_seen != 2'd3)) sohs_seen = sohs_seen + 1'b1;
    end
    soh_later = 1'b0;
    for (int i = KEEP_W - 1; i >= 0; i--) begin
      if (i_beat.soh[i]) soh_later = 1'b1;
      mask_c[i] = i_beat.keep[i] && (soh_count != 2'd0) && !soh_later;
    end
  end

  assign piece_a = gather(mask_a, i_beat.tag, i_beat.equals, i_beat.value, bytes);
  assign piece_b = gather(mask_b, i_beat.tag, i_beat.equals, i_beat.value, bytes);
  assign piece_c = gather(mask_c, i_beat.tag, i_beat.equals, i_beat.value, bytes);

  // Tags of the pieces that start in this beat
  assign b_tag_ok = (piece_b.tag_count != '0) && (piece_b.tag_count <= COUNT_W'(TAG_DIGITS)) &&
      !piece_b.tag_nondigit;
  assign c_tag_ok = (piece_c.tag_count != '0) && (piece_c.tag_count <= COUNT_W'(TAG_DIGITS)) &&
      !piece_c.tag_nondigit;

  // Byte i against character k of the start text
  for (genvar i = 0; i < KEEP_W; i++) begin : g_start_match
    for (genvar k = 0; k < START_LEN; k++) begin : g_char
      assign start_match[i][k] = (bytes[i] == START_TEXT[8*k+:8]);
    end
  end

  // Whole beat, or the C piece, is a prefix of the start text. The shifted
  // match is the beat that follows an '8' ending the previous beat.
  always_comb begin
    a_start_text = (soh_count == 2'd0);
    a_start_shifted = (soh_count == 2'd0);
    c_start_text = (mask_c != '0);
    for (int i = 0; i < KEEP_W; i++) begin
      if (i_beat.keep[i] && !start_match[i][i]) a_start_text = 1'b0;
      if (i_beat.keep[i] && !start_match[i][i+1]) a_start_shifted = 1'b0;
      for (int k = 0; k < KEEP_W; k++) begin
        if (mask_c[i] && (32'(i) == 32'(piece_c.first) + k) && !start_match[i][k]) begin
          c_start_text = 1'b0;
        end
      end
    end
  end

  // Running byte sums from byte 0
  always_comb begin
    logic [7:0] sum;
    sum = '0;
    for (int i = 0; i < KEEP_W; i++) begin
      sum = sum + bytes[i];
      prefix_sum[i] = sum;
    end
  end

  // Scan record
  always_comb begin
    o_scan = '0;
    o_scan.session = i_beat.session;
    o_scan.data = i_beat.data;
    o_scan.keep = i_beat.keep;
    o_scan.seg_first = i_beat.seg_first;
    o_scan.seg_last = i_beat.seg_last;
    o_scan.last = last;
    o_scan.soh_count = soh_count;
    o_scan.soh_first = soh_first;
    o_scan.soh_second = soh_second;
    o_scan.soh_last = soh_last;
    o_scan.has_b = (soh_count == 2'd2);
    o_scan.has_c = (mask_c != '0);
    o_scan.a = piece_a;
    o_scan.b = piece_b;
    o_scan.c = piece_c;
    o_scan.b_tag_ok = b_tag_ok;
    o_scan.c_tag_ok = c_tag_ok;
    o_scan.b_code = b_tag_ok ? tag_code(piece_b.tag_bcd) : FLD_NONE;
    o_scan.c_code = c_tag_ok ? tag_code(piece_c.tag_bcd) : FLD_NONE;
    o_scan.b_is_eight   = b_tag_ok && piece_b.equals && (piece_b.tag_count == COUNT_W'(1)) &&
        (piece_b.tag_bcd[3:0] == 4'd8);
    o_scan.c_is_eight   = c_tag_ok && piece_c.equals && (piece_c.tag_count == COUNT_W'(1)) &&
        (piece_c.tag_bcd[3:0] == 4'd8);
    o_scan.a_start_text = a_start_text;
    o_scan.a_start_shifted = a_start_shifted;
    o_scan.c_start_text = c_start_text;
    o_scan.start_match = start_match;
    o_scan.sum_first = prefix_sum[soh_first];
    o_scan.sum_soh_last = prefix_sum[soh_last];
    o_scan.sum_all = prefix_sum[last];
    o_scan.sum_tail = (soh_count == 2'd0) ? prefix_sum[last] : prefix_sum[last] - prefix_sum[soh_last];
  end

endmodule
