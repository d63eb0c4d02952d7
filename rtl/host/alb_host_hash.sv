// H3 hashes of one key in both ways of the chosen table, for the hash probe
module alb_host_hash
  import alb_ptr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_valid,
    input logic [1:0] i_table,
    input logic [KEY_W-1:0] i_key,

    output logic o_valid,
    output logic o_refused,
    output logic [1:0][HASH_W-1:0] o_hash
);

  localparam int unsigned TABLES = 3;

  typedef logic [KEY_W-1:0][HASH_W-1:0] matrix_t;

  // Row i is the low half of the (i+1)th xorshift32 state from the seed, as
  // in h3_hash, built in one pass
  function automatic matrix_t matrix_of(input hash_table_e table_id, input logic way);
    logic [31:0] state;
    state = h3_seed(table_id, way);
    for (int i = 0; i < KEY_W; i++) begin
      state = state ^ (state << 13);
      state = state ^ (state >> 17);
      state = state ^ (state << 5);
      matrix_of[i] = state[HASH_W-1:0];
    end
  endfunction

  localparam matrix_t [TABLES-1:0][1:0] MATRIX = '{
      '{matrix_of(HT_ACCOUNT, 1'b1), matrix_of(HT_ACCOUNT, 1'b0)},
      '{matrix_of(HT_SYMBOL, 1'b1), matrix_of(HT_SYMBOL, 1'b0)},
      '{matrix_of(HT_ORDER, 1'b1), matrix_of(HT_ORDER, 1'b0)}
  };

  logic valid_r;
  logic [1:0] table_r;
  logic [KEY_W-1:0] key_r;
  logic [TABLES-1:0][1:0][HASH_W-1:0] hash_all;
  logic out_valid_r;
  logic refused_r;
  logic [1:0][HASH_W-1:0] hash_r;

  // Key register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      table_r <= i_table;
      key_r   <= i_key;
    end
  end

  // XOR of the rows of set key bits
  always_comb begin
    hash_all = '0;
    for (int t = 0; t < TABLES; t++) begin
      for (int way = 0; way < 2; way++) begin
        for (int i = 0; i < KEY_W; i++) begin
          if (key_r[i]) hash_all[t][way] = hash_all[t][way] ^ MATRIX[t][way][i];
        end
      end
    end
  end

  // Result register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      refused_r <= 1'b0;
      hash_r <= '0;
    end else begin
      out_valid_r <= valid_r;
      if (valid_r) begin
        refused_r <= (table_r >= 2'(TABLES));
        hash_r <= (table_r >= 2'(TABLES)) ? '0 : hash_all[table_r];
      end
    end
  end

  assign o_valid   = out_valid_r;
  assign o_refused = refused_r;
  assign o_hash    = hash_r;

endmodule
