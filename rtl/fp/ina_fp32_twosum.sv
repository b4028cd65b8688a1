// Four-stage binary32 TwoSum node. It returns s = RN(a + b), bit for bit as the
// adder does, and the rounding error e = a + b - s, or -0 when the sum is exact
// or s is not finite. The sum is kept exactly in a 50-bit field, so e comes from
// the bits that rounding drops. An operand lying wholly below a quarter ulp of the
// other is passed to e as it is.
module ina_fp32_twosum
  import ina_pkg::FP_W;
  import ina_pkg::FP32_QNAN;
  import ina_pkg::FP32_NEG_ZERO;
  import ina_fp32_pkg::*;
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

  localparam int unsigned DISTANT_MIN = SIG_W + 2;
  localparam int unsigned BELOW_W = DISTANT_MIN - 1;
  localparam int unsigned EXACT_W = 1 + SIG_W + BELOW_W;
  localparam int unsigned TAIL_W = EXACT_W - SIG_W;
  localparam int unsigned SHIFT_W = $clog2(EXACT_W + 1);
  localparam int unsigned CANCEL_LOW = BELOW_W - 1;
  localparam int unsigned CANCEL_TOP = EXACT_W - 2 - ROUND_SHIFT_MAX;
  localparam logic [MAG_W-1:0] MAG_MAX_FINITE = {EXP_MAX - EXP_W'(1), {FRAC_W{1'b1}}};

  // The exact fields are carry, significand and the bits below it. The smaller
  // operand is already inverted for a subtraction.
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
    logic [EXACT_W-1:0] total;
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

  function automatic logic [EXACT_W-1:0] significand(input logic [MAG_W-1:0] magnitude);
    return {1'b0, magnitude[MAG_W-1:FRAC_W] != '0, magnitude[FRAC_W-1:0], BELOW_W'(0)};
  endfunction

  function automatic logic [ZERO_COUNT_W-1:0] tail_leading_zeros(input logic [TAIL_W-1:0] value);
    return leading_zeros({value, {(ZERO_COUNT_SPAN - TAIL_W) {1'b1}}});
  endfunction

  logic                        valid_s1;
  logic                        valid_s2;
  logic                        valid_s3;
  align_t                      align_s0;
  align_t                      align_s1;
  sum_t                        sum_s1;
  sum_t                        sum_s2;
  round_t                      round_s2;
  round_t                      round_s3;

  // Stage 1: order and align
  align_header_t               align_header_s0;
  fp32_t                       smaller_s0;
  logic                        a_larger_s0;
  logic                        b_exponent_larger_s0;
  logic                        exponent_equal_s0;
  logic          [  EXP_W-1:0] distance_s0;
  logic          [EXACT_W-1:0] smaller_sig_s0;
  logic          [EXACT_W-1:0] smaller_aligned_s0;

  ina_fp32_align u_align (
      .op_a_s0             (op_a_s0),
      .op_b_s0             (op_b_s0),
      .align_s0            (align_header_s0),
      .a_larger_s0         (a_larger_s0),
      .b_exponent_larger_s0(b_exponent_larger_s0),
      .exponent_equal_s0   (exponent_equal_s0),
      .distance_s0         (distance_s0)
  );

  always_comb begin
    // Exact alignment
    // The shifter input is picked by the exponents alone, as in the adder, and
    // the magnitude compare only picks between the unshifted operands of equal
    // exponent. The two exponent orders differ only there, so each drives half
    // of the selects.
    smaller_sig_s0 = b_exponent_larger_s0 ? significand(op_a_s0[MAG_W-1:0]) :
        significand(op_b_s0[MAG_W-1:0]);
    smaller_aligned_s0 = smaller_sig_s0 >> distance_s0;
    if (exponent_equal_s0) begin
      smaller_aligned_s0 = a_larger_s0 ? significand(op_b_s0[MAG_W-1:0]) :
          significand(op_a_s0[MAG_W-1:0]);
    end

    // Distant operand
    // At this distance the smaller operand is below a quarter ulp of the larger
    // one, so s is the larger operand and e is the smaller one unchanged. The
    // shifter may leave part of the smaller operand in the low bits, which
    // changes no rounded sum, and the error is replaced.
    smaller_s0 = a_larger_s0 ? op_b_s0 : op_a_s0;
    align_s0.distant = distance_s0 >= EXP_W'(DISTANT_MIN);
    align_s0.distant_err = (smaller_s0[MAG_W-1:0] == '0) ? FP32_NEG_ZERO : smaller_s0;

    // Header fields
    align_s0.nan = align_header_s0.nan;
    align_s0.infinity = align_header_s0.infinity;
    align_s0.sign = align_header_s0.sign;
    align_s0.subtract = align_header_s0.subtract;
    align_s0.exponent = align_header_s0.exponent;
    align_s0.larger = align_header_s0.larger;

    // Inverting the smaller operand here keeps the subtract flag, which would
    // otherwise fan out to every adder input, off the next stage.
    align_s0.smaller = smaller_aligned_s0 ^ {EXACT_W{align_header_s0.subtract}};
  end

  // Stage 2: exact add
  // Below the larger significand only the smaller operand has bits, so the low
  // part is an increment and its carry a plain reduction. We add the two parts
  // apart because synthesis otherwise builds one 50-bit ripple chain.
  logic [BELOW_W-1:0] below_sum_s1;
  logic               below_carry_s1;
  logic [    SIG_W:0] upper_sum_s1;

  always_comb begin
    below_sum_s1 = align_s1.smaller[BELOW_W-1:0] + BELOW_W'(align_s1.subtract);
    below_carry_s1 = align_s1.subtract && (&align_s1.smaller[BELOW_W-1:0]);
    upper_sum_s1 = {1'b0, align_s1.larger} + align_s1.smaller[EXACT_W-1:BELOW_W] +
        (SIG_W + 1)'(below_carry_s1);

    sum_s1.nan = align_s1.nan;
    sum_s1.infinity = align_s1.infinity;
    sum_s1.sign = align_s1.sign;
    sum_s1.subtract = align_s1.subtract;
    sum_s1.distant = align_s1.distant;
    sum_s1.distant_err = align_s1.distant_err;
    sum_s1.exponent = align_s1.exponent;
    sum_s1.total = {upper_sum_s1, below_sum_s1};
  end

  // Stage 3: normalize and round
  // A sum that is not exact has its leading one in the top three positions, so
  // rounding and the error need only a shift of up to two. A deeper leading one
  // comes from cancellation, and the package's cancel_magnitude normalizes
  // that sum.
  logic               round_path_s2;
  logic               carry_s2;
  logic               second_s2;
  logic               third_s2;
  logic [EXACT_W-1:0] shifted_s2;
  logic [ TAIL_W-1:0] negated_sum_tail_s2;
  logic [ TAIL_W-1:0] negated_shifted_tail_s2;
  logic [  EXP_W-1:0] shifted_exponent_s2;
  logic [EXACT_W-1:0] window_s2;
  logic [ TAIL_W-1:0] negated_tail_s2;
  logic [  EXP_W-1:0] window_exponent_s2;
  logic [    EXP_W:0] exponent_top_s2;
  logic [ TAIL_W-1:0] tail_s2;
  logic               sticky_s2;
  logic               round_up_s2;
  logic               overflow_s2;
  logic [  MAG_W-1:0] window_magnitude_s2;
  logic [  MAG_W-1:0] cancel_magnitude_s2;
  logic               zero_s2;

  always_comb begin
    zero_s2 = sum_s2.total == '0;

    // Rounding window
    // The marker reaches the window only at an exponent of one or two, so the
    // window selects take two small decodes and the carry bit straight from
    // its register. The two's complement of the shifted tail is the shifted
    // tail of the negated sum, so it is formed beside the shift.
    carry_s2 = sum_s2.total[EXACT_W-1];
    second_s2 = sum_s2.total[EXACT_W-2] || (sum_s2.exponent == EXP_W'(1));
    third_s2 = sum_s2.total[EXACT_W-3] || (sum_s2.exponent == EXP_W'(2));
    round_path_s2 = carry_s2 || second_s2 || third_s2;
    negated_sum_tail_s2 = TAIL_W'(1'b0) - sum_s2.total[TAIL_W-1:0];
    if (second_s2) begin
      shifted_s2 = sum_s2.total << 1;
      negated_shifted_tail_s2 = negated_sum_tail_s2 << 1;
      shifted_exponent_s2 = sum_s2.exponent - EXP_W'(1);
    end else begin
      shifted_s2 = sum_s2.total << 2;
      negated_shifted_tail_s2 = negated_sum_tail_s2 << 2;
      shifted_exponent_s2 = sum_s2.exponent - EXP_W'(2);
    end
    window_s2 = carry_s2 ? sum_s2.total : shifted_s2;
    negated_tail_s2 = carry_s2 ? negated_sum_tail_s2 : negated_shifted_tail_s2;
    window_exponent_s2 = carry_s2 ? sum_s2.exponent : shifted_exponent_s2;
    exponent_top_s2 = {1'b0, window_exponent_s2} + (EXP_W + 1)'(1'b1);
    overflow_s2 = exponent_top_s2 >= (EXP_W + 1)'(EXP_MAX);
    window_magnitude_s2 = {
      window_s2[EXACT_W-1] ? exponent_top_s2[EXP_W-1:0] : EXP_W'(0), window_s2[EXACT_W-2:TAIL_W]
    };

    // Round to nearest even
    tail_s2 = window_s2[TAIL_W-1:0];
    sticky_s2 = tail_s2[TAIL_W-2:0] != '0;
    round_up_s2 = tail_s2[TAIL_W-1] && (sticky_s2 || window_s2[TAIL_W]);

    // Cancellation
    cancel_magnitude_s2 = cancel_magnitude(sum_s2.total[CANCEL_TOP:CANCEL_LOW], sum_s2.exponent);

    round_s2.nan = sum_s2.nan;
    round_s2.infinity = sum_s2.infinity || (round_path_s2 && overflow_s2);
    round_s2.sign = sum_s2.sign && !(zero_s2 && sum_s2.subtract);
    round_s2.distant = sum_s2.distant;
    round_s2.distant_err = sum_s2.distant_err;
    round_s2.magnitude = round_path_s2 ? window_magnitude_s2 : cancel_magnitude_s2;
    round_s2.round_up = round_path_s2 && round_up_s2;
    round_s2.exact = !round_path_s2 || (tail_s2 == '0);

    // Error magnitude
    // Rounding up leaves e = tail - ulp, so the magnitude is the two's
    // complement of the tail. It never needs more than the tail width. The
    // error exponent is that of the sum's top position less one, the same form
    // as the sum's own exponent before normalizing.
    round_s2.err_sign = sum_s2.sign ^ round_s2.round_up;
    round_s2.err_exponent = window_exponent_s2;
    round_s2.err_magnitude = round_s2.round_up ? negated_tail_s2 : tail_s2;
  end

  // Stage 4: pack sum and error
  logic [       MAG_W-1:0] magnitude_s3;
  logic                    sum_finite_s3;
  logic [     EXACT_W-1:0] err_field_s3;
  logic [ZERO_COUNT_W-1:0] err_leading_zeros_s3;
  logic [         EXP_W:0] tail_exponent_s3;
  logic                    err_floor_s3;
  logic [     SHIFT_W-1:0] err_shift_s3;
  logic [     EXACT_W-1:0] err_normalized_s3;
  logic [       EXP_W-1:0] err_exponent_s3;
  logic [       EXP_W-1:0] err_exponent_field_s3;
  logic [        FP_W-1:0] sum_result_s3;
  logic [        FP_W-1:0] err_result_s3;

  always_comb begin
    // Rounded sum
    // Only the largest finite magnitude rounds up to infinity.
    magnitude_s3 = round_s3.magnitude + MAG_W'(round_s3.round_up);
    sum_finite_s3 = !round_s3.nan && !round_s3.infinity &&
        !(round_s3.round_up && (round_s3.magnitude == MAG_MAX_FINITE));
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
    // and a subnormal e comes out without a right shift. The bound is applied
    // to the count of the tail alone, which keeps the exponent decode off the
    // count.
    err_field_s3 = {{SIG_W{1'b0}}, round_s3.err_magnitude};
    err_leading_zeros_s3 = tail_leading_zeros(round_s3.err_magnitude);
    tail_exponent_s3 = {1'b0, round_s3.err_exponent} - (EXP_W + 1)'(SIG_W - 1);
    err_floor_s3 = tail_exponent_s3[EXP_W] ||
        ((EXP_W + 1)'(err_leading_zeros_s3) >= tail_exponent_s3);
    err_shift_s3 = err_floor_s3 ? SHIFT_W'(round_s3.err_exponent) :
        SHIFT_W'(SIG_W) + SHIFT_W'(err_leading_zeros_s3);
    err_normalized_s3 = err_field_s3 << err_shift_s3;
    err_exponent_s3 = tail_exponent_s3[EXP_W-1:0] - EXP_W'(err_leading_zeros_s3);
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
