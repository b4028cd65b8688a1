// Four-stage binary32 TwoSum node. It returns s = RN(a + b), bit for bit as the
// adder does, and the rounding error e = a + b - s, or -0 when the sum is exact
// or s is not finite. The sum is kept exactly in a 50-bit field, so e comes from
// the bits that rounding drops. An operand lying wholly below a quarter ulp of the
// other is passed to e as it is.
module ina_fp32_twosum
  import ina_pkg::FP_W;
  import ina_pkg::FP32_QNAN;
  import ina_pkg::FP32_NEG_ZERO;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            op_valid_s0,
    input  logic [FP_W-1:0] op_a_s0,
    input  logic [FP_W-1:0] op_b_s0,
    output logic            res_valid_s4,
    output logic [FP_W-1:0] res_sum_s4,
    output logic [FP_W-1:0] res_err_s4
);

  localparam int unsigned EXP_W = 8;
  localparam int unsigned FRAC_W = 23;
  localparam int unsigned SIG_W = FRAC_W + 1;
  localparam int unsigned MAG_W = EXP_W + FRAC_W;
  localparam int unsigned DISTANT_MIN = SIG_W + 2;
  localparam int unsigned BELOW_W = DISTANT_MIN - 1;
  localparam int unsigned EXACT_W = 1 + SIG_W + BELOW_W;
  localparam int unsigned TAIL_W = EXACT_W - SIG_W;
  localparam int unsigned SHIFT_W = $clog2(EXACT_W + 1);
  localparam logic [EXP_W-1:0] EXP_MAX = '1;
  localparam logic [EXACT_W-1:0] EXACT_TOP = {1'b1, {(EXACT_W - 1) {1'b0}}};

  typedef struct packed {
    logic              sign;
    logic [EXP_W-1:0]  exponent;
    logic [FRAC_W-1:0] fraction;
  } fp32_t;

  // The exact fields are carry, significand and the bits below it
  typedef struct packed {
    logic               nan;
    logic               infinity;
    logic               sign;
    logic               subtract;
    logic               distant;
    logic [FP_W-1:0]    distant_err;
    logic [EXP_W-1:0]   exponent;
    logic [SIG_W-1:0]   larger;
    logic [EXACT_W-1:0] smaller;
  } align_t;

  typedef struct packed {
    logic               nan;
    logic               infinity;
    logic               sign;
    logic               subtract;
    logic               distant;
    logic [FP_W-1:0]    distant_err;
    logic [EXP_W-1:0]   exponent;
    logic [EXACT_W-1:0] sum;
    logic [SHIFT_W-1:0] shift;
  } sum_t;

  typedef struct packed {
    logic              nan;
    logic              infinity;
    logic              sign;
    logic              distant;
    logic [FP_W-1:0]   distant_err;
    logic [MAG_W-1:0]  magnitude;
    logic              round_up;
    logic              exact;
    logic              err_sign;
    logic [EXP_W-1:0]  err_exponent;
    logic [TAIL_W-1:0] err_magnitude;
  } round_t;

  function automatic logic [EXP_W-1:0] effective_exponent(input logic [EXP_W-1:0] exponent);
    return (exponent == '0) ? EXP_W'(1) : exponent;
  endfunction

  function automatic logic [EXACT_W-1:0] significand(input logic [MAG_W-1:0] magnitude);
    return {1'b0, magnitude[MAG_W-1:FRAC_W] != '0, magnitude[FRAC_W-1:0], BELOW_W'(0)};
  endfunction

  function automatic logic [SHIFT_W-1:0] leading_zeros(input logic [EXACT_W-1:0] value);
    logic [SHIFT_W-1:0] count;
    count = SHIFT_W'(EXACT_W);
    for (int unsigned i = 0; i < EXACT_W; i++) begin
      if (value[i]) count = SHIFT_W'(EXACT_W - 1 - i);
    end
    return count;
  endfunction

  logic                 valid_s1;
  logic                 valid_s2;
  logic                 valid_s3;
  align_t               align_s0;
  align_t               align_s1;
  sum_t                 sum_s1;
  sum_t                 sum_s2;
  round_t               round_s2;
  round_t               round_s3;

  // Stage 1: order and align
  fp32_t                op_a_fields_s0;
  fp32_t                op_b_fields_s0;
  fp32_t                larger_s0;
  fp32_t                smaller_s0;
  logic                 a_larger_s0;
  logic                 a_exponent_larger_s0;
  logic                 exponent_equal_s0;
  logic                 a_nan_s0;
  logic                 b_nan_s0;
  logic                 a_inf_s0;
  logic                 b_inf_s0;
  logic   [  EXP_W-1:0] a_exponent_s0;
  logic   [  EXP_W-1:0] b_exponent_s0;
  logic   [  EXP_W-1:0] distance_s0;
  logic   [EXACT_W-1:0] smaller_sig_s0;

  always_comb begin
    op_a_fields_s0 = op_a_s0;
    op_b_fields_s0 = op_b_s0;

    // Operand classes
    a_nan_s0 = (op_a_fields_s0.exponent == EXP_MAX) && (op_a_fields_s0.fraction != '0);
    b_nan_s0 = (op_b_fields_s0.exponent == EXP_MAX) && (op_b_fields_s0.fraction != '0);
    a_inf_s0 = (op_a_fields_s0.exponent == EXP_MAX) && (op_a_fields_s0.fraction == '0);
    b_inf_s0 = (op_b_fields_s0.exponent == EXP_MAX) && (op_b_fields_s0.fraction == '0);

    // Magnitude order
    a_larger_s0 = op_a_s0[MAG_W-1:0] >= op_b_s0[MAG_W-1:0];
    larger_s0 = a_larger_s0 ? op_a_fields_s0 : op_b_fields_s0;
    smaller_s0 = a_larger_s0 ? op_b_fields_s0 : op_a_fields_s0;

    // Exact alignment
    // The shifter input is picked by the exponents alone, as in the adder, and
    // the magnitude compare only swaps the unshifted operands of equal exponent.
    a_exponent_s0 = effective_exponent(op_a_fields_s0.exponent);
    b_exponent_s0 = effective_exponent(op_b_fields_s0.exponent);
    a_exponent_larger_s0 = a_exponent_s0 >= b_exponent_s0;
    exponent_equal_s0 = a_exponent_s0 == b_exponent_s0;
    distance_s0 = a_exponent_larger_s0 ? a_exponent_s0 - b_exponent_s0 : b_exponent_s0 - a_exponent_s0;
    smaller_sig_s0 = a_exponent_larger_s0 ? significand(op_b_s0[MAG_W-1:0]) :
        significand(op_a_s0[MAG_W-1:0]);

    align_s0.nan = a_nan_s0 || b_nan_s0 || (a_inf_s0 && b_inf_s0 && (op_a_fields_s0.sign != op_b_fields_s0.sign));
    align_s0.infinity = a_inf_s0 || b_inf_s0;
    align_s0.sign = larger_s0.sign;
    align_s0.subtract = op_a_fields_s0.sign != op_b_fields_s0.sign;
    align_s0.exponent = effective_exponent(larger_s0.exponent);
    align_s0.larger = {larger_s0.exponent != '0, larger_s0.fraction};

    // Distant operand
    // At this distance the smaller operand is below a quarter ulp of the larger
    // one, so s is the larger operand and e is the smaller one unchanged.
    align_s0.distant = distance_s0 >= EXP_W'(DISTANT_MIN);
    align_s0.distant_err = (smaller_s0[MAG_W-1:0] == '0) ? FP32_NEG_ZERO : smaller_s0;
    if (align_s0.distant) begin
      align_s0.smaller = '0;
    end else if (exponent_equal_s0 && !a_larger_s0) begin
      align_s0.smaller = significand(op_a_s0[MAG_W-1:0]);
    end else begin
      align_s0.smaller = smaller_sig_s0 >> distance_s0;
    end
  end

  // Stage 2: add and count leading zeros
  // The marker bit stops the count at the smallest exponent, as in the adder.
  logic [EXACT_W-1:0] smaller_operand_s1;
  logic [EXACT_W-1:0] exponent_floor_s1;

  always_comb begin
    smaller_operand_s1 = align_s1.smaller ^ {EXACT_W{align_s1.subtract}};
    exponent_floor_s1 = EXACT_TOP >> align_s1.exponent;

    sum_s1.nan = align_s1.nan;
    sum_s1.infinity = align_s1.infinity;
    sum_s1.sign = align_s1.sign;
    sum_s1.subtract = align_s1.subtract;
    sum_s1.distant = align_s1.distant;
    sum_s1.distant_err = align_s1.distant_err;
    sum_s1.exponent = align_s1.exponent;
    sum_s1.sum = {1'b0, align_s1.larger, BELOW_W'(0)} + smaller_operand_s1 + EXACT_W'(align_s1.subtract);
    sum_s1.shift = leading_zeros(sum_s1.sum | exponent_floor_s1);
  end

  // Stage 3: normalize and round
  logic [EXACT_W-1:0] normalized_s2;
  logic [    EXP_W:0] exponent_top_s2;
  logic [  EXP_W-1:0] exponent_field_s2;
  logic [ TAIL_W-1:0] tail_s2;
  logic               sticky_s2;
  logic               overflow_s2;
  logic               zero_s2;

  always_comb begin
    normalized_s2 = sum_s2.sum << sum_s2.shift;
    exponent_top_s2 = {1'b0, sum_s2.exponent} + (EXP_W + 1)'(1'b1) - (EXP_W + 1)'(sum_s2.shift);
    exponent_field_s2 = normalized_s2[EXACT_W-1] ? exponent_top_s2[EXP_W-1:0] : '0;
    overflow_s2 = exponent_top_s2 >= (EXP_W + 1)'(EXP_MAX);
    zero_s2 = sum_s2.sum == '0;
    tail_s2 = normalized_s2[TAIL_W-1:0];
    sticky_s2 = tail_s2[TAIL_W-2:0] != '0;

    round_s2.nan = sum_s2.nan;
    round_s2.infinity = sum_s2.infinity || overflow_s2;
    round_s2.sign = sum_s2.sign && !(zero_s2 && sum_s2.subtract);
    round_s2.distant = sum_s2.distant;
    round_s2.distant_err = sum_s2.distant_err;
    round_s2.magnitude = {exponent_field_s2, normalized_s2[EXACT_W-2:TAIL_W]};

    // Round to nearest even
    round_s2.round_up = tail_s2[TAIL_W-1] && (sticky_s2 || normalized_s2[TAIL_W]);
    round_s2.exact = tail_s2 == '0;

    // Error magnitude
    // Rounding up leaves e = tail - ulp, so the magnitude is the two's
    // complement of the tail. It never needs more than the tail width.
    round_s2.err_sign = sum_s2.sign ^ round_s2.round_up;
    round_s2.err_exponent = exponent_top_s2[EXP_W-1:0];
    round_s2.err_magnitude = round_s2.round_up ? TAIL_W'(1'b0) - tail_s2 : tail_s2;
  end

  // Stage 4: pack sum and error
  logic [  MAG_W-1:0] magnitude_s3;
  logic               sum_finite_s3;
  logic [EXACT_W-1:0] err_field_s3;
  logic [EXACT_W-1:0] err_floor_s3;
  logic [SHIFT_W-1:0] err_shift_s3;
  logic [EXACT_W-1:0] err_normalized_s3;
  logic [  EXP_W-1:0] err_exponent_s3;
  logic [  EXP_W-1:0] err_exponent_field_s3;
  logic [   FP_W-1:0] sum_result_s3;
  logic [   FP_W-1:0] err_result_s3;

  always_comb begin
    // Rounded sum
    magnitude_s3 = round_s3.magnitude + MAG_W'(round_s3.round_up);
    sum_finite_s3 = !round_s3.nan && !round_s3.infinity && (magnitude_s3[MAG_W-1:FRAC_W] != EXP_MAX);
    if (round_s3.nan) begin
      sum_result_s3 = FP32_QNAN;
    end else if (round_s3.infinity) begin
      sum_result_s3 = {round_s3.sign, EXP_MAX, FRAC_W'(0)};
    end else begin
      sum_result_s3 = {round_s3.sign, magnitude_s3};
    end

    // Error normalize
    // The tail sits below a 24-bit gap whose top carries the sum's exponent, so
    // the normalize shift is bounded by that exponent the same way as the sum
    // and a subnormal e comes out without a right shift.
    err_field_s3 = {{SIG_W{1'b0}}, round_s3.err_magnitude};
    err_floor_s3 = EXACT_TOP >> (round_s3.err_exponent - EXP_W'(1'b1));
    err_shift_s3 = leading_zeros(err_field_s3 | err_floor_s3);
    err_normalized_s3 = err_field_s3 << err_shift_s3;
    err_exponent_s3 = round_s3.err_exponent - EXP_W'(err_shift_s3);
    err_exponent_field_s3 = err_normalized_s3[EXACT_W-1] ? err_exponent_s3 : '0;

    if (!sum_finite_s3) begin
      err_result_s3 = FP32_NEG_ZERO;
    end else if (round_s3.distant) begin
      err_result_s3 = round_s3.distant_err;
    end else if (round_s3.exact) begin
      err_result_s3 = FP32_NEG_ZERO;
    end else begin
      err_result_s3 = {
        round_s3.err_sign, err_exponent_field_s3, err_normalized_s3[EXACT_W-2-:FRAC_W]
      };
    end
  end

  // Valid pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      res_valid_s4 <= 1'b0;
    end else begin
      valid_s1 <= op_valid_s0;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      res_valid_s4 <= valid_s3;
    end
  end

  // Data pipeline
  always_ff @(posedge clk) begin
    if (op_valid_s0) align_s1 <= align_s0;
  end

  always_ff @(posedge clk) begin
    if (valid_s1) sum_s2 <= sum_s1;
  end

  always_ff @(posedge clk) begin
    if (valid_s2) round_s3 <= round_s2;
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      res_sum_s4 <= sum_result_s3;
      res_err_s4 <= err_result_s3;
    end
  end

endmodule
