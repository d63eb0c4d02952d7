// Carry-save (value x 10^power + addend) in one tree. For every power the
// constant is written in canonical signed digits, at most nine nonzero ones
// up to 10^9, and each term takes its shifted operand for the power given.
// A negative term enters as its complement, and a per-power constant puts
// back the missing ones.
module alb_decimal_pow10
  import alb_decimal_pkg::*;
#(
    parameter int unsigned MAX_POWER = 9
) (
    input  csa_t               i_value,
    input  logic [MAX_POWER:0] i_power,   // one-hot
    input  logic [VALUE_W-1:0] i_addend,
    output csa_t               o_value
);

  localparam int unsigned CSD_SPAN = 40;

  // Signed digit of 10^power: position and sign of its index-th nonzero digit
  function automatic int csd_digit(input int unsigned power, input int unsigned index,
                                   input bit want_sign);
    longint x;
    int unsigned found;
    int digit;
    x = 1;
    for (int unsigned p = 0; p < power; p++) begin
      x = x * 10;
    end
    found = 0;
    for (int position = 0; position < CSD_SPAN; position++) begin
      if (x[0]) begin
        digit = 2 - int'(x[1:0]);
        x = x - longint'(digit);
        if (found == index) begin
          return want_sign ? digit : position;
        end
        found++;
      end
      x = x >>> 1;
    end
    return want_sign ? 0 : -1;
  endfunction

  function automatic int unsigned digit_count(input int unsigned power);
    int unsigned count;
    count = 0;
    while (csd_digit(
        power, count, 1'b1
    ) != 0) begin
      count++;
    end
    return count;
  endfunction

  function automatic int unsigned max_digit_count();
    int unsigned most;
    most = 0;
    for (int unsigned p = 0; p <= MAX_POWER; p++) begin
      if (digit_count(p) > most) begin
        most = digit_count(p);
      end
    end
    return most;
  endfunction

  // Two complemented words (sum and carry) per negative digit
  function automatic logic [VALUE_W-1:0] correction(input int unsigned power);
    logic [VALUE_W-1:0] ones;
    ones = '0;
    for (int unsigned j = 0; j < digit_count(power); j++) begin
      if (csd_digit(power, j, 1'b1) < 0) begin
        ones = ones + VALUE_W'(2);
      end
    end
    return ones;
  endfunction

  localparam int unsigned DIGITS = max_digit_count();
  localparam int unsigned TERMS = 2 * DIGITS + 2;

  logic [TERMS-1:0][VALUE_W-1:0] term;

  // Shifted operands
  for (genvar j = 0; j < DIGITS; j++) begin : g_digit
    always_comb begin
      term[2*j]   = '0;
      term[2*j+1] = '0;
      for (int unsigned p = 0; p <= MAX_POWER; p++) begin
        if (csd_digit(p, j, 1'b1) > 0) begin
          term[2*j] |= {VALUE_W{i_power[p]}} & (i_value.sum << csd_digit(p, j, 1'b0));
          term[2*j+1] |= {VALUE_W{i_power[p]}} & (i_value.carry << csd_digit(p, j, 1'b0));
        end else if (csd_digit(p, j, 1'b1) < 0) begin
          term[2*j] |= {VALUE_W{i_power[p]}} & ~(i_value.sum << csd_digit(p, j, 1'b0));
          term[2*j+1] |= {VALUE_W{i_power[p]}} & ~(i_value.carry << csd_digit(p, j, 1'b0));
        end
      end
    end
  end

  // Correction and addend
  always_comb begin
    term[TERMS-2] = '0;
    for (int unsigned p = 0; p <= MAX_POWER; p++) begin
      term[TERMS-2] |= {VALUE_W{i_power[p]}} & correction(p);
    end
  end

  assign term[TERMS-1] = i_addend;

  alb_decimal_csa_tree #(
      .TERMS(TERMS)
  ) u_tree (
      .i_terms(term),
      .o_value(o_value)
  );

endmodule
