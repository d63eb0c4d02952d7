// Digits of one lane piece: byte classes, the digits packed to the front, and
// the values of their first and second four from a tree of digit pairs.
// Nothing here depends on the field state, so it runs a stage ahead of the
// fold, which joins the two halves.
module alb_decimal_digits
  import alb_ptr_pkg::*;
  import alb_decimal_pkg::*;
#(
    parameter int unsigned PRICE_SCALE = 9
) (
    input  logic   [DATA_W-1:0] i_data,
    input  logic   [KEEP_W-1:0] i_bytes,
    output piece_t              o_piece
);

  localparam int unsigned PAIR_W = 7;
  localparam int unsigned QUAD_W = HALF_W;
  localparam int unsigned INDEX_W = $clog2(BEAT_DIGITS);

  logic [KEEP_W-1:0][7:0] bytes;
  logic [KEEP_W-1:0] is_digit;
  logic [KEEP_W-1:0] is_point;
  logic [KEEP_W-1:0] is_minus;
  logic [KEEP_W-1:0] is_first;
  logic [KEEP_W-1:0] after_point;
  logic [KEEP_W-1:0][DIGIT_COUNT_W-1:0] digit_index;
  logic [BEAT_DIGITS-1:0][3:0] digit;
  logic [BEAT_DIGITS-1:0] nonzero;

  logic [DIGIT_COUNT_W-1:0] chars;
  logic [DIGIT_COUNT_W-1:0] digits;
  logic [DIGIT_COUNT_W-1:0] pre_digits;
  logic [DIGIT_COUNT_W-1:0] first_nonzero;
  logic [BEAT_DIGITS-1:0] nonzero_from;
  logic [BEAT_DIGITS-1:0] nonzero_post_from;
  logic [DIGIT_COUNT_W-1:0] post_digits;

  logic [3:0][PAIR_W-1:0] pair;
  logic [QUAD_W-1:0] first_three;
  logic [QUAD_W-1:0] first_four;
  logic [QUAD_W-1:0] upper_three;
  logic [QUAD_W-1:0] upper_four;

  assign bytes = i_data;

  // Byte classes
  always_comb begin
    for (int i = 0; i < KEEP_W; i++) begin
      is_digit[i] = i_bytes[i] && (bytes[i] >= "0") && (bytes[i] <= "9");
      is_point[i] = i_bytes[i] && (bytes[i] == ".");
      is_minus[i] = i_bytes[i] && (bytes[i] == "-");
    end
  end

  // Positions: first byte of the piece, bytes behind a point, and the digit
  // index, each counted on its own rather than carried along the bytes
  always_comb begin
    for (int i = 0; i < KEEP_W; i++) begin
      is_first[i] = i_bytes[i];
      after_point[i] = 1'b0;
      digit_index[i] = '0;
      for (int b = 0; b < i; b++) begin
        is_first[i] = is_first[i] && !i_bytes[b];
        after_point[i] = after_point[i] || is_point[b];
        digit_index[i] = digit_index[i] + DIGIT_COUNT_W'(is_digit[b]);
      end
    end
  end

  // Pack the digits to the front
  always_comb begin
    for (int j = 0; j < BEAT_DIGITS; j++) begin
      digit[j] = '0;
      for (int i = 0; i < KEEP_W; i++) begin
        if (is_digit[i] && (digit_index[i] == DIGIT_COUNT_W'(j))) begin
          digit[j] = bytes[i][3:0];
        end
      end
      nonzero[j] = (digit[j] != '0);
    end
  end

  // Counts
  always_comb begin
    chars = '0;
    digits = '0;
    pre_digits = '0;
    for (int i = 0; i < KEEP_W; i++) begin
      chars = chars + DIGIT_COUNT_W'(i_bytes[i]);
      digits = digits + DIGIT_COUNT_W'(is_digit[i]);
      pre_digits = pre_digits + DIGIT_COUNT_W'(is_digit[i] && !after_point[i]);
    end
  end

  // Nonzero digits by index
  always_comb begin
    logic seen;
    first_nonzero = DIGIT_COUNT_W'(BEAT_DIGITS);
    for (int j = BEAT_DIGITS - 1; j >= 0; j--) begin
      if (nonzero[j]) begin
        first_nonzero = DIGIT_COUNT_W'(j);
      end
    end
    seen = 1'b0;
    for (int j = BEAT_DIGITS - 1; j >= 0; j--) begin
      seen = seen || nonzero[j];
      nonzero_from[j] = seen;
    end
  end

  // Digit pairs
  always_comb begin
    for (int p = 0; p < 4; p++) begin
      pair[p] = PAIR_W'(digit[2*p]) * PAIR_W'(10) + PAIR_W'(digit[2*p+1]);
    end
  end

  // Pairs to prefixes of each half
  assign first_three = QUAD_W'(pair[0]) * QUAD_W'(10) + QUAD_W'(digit[2]);
  assign first_four = QUAD_W'(pair[0]) * QUAD_W'(100) + QUAD_W'(pair[1]);
  assign upper_three = QUAD_W'(pair[2]) * QUAD_W'(10) + QUAD_W'(digit[6]);
  assign upper_four = QUAD_W'(pair[2]) * QUAD_W'(100) + QUAD_W'(pair[3]);

  // Digits kept when no point came before: those before the point, then up to
  // the scale behind it. What is left of the scale is the room.
  assign post_digits = digits - pre_digits;
  assign nonzero_post_from = nonzero_from >> pre_digits;

  always_comb begin
    logic [FRAC_W-1:0] scale;
    logic [DIGIT_COUNT_W-1:0] kept_post;
    for (int k = 0; k < KINDS; k++) begin
      scale = kind_scale(kind_e'(k), FRAC_W'(PRICE_SCALE));
      kept_post = (post_digits > DIGIT_COUNT_W'(scale)) ? DIGIT_COUNT_W'(scale) : post_digits;
      o_piece.fresh_kept[k] = pre_digits + kept_post;
      o_piece.fresh_kept_hot[k] = kept_hot(pre_digits + kept_post);
      o_piece.fresh_room[k] = scale - FRAC_W'(kept_post);
      o_piece.fresh_beyond[k] = (scale < FRAC_W'(BEAT_DIGITS)) &&
          nonzero_post_from[scale[INDEX_W-1:0]];
    end
  end

  // Digits kept behind an earlier point, for every room that can be left
  always_comb begin
    for (int r = 0; r < ROOM_CODES; r++) begin
      o_piece.room_kept[r] = (digits > DIGIT_COUNT_W'(r)) ? DIGIT_COUNT_W'(r) : digits;
      o_piece.room_kept_hot[r] = kept_hot(o_piece.room_kept[r]);
    end
  end

  assign o_piece.lower = {first_four, first_three, QUAD_W'(pair[0]), QUAD_W'(digit[0])};
  assign o_piece.upper = {upper_four, upper_three, QUAD_W'(pair[2]), QUAD_W'(digit[4])};
  assign o_piece.chars = chars;
  assign o_piece.digits = digits;
  assign o_piece.first_nonzero = first_nonzero;
  assign o_piece.nonzero_from = nonzero_from;
  assign o_piece.point = |is_point;
  assign o_piece.points_multi = (is_point & (is_point - 1'b1)) != '0;
  assign o_piece.minus_first = |(is_minus & is_first);
  assign o_piece.minus_rest = |(is_minus & ~is_first);
  assign o_piece.other = |(i_bytes & ~is_digit & ~is_point & ~is_minus);

endmodule
