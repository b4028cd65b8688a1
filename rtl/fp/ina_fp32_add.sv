// Three-stage binary32 adder with round to nearest even and subnormals kept.
// Stage 1 orders the operands by magnitude and aligns the smaller one with guard,
// round and sticky bits, stage 2 adds and counts leading zeros, and stage 3
// normalizes, rounds and packs. Every NaN result leaves as the canonical quiet NaN.
module ina_fp32_add
  import ina_pkg::FP_W;
  import ina_pkg::FP32_QNAN;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            op_valid_s0,
    input  logic [FP_W-1:0] op_a_s0,
    input  logic [FP_W-1:0] op_b_s0,
    output logic            res_valid_s3,
    output logic [FP_W-1:0] res_sum_s3
);

  localparam int unsigned EXP_W = 8;
  localparam int unsigned FRAC_W = 23;
  localparam int unsigned SIG_W = FRAC_W + 1;
  localparam int unsigned MAG_W = EXP_W + FRAC_W;
  localparam int unsigned ALIGN_W = SIG_W + 4;
  localparam int unsigned SHIFT_W = $clog2(ALIGN_W + 1);
  localparam int unsigned GRS_W = 3;
  localparam logic [EXP_W-1:0] EXP_MAX = '1;
  localparam logic [ALIGN_W-1:0] ALIGN_TOP = {1'b1, {(ALIGN_W - 1) {1'b0}}};

  typedef struct packed {
    logic              sign;
    logic [EXP_W-1:0]  exponent;
    logic [FRAC_W-1:0] fraction;
  } fp32_t;

  // The aligned fields are carry, significand, guard, round and sticky
  typedef struct packed {
    logic               nan;
    logic               infinity;
    logic               sign;
    logic               subtract;
    logic [EXP_W-1:0]   exponent;
    logic [SIG_W-1:0]   larger;
    logic [ALIGN_W-1:0] smaller;
  } align_t;

  typedef struct packed {
    logic               nan;
    logic               infinity;
    logic               sign;
    logic               subtract;
    logic [EXP_W-1:0]   exponent;
    logic [ALIGN_W-1:0] sum;
    logic [SHIFT_W-1:0] shift;
  } sum_t;

  function automatic logic [EXP_W-1:0] effective_exponent(input logic [EXP_W-1:0] exponent);
    return (exponent == '0) ? EXP_W'(1) : exponent;
  endfunction

  function automatic logic [ALIGN_W-1:0] significand(input logic [MAG_W-1:0] magnitude);
    return {1'b0, magnitude[MAG_W-1:FRAC_W] != '0, magnitude[FRAC_W-1:0], GRS_W'(0)};
  endfunction

  function automatic logic [SHIFT_W-1:0] leading_zeros(input logic [ALIGN_W-1:0] value);
    logic [SHIFT_W-1:0] count;
    count = SHIFT_W'(ALIGN_W);
    for (int unsigned i = 0; i < ALIGN_W; i++) begin
      if (value[i]) count = SHIFT_W'(ALIGN_W - 1 - i);
    end
    return count;
  endfunction

  logic                 valid_s1;
  logic                 valid_s2;
  align_t               align_s0;
  align_t               align_s1;
  sum_t                 sum_s1;
  sum_t                 sum_s2;

  // Stage 1: order and align
  fp32_t                op_a_fields_s0;
  fp32_t                op_b_fields_s0;
  fp32_t                larger_s0;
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
  logic   [SHIFT_W-1:0] align_shift_s0;
  logic   [ALIGN_W-1:0] smaller_sig_s0;
  logic   [ALIGN_W-1:0] smaller_aligned_s0;
  logic   [ALIGN_W-1:0] smaller_dropped_s0;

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

    // Alignment with sticky
    // The shifter input is picked by the exponents alone, so the full magnitude
    // compare runs beside the shifter. With equal exponents nothing shifts, and
    // the compare only swaps the unshifted operands afterwards.
    a_exponent_s0 = effective_exponent(op_a_fields_s0.exponent);
    b_exponent_s0 = effective_exponent(op_b_fields_s0.exponent);
    a_exponent_larger_s0 = a_exponent_s0 >= b_exponent_s0;
    exponent_equal_s0 = a_exponent_s0 == b_exponent_s0;
    distance_s0 = a_exponent_larger_s0 ? a_exponent_s0 - b_exponent_s0 : b_exponent_s0 - a_exponent_s0;
    align_shift_s0 = (distance_s0 >= EXP_W'(ALIGN_W)) ? SHIFT_W'(ALIGN_W) : distance_s0[SHIFT_W-1:0];
    smaller_sig_s0 = a_exponent_larger_s0 ? significand(op_b_s0[MAG_W-1:0]) :
        significand(op_a_s0[MAG_W-1:0]);
    {smaller_aligned_s0, smaller_dropped_s0} = {smaller_sig_s0, ALIGN_W'(0)} >> align_shift_s0;
    if (exponent_equal_s0 && !a_larger_s0) smaller_aligned_s0 = significand(op_a_s0[MAG_W-1:0]);

    align_s0.nan = a_nan_s0 || b_nan_s0 || (a_inf_s0 && b_inf_s0 && (op_a_fields_s0.sign != op_b_fields_s0.sign));
    align_s0.infinity = a_inf_s0 || b_inf_s0;
    align_s0.sign = larger_s0.sign;
    align_s0.subtract = op_a_fields_s0.sign != op_b_fields_s0.sign;
    align_s0.exponent = effective_exponent(larger_s0.exponent);
    align_s0.larger = {larger_s0.exponent != '0, larger_s0.fraction};
    align_s0.smaller = {
      smaller_aligned_s0[ALIGN_W-1:1], smaller_aligned_s0[0] || (smaller_dropped_s0 != '0)
    };
  end

  // Stage 2: add and count leading zeros
  // A marker bit at the position of the smallest exponent stops the count
  // there, so a result that would fall below it stays subnormal.
  logic [ALIGN_W-1:0] smaller_operand_s1;
  logic [ALIGN_W-1:0] exponent_floor_s1;

  always_comb begin
    smaller_operand_s1 = align_s1.smaller ^ {ALIGN_W{align_s1.subtract}};
    exponent_floor_s1 = ALIGN_TOP >> align_s1.exponent;

    sum_s1.nan = align_s1.nan;
    sum_s1.infinity = align_s1.infinity;
    sum_s1.sign = align_s1.sign;
    sum_s1.subtract = align_s1.subtract;
    sum_s1.exponent = align_s1.exponent;
    sum_s1.sum = {1'b0, align_s1.larger, GRS_W'(0)} + smaller_operand_s1 + ALIGN_W'(align_s1.subtract);
    sum_s1.shift = leading_zeros(sum_s1.sum | exponent_floor_s1);
  end

  // Stage 3: normalize, round and pack
  logic [ALIGN_W-1:0] normalized_s2;
  logic [    EXP_W:0] exponent_top_s2;
  logic [  EXP_W-1:0] exponent_field_s2;
  logic               guard_s2;
  logic               sticky_s2;
  logic               round_up_s2;
  logic [  MAG_W-1:0] magnitude_s2;
  logic               overflow_s2;
  logic               zero_s2;
  logic [   FP_W-1:0] result_s2;

  always_comb begin
    normalized_s2 = sum_s2.sum << sum_s2.shift;
    exponent_top_s2 = {1'b0, sum_s2.exponent} + (EXP_W + 1)'(1'b1) - (EXP_W + 1)'(sum_s2.shift);
    exponent_field_s2 = normalized_s2[ALIGN_W-1] ? exponent_top_s2[EXP_W-1:0] : '0;
    overflow_s2 = exponent_top_s2 >= (EXP_W + 1)'(EXP_MAX);
    zero_s2 = sum_s2.sum == '0;

    // Round to nearest even
    // The increment runs over exponent and fraction together, so a carry out of
    // the fraction moves a subnormal to normal or the largest finite to infinity.
    guard_s2 = normalized_s2[GRS_W];
    sticky_s2 = normalized_s2[GRS_W-1:0] != '0;
    round_up_s2 = guard_s2 && (sticky_s2 || normalized_s2[GRS_W+1]);
    magnitude_s2 = {exponent_field_s2, normalized_s2[ALIGN_W-2:GRS_W+1]} + MAG_W'(round_up_s2);

    // Specials
    if (sum_s2.nan) begin
      result_s2 = FP32_QNAN;
    end else if (sum_s2.infinity || overflow_s2) begin
      result_s2 = {sum_s2.sign, EXP_MAX, FRAC_W'(0)};
    end else if (zero_s2) begin
      result_s2 = {sum_s2.sign && !sum_s2.subtract, MAG_W'(0)};
    end else begin
      result_s2 = {sum_s2.sign, magnitude_s2};
    end
  end

  // Valid pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      res_valid_s3 <= 1'b0;
    end else begin
      valid_s1 <= op_valid_s0;
      valid_s2 <= valid_s1;
      res_valid_s3 <= valid_s2;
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
    if (valid_s2) res_sum_s3 <= result_s2;
  end

endmodule
