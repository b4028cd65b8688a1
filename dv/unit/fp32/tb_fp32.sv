// Unit testbench of the fp32 adder and TwoSum cores against the host model
module tb_fp32;

  `include "ina_fp32_dpi.svh"

  localparam int unsigned FP_W = 32;
  localparam int unsigned ADD_LAT = 3;
  localparam int unsigned TWOSUM_LAT = 4;
  localparam int unsigned HISTORY_DEPTH = TWOSUM_LAT + 1;
  localparam int unsigned PRINT_LIMIT = 10;
  localparam int unsigned DEFAULT_COUNT = 300000;
  localparam int unsigned DEFAULT_SEED = 1;

  localparam logic [FP_W-1:0] POS_ZERO = 32'h0000_0000;
  localparam logic [FP_W-1:0] NEG_ZERO = 32'h8000_0000;
  localparam logic [FP_W-1:0] POS_INF = 32'h7F80_0000;
  localparam logic [FP_W-1:0] MAX_FINITE = 32'h7F7F_FFFF;
  localparam logic [FP_W-1:0] MIN_NORMAL = 32'h0080_0000;
  localparam logic [FP_W-1:0] SIGN_BIT = 32'h8000_0000;

  typedef struct packed {
    logic            valid;
    logic [FP_W-1:0] a;
    logic [FP_W-1:0] b;
    logic [FP_W-1:0] sum;
    logic [FP_W-1:0] err;
  } sample_t;

  // Clock, reset and DUT ports
  logic            clk;
  logic            rst_n = 1'b1;
  logic            tb_reset_active = 1'b0;
  logic            tb_dut_valid_s0 = 1'b0;
  logic [FP_W-1:0] tb_dut_a_s0 = '0;
  logic [FP_W-1:0] tb_dut_b_s0 = '0;
  logic            add_tb_valid_s3;
  logic [FP_W-1:0] add_tb_sum_s3;
  logic            twosum_tb_valid_s4;
  logic [FP_W-1:0] twosum_tb_sum_s4;
  logic [FP_W-1:0] twosum_tb_err_s4;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  ina_fp32_add u_add (
      .clk         (clk),
      .rst_n       (rst_n),
      .op_valid_s0 (tb_dut_valid_s0),
      .op_a_s0     (tb_dut_a_s0),
      .op_b_s0     (tb_dut_b_s0),
      .res_valid_s3(add_tb_valid_s3),
      .res_sum_s3  (add_tb_sum_s3)
  );

  ina_fp32_twosum u_twosum (
      .clk         (clk),
      .rst_n       (rst_n),
      .op_valid_s0 (tb_dut_valid_s0),
      .op_a_s0     (tb_dut_a_s0),
      .op_b_s0     (tb_dut_b_s0),
      .res_valid_s4(twosum_tb_valid_s4),
      .res_sum_s4  (twosum_tb_sum_s4),
      .res_err_s4  (twosum_tb_err_s4)
  );

  // Random source
  // A local splitmix64 keeps the operand stream identical in every simulator.
  logic [63:0] rng_state;

  function automatic logic [63:0] rng_next();
    logic [63:0] mixed;
    rng_state = rng_state + 64'h9E37_79B9_7F4A_7C15;
    mixed = rng_state;
    mixed = (mixed ^ (mixed >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    mixed = (mixed ^ (mixed >> 27)) * 64'h94D0_49BB_1331_11EB;
    return mixed ^ (mixed >> 31);
  endfunction

  function automatic logic [FP_W-1:0] rand_word();
    return FP_W'(rng_next());
  endfunction

  function automatic logic rand_bit();
    return 1'(rng_next() >> 40);
  endfunction

  // Uniform in [low, high]
  function automatic int rand_range(input int low, input int high);
    return low + int'(32'(rng_next()) % unsigned'(high - low + 1));
  endfunction

  // Callers do exponent arithmetic in int, and only the low byte is a field
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [FP_W-1:0] make_fp(input logic sign, input int exponent,
                                              input logic [22:0] mantissa);
    return {sign, exponent[7:0], mantissa};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [FP_W-1:0] rand_fp_in(input int exp_low, input int exp_high);
    return make_fp(rand_bit(), rand_range(exp_low, exp_high), 23'(rng_next()));
  endfunction

  // Half an ulp of a normal operand with biased exponent a_exp, times an odd
  // factor, so that a + b lands exactly between two neighbours of a.
  function automatic logic [FP_W-1:0] tie_partner(input int a_exp, input logic sign,
                                                  input logic [23:0] odd_factor);
    int top;
    logic [23:0] factor = odd_factor | 24'd1;
    top = 0;
    for (int bit_index = 0; bit_index < 24; bit_index++) begin
      if (factor[bit_index]) top = bit_index;
    end
    return make_fp(sign, a_exp - 24 + top, 23'(factor << (23 - top)));
  endfunction

  function automatic logic [23:0] rand_tie_factor();
    return rand_bit() ? 24'd1 : 24'(rng_next());
  endfunction

  // Checker
  sample_t     history [HISTORY_DEPTH];
  int unsigned passed;
  int unsigned failed;
  int unsigned printed;

  function automatic sample_t expect_of(input logic [FP_W-1:0] a, input logic [FP_W-1:0] b);
    sample_t     entry;
    int unsigned ts_sum;
    int unsigned ts_err;
    int unsigned add_sum;
    add_sum = ina_dpi_fp32_add(a, b);
    ina_dpi_fp32_twosum(a, b, ts_sum, ts_err);
    if (add_sum != ts_sum) begin
      $error("host model disagrees with itself: a=%08h b=%08h add=%08h twosum=%08h", a, b, add_sum,
             ts_sum);
    end
    entry.valid = 1'b1;
    entry.a = a;
    entry.b = b;
    entry.sum = add_sum;
    entry.err = ts_err;
    return entry;
  endfunction

  function automatic void report_mismatch(input string core, input sample_t expected,
                                          input logic seen_valid, input logic [FP_W-1:0] seen_sum,
                                          input logic [FP_W-1:0] seen_err);
    failed++;
    if (printed < PRINT_LIMIT) begin
      printed++;
      if (core == "add") begin
        $display(
            "MISMATCH add    a=%08h b=%08h | expected valid=%b sum=%08h | seen valid=%b sum=%08h",
            expected.a, expected.b, expected.valid, expected.sum, seen_valid, seen_sum);
      end else begin
        $display(
            "MISMATCH twosum a=%08h b=%08h | expected valid=%b sum=%08h err=%08h | seen valid=%b sum=%08h err=%08h",
            expected.a, expected.b, expected.valid, expected.sum, expected.err, seen_valid,
            seen_sum, seen_err);
      end
    end
  endfunction

  // Outputs are sampled before the edge updates them, so a result seen here
  // belongs to the pair sampled ADD_LAT or TWOSUM_LAT edges earlier.
  task automatic check_edge();
    sample_t current;
    sample_t add_expected;
    sample_t twosum_expected;

    if (tb_reset_active) begin
      foreach (history[i]) history[i] = '0;
      if (add_tb_valid_s3 !== 1'b0) report_mismatch("add", '0, add_tb_valid_s3, add_tb_sum_s3, '0);
      if (twosum_tb_valid_s4 !== 1'b0) begin
        report_mismatch("twosum", '0, twosum_tb_valid_s4, twosum_tb_sum_s4, twosum_tb_err_s4);
      end
    end else begin
      current = '0;
      if (tb_dut_valid_s0 === 1'b1) current = expect_of(tb_dut_a_s0, tb_dut_b_s0);
      for (int i = HISTORY_DEPTH - 1; i > 0; i--) history[i] = history[i-1];
      history[0]   = current;

      add_expected = history[ADD_LAT];
      if (add_tb_valid_s3 !== add_expected.valid ||
          (add_expected.valid && add_tb_sum_s3 !== add_expected.sum)) begin
        report_mismatch("add", add_expected, add_tb_valid_s3, add_tb_sum_s3, '0);
      end else if (add_expected.valid) begin
        passed++;
      end

      twosum_expected = history[TWOSUM_LAT];
      if (twosum_tb_valid_s4 !== twosum_expected.valid ||
          (twosum_expected.valid && (twosum_tb_sum_s4 !== twosum_expected.sum ||
                                     twosum_tb_err_s4 !== twosum_expected.err))) begin
        report_mismatch("twosum", twosum_expected, twosum_tb_valid_s4, twosum_tb_sum_s4,
                        twosum_tb_err_s4);
      end else if (twosum_expected.valid) begin
        passed++;
      end
    end
  endtask

  initial begin
    passed  = 0;
    failed  = 0;
    printed = 0;
    foreach (history[i]) history[i] = '0;
    forever begin
      @(posedge clk);
      check_edge();
    end
  end

  // Driver
  task automatic drive(input logic [FP_W-1:0] a, input logic [FP_W-1:0] b);
    tb_dut_valid_s0 <= 1'b1;
    tb_dut_a_s0 <= a;
    tb_dut_b_s0 <= b;
    @(posedge clk);
  endtask

  task automatic drive_idle(input int cycles);
    repeat (cycles) begin
      tb_dut_valid_s0 <= 1'b0;
      tb_dut_a_s0 <= rand_word();
      tb_dut_b_s0 <= rand_word();
      @(posedge clk);
    end
  endtask

  task automatic drive_both_orders(input logic [FP_W-1:0] a, input logic [FP_W-1:0] b);
    drive(a, b);
    drive(b, a);
  endtask

  // Specials
  logic [FP_W-1:0] specials[$] = '{
      32'h0000_0000,  // zero
      32'h0000_0001,  // smallest subnormal
      32'h0000_0002,
      32'h0040_0000,
      32'h007F_FFFF,  // largest subnormal
      32'h0080_0000,  // smallest normal
      32'h0080_0001,
      32'h00FF_FFFF,
      32'h3380_0000,  // 2^-24
      32'h3400_0000,
      32'h3F80_0000,  // one
      32'h3F80_0001,
      32'h3FC0_0000,
      32'h3FFF_FFFF,
      32'h4B00_0000,  // 2^23
      32'h4B80_0000,
      32'h72FF_FFFF,  // just under half an ulp of the largest finite
      32'h7300_0000,  // half an ulp of the largest finite
      32'h7F00_0000,
      32'h7F7F_FFFE,
      32'h7F7F_FFFF,  // largest finite
      32'h7F80_0000,  // infinity
      32'h7F80_0001,  // signalling NaNs
      32'h7FBF_FFFF,
      32'h7FC0_0000,  // quiet NaNs
      32'h7FC1_2345,
      32'h7FFF_FFFF
  };

  task automatic run_specials();
    int count = specials.size();
    for (int i = 0; i < count; i++) specials.push_back(specials[i] | SIGN_BIT);
    foreach (specials[i]) begin
      foreach (specials[j]) drive(specials[i], specials[j]);
    end
  endtask

  // Exact cancellation in every binade
  task automatic run_cancellation();
    for (int exponent = 0; exponent < 255; exponent++) begin
      logic [FP_W-1:0] value = rand_fp_in(exponent, exponent);
      drive_both_orders(value, value ^ SIGN_BIT);
      drive(value & ~SIGN_BIT, (value & ~SIGN_BIT) ^ SIGN_BIT);
    end
  endtask

  // Subnormal operands and results, and rounding across the normal boundary
  task automatic run_subnormal();
    drive_both_orders(32'h007F_FFFF, 32'h0000_0001);
    drive_both_orders(32'h0040_0000, 32'h0040_0000);
    drive_both_orders(32'h0080_0000, 32'h8000_0001);
    drive_both_orders(32'h0080_0001, 32'h8080_0000);
    drive_both_orders(32'h0100_0000, 32'h8080_0001);
    drive_both_orders(32'h0000_0003, 32'h8000_0001);
    drive_both_orders(32'h807F_FFFF, 32'h8000_0001);
    repeat (2000) drive(rand_fp_in(0, 0), rand_fp_in(0, 0));
    repeat (2000) drive(rand_fp_in(0, 2), rand_fp_in(0, 2));
    repeat (2000) drive(rand_fp_in(1, 3), rand_fp_in(0, 25));
  endtask

  // Overflow at the largest finite values
  task automatic run_overflow();
    foreach (specials[i]) begin
      if (specials[i][30:0] >= 31'h7F00_0000 && specials[i][30:0] < POS_INF[30:0]) begin
        drive_both_orders(specials[i], MAX_FINITE);
        drive_both_orders(specials[i], MAX_FINITE | SIGN_BIT);
      end
    end
    // Sums where the TwoSum step s - a ties up to infinity
    drive_both_orders(32'hFEB9_283B, MAX_FINITE);
    drive_both_orders(32'h7E9C_34EB, MAX_FINITE | SIGN_BIT);
    drive_both_orders(32'h7BA5_E7C0, MAX_FINITE | SIGN_BIT);
    repeat (4000) begin
      logic [FP_W-1:0] a = rand_fp_in(230, 254);
      drive(a, MAX_FINITE | (~a & SIGN_BIT));
    end
    repeat (2000) begin
      logic [FP_W-1:0] a = rand_fp_in(250, 254);
      drive(a, (rand_fp_in(200, 254) & ~SIGN_BIT) | (a & SIGN_BIT));
    end
  endtask

  // Ties to even, rounding up and down
  task automatic run_ties();
    drive_both_orders(32'h3F80_0000, 32'h3380_0000);
    drive_both_orders(32'h3F80_0001, 32'h3380_0000);
    drive_both_orders(32'h3F80_0000, 32'hB300_0000);
    drive_both_orders(32'h3F80_0001, 32'hB300_0000);
    repeat (4000) begin
      int a_exp = rand_range(25, 254);
      drive(make_fp(rand_bit(), a_exp, 23'(rng_next())), tie_partner(
            a_exp, rand_bit(), rand_tie_factor()));
    end
  endtask

  // Exponent differences 0 to 60
  task automatic run_exponent_gaps();
    for (int gap = 0; gap <= 60; gap++) begin
      repeat (100) begin
        int              a_exp = rand_range(gap, 254);
        logic [FP_W-1:0] a = make_fp(rand_bit(), a_exp, 23'(rng_next()));
        logic [FP_W-1:0] b = make_fp(rand_bit(), a_exp - gap, 23'(rng_next()));
        if (rand_bit()) drive(a, b);
        else drive(b, a);
      end
    end
  endtask

  // Gaps in the valid stream
  task automatic run_bubbles();
    repeat (3000) begin
      if (rand_bit()) drive(rand_word(), rand_word());
      else drive_idle(rand_range(1, 8));
    end
  endtask

  // Random pairs, biased to near exponents and to the subnormal range
  function automatic void random_pair(output logic [FP_W-1:0] a, output logic [FP_W-1:0] b);
    int mode = rand_range(0, 99);
    int a_exp;
    a = rand_word();
    b = rand_word();
    a_exp = int'(a[30:23]);
    if (mode < 20) begin
      // fully random words
    end else if (mode < 45) begin
      b[30:23] = 8'(rand_range(a_exp < 3 ? 0 : a_exp - 3, a_exp > 251 ? 254 : a_exp + 3));
    end else if (mode < 60) begin
      a = rand_fp_in(0, 254);
      b = rand_fp_in(0, 254);
      a_exp = int'(a[30:23]);
      b[30:23] = 8'(a_exp - rand_range(0, a_exp < 60 ? a_exp : 60));
    end else if (mode < 75) begin
      a = rand_fp_in(0, 2);
      b = rand_fp_in(0, rand_bit() ? 2 : 30);
    end else if (mode < 85) begin
      a = rand_fp_in(0, 254);
      b = (a ^ SIGN_BIT) + rand_range(-4, 4);
    end else if (mode < 92) begin
      a_exp = rand_range(25, 254);
      a = make_fp(rand_bit(), a_exp, 23'(rng_next()));
      b = tie_partner(a_exp, rand_bit(), rand_tie_factor());
    end else if (mode < 96) begin
      a = rand_fp_in(250, 254);
      b = rand_fp_in(220, 254);
    end else begin
      a = specials[rand_range(0, specials.size()-1)];
    end
    if (rand_bit()) begin
      logic [FP_W-1:0] swap = a;
      a = b;
      b = swap;
    end
  endfunction

  task automatic run_random(input int unsigned count);
    logic [FP_W-1:0] a;
    logic [FP_W-1:0] b;
    for (int unsigned index = 0; index < count; index++) begin
      // Reset once in mid-traffic, between edges, with pairs in flight
      if (index == count / 2) begin
        @(negedge clk);
        rst_n = 1'b0;
        tb_reset_active = 1'b1;
        tb_dut_valid_s0 <= 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        tb_reset_active = 1'b0;
        @(posedge clk);
        drive_idle(2);
      end
      random_pair(a, b);
      drive(a, b);
    end
  endtask

  // Sequence
  initial begin
    int unsigned seed;
    int unsigned count;

    if (!$value$plusargs("seed=%d", seed)) seed = DEFAULT_SEED;
    if (!$value$plusargs("count=%d", count)) count = DEFAULT_COUNT;
    rng_state = {32'h1234_5678, seed};
    $display("tb_fp32: seed %0d, %0d random pairs", seed, count);

    // Reset falls between edges so that the asynchronous clear is seen
    #2 rst_n = 1'b0;
    tb_reset_active = 1'b1;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    tb_reset_active = 1'b0;
    @(posedge clk);
    drive_idle(6);

    run_specials();
    run_cancellation();
    run_subnormal();
    run_overflow();
    run_ties();
    run_exponent_gaps();
    run_bubbles();
    drive(POS_ZERO, NEG_ZERO);
    drive(NEG_ZERO, NEG_ZERO);
    drive(MIN_NORMAL, MIN_NORMAL ^ SIGN_BIT);
    run_random(count);
    drive_idle(HISTORY_DEPTH + 2);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_fp32: %0d mismatches", failed);
    $finish;
  end

endmodule
