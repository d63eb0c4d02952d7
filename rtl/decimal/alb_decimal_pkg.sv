// Types and helpers of the decimal converter
package alb_decimal_pkg;
  import alb_ptr_pkg::*;

  localparam int unsigned VALUE_W = 64;
  localparam int unsigned LANES = 2;
  localparam int unsigned BEAT_DIGITS = KEEP_W;
  localparam int unsigned CHUNK_W = 27;  // eight digits
  localparam int unsigned HALF_DIGITS = BEAT_DIGITS / 2;
  localparam int unsigned HALF_W = 14;  // four digits
  localparam int unsigned DIGIT_COUNT_W = 4;  // 0 to 8 within a beat
  localparam int unsigned FIELD_COUNT_W = 6;  // saturating counts over a field
  localparam int unsigned FRAC_W = 4;
  localparam int unsigned TOTAL_DIGITS_W = 7;
  localparam int unsigned MAX_SCALE = 9;
  localparam int unsigned ROOM_CODES = 2 ** FRAC_W;

  // Limits of the scaled result
  localparam int unsigned PRICE_MAX_DIGITS = NUM_MAX_DIGITS;
  localparam int unsigned EXACT_DIGITS = 19;  // below 2^64

  function automatic logic [BEAT_DIGITS:0] kept_hot(input logic [DIGIT_COUNT_W-1:0] kept);
    logic [BEAT_DIGITS:0] hot;
    for (int k = 0; k <= BEAT_DIGITS; k++) begin
      hot[k] = (kept == DIGIT_COUNT_W'(k));
    end
    return hot;
  endfunction

  // Field kinds, each with its own scale
  typedef enum logic [1:0] {
    KIND_PRICE    = 2'd0,
    KIND_QUANTITY = 2'd1,
    KIND_INTEGER  = 2'd2
  } kind_e;
  localparam int unsigned KINDS = 4;  // every code, the last one unused

  // Running value in carry-save form
  typedef struct packed {
    logic [VALUE_W-1:0] sum;
    logic [VALUE_W-1:0] carry;
  } csa_t;

  // What one lane piece of a beat holds, found without any field state
  typedef struct packed {
    logic [HALF_DIGITS:1][HALF_W-1:0] lower;  // value of digits 0 to k-1
    logic [HALF_DIGITS:1][HALF_W-1:0] upper;  // value of digits 4 to 3+k
    logic [DIGIT_COUNT_W-1:0] chars;
    logic [DIGIT_COUNT_W-1:0] digits;
    logic [DIGIT_COUNT_W-1:0] first_nonzero;  // digit index, 8 when none
    logic [BEAT_DIGITS-1:0] nonzero_from;  // a nonzero digit at index j or later
    // For a field with no point before this piece, per kind
    logic [KINDS-1:0][DIGIT_COUNT_W-1:0] fresh_kept;
    logic [KINDS-1:0][BEAT_DIGITS:0] fresh_kept_hot;
    logic [KINDS-1:0][FRAC_W-1:0] fresh_room;
    logic [KINDS-1:0] fresh_beyond;
    // For a field behind a point, per room left (every code of the room, so
    // the select has no value outside the table)
    logic [ROOM_CODES-1:0][DIGIT_COUNT_W-1:0] room_kept;
    logic [ROOM_CODES-1:0][BEAT_DIGITS:0] room_kept_hot;
    logic point;
    logic points_multi;
    logic minus_first;
    logic minus_rest;
    logic other;
  } piece_t;

  // An open field, carried from beat to beat and through the context RAM
  typedef struct packed {
    logic open;
    num_field_e field;
    csa_t value;
    logic [FIELD_COUNT_W-1:0] chars;
    logic [FIELD_COUNT_W-1:0] digits;  // significant digits kept
    logic [FRAC_W-1:0] room;  // fraction digits still to keep
    logic point;
    logic any_digit;
    logic neg;
    logic bad;
    logic off_scale;
  } lane_state_t;

  // A field whose SOH was in this beat
  typedef struct packed {
    logic valid;
    num_field_e field;
    csa_t value;
    logic [FIELD_COUNT_W-1:0] digits;
    logic [FRAC_W-1:0] room;
    logic [MAX_SCALE:0] shift_hot;
    logic neg;
    logic bad;
    logic off_scale;
  } field_end_t;

  // The same field scaled, still in carry-save form
  typedef struct packed {
    logic valid;
    num_field_e field;
    csa_t value;
    logic bad;
    logic off_scale;
  } field_scaled_t;

  // Converted field, ready for the record
  typedef struct packed {
    logic valid;
    num_field_e field;
    logic [VALUE_W-1:0] value;
    num_status_t status;
  } field_result_t;

  // Number record of a message without its session, as kept per session
  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic [SEQ_W-1:0] new_seq;
    logic signed [PRICE_W-1:0] price;
    logic [QTY_W-1:0] order_qty;
    logic signed [PRICE_W-1:0] last_px;
    logic [QTY_W-1:0] last_qty;
    logic [QTY_W-1:0] leaves_qty;
    num_status_t [NUM_FIELDS-1:0] status;
  } numbers_t;

  // Field kinds
  function automatic logic is_price(input num_field_e field);
    return (field == NUM_PRICE) || (field == NUM_LAST_PX);
  endfunction

  function automatic logic is_integer(input num_field_e field);
    return (field == NUM_SEQ) || (field == NUM_NEW_SEQ);
  endfunction

  function automatic kind_e field_kind(input num_field_e field);
    if (is_price(field)) begin
      return KIND_PRICE;
    end else if (is_integer(field)) begin
      return KIND_INTEGER;
    end
    return KIND_QUANTITY;
  endfunction

  function automatic logic [FRAC_W-1:0] kind_scale(input kind_e kind,
                                                   input logic [FRAC_W-1:0] price_scale);
    case (kind)
      KIND_PRICE:    return price_scale;
      KIND_QUANTITY: return FRAC_W'(QTY_SCALE);
      default:       return '0;
    endcase
  endfunction

  function automatic logic [FRAC_W-1:0] field_scale(input num_field_e field,
                                                    input logic [FRAC_W-1:0] price_scale);
    return kind_scale(field_kind(field), price_scale);
  endfunction

  // Three to two compressor, modulo 2^64
  function automatic csa_t csa3(input logic [VALUE_W-1:0] a, input logic [VALUE_W-1:0] b,
                                input logic [VALUE_W-1:0] c);
    csa_t result;
    result.sum   = a ^ b ^ c;
    result.carry = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  // A converted field replaces the earlier one of its kind in the record
  function automatic numbers_t apply_result(input numbers_t numbers, input field_result_t result);
    numbers_t updated;
    updated = numbers;
    if (result.valid) begin
      case (result.field)
        NUM_SEQ:        updated.seq = result.value[SEQ_W-1:0];
        NUM_NEW_SEQ:    updated.new_seq = result.value[SEQ_W-1:0];
        NUM_PRICE:      updated.price = result.value[PRICE_W-1:0];
        NUM_ORDER_QTY:  updated.order_qty = result.value[QTY_W-1:0];
        NUM_LAST_PX:    updated.last_px = result.value[PRICE_W-1:0];
        NUM_LAST_QTY:   updated.last_qty = result.value[QTY_W-1:0];
        NUM_LEAVES_QTY: updated.leaves_qty = result.value[QTY_W-1:0];
        default:        ;
      endcase
      if (int'(result.field) < NUM_FIELDS) begin
        updated.status[result.field] = result.status;
      end
    end
    return updated;
  endfunction

endpackage
