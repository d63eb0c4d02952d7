// One lane piece folded into its field. The digits kept from the piece are a
// prefix of its packed digits (those before the point, then fraction digits up
// to the scale), and the running value is multiplied by 10^kept in carry-save
// form with the chunk added, so no carry propagates here. The room, the
// fraction digits still to keep, is also the scale shift at the end.
module alb_decimal_lane
  import alb_ptr_pkg::*;
  import alb_decimal_pkg::*;
(
    input  num_lane_t   i_lane,
    input  piece_t      i_piece,
    input  lane_state_t i_state,
    output lane_state_t o_state,
    output field_end_t  o_end
);

  localparam int unsigned MAX_CHARS = NUM_MAX_CHARS;
  localparam int unsigned INDEX_W = $clog2(BEAT_DIGITS);

  logic active;
  lane_state_t state;
  lane_state_t next;
  kind_e kind;
  logic price;
  logic whole;
  logic [DIGIT_COUNT_W-1:0] kept;
  logic [BEAT_DIGITS:0] kept_select;
  logic beyond_nonzero;
  logic [CHUNK_W-1:0] chunk;
  logic [FIELD_COUNT_W-1:0] chars_sum;
  logic [HALF_DIGITS:1][CHUNK_W-1:0] joined;
  csa_t folded;

  // Field state: fresh at a start, else the open field
  always_comb begin
    state = i_state;
    if (i_lane.start) begin
      state = '0;
      state.open = 1'b1;
      state.field = i_lane.field;
    end
  end

  assign active = (i_lane.start || i_lane.finish || (i_lane.bytes != '0)) && state.open;
  assign kind   = field_kind(state.field);
  assign price  = (kind == KIND_PRICE);
  assign whole  = (kind == KIND_INTEGER);

  // Digits kept from this piece. Behind a point seen before, they are limited
  // by the room left; otherwise the digit stage has worked them out per kind.
  always_comb begin
    if (state.point) begin
      kept = i_piece.room_kept[state.room];
      kept_select = i_piece.room_kept_hot[state.room];
      beyond_nonzero = (state.room < FRAC_W'(BEAT_DIGITS)) &&
          i_piece.nonzero_from[state.room[INDEX_W-1:0]];
    end else begin
      kept = i_piece.fresh_kept[kind];
      kept_select = i_piece.fresh_kept_hot[kind];
      beyond_nonzero = i_piece.fresh_beyond[kind];
    end
  end

  // Chunk of the kept digits: the second half joins the first here, beside
  // the fold, to keep the digit stage short
  always_comb begin
    for (int m = 1; m <= HALF_DIGITS; m++) begin
      joined[m] = CHUNK_W'(i_piece.lower[HALF_DIGITS]) * CHUNK_W'(10 ** m) +
          CHUNK_W'(i_piece.upper[m]);
    end
  end

  always_comb begin
    chunk = '0;
    for (int k = 1; k <= HALF_DIGITS; k++) begin
      chunk |= {CHUNK_W{kept_select[k]}} & CHUNK_W'(i_piece.lower[k]);
      chunk |= {CHUNK_W{kept_select[k+HALF_DIGITS]}} & joined[k];
    end
  end

  // Fold
  alb_decimal_pow10 #(
      .MAX_POWER(BEAT_DIGITS)
  ) u_fold (
      .i_value (state.value),
      .i_power (kept_select),
      .i_addend(VALUE_W'(chunk)),
      .o_value (folded)
  );

  // Lane state after this piece
  assign chars_sum = state.chars + FIELD_COUNT_W'(i_piece.chars);

  always_comb begin
    next = state;
    next.value = folded;
    next.chars = (chars_sum < state.chars) ? '1 : chars_sum;
    next.point = state.point || i_piece.point;
    next.room = state.point ? (state.room - FRAC_W'(kept)) : i_piece.fresh_room[kind];
    next.any_digit = state.any_digit || (i_piece.digits != '0);
    next.neg = state.neg || i_piece.minus_first;
    next.off_scale = state.off_scale || beyond_nonzero;

    // Significant digits start at the first nonzero digit kept
    if (state.digits != '0) begin
      next.digits = ((state.digits + FIELD_COUNT_W'(kept)) < state.digits) ? '1 :
          state.digits + FIELD_COUNT_W'(kept);
    end else if (i_piece.first_nonzero < kept) begin
      next.digits = FIELD_COUNT_W'(kept - i_piece.first_nonzero);
    end else begin
      next.digits = '0;
    end

    next.bad = state.bad || i_piece.other || i_piece.minus_rest || i_piece.points_multi ||
        (i_piece.minus_first && ((state.chars != '0) || !price)) ||
        (i_piece.point && (state.point || whole)) ||
        (next.chars > FIELD_COUNT_W'(MAX_CHARS));

    if (i_lane.finish) begin
      next.open = 1'b0;
    end
  end

  assign o_state = active ? next : i_state;

  // Field end
  always_comb begin
    o_end = '0;
    o_end.valid = active && i_lane.finish;
    o_end.field = next.field;
    o_end.value = next.value;
    o_end.digits = next.digits;
    o_end.room = next.room;
    for (int r = 0; r <= MAX_SCALE; r++) begin
      o_end.shift_hot[r] = (next.room == FRAC_W'(r));
    end
    o_end.neg = next.neg;
    o_end.bad = next.bad || !next.any_digit;
    o_end.off_scale = next.off_scale;
  end

endmodule
