// Bound checks of the fp32 adder
module ina_fp32_add_chk
  import ina_pkg::FP_W;
  import ina_pkg::INA_ADD_LAT;
  import ina_pkg::FP32_QNAN;
  import ina_fp32_pkg::EXP_W;
  import ina_fp32_pkg::FRAC_W;
(
    input logic            clk,
    input logic            rst_n,
    input logic            op_valid_s0,
    input logic            res_valid_s3,
    input logic [FP_W-1:0] res_sum_s3
);

  logic result_nan_s3;

  assign result_nan_s3 = (res_sum_s3[FP_W-2-:EXP_W] == '1) && (res_sum_s3[FRAC_W-1:0] != '0);

  // Lint counts the disable condition as a synchronous use of the reset.
  /* verilator lint_off SYNCASYNCNET */

  // Fixed latency
  op_to_result_a :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid_s0 |-> ##INA_ADD_LAT res_valid_s3);

  result_from_op_a :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid_s3 |-> $past(
      op_valid_s0, INA_ADD_LAT
  ));

  // Known results
  valid_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(res_valid_s3));

  sum_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid_s3 |-> !$isunknown(res_sum_s3));

  // One NaN encoding
  nan_canonical_a :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid_s3 && result_nan_s3 |-> res_sum_s3 == FP32_QNAN);

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind ina_fp32_add ina_fp32_add_chk u_ina_fp32_add_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .op_valid_s0 (op_valid_s0),
    .res_valid_s3(res_valid_s3),
    .res_sum_s3  (res_sum_s3)
);
