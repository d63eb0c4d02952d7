// Proof harness: the reciprocal tick check at small width equals a true remainder
module mod_check_formal #(
    parameter int unsigned WIDTH  = 12,
    parameter int unsigned LIMB_W = 4
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_valid,
    input logic [WIDTH-1:0] i_value,
    input logic [WIDTH-1:0] i_divisor,
    input logic [WIDTH-1:0] i_recip
);

  localparam int unsigned LATENCY = 8;
  localparam int unsigned WIDE_W = 2 * WIDTH;
  localparam logic [WIDE_W-1:0] DIVIDEND = WIDE_W'(1) << (WIDTH - 1);

  logic o_valid;
  logic o_multiple;

  alb_mod_check #(
      .WIDTH (WIDTH),
      .LIMB_W(LIMB_W)
  ) u_mod_check (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (i_valid),
      .i_value   (i_value),
      .i_divisor (i_divisor),
      .i_recip   (i_recip),
      .o_valid   (o_valid),
      .o_multiple(o_multiple)
  );

  // First cycle
  logic started = 1'b0;

  always_ff @(posedge i_clk) begin
    started <= 1'b1;
  end

  // Inputs of a valid request
  // The reciprocal is pinned by R x d <= 2^(WIDTH-1) < (R + 1) x d, which is
  // floor(2^(WIDTH-1) / d) without a divide.
  logic [WIDE_W-1:0] recip_below;
  logic [WIDE_W-1:0] recip_above;

  assign recip_below = WIDE_W'(i_recip) * WIDE_W'(i_divisor);
  assign recip_above = (WIDE_W'(i_recip) + 1'b1) * WIDE_W'(i_divisor);

  m_reset_first :
  assume property (@(posedge i_clk) started || !i_rst_n);
  m_value_range :
  assume property (@(posedge i_clk) !i_valid || !i_value[WIDTH-1]);
  m_recip :
  assume property (@(posedge i_clk) !i_valid || ((i_divisor == '0) ? (i_recip == '0)
                   : (recip_below <= DIVIDEND && recip_above > DIVIDEND)));

  // Reference pipeline
  logic [LATENCY-1:0] valid_r;
  logic [LATENCY-1:0][WIDTH-1:0] value_r;
  logic [LATENCY-1:0][WIDTH-1:0] divisor_r;
  logic expected;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
    end
    value_r   <= {value_r[LATENCY-2:0], i_value};
    divisor_r <= {divisor_r[LATENCY-2:0], i_divisor};
  end

  assign expected = (divisor_r[LATENCY-1] == '0)
      || (value_r[LATENCY-1] % divisor_r[LATENCY-1] == '0);

  // Latency and result
  a_latency :
  assert property (@(posedge i_clk) !started || o_valid == valid_r[LATENCY-1]);
  a_true_remainder :
  assert property (@(posedge i_clk) !started || !o_valid || o_multiple == expected);

endmodule
