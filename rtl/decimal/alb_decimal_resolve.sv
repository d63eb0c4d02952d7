// The one carry-propagate add of a field, the range checks that need the
// exact value, and the status for the record
module alb_decimal_resolve
  import alb_ptr_pkg::*;
  import alb_decimal_pkg::*;
(
    input  field_scaled_t i_scaled,
    output field_result_t o_result
);

  logic [VALUE_W-1:0] value;
  logic out_of_range;
  logic bad;

  assign value = i_scaled.value.sum + i_scaled.value.carry;

  // Quantities and integers have at most 19 digits here, so the value is exact
  always_comb begin
    if (is_price(i_scaled.field)) begin
      out_of_range = 1'b0;
    end else if (is_integer(i_scaled.field)) begin
      out_of_range = value[VALUE_W-1:SEQ_W] != '0;
    end else begin
      out_of_range = value[VALUE_W-1:QTY_W] != '0;
    end
  end

  assign bad = i_scaled.bad || out_of_range;

  always_comb begin
    o_result = '0;
    o_result.valid = i_scaled.valid;
    o_result.field = i_scaled.field;
    o_result.value = bad ? '0 : value;
    o_result.status.present = 1'b1;
    o_result.status.bad = bad;
    o_result.status.off_scale = i_scaled.off_scale && !bad;
  end

endmodule
