// Bound checks of the fp32 TwoSum node
module ina_fp32_twosum_chk
  import ina_pkg::FP_W;
  import ina_pkg::INA_TWOSUM_LAT;
  import ina_pkg::FP32_QNAN;
  import ina_pkg::FP32_NEG_ZERO;
  import ina_fp32_pkg::EXP_W;
  import ina_fp32_pkg::FRAC_W;
  import ina_fp32_pkg::SIG_W;
(
    input logic            clk,
    input logic            rst_n,
    input logic            op_valid_s0,
    input logic            res_valid_s4,
    input logic [FP_W-1:0] res_sum_s4,
    input logic [FP_W-1:0] res_err_s4
);

  logic [EXP_W-1:0] sum_exponent_s4;
  logic [EXP_W-1:0] err_exponent_s4;
  logic             sum_nan_s4;

  assign sum_exponent_s4 = res_sum_s4[FP_W-2-:EXP_W];
  assign err_exponent_s4 = res_err_s4[FP_W-2-:EXP_W];
  assign sum_nan_s4 = (sum_exponent_s4 == '1) && (res_sum_s4[FRAC_W-1:0] != '0);

  // Lint counts the disable condition as a synchronous use of the reset.
  /* verilator lint_off SYNCASYNCNET */

  // Fixed latency
  op_to_result_a :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid_s0 |-> ##INA_TWOSUM_LAT res_valid_s4);

  result_from_op_a :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid_s4 |-> $past(
      op_valid_s0, INA_TWOSUM_LAT
  ));

  // Known results
  valid_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(res_valid_s4));

  result_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid_s4 |-> !$isunknown(
      {res_sum_s4, res_err_s4}
  ));

  // One NaN encoding
  nan_canonical_a :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid_s4 && sum_nan_s4 |-> res_sum_s4 == FP32_QNAN);

  // Error term shape
  // A zero error is always -0, a sum that is not finite has no error, and a
  // normal error lies at or below half an ulp of the sum.
  err_not_positive_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid_s4 |-> res_err_s4 != '0);

  err_finite_a :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid_s4 |-> err_exponent_s4 != '1);

  err_of_special_sum_a :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid_s4 && (sum_exponent_s4 == '1) |->
      res_err_s4 == FP32_NEG_ZERO);

  err_below_half_ulp_a :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid_s4 && (err_exponent_s4 != '0) |->
      {1'b0, err_exponent_s4} + (EXP_W + 1)'(SIG_W) <= {1'b0, sum_exponent_s4});

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind ina_fp32_twosum ina_fp32_twosum_chk u_ina_fp32_twosum_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .op_valid_s0 (op_valid_s0),
    .res_valid_s4(res_valid_s4),
    .res_sum_s4  (res_sum_s4),
    .res_err_s4  (res_err_s4)
);
