// Wallace tree of three-to-two compressors, from any number of terms down to
// a sum and a carry word, modulo 2^64
module alb_decimal_csa_tree
  import alb_decimal_pkg::*;
#(
    parameter int unsigned TERMS = 3
) (
    input  logic [TERMS-1:0][VALUE_W-1:0] i_terms,
    output csa_t                          o_value
);

  // Every level turns each full group of three words into two
  function automatic int unsigned words_at(input int unsigned level);
    int unsigned words;
    words = TERMS;
    for (int unsigned l = 0; l < level; l++) begin
      words = 2 * (words / 3) + (words % 3);
    end
    return words;
  endfunction

  function automatic int unsigned level_count();
    int unsigned levels;
    levels = 0;
    while (words_at(
        levels
    ) > 2) begin
      levels++;
    end
    return levels;
  endfunction

  localparam int unsigned LEVELS = level_count();

  logic [LEVELS:0][TERMS-1:0][VALUE_W-1:0] word;

  assign word[0] = i_terms;

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned WORDS = words_at(level);
    localparam int unsigned GROUPS = WORDS / 3;
    localparam int unsigned REST = WORDS % 3;

    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      csa_t compressed;
      assign compressed = csa3(word[level][3*g], word[level][3*g+1], word[level][3*g+2]);
      assign word[level+1][2*g] = compressed.sum;
      assign word[level+1][2*g+1] = compressed.carry;
    end

    for (genvar r = 0; r < REST; r++) begin : g_rest
      assign word[level+1][2*GROUPS+r] = word[level][3*GROUPS+r];
    end

    for (genvar u = 2 * GROUPS + REST; u < TERMS; u++) begin : g_unused
      assign word[level+1][u] = '0;
    end
  end

  assign o_value.sum   = word[LEVELS][0];
  assign o_value.carry = (words_at(LEVELS) > 1) ? word[LEVELS][1] : '0;

endmodule
