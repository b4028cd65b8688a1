// Three-stage binary32 adder with round to nearest even and subnormals kept.
// Stage 1 orders the operands by magnitude and aligns the smaller one with guard,
// round and sticky bits, stage 2 adds, and stage 3 normalizes, rounds and packs.
// Every NaN result leaves as the canonical quiet NaN.
module ina_fp32_add
  import ina_pkg::FP_W;
  import ina_pkg::FP32_QNAN;
  import ina_fp32_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            op_valid_s0,
    input  logic [FP_W-1:0] op_a_s0,
    input  logic [FP_W-1:0] op_b_s0,
    output logic            res_valid_s3,
    output logic [FP_W-1:0] res_sum_s3
);

  localparam int unsigned ALIGN_W = SIG_W + 4;
  localparam int unsigned GRS_W = 3;
  localparam int unsigned CANCEL_LOW = GRS_W - 1;
  localparam int unsigned CANCEL_TOP = ALIGN_W - 2 - ROUND_SHIFT_MAX;
  localparam int unsigned ALIGN_LEVELS = $clog2(ALIGN_W);

  // The aligned fields are carry, significand, guard, round and sticky. The
  // smaller operand is already inverted for a subtraction.
  typedef struct packed {
    align_header_t      header;
    logic [ALIGN_W-1:0] smaller;
  } align_t;

  typedef struct packed {
    logic                     nan;
    logic                     infinity;
    logic                     sign;
    logic                     subtract;
    logic [EXP_W-1:0]         exponent;
    logic [ALIGN_W-1:0]       total;
    logic [ROUND_SHIFT_MAX:0] window_select;
  } sum_t;

  function automatic logic [ALIGN_W-1:0] significand(input logic [MAG_W-1:0] magnitude);
    return {1'b0, magnitude[MAG_W-1:FRAC_W] != '0, magnitude[FRAC_W-1:0], GRS_W'(0)};
  endfunction

  logic                        valid_s1;
  logic                        valid_s2;
  align_t                      align_s0;
  align_t                      align_s1;
  sum_t                        sum_s1;
  sum_t                        sum_s2;

  // Stage 1: order and align
  align_header_t               align_header_s0;
  logic                        a_larger_s0;
  logic                        b_exponent_larger_s0;
  logic                        exponent_equal_s0;
  logic          [  EXP_W-1:0] distance_s0;
  logic                        distance_far_s0;
  logic          [ALIGN_W-1:0] smaller_sig_s0;
  logic                        smaller_nonzero_s0;
  logic          [ALIGN_W-1:0] smaller_aligned_s0;
  logic                        sticky_s0;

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
    // Alignment with sticky
    // The shifter input is picked by the exponents alone, so the full magnitude
    // compare runs beside the shifter. With equal exponents nothing shifts, and
    // the compare only picks between the unshifted operands afterwards. The two
    // exponent orders differ only for equal exponents, so each drives half of
    // the selects. Each level of the shifter folds the bits that it drops into
    // the sticky bit.
    smaller_sig_s0 = b_exponent_larger_s0 ? significand(op_a_s0[MAG_W-1:0]) :
        significand(op_b_s0[MAG_W-1:0]);
    smaller_nonzero_s0 = b_exponent_larger_s0 ? (op_a_s0[MAG_W-1:0] != '0) :
        (op_b_s0[MAG_W-1:0] != '0);
    smaller_aligned_s0 = smaller_sig_s0;
    sticky_s0 = 1'b0;
    for (int unsigned level = 0; level < ALIGN_LEVELS; level++) begin
      if (distance_s0[level]) begin
        sticky_s0 = sticky_s0 ||
            ((smaller_aligned_s0 & ((ALIGN_W'(1) << (1 << level)) - ALIGN_W'(1))) != '0);
        smaller_aligned_s0 = smaller_aligned_s0 >> (1 << level);
      end
    end
    distance_far_s0 = distance_s0[EXP_W-1:ALIGN_LEVELS] != '0;
    if (distance_far_s0) begin
      smaller_aligned_s0 = '0;
      sticky_s0 = smaller_nonzero_s0;
    end
    if (exponent_equal_s0) begin
      smaller_aligned_s0 = a_larger_s0 ? significand(op_b_s0[MAG_W-1:0]) :
          significand(op_a_s0[MAG_W-1:0]);
    end

    align_s0.header = align_header_s0;

    // Inverting the smaller operand here keeps the subtract flag, which would
    // otherwise fan out to every adder input, off the next stage.
    align_s0.smaller = {smaller_aligned_s0[ALIGN_W-1:1], smaller_aligned_s0[0] || sticky_s0} ^
        {ALIGN_W{align_header_s0.subtract}};
  end

  // Stage 2: add
  // The rounding window of the next stage is picked here, as a one-hot select
  // per shift, because those selects drive every bit of the window. The marker
  // reaches the window only at an exponent of one or two.
  logic carry_s1;
  logic second_s1;
  logic third_s1;

  always_comb begin
    sum_s1.nan = align_s1.header.nan;
    sum_s1.infinity = align_s1.header.infinity;
    sum_s1.sign = align_s1.header.sign;
    sum_s1.subtract = align_s1.header.subtract;
    sum_s1.exponent = align_s1.header.exponent;
    sum_s1.total = {1'b0, align_s1.header.larger, GRS_W'(0)} + align_s1.smaller +
        ALIGN_W'(align_s1.header.subtract);

    carry_s1 = sum_s1.total[ALIGN_W-1];
    second_s1 = sum_s1.total[ALIGN_W-2] || (align_s1.header.exponent == EXP_W'(1));
    third_s1 = sum_s1.total[ALIGN_W-3] || (align_s1.header.exponent == EXP_W'(2));
    sum_s1.window_select = {!carry_s1 && !second_s1 && third_s1, !carry_s1 && second_s1, carry_s1};
  end

  // Stage 3: normalize, round and pack
  // A sum that needs rounding has its leading one in the top three positions,
  // so the rounding path shifts by two at most. A deeper leading one comes from
  // cancellation, and the package's cancel_magnitude normalizes that sum.
  logic               round_path_s2;
  logic [ALIGN_W-1:0] window_s2;
  logic [  EXP_W-1:0] window_exponent_s2;
  logic [    EXP_W:0] exponent_top_s2;
  logic               overflow_s2;
  logic               guard_s2;
  logic               sticky_s2;
  logic               round_up_s2;
  logic [  EXP_W-1:0] window_exponent_field_s2;
  logic [  EXP_W-1:0] window_exponent_next_s2;
  logic [   FRAC_W:0] rounded_fraction_s2;
  logic [  MAG_W-1:0] rounded_magnitude_s2;
  logic [  MAG_W-1:0] cancel_magnitude_s2;
  logic               zero_s2;
  logic [   FP_W-1:0] result_s2;

  always_comb begin
    zero_s2 = sum_s2.total == '0;

    // Rounding window
    round_path_s2 = sum_s2.window_select != '0;
    window_s2 = '0;
    window_exponent_s2 = '0;
    for (int unsigned shift = 0; shift <= ROUND_SHIFT_MAX; shift++) begin
      if (sum_s2.window_select[shift]) begin
        window_s2 = sum_s2.total << shift;
        window_exponent_s2 = sum_s2.exponent - EXP_W'(shift);
      end
    end
    exponent_top_s2 = {1'b0, window_exponent_s2} + (EXP_W + 1)'(1'b1);
    overflow_s2 = exponent_top_s2 >= (EXP_W + 1)'(EXP_MAX);
    window_exponent_field_s2 = window_s2[ALIGN_W-1] ? exponent_top_s2[EXP_W-1:0] : EXP_W'(0);
    window_exponent_next_s2 = window_exponent_field_s2 + EXP_W'(1);

    // Round to nearest even
    // A carry out of the fraction steps the exponent field, which moves a
    // subnormal to normal or the largest finite to infinity. The stepped
    // exponent is ready beside the fraction increment, which keeps the exponent
    // bits off the end of its carry chain.
    guard_s2 = window_s2[GRS_W];
    sticky_s2 = window_s2[GRS_W-1:0] != '0;
    round_up_s2 = guard_s2 && (sticky_s2 || window_s2[GRS_W+1]);
    rounded_fraction_s2 = {1'b0, window_s2[ALIGN_W-2:GRS_W+1]} + (FRAC_W + 1)'(round_up_s2);
    rounded_magnitude_s2 = {
      rounded_fraction_s2[FRAC_W] ? window_exponent_next_s2 : window_exponent_field_s2,
      rounded_fraction_s2[FRAC_W-1:0]
    };

    // Cancellation
    cancel_magnitude_s2 = cancel_magnitude(sum_s2.total[CANCEL_TOP:CANCEL_LOW], sum_s2.exponent);

    // Specials
    if (sum_s2.nan) begin
      result_s2 = FP32_QNAN;
    end else if (sum_s2.infinity || (round_path_s2 && overflow_s2)) begin
      result_s2 = {sum_s2.sign, EXP_MAX, FRAC_W'(0)};
    end else if (zero_s2) begin
      result_s2 = {sum_s2.sign && !sum_s2.subtract, MAG_W'(0)};
    end else if (round_path_s2) begin
      result_s2 = {sum_s2.sign, rounded_magnitude_s2};
    end else begin
      result_s2 = {sum_s2.sign, cancel_magnitude_s2};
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
