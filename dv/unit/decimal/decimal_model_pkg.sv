// Reference model of the numeric field conversion, one character at a time
package decimal_model_pkg;
  import alb_ptr_pkg::*;

  typedef struct packed {
    logic [63:0] value;
    logic bad;
    logic off_scale;
  } conversion_t;

  // Anything at or above every limit stays there, so 128 bits never wrap
  localparam logic [127:0] CEILING = 128'd100_000_000_000_000_000_000;

  function automatic string tag_of(input num_field_e field);
    case (field)
      NUM_SEQ:        return "34";
      NUM_NEW_SEQ:    return "36";
      NUM_PRICE:      return "44";
      NUM_ORDER_QTY:  return "38";
      NUM_LAST_PX:    return "31";
      NUM_LAST_QTY:   return "32";
      NUM_LEAVES_QTY: return "151";
      default:        return "0";
    endcase
  endfunction

  function automatic bit price_field(input num_field_e field);
    return (field == NUM_PRICE) || (field == NUM_LAST_PX);
  endfunction

  function automatic bit integer_field(input num_field_e field);
    return (field == NUM_SEQ) || (field == NUM_NEW_SEQ);
  endfunction

  function automatic logic [127:0] power_of_ten(input int unsigned power);
    logic [127:0] result;
    result = 1;
    for (int unsigned i = 0; i < power; i++) begin
      result = result * 10;
    end
    return result;
  endfunction

  function automatic conversion_t convert(input string text, input num_field_e field,
                                          input int unsigned price_scale);
    conversion_t result;
    int unsigned scale;
    logic [127:0] magnitude;
    logic [127:0] limit;
    int unsigned fraction;
    bit point;
    bit negative;
    bit any_digit;
    bit bad;
    bit off_scale;
    byte c;

    if (price_field(field)) begin
      scale = price_scale;
      limit = power_of_ten(18);
    end else if (integer_field(field)) begin
      scale = 0;
      limit = 128'd1 << 32;
    end else begin
      scale = 4;
      limit = 128'd1 << 48;
    end

    magnitude = 0;
    fraction = 0;
    point = 0;
    negative = 0;
    any_digit = 0;
    bad = (text.len() > 32);
    off_scale = 0;

    for (int i = 0; i < text.len(); i++) begin
      c = text[i];
      if (c == "-") begin
        if (i == 0 && price_field(field)) negative = 1;
        else bad = 1;
      end else if (c == ".") begin
        if (point || integer_field(field)) bad = 1;
        point = 1;
      end else if (c >= "0" && c <= "9") begin
        any_digit = 1;
        if (point && fraction >= scale) begin
          if (c != "0") off_scale = 1;
        end else begin
          magnitude = magnitude * 10 + 128'(c - "0");
          if (magnitude > CEILING) magnitude = CEILING;
          if (point) fraction++;
        end
      end else begin
        bad = 1;
      end
    end

    if (!any_digit) bad = 1;
    for (int unsigned i = fraction; i < scale; i++) begin
      magnitude = magnitude * 10;
      if (magnitude > CEILING) magnitude = CEILING;
    end
    if (magnitude >= limit) bad = 1;

    result.bad = bad;
    result.off_scale = off_scale && !bad;
    if (bad) begin
      result.value = '0;
    end else if (negative) begin
      result.value = 64'(-magnitude);
    end else begin
      result.value = magnitude[63:0];
    end
    return result;
  endfunction

  // The later field of a kind replaces the earlier one
  function automatic num_record_t record_put(input num_record_t record, input num_field_e field,
                                             input conversion_t conversion);
    num_record_t updated;
    updated = record;
    case (field)
      NUM_SEQ:        updated.seq = conversion.value[31:0];
      NUM_NEW_SEQ:    updated.new_seq = conversion.value[31:0];
      NUM_PRICE:      updated.price = conversion.value;
      NUM_ORDER_QTY:  updated.order_qty = conversion.value[47:0];
      NUM_LAST_PX:    updated.last_px = conversion.value;
      NUM_LAST_QTY:   updated.last_qty = conversion.value[47:0];
      NUM_LEAVES_QTY: updated.leaves_qty = conversion.value[47:0];
      default:        ;
    endcase
    updated.status[field].present = 1'b1;
    updated.status[field].bad = conversion.bad;
    updated.status[field].off_scale = conversion.off_scale;
    return updated;
  endfunction

endpackage
