// Fields and shared trees of the fp32 adder and TwoSum cores
package ina_fp32_pkg;

  // Binary32 fields
  localparam int unsigned EXP_W = 8;
  localparam int unsigned FRAC_W = 23;
  localparam int unsigned SIG_W = FRAC_W + 1;
  localparam int unsigned MAG_W = EXP_W + FRAC_W;
  localparam logic [EXP_W-1:0] EXP_MAX = '1;

  // Largest left shift of the rounding path
  localparam int unsigned ROUND_SHIFT_MAX = 2;

  // Tree sizes
  // The longest count is the 26-bit error tail of the TwoSum node, so one
  // 32-bit tree serves every count of both cores.
  localparam int unsigned ORDER_W = $clog2(MAG_W);
  localparam int unsigned ORDER_SPAN = 1 << ORDER_W;
  localparam int unsigned ZERO_COUNT_W = 5;
  localparam int unsigned ZERO_COUNT_SPAN = 1 << ZERO_COUNT_W;

  typedef struct packed {
    logic              sign;
    logic [EXP_W-1:0]  exponent;
    logic [FRAC_W-1:0] fraction;
  } fp32_t;

  // Fields of an aligned pair that both cores share. The exponent is that of
  // the larger operand, with a subnormal counted as one.
  typedef struct packed {
    logic             nan;
    logic             infinity;
    logic             sign;
    logic             subtract;
    logic [EXP_W-1:0] exponent;
    logic [SIG_W-1:0] larger;
  } align_header_t;

  function automatic logic [EXP_W-1:0] effective_exponent(input logic [EXP_W-1:0] exponent);
    return (exponent == '0) ? EXP_W'(1) : exponent;
  endfunction

  // The order, the exponent difference and the counts are written out as trees
  // because synthesis builds its own operators as ripple chains wherever its
  // layout estimate allows, and such chains miss the clock in the unbuffered
  // netlist of the full block.

  // Exponent difference through a prefix tree. The carry in is one for a plain
  // difference and zero to take one more off, and the top bit is the carry out.
  function automatic logic [EXP_W:0] exponent_difference(
      input logic [EXP_W-1:0] minuend, input logic [EXP_W-1:0] subtrahend, input logic carry);
    logic [  EXP_W:0] generate_bits;
    logic [  EXP_W:0] propagate_bits;
    logic [EXP_W-1:0] half_sum;
    half_sum = minuend ^ ~subtrahend;
    generate_bits = {minuend & ~subtrahend, carry};
    propagate_bits = {half_sum, 1'b0};
    for (int unsigned span = 1; span <= EXP_W; span = span * 2) begin
      for (int unsigned i = EXP_W; i >= span; i--) begin
        generate_bits[i]  = generate_bits[i] || (propagate_bits[i] && generate_bits[i-span]);
        propagate_bits[i] = propagate_bits[i] && propagate_bits[i-span];
      end
    end
    return {generate_bits[EXP_W], half_sum ^ generate_bits[EXP_W-1:0]};
  endfunction

  // Magnitude order through a tree of halves
  function automatic logic at_least(input logic [MAG_W-1:0] left, input logic [MAG_W-1:0] right);
    logic [ORDER_SPAN-1:0] greater;
    logic [ORDER_SPAN-1:0] equal;
    greater = {1'b0, left & ~right};
    equal   = {1'b1, ~(left ^ right)};
    for (int unsigned level = 0; level < ORDER_W; level++) begin
      for (int unsigned node = 0; node < (ORDER_SPAN >> (level + 1)); node++) begin
        greater[node] = greater[2*node+1] || (equal[2*node+1] && greater[2*node]);
        equal[node]   = equal[2*node+1] && equal[2*node];
      end
    end
    return greater[0] || equal[0];
  endfunction

  // Leading zeros by a tree of halves. Callers pad the value with ones below,
  // so some bit is always set.
  function automatic logic [ZERO_COUNT_W-1:0] leading_zeros(
      input logic [ZERO_COUNT_SPAN-1:0] value);
    logic [ZERO_COUNT_SPAN-1:0] found;
    logic [   ZERO_COUNT_W-1:0] count[ZERO_COUNT_SPAN];
    found = value;
    for (int unsigned node = 0; node < ZERO_COUNT_SPAN; node++) count[node] = '0;
    for (int unsigned level = 0; level < ZERO_COUNT_W; level++) begin
      for (int unsigned node = 0; node < (ZERO_COUNT_SPAN >> (level + 1)); node++) begin
        if (found[2*node+1]) begin
          count[node] = count[2*node+1];
        end else begin
          count[node] = count[2*node] | ZERO_COUNT_W'(1 << level);
        end
        found[node] = found[2*node+1] || found[2*node];
      end
    end
    return count[0];
  endfunction

  // Cancellation
  // A sum whose leading one lies below its top three positions comes from
  // operands at most one position apart. It is exact and fits in the field
  // below those positions, which ends one bit under the significand, so a
  // narrow count and shift normalize it. A marker bit at the position of the
  // smallest exponent stops both, and a result that would fall below it stays
  // subnormal.
  localparam int unsigned CANCEL_W = SIG_W - 1;
  localparam logic [CANCEL_W+ROUND_SHIFT_MAX:0] CANCEL_MARKER = {
    1'b1, {(CANCEL_W + ROUND_SHIFT_MAX) {1'b0}}
  };

  // The exponent is the sum's own before normalizing, which belongs to the
  // position two above the top of the field.
  function automatic logic [MAG_W-1:0] cancel_magnitude(input logic [CANCEL_W-1:0] field,
                                                        input logic [EXP_W-1:0] exponent);
    logic [    CANCEL_W-1:0] bounded;
    logic [ZERO_COUNT_W-1:0] shift;
    logic [    CANCEL_W-1:0] normalized;
    logic [       EXP_W-1:0] normalized_exponent;
    bounded = field | CANCEL_W'(CANCEL_MARKER >> exponent);
    shift = leading_zeros({bounded, {(ZERO_COUNT_SPAN - CANCEL_W) {1'b1}}});
    normalized = field << shift;
    normalized_exponent = exponent - EXP_W'(ROUND_SHIFT_MAX) - EXP_W'(shift);
    return {
      normalized[CANCEL_W-1] ? normalized_exponent : EXP_W'(0),
      normalized[CANCEL_W-2:0],
      (FRAC_W - CANCEL_W + 1)'(0)
    };
  endfunction

endpackage
