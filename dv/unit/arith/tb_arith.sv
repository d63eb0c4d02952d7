// Risk arithmetic modules against wide-integer reference models
// Scoreboards use blocking temporaries and share the pass count
/* verilator lint_off BLKSEQ */
/* verilator lint_off MULTIDRIVENPROC */

module tb_arith;
  import alb_ptr_pkg::*;

  localparam int unsigned RANDOM_VECTORS = 100_000;
  localparam int unsigned DIVIDERS = 16;
  localparam int unsigned RANDOM_DIVISIONS = 100_000;
  localparam int unsigned MUL_LATENCY = 4;
  localparam int unsigned MOD_LATENCY = 8;
  localparam int unsigned COLLAR_LATENCY = 4;
  localparam int unsigned REFILL_LATENCY = 2;
  localparam int unsigned DIVIDE_LATENCY = 129;
  localparam int unsigned RESET_ROUNDS = 8;
  localparam longint unsigned CYCLE_LIMIT = 2_000_000;

  localparam logic [63:0] PRICE_MAX = 64'h7FFF_FFFF_FFFF_FFFF;
  localparam logic [63:0] PRICE_MIN = 64'h8000_0000_0000_0000;
  localparam logic [47:0] QTY_MAX = 48'hFFFF_FFFF_FFFF;
  localparam logic [15:0] MULT_MAX = 16'hFFFF;

  // Clock, reset and cycle count
  logic clk;
  logic rst_n;
  longint unsigned cycle;
  int unsigned passed;
  int unsigned failed;

  // Outputs are checked from the first reset edge on
  logic reset_seen;

  initial begin
    clk        = 1'b0;
    cycle      = 0;
    passed     = 0;
    failed     = 0;
    reset_seen = 1'b0;
  end
  always #1.28ns clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Watchdog: a run that stops making progress fails instead of hanging
  always @(posedge clk) begin
    if (cycle == CYCLE_LIMIT) begin
      fail($sformatf("watchdog: no end after %0d cycles", CYCLE_LIMIT));
      $display("%0d passed, %0d failed", passed, failed);
      $finish;
    end
  end

  function automatic void fail(input string what);
    failed++;
    $error("%s", what);
  endfunction

  // Reference models
  function automatic logic [127:0] model_notional(input logic [63:0] price, input logic [47:0] qty,
                                                  input logic [15:0] mult);
    logic [191:0] wide;
    wide = 192'(price) * 192'(qty) * 192'(mult);
    if (wide[191:128] != '0) fail("model: notional exceeds 128 bits");
    return wide[127:0];
  endfunction

  function automatic logic [63:0] model_recip(input logic [63:0] divisor);
    logic [127:0] dividend;
    dividend = 128'(1) << 63;
    if (divisor == '0) return '0;
    return 64'(dividend / 128'(divisor));
  endfunction

  function automatic logic model_multiple(input logic [63:0] value, input logic [63:0] divisor);
    if (divisor == '0) return 1'b1;
    return (value % divisor) == '0;
  endfunction

  function automatic logic model_within(input logic [63:0] price, input logic [63:0] ref_price,
                                        input logic [15:0] band);
    logic signed [71:0] distance;
    logic signed [71:0] ref_wide;
    logic [127:0] moved;
    logic [127:0] allowed;
    if (band == '0) return 1'b1;
    distance = 72'($signed(price)) - 72'($signed(ref_price));
    if (distance < 0) distance = -distance;
    ref_wide = 72'($signed(ref_price));
    if (ref_wide < 0) ref_wide = -ref_wide;
    moved   = 128'(distance) * 128'd10000;
    allowed = 128'(ref_wide) * 128'(band);
    return moved <= allowed;
  endfunction

  function automatic logic [31:0] model_refill(input logic [31:0] tokens, input logic [47:0] last,
                                               input logic [47:0] now, input logic [15:0] rate,
                                               input logic [15:0] depth);
    logic [47:0] elapsed;
    logic [95:0] total;
    logic [95:0] cap;
    elapsed = now - last;
    total = 96'(tokens) + 96'(elapsed) * 96'(rate);
    cap = 96'(depth) << 16;
    return (total > cap) ? 32'(cap) : 32'(total);
  endfunction

  // Random values with every bit length equally likely
  function automatic logic [63:0] rand64();
    return {$urandom(), $urandom()};
  endfunction

  function automatic logic [63:0] rand_bits(input int unsigned width);
    int unsigned length;
    length = $urandom_range(width, 0);
    if (length == 0) return '0;
    return rand64() & (64'hFFFF_FFFF_FFFF_FFFF >> (64 - length));
  endfunction

  //--------------------------------------------------------------------------
  // Notional multiplier
  logic mul_valid;
  logic [63:0] mul_price;
  logic [47:0] mul_qty;
  logic [15:0] mul_mult;
  logic mul_out_valid;
  logic [127:0] mul_product;

  alb_notional_mul u_notional_mul (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_valid    (mul_valid),
      .i_price_abs(mul_price),
      .i_qty      (mul_qty),
      .i_mult     (mul_mult),
      .o_valid    (mul_out_valid),
      .o_product  (mul_product)
  );

  typedef struct {
    longint unsigned cycle;
    logic [127:0] product;
  } mul_expect_t;

  mul_expect_t mul_queue[$];
  int unsigned mul_checked;

  always @(posedge clk) begin
    if (reset_seen && (mul_out_valid === 1'b1 || mul_out_valid === 1'bx)) begin
      if (mul_queue.size() == 0) begin
        fail($sformatf("notional: unexpected output at cycle %0d", cycle));
      end else begin
        mul_expect_t expect_item;
        expect_item = mul_queue.pop_front();
        mul_checked++;
        if (cycle - expect_item.cycle != longint'(MUL_LATENCY)) begin
          fail($sformatf("notional: latency %0d", cycle - expect_item.cycle));
        end else if (mul_product !== expect_item.product) begin
          fail($sformatf("notional: got %h expected %h", mul_product, expect_item.product));
        end else begin
          passed++;
        end
      end
    end
    if (!rst_n) begin
      mul_queue.delete();
    end else if (mul_valid) begin
      mul_queue.push_back('{cycle: cycle, product: model_notional(mul_price, mul_qty, mul_mult)});
    end
  end

  task automatic mul_send(input logic [63:0] price, input logic [47:0] qty,
                          input logic [15:0] mult);
    @(negedge clk);
    mul_valid = 1'b1;
    mul_price = price;
    mul_qty   = qty;
    mul_mult  = mult;
  endtask

  task automatic mul_idle(input int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      mul_valid = 1'b0;
      mul_price = rand64();
      mul_qty   = 48'(rand64());
      mul_mult  = 16'($urandom());
    end
  endtask

  task automatic mul_random();
    logic [63:0] price;
    logic [47:0] qty;
    logic [15:0] mult;
    case ($urandom_range(
        3, 0
    ))
      0: begin
        price = rand64();
        qty   = 48'(rand64());
        mult  = 16'($urandom());
      end
      1: begin
        price = rand_bits(64);
        qty   = 48'(rand_bits(48));
        mult  = 16'(rand_bits(16));
      end
      2: begin
        price = PRICE_MAX - 64'(rand_bits(8));
        qty   = QTY_MAX - 48'(rand_bits(8));
        mult  = MULT_MAX - 16'(rand_bits(4));
      end
      default: begin
        price = {1'b0, 63'(rand64())};
        qty   = 48'(rand64());
        mult  = MULT_MAX;
      end
    endcase
    mul_send(price, qty, mult);
  endtask

  task automatic mul_directed();
    logic [63:0] prices[$];
    logic [47:0] qtys  [$];
    logic [15:0] mults [$];
    prices = '{
        64'd0,
        64'd1,
        64'd2,
        64'hFFFF,
        64'h1_0000,
        PRICE_MAX,
        PRICE_MIN,
        64'hFFFF_FFFF_FFFF_FFFF,
        64'd6_012_250_000_000,
        64'h5555_5555_5555_5555
    };
    qtys = '{48'd0, 48'd1, 48'hFFFF, 48'h1_0000, QTY_MAX, 48'd400_000, 48'hAAAA_AAAA_AAAA};
    mults = '{16'd0, 16'd1, 16'd50, 16'h8000, MULT_MAX};
    foreach (prices[i]) begin
      foreach (qtys[j]) begin
        foreach (mults[k]) begin
          mul_send(prices[i], qtys[j], mults[k]);
        end
      end
    end
  endtask

  //--------------------------------------------------------------------------
  // Tick and lot check
  logic mod_valid;
  logic [63:0] mod_value;
  logic [63:0] mod_divisor;
  logic [63:0] mod_recip;
  logic mod_out_valid;
  logic mod_multiple;

  alb_mod_check u_mod_check (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_valid   (mod_valid),
      .i_value   (mod_value),
      .i_divisor (mod_divisor),
      .i_recip   (mod_recip),
      .o_valid   (mod_out_valid),
      .o_multiple(mod_multiple)
  );

  typedef struct {
    longint unsigned cycle;
    logic multiple;
    logic [63:0] value;
    logic [63:0] divisor;
  } mod_expect_t;

  mod_expect_t mod_queue[$];
  int unsigned mod_checked;
  int unsigned mod_multiples;

  always @(posedge clk) begin
    if (reset_seen && (mod_out_valid === 1'b1 || mod_out_valid === 1'bx)) begin
      if (mod_queue.size() == 0) begin
        fail($sformatf("tick: unexpected output at cycle %0d", cycle));
      end else begin
        mod_expect_t expect_item;
        expect_item = mod_queue.pop_front();
        mod_checked++;
        if (cycle - expect_item.cycle != longint'(MOD_LATENCY)) begin
          fail($sformatf("tick: latency %0d", cycle - expect_item.cycle));
        end else if (mod_multiple !== expect_item.multiple) begin
          fail($sformatf(
               "tick: %0d mod %0d got multiple %b",
               expect_item.value,
               expect_item.divisor,
               mod_multiple
               ));
        end else begin
          passed++;
          if (expect_item.multiple) mod_multiples++;
        end
      end
    end
    if (!rst_n) begin
      mod_queue.delete();
    end else if (mod_valid) begin
      mod_queue.push_back('{cycle: cycle, multiple: model_multiple(mod_value, mod_divisor),
                          value: mod_value, divisor: mod_divisor});
    end
  end

  // Values of 2^63 and more are outside the contract and are not sent
  task automatic mod_send(input logic [63:0] value, input logic [63:0] divisor);
    if (value > PRICE_MAX) return;
    @(negedge clk);
    mod_valid   = 1'b1;
    mod_value   = value;
    mod_divisor = divisor;
    mod_recip   = model_recip(divisor);
  endtask

  task automatic mod_idle(input int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      mod_valid   = 1'b0;
      mod_value   = rand64();
      mod_divisor = rand64();
      mod_recip   = rand64();
    end
  endtask

  // A multiple of divisor below 2^63, or value when none but 0 fits
  function automatic logic [63:0] multiple_of(input logic [63:0] divisor, input logic [63:0] count);
    logic [127:0] product;
    product = 128'(divisor) * 128'(count);
    if (product > 128'(PRICE_MAX)) return '0;
    return 64'(product);
  endfunction

  task automatic mod_random();
    logic [63:0] divisor;
    logic [63:0] value;
    logic [63:0] count;
    divisor = ($urandom_range(7, 0) == 0) ? rand64() : 64'(rand_bits(63));
    count   = (divisor == '0) ? '0 : rand_bits(64) % (PRICE_MAX / divisor + 64'd1);
    case ($urandom_range(
        4, 0
    ))
      0: value = {1'b0, 63'(rand64())};
      1: value = 64'(rand_bits(63));
      2: value = multiple_of(divisor, count);
      3: value = multiple_of(divisor, count) + 64'd1;
      default: value = multiple_of(divisor, count) - 64'd1;
    endcase
    if (value > PRICE_MAX) value = PRICE_MAX;
    mod_send(value, divisor);
  endtask

  task automatic mod_directed();
    logic [63:0] divisors[$];
    logic [63:0] values  [$];
    divisors = '{
        64'd1,
        64'd2,
        64'd3,
        64'd7,
        64'd10,
        64'd25,
        64'd250_000_000,
        64'd10_000,
        64'hFFFF,
        64'h1_0000,
        64'h1_0001,
        PRICE_MAX,
        PRICE_MAX - 1,
        64'h4000_0000_0000_0000,
        64'h4000_0000_0000_0001,
        64'h3FFF_FFFF_FFFF_FFFF,
        64'h5555_5555_5555_5555
    };
    // Tick 1, tick 0 and a value at each limit
    values = '{
        64'd0,
        64'd1,
        64'd2,
        PRICE_MAX,
        PRICE_MAX - 1,
        64'd6_012_250_000_000,
        64'd6_012_300_000_000
    };
    foreach (values[i]) begin
      mod_send(values[i], 64'd1);
      mod_send(values[i], 64'd0);
    end
    foreach (divisors[i]) begin
      logic [63:0] top;
      // Tick equal to the value, one either side, and the largest multiples
      mod_send(divisors[i], divisors[i]);
      mod_send(divisors[i] - 1, divisors[i]);
      mod_send(divisors[i] + 1, divisors[i]);
      mod_send(64'd0, divisors[i]);
      top = multiple_of(divisors[i], PRICE_MAX / divisors[i]);
      mod_send(top, divisors[i]);
      mod_send(top - 1, divisors[i]);
      if (top < PRICE_MAX) mod_send(top + 1, divisors[i]);
      mod_send(PRICE_MAX, divisors[i]);
      for (int k = 2; k < 6; k++) begin
        logic [63:0] middle;
        middle = multiple_of(divisors[i], 64'(k));
        if (middle != '0) begin
          mod_send(middle, divisors[i]);
          mod_send(middle - 1, divisors[i]);
          mod_send(middle + 1, divisors[i]);
        end
      end
    end
    // Divisors at and above 2^63
    mod_send(64'd0, PRICE_MIN);
    mod_send(PRICE_MAX, PRICE_MIN);
    mod_send(PRICE_MAX, 64'hFFFF_FFFF_FFFF_FFFF);
    mod_send(64'd12345, PRICE_MIN + 64'd1);
  endtask

  //--------------------------------------------------------------------------
  // Price collar
  logic collar_valid;
  logic [63:0] collar_price;
  logic [63:0] collar_ref;
  logic [15:0] collar_band;
  logic collar_out_valid;
  logic collar_within;

  alb_collar_check u_collar_check (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_valid (collar_valid),
      .i_price (collar_price),
      .i_ref   (collar_ref),
      .i_band  (collar_band),
      .o_valid (collar_out_valid),
      .o_within(collar_within)
  );

  typedef struct {
    longint unsigned cycle;
    logic in_band;
    logic [63:0] price;
    logic [63:0] ref_price;
    logic [15:0] band;
  } collar_expect_t;

  collar_expect_t collar_queue[$];
  int unsigned collar_checked;
  int unsigned collar_inside;

  always @(posedge clk) begin
    if (reset_seen && (collar_out_valid === 1'b1 || collar_out_valid === 1'bx)) begin
      if (collar_queue.size() == 0) begin
        fail($sformatf("collar: unexpected output at cycle %0d", cycle));
      end else begin
        collar_expect_t expect_item;
        expect_item = collar_queue.pop_front();
        collar_checked++;
        if (cycle - expect_item.cycle != longint'(COLLAR_LATENCY)) begin
          fail($sformatf("collar: latency %0d", cycle - expect_item.cycle));
        end else if (collar_within !== expect_item.in_band) begin
          fail($sformatf(
               "collar: price %0d ref %0d band %0d got within %b",
               $signed(
                   expect_item.price
               ),
               $signed(
                   expect_item.ref_price
               ),
               expect_item.band,
               collar_within
               ));
        end else begin
          passed++;
          if (expect_item.in_band) collar_inside++;
        end
      end
    end
    if (!rst_n) begin
      collar_queue.delete();
    end else if (collar_valid) begin
      collar_queue.push_back('{cycle: cycle,
                             in_band: model_within(collar_price, collar_ref, collar_band),
                             price: collar_price, ref_price: collar_ref, band: collar_band});
    end
  end

  task automatic collar_send(input logic [63:0] price, input logic [63:0] ref_price,
                             input logic [15:0] band);
    @(negedge clk);
    collar_valid = 1'b1;
    collar_price = price;
    collar_ref   = ref_price;
    collar_band  = band;
  endtask

  task automatic collar_idle(input int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      collar_valid = 1'b0;
      collar_price = rand64();
      collar_ref   = rand64();
      collar_band  = 16'($urandom());
    end
  endtask

  // Sends ref + offset when it fits in a signed 64-bit price
  task automatic collar_offset(input logic [63:0] ref_price, input logic signed [71:0] offset,
                               input logic [15:0] band);
    logic signed [71:0] price;
    price = 72'($signed(ref_price)) + offset;
    if (price <= 72'($signed(PRICE_MAX)) && price >= 72'($signed(PRICE_MIN))) begin
      collar_send(64'(price), ref_price, band);
    end
  endtask

  // The largest distance inside the band, and the prices at it and one unit
  // either side, above and below ref
  task automatic collar_edges(input logic [63:0] ref_price, input logic [15:0] band);
    logic signed [71:0] ref_wide;
    logic [127:0] limit;
    logic signed [71:0] edge_distance;
    ref_wide = 72'($signed(ref_price));
    if (ref_wide < 0) ref_wide = -ref_wide;
    limit = (128'(ref_wide) * 128'(band)) / 128'd10000;
    edge_distance = 72'(limit);
    for (int delta = -1; delta <= 1; delta++) begin
      collar_offset(ref_price, edge_distance + 72'(delta), band);
      collar_offset(ref_price, -(edge_distance + 72'(delta)), band);
    end
  endtask

  task automatic collar_random();
    logic [63:0] ref_price;
    logic [15:0] band;
    band = ($urandom_range(15, 0) == 0) ? 16'd0 : 16'(rand_bits(16));
    case ($urandom_range(
        3, 0
    ))
      0: begin
        ref_price = rand64();
        collar_send(rand64(), ref_price, band);
      end
      1: begin
        ref_price = rand_bits(64);
        if ($urandom_range(1, 0) != 0) ref_price = -ref_price;
        collar_edges(ref_price, band);
      end
      2: begin
        ref_price = rand_bits(64);
        if ($urandom_range(1, 0) != 0) ref_price = -ref_price;
        collar_offset(ref_price, 72'($signed(rand_bits(64))), band);
      end
      default: begin
        ref_price = ($urandom_range(1, 0) != 0) ? PRICE_MAX - rand_bits(4) :
            PRICE_MIN + rand_bits(4);
        collar_send(($urandom_range(1, 0) != 0) ? PRICE_MAX - rand_bits(4) : PRICE_MIN + rand_bits(4
                    ), ref_price, band);
      end
    endcase
  endtask

  task automatic collar_directed();
    logic [63:0] refs [$];
    logic [15:0] bands[$];
    // 6010.00 at PRICE_SCALE 9 with a 150 basis point collar
    collar_send(64'd6_012_250_000_000, 64'd6_010_000_000_000, 16'd150);
    collar_send(64'd6_100_150_000_000, 64'd6_010_000_000_000, 16'd150);
    collar_send(64'd6_100_150_000_001, 64'd6_010_000_000_000, 16'd150);
    collar_send(64'd5_919_850_000_000, 64'd6_010_000_000_000, 16'd150);
    collar_send(64'd5_919_849_999_999, 64'd6_010_000_000_000, 16'd150);
    // Exactly on the band when 10,000 divides band x |ref|
    refs = '{
        64'd10_000,
        -64'd10_000,
        64'd6_010_000_000_000,
        -64'd6_010_000_000_000,
        64'd1,
        -64'd1,
        64'd9_999,
        64'd123_456_789,
        -64'd987_654_321,
        PRICE_MAX,
        PRICE_MIN,
        PRICE_MIN + 64'd1,
        64'd0
    };
    bands = '{16'd1, 16'd150, 16'd9_999, 16'd10_000, 16'd10_001, 16'd20_000, 16'hFFFF};
    foreach (refs[i]) begin
      foreach (bands[j]) begin
        collar_edges(refs[i], bands[j]);
      end
    end
    // Band 0, ref 0 and the widest distances
    collar_send(PRICE_MAX, PRICE_MIN, 16'd0);
    collar_send(PRICE_MAX, PRICE_MIN, 16'hFFFF);
    collar_send(PRICE_MIN, PRICE_MAX, 16'hFFFF);
    collar_send(PRICE_MIN, PRICE_MIN, 16'd1);
    collar_send(64'd0, 64'd0, 16'd0);
    collar_send(64'd0, 64'd0, 16'd1);
    collar_send(64'd1, 64'd0, 16'hFFFF);
    collar_send(-64'd1, 64'd0, 16'hFFFF);
    collar_send(PRICE_MAX, 64'd0, 16'd0);
  endtask

  //--------------------------------------------------------------------------
  // Token refill
  logic refill_valid;
  logic [31:0] refill_tokens;
  logic [47:0] refill_last;
  logic [47:0] refill_now;
  logic [15:0] refill_rate;
  logic [15:0] refill_depth;
  logic refill_out_valid;
  logic [31:0] refill_result;

  alb_token_refill u_token_refill (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_valid (refill_valid),
      .i_tokens(refill_tokens),
      .i_last  (refill_last),
      .i_now   (refill_now),
      .i_rate  (refill_rate),
      .i_depth (refill_depth),
      .o_valid (refill_out_valid),
      .o_tokens(refill_result)
  );

  typedef struct {
    longint unsigned cycle;
    logic [31:0] tokens;
  } refill_expect_t;

  refill_expect_t refill_queue[$];
  int unsigned refill_checked;
  int unsigned refill_capped;

  always @(posedge clk) begin
    if (reset_seen && (refill_out_valid === 1'b1 || refill_out_valid === 1'bx)) begin
      if (refill_queue.size() == 0) begin
        fail($sformatf("refill: unexpected output at cycle %0d", cycle));
      end else begin
        refill_expect_t expect_item;
        expect_item = refill_queue.pop_front();
        refill_checked++;
        if (cycle - expect_item.cycle != longint'(REFILL_LATENCY)) begin
          fail($sformatf("refill: latency %0d", cycle - expect_item.cycle));
        end else if (refill_result !== expect_item.tokens) begin
          fail($sformatf("refill: got %h expected %h", refill_result, expect_item.tokens));
        end else begin
          passed++;
        end
      end
    end
    if (!rst_n) begin
      refill_queue.delete();
    end else if (refill_valid) begin
      logic [31:0] expected;
      expected = model_refill(refill_tokens, refill_last, refill_now, refill_rate, refill_depth);
      if (expected == {refill_depth, 16'd0}) refill_capped++;
      refill_queue.push_back('{cycle: cycle, tokens: expected});
    end
  end

  task automatic refill_send(input logic [31:0] tokens, input logic [47:0] last,
                             input logic [47:0] now, input logic [15:0] rate,
                             input logic [15:0] depth);
    @(negedge clk);
    refill_valid  = 1'b1;
    refill_tokens = tokens;
    refill_last   = last;
    refill_now    = now;
    refill_rate   = rate;
    refill_depth  = depth;
  endtask

  task automatic refill_idle(input int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      refill_valid  = 1'b0;
      refill_tokens = $urandom();
      refill_last   = 48'(rand64());
      refill_now    = 48'(rand64());
      refill_rate   = 16'($urandom());
      refill_depth  = 16'($urandom());
    end
  endtask

  task automatic refill_random();
    logic [47:0] last;
    logic [47:0] elapsed;
    logic [15:0] depth;
    logic [31:0] tokens;
    last  = 48'(rand64());
    depth = 16'(rand_bits(16));
    case ($urandom_range(
        3, 0
    ))
      0: elapsed = 48'(rand64());
      1: elapsed = 48'(rand_bits(48));
      2: elapsed = 48'(rand_bits(20));
      default: elapsed = 48'hFFFF_FFFF_FFFF - 48'(rand_bits(4));
    endcase
    tokens = ($urandom_range(3, 0) == 0) ? $urandom() :
        32'(rand_bits(32)) % ({16'd0, depth} << 16 | 32'd1);
    refill_send(tokens, last, last + elapsed, 16'(rand_bits(16)), depth);
  endtask

  task automatic refill_directed();
    logic [47:0] stamps[$];
    logic [47:0] spans [$];
    logic [15:0] rates [$];
    stamps = '{
        48'd0,
        48'd1,
        48'hFFFF_FFFF,
        48'h1_0000_0000,
        48'hFFFF_FFFF_FFFF,
        48'h8000_0000_0000,
        48'h0000_FFFF_FFFF,
        48'hFFFF_0000_0000
    };
    spans = '{
        48'd0,
        48'd1,
        48'd2,
        48'hFFFF,
        48'hFFFF_FFFF,
        48'h1_0000_0000,
        48'h1_0000_0001,
        48'hFFFF_FFFF_FFFF,
        48'h8000_0000_0000
    };
    rates = '{16'd0, 16'd1, 16'd2, 16'h8000, 16'hFFFF};
    // Every stamp pair wraps the low half, the high half or all 48 bits somewhere
    foreach (stamps[i]) begin
      foreach (spans[j]) begin
        foreach (rates[k]) begin
          refill_send(32'd0, stamps[i], stamps[i] + spans[j], rates[k], 16'hFFFF);
          refill_send(32'h1234_5678, stamps[i], stamps[i] + spans[j], rates[k], 16'd100);
        end
      end
    end
    // Depth 0 and 65535, tokens above the cap
    refill_send(32'hFFFF_FFFF, 48'd5, 48'd4, 16'hFFFF, 16'hFFFF);
    refill_send(32'hFFFF_FFFF, 48'd5, 48'd5, 16'd0, 16'hFFFF);
    refill_send(32'hFFFF_0001, 48'd5, 48'd5, 16'd0, 16'hFFFF);
    refill_send(32'hFFFF_0000, 48'd5, 48'd5, 16'd0, 16'hFFFF);
    refill_send(32'd1, 48'd0, 48'd0, 16'd0, 16'd0);
    refill_send(32'd0, 48'd0, 48'hFFFF_FFFF_FFFF, 16'hFFFF, 16'd0);
    // Gain reaching the cap exactly, one unit under and one over
    for (int delta = -1; delta <= 1; delta++) begin
      refill_send(32'(32'h000A_0000 - 32'd3 * 32'd1000 + delta), 48'h7_0000_0000, 48'h7_0000_03E8,
                  16'd3, 16'd10);
      refill_send(32'(32'h0000_FFFF + delta), 48'hFFFF_FFFF_8000, 48'h0000_0000_7FFF, 16'hFFFF,
                  16'hFFFF);
    end
    // Long waits just under and at 2^32 cycles with rate 1
    refill_send(32'd0, 48'd0, 48'hFFFF_FFFF, 16'd1, 16'hFFFF);
    refill_send(32'd0, 48'd0, 48'h1_0000_0000, 16'd1, 16'hFFFF);
    refill_send(32'd0, 48'h1_0000_0000, 48'h0, 16'd1, 16'hFFFF);
    refill_send(32'd0, 48'hFFFF_FFFF_0001, 48'h0, 16'd1, 16'hFFFF);
  endtask

  //--------------------------------------------------------------------------
  // Reciprocal dividers
  logic [DIVIDERS-1:0] div_start;
  logic [63:0] div_divisor[DIVIDERS];
  logic [DIVIDERS-1:0] div_busy;
  logic [DIVIDERS-1:0] div_done;
  logic [63:0] div_recip[DIVIDERS];

  longint unsigned div_start_cycle[DIVIDERS];
  logic [63:0] div_expect[DIVIDERS];
  logic div_pending[DIVIDERS];
  int unsigned div_checked;
  int unsigned div_random_runs;

  for (genvar d = 0; d < DIVIDERS; d++) begin : g_div
    alb_recip_div u_recip_div (
        .i_clk    (clk),
        .i_rst_n  (rst_n),
        .i_start  (div_start[d]),
        .i_divisor(div_divisor[d]),
        .o_busy   (div_busy[d]),
        .o_done   (div_done[d]),
        .o_recip  (div_recip[d])
    );

    always @(posedge clk) begin
      if (!reset_seen) begin
        // Outputs are unknown until the first reset edge
      end else if (div_done[d] === 1'b1 || div_done[d] === 1'bx) begin
        if (!div_pending[d]) begin
          fail($sformatf("divider %0d: unexpected done at cycle %0d", d, cycle));
        end else begin
          div_pending[d] <= 1'b0;
          div_checked++;
          if (cycle - div_start_cycle[d] != longint'(DIVIDE_LATENCY)) begin
            fail($sformatf("divider %0d: took %0d cycles", d, cycle - div_start_cycle[d]));
          end else if (div_recip[d] !== div_expect[d]) begin
            fail($sformatf("divider %0d: got %h expected %h", d, div_recip[d], div_expect[d]));
          end else if (div_busy[d] !== 1'b0) begin
            fail($sformatf("divider %0d: busy with done", d));
          end else begin
            passed++;
          end
        end
      end else if (div_pending[d] && cycle > div_start_cycle[d] && div_busy[d] !== 1'b1) begin
        fail($sformatf("divider %0d: not busy during a run", d));
      end else if (!div_pending[d] && div_busy[d] !== 1'b0 && rst_n) begin
        fail($sformatf("divider %0d: busy while idle", d));
      end
      if (!rst_n) begin
        div_pending[d] <= 1'b0;
      end else if (div_start[d] && !div_busy[d]) begin
        div_pending[d] <= 1'b1;
        div_start_cycle[d] <= cycle;
        div_expect[d] <= model_recip(div_divisor[d]);
      end
    end
  end

  // Starts a division and, if asked, waits for its done pulse
  task automatic div_run(input int unsigned d, input logic [63:0] divisor);
    @(negedge clk);
    div_start[d]   = 1'b1;
    div_divisor[d] = divisor;
    @(negedge clk);
    div_start[d]   = 1'b0;
    div_divisor[d] = rand64();
    while (div_done[d] !== 1'b1) @(negedge clk);
  endtask

  function automatic logic [63:0] div_random_divisor();
    case ($urandom_range(
        3, 0
    ))
      0: return rand64();
      1: return rand_bits(64);
      2: return 64'(1) << $urandom_range(63, 0);
      default: return (64'(1) << $urandom_range(63, 1)) + 64'($signed(2'($urandom_range(3, 0))));
    endcase
  endfunction

  task automatic div_directed(input int unsigned d);
    logic [63:0] divisors[$];
    divisors = '{
        64'd0,
        64'd1,
        64'd2,
        64'd3,
        64'd7,
        64'd10,
        64'd25,
        64'd10_000,
        64'd250_000_000,
        PRICE_MAX,
        PRICE_MIN,
        PRICE_MIN + 64'd1,
        PRICE_MIN - 64'd1,
        64'hFFFF_FFFF_FFFF_FFFF,
        64'h4000_0000_0000_0000,
        64'h4000_0000_0000_0001,
        64'h1_0000_0000
    };
    foreach (divisors[i]) begin
      if (i % DIVIDERS == d) div_run(d, divisors[i]);
    end
  endtask

  // Back to back: the next start is raised in the cycle of the done pulse
  task automatic div_random(input int unsigned d, input int unsigned runs);
    for (int unsigned n = 0; n < runs; n++) begin
      @(negedge clk);
      if ($urandom_range(3, 0) == 0) begin
        div_start[d] = 1'b0;
        repeat ($urandom_range(3, 1)) @(negedge clk);
      end
      div_start[d]   = 1'b1;
      div_divisor[d] = div_random_divisor();
      @(negedge clk);
      div_start[d]   = 1'b0;
      div_divisor[d] = rand64();
      while (div_done[d] !== 1'b1) @(negedge clk);
      div_random_runs++;
      // The loop above leaves us in the done cycle, so the next start meets it
      if (n + 1 < runs && $urandom_range(1, 0) != 0) begin
        div_start[d]   = 1'b1;
        div_divisor[d] = div_random_divisor();
        @(negedge clk);
        div_start[d] = 1'b0;
        while (div_done[d] !== 1'b1) @(negedge clk);
        div_random_runs++;
        n++;
      end
    end
    @(negedge clk);
    div_start[d] = 1'b0;
  endtask

  //--------------------------------------------------------------------------
  // Random traffic with gaps and back-to-back runs
  task automatic gap(input int unsigned which);
    int unsigned idle;
    idle = ($urandom_range(9, 0) < 6) ? 0 : $urandom_range(4, 1);
    case (which)
      0: mul_idle(idle);
      1: mod_idle(idle);
      2: collar_idle(idle);
      default: refill_idle(idle);
    endcase
  endtask

  task automatic random_phase(input int unsigned vectors);
    fork
      begin
        for (int unsigned n = 0; n < vectors; n++) begin
          mul_random();
          gap(0);
        end
        mul_idle(1);
      end
      begin
        for (int unsigned n = 0; n < vectors; n++) begin
          mod_random();
          gap(1);
        end
        mod_idle(1);
      end
      begin
        for (int unsigned n = 0; n < vectors; n++) begin
          collar_random();
          gap(2);
        end
        collar_idle(1);
      end
      begin
        for (int unsigned n = 0; n < vectors; n++) begin
          refill_random();
          gap(3);
        end
        refill_idle(1);
      end
    join
  endtask

  task automatic all_idle(input int unsigned cycles);
    fork
      mul_idle(cycles);
      mod_idle(cycles);
      collar_idle(cycles);
      refill_idle(cycles);
    join
  endtask

  // Reset in the middle of traffic, with a vector in the first cycle after it
  task automatic reset_round();
    fork
      begin
        fork
          random_phase(1000);
          for (int d = 0; d < DIVIDERS; d++) begin
            automatic int dd = d;
            fork
              div_random(dd, 1000);
            join_none
          end
        join_none
        repeat ($urandom_range(200, 20)) @(negedge clk);
        rst_n = 1'b0;
        repeat ($urandom_range(3, 1)) @(negedge clk);
        disable fork;
      end
    join
    // Traffic stays valid through the reset, and none of it may come out.
    // The vectors and starts left up are taken in the first cycle after it.
    mul_valid    = 1'b1;
    mod_valid    = 1'b1;
    mod_value    = {1'b0, mod_value[62:0]};
    mod_recip    = model_recip(mod_divisor);
    collar_valid = 1'b1;
    refill_valid = 1'b1;
    div_start    = '1;
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    mul_valid    = 1'b0;
    mod_valid    = 1'b0;
    collar_valid = 1'b0;
    refill_valid = 1'b0;
    div_start    = '0;
  endtask

  //--------------------------------------------------------------------------
  initial begin
    rst_n        = 1'b0;
    mul_valid    = 1'b0;
    mod_valid    = 1'b0;
    collar_valid = 1'b0;
    refill_valid = 1'b0;
    div_start    = '0;
    foreach (div_divisor[d]) div_divisor[d] = '0;
    all_idle(4);
    @(negedge clk);
    rst_n = 1'b1;

    // Directed values at each limit, back to back
    for (int d = 0; d < DIVIDERS; d++) begin
      automatic int dd = d;
      fork
        div_directed(dd);
      join_none
    end
    fork
      begin
        mul_directed();
        mul_idle(1);
      end
      begin
        mod_directed();
        mod_idle(1);
      end
      begin
        collar_directed();
        collar_idle(1);
      end
      begin
        refill_directed();
        refill_idle(1);
      end
    join
    all_idle(1);
    wait fork;
    all_idle(MOD_LATENCY + 2);

    // Random sweep
    for (int d = 0; d < DIVIDERS; d++) begin
      automatic int dd = d;
      fork
        div_random(dd, (RANDOM_DIVISIONS + DIVIDERS - 1) / DIVIDERS);
      join_none
    end
    random_phase(RANDOM_VECTORS);
    all_idle(1);
    wait fork;
    all_idle(MOD_LATENCY + 2);

    // Resets under traffic
    for (int n = 0; n < RESET_ROUNDS; n++) begin
      reset_round();
      all_idle(DIVIDE_LATENCY + 2);
    end
    all_idle(MOD_LATENCY + 2);

    // Everything sent came out, and the sweep reached its size
    if (mul_queue.size() != 0) fail("notional: outputs missing at the end");
    if (mod_queue.size() != 0) fail("tick: outputs missing at the end");
    if (collar_queue.size() != 0) fail("collar: outputs missing at the end");
    if (refill_queue.size() != 0) fail("refill: outputs missing at the end");
    foreach (div_pending[d]) begin
      if (div_pending[d]) fail("divider: runs missing at the end");
    end
    if (mul_checked < RANDOM_VECTORS) fail("notional: too few vectors checked");
    if (mod_checked < RANDOM_VECTORS) fail("tick: too few vectors checked");
    if (collar_checked < RANDOM_VECTORS) fail("collar: too few vectors checked");
    if (refill_checked < RANDOM_VECTORS) fail("refill: too few vectors checked");
    if (div_random_runs < RANDOM_DIVISIONS) fail("divider: too few random runs");
    if (mod_multiples < mod_checked / 10) fail("tick: too few multiples in the sweep");
    if (collar_inside < collar_checked / 10) fail("collar: too few prices inside the band");
    if (refill_capped < refill_checked / 10) fail("refill: too few capped results");

    $display(
        "notional %0d, tick %0d (%0d multiples), collar %0d (%0d within), refill %0d (%0d capped), divider %0d",
        mul_checked, mod_checked, mod_multiples, collar_checked, collar_inside, refill_checked,
        refill_capped, div_checked);
    $display("cycles %0d", cycle);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
