// Scale alignment of a finished field, still in carry-save form. A negative
// price goes in as ~sum + ~carry + 2, with the 2 scaled alongside as a
// constant, so one add later gives the signed value.
// Overflow of a price is found from its digit count alone, because the scaled
// value has digits + shift significant digits and 19 of them reach 10^18.
module alb_decimal_finish
  import alb_ptr_pkg::*;
  import alb_decimal_pkg::*;
#(
    parameter int unsigned PRICE_SCALE = 9
) (
    input  field_end_t    i_end,
    output field_scaled_t o_scaled
);

  localparam int unsigned MAX_POWER = (PRICE_SCALE > QTY_SCALE) ? PRICE_SCALE : QTY_SCALE;

  logic [TOTAL_DIGITS_W-1:0] total_digits;
  logic too_long;
  csa_t operand;
  logic [VALUE_W-1:0] negation;

  assign total_digits = TOTAL_DIGITS_W'(i_end.digits) + TOTAL_DIGITS_W'(i_end.room);

  // Beyond 19 digits the carry-save value has wrapped, so only the count is known
  always_comb begin
    if (i_end.digits == '0) begin
      too_long = 1'b0;
    end else if (is_price(i_end.field)) begin
      too_long = total_digits > TOTAL_DIGITS_W'(PRICE_MAX_DIGITS);
    end else begin
      too_long = total_digits > TOTAL_DIGITS_W'(EXACT_DIGITS);
    end
  end

  // Negation
  always_comb begin
    operand  = i_end.value;
    negation = '0;
    if (i_end.neg) begin
      operand.sum   = ~i_end.value.sum;
      operand.carry = ~i_end.value.carry;
      for (int p = 0; p <= MAX_POWER; p++) begin
        negation |= {VALUE_W{i_end.shift_hot[p]}} & (VALUE_W'(2) * VALUE_W'(10 ** p));
      end
    end
  end

  alb_decimal_pow10 #(
      .MAX_POWER(MAX_POWER)
  ) u_scale (
      .i_value (operand),
      .i_power (i_end.shift_hot[MAX_POWER:0]),
      .i_addend(negation),
      .o_value (o_scaled.value)
  );

  assign o_scaled.valid = i_end.valid;
  assign o_scaled.field = i_end.field;
  assign o_scaled.bad = i_end.bad || too_long;
  assign o_scaled.off_scale = i_end.off_scale;

endmodule
