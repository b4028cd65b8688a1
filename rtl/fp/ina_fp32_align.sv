// Operand classes, magnitude order and exponent distance of the fp32 adder and
// TwoSum node, the combinational front of their first stage. Each core aligns
// the smaller operand with its own shifter from the order and distance given
// here, and registers the header fields beside it.
module ina_fp32_align
  import ina_pkg::FP_W;
  import ina_fp32_pkg::*;
(
    input  logic          [ FP_W-1:0] op_a_s0,
    input  logic          [ FP_W-1:0] op_b_s0,
    output align_header_t             align_s0,
    output logic                      a_larger_s0,
    output logic                      b_exponent_larger_s0,
    output logic                      exponent_equal_s0,
    output logic          [EXP_W-1:0] distance_s0
);

  fp32_t           op_a_fields_s0;
  fp32_t           op_b_fields_s0;
  fp32_t           larger_s0;
  logic            a_exponent_larger_s0;
  logic            a_nan_s0;
  logic            b_nan_s0;
  logic            a_inf_s0;
  logic            b_inf_s0;
  logic            a_subnormal_s0;
  logic            b_subnormal_s0;
  logic  [EXP_W:0] a_minus_b_s0;
  logic  [EXP_W:0] b_minus_a_s0;

  always_comb begin
    op_a_fields_s0 = op_a_s0;
    op_b_fields_s0 = op_b_s0;

    // Operand classes
    a_nan_s0 = (op_a_fields_s0.exponent == EXP_MAX) && (op_a_fields_s0.fraction != '0);
    b_nan_s0 = (op_b_fields_s0.exponent == EXP_MAX) && (op_b_fields_s0.fraction != '0);
    a_inf_s0 = (op_a_fields_s0.exponent == EXP_MAX) && (op_a_fields_s0.fraction == '0);
    b_inf_s0 = (op_b_fields_s0.exponent == EXP_MAX) && (op_b_fields_s0.fraction == '0);
    a_subnormal_s0 = op_a_fields_s0.exponent == '0;
    b_subnormal_s0 = op_b_fields_s0.exponent == '0;

    // Magnitude order
    a_larger_s0 = at_least(op_a_s0[MAG_W-1:0], op_b_s0[MAG_W-1:0]);
    larger_s0 = a_larger_s0 ? op_a_fields_s0 : op_b_fields_s0;

    // Exponent distance
    // A subnormal operand counts with exponent one, so the difference drops one
    // when only the subtrahend is subnormal. The other case only occurs when the
    // order picks the other difference.
    a_minus_b_s0 = exponent_difference(op_a_fields_s0.exponent, op_b_fields_s0.exponent,
                                       !(b_subnormal_s0 && !a_subnormal_s0));
    b_minus_a_s0 = exponent_difference(op_b_fields_s0.exponent, op_a_fields_s0.exponent,
                                       !(a_subnormal_s0 && !b_subnormal_s0));
    a_exponent_larger_s0 = a_minus_b_s0[EXP_W];
    b_exponent_larger_s0 = b_minus_a_s0[EXP_W];
    distance_s0 = a_exponent_larger_s0 ? a_minus_b_s0[EXP_W-1:0] : b_minus_a_s0[EXP_W-1:0];
    exponent_equal_s0 = effective_exponent(op_a_fields_s0.exponent) ==
        effective_exponent(op_b_fields_s0.exponent);

    // Header of the aligned pair
    align_s0.nan = a_nan_s0 || b_nan_s0 || (a_inf_s0 && b_inf_s0 && (op_a_fields_s0.sign != op_b_fields_s0.sign));
    align_s0.infinity = a_inf_s0 || b_inf_s0;
    align_s0.sign = larger_s0.sign;
    align_s0.subtract = op_a_fields_s0.sign != op_b_fields_s0.sign;
    align_s0.exponent = effective_exponent(larger_s0.exponent);
    align_s0.larger = {larger_s0.exponent != '0, larger_s0.fraction};
  end

endmodule
