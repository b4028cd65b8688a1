// Phase accumulator update of one element
// (s, e) = TwoSum(S, x) gives the new S, and C + e the new C. The stage
// suffixes count from the group's issue in the datapath.
module ina_phase_update
  import ina_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            dp_update_valid_s1,
    input  logic [FP_W-1:0] dp_update_element_s1,
    input  logic [FP_W-1:0] dp_update_sum_s1,
    input  logic            dp_update_identity_s1,
    input  logic            dp_update_comp_valid_s5,
    input  logic [FP_W-1:0] dp_update_comp_s5,
    input  logic            dp_update_identity_s5,
    output logic [FP_W-1:0] update_dp_sum_s6,
    output logic [FP_W-1:0] update_dp_comp_s9
);

  logic            sum_valid_s2;
  logic [FP_W-1:0] sum_s2;
  logic [FP_W-1:0] element_s2;
  logic            sum_valid_s6;
  logic [FP_W-1:0] error_s6;
  logic [FP_W-1:0] comp_s6;
  logic            comp_valid_unused_s9;

  // TwoSum operands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_s2 <= 1'b0;
    end else begin
      sum_valid_s2 <= dp_update_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (dp_update_valid_s1) begin
      sum_s2     <= dp_update_identity_s1 ? FP32_NEG_ZERO : dp_update_sum_s1;
      element_s2 <= dp_update_element_s1;
    end
  end

  ina_fp32_twosum u_sum (
      .clk         (clk),
      .rst_n       (rst_n),
      .op_valid_s0 (sum_valid_s2),
      .op_a_s0     (sum_s2),
      .op_b_s0     (element_s2),
      .res_valid_s4(sum_valid_s6),
      .res_sum_s4  (update_dp_sum_s6),
      .res_err_s4  (error_s6)
  );

  // Compensation operand, paired with the TwoSum error as it leaves
  always_ff @(posedge clk) begin
    if (dp_update_comp_valid_s5) begin
      comp_s6 <= dp_update_identity_s5 ? FP32_NEG_ZERO : dp_update_comp_s5;
    end
  end

  // The datapath's own control pipe times the C write, so the adder's valid
  // is left unused.
  ina_fp32_add u_comp (
      .clk         (clk),
      .rst_n       (rst_n),
      .op_valid_s0 (sum_valid_s6),
      .op_a_s0     (comp_s6),
      .op_b_s0     (error_s6),
      .res_valid_s3(comp_valid_unused_s9),
      .res_sum_s3  (update_dp_comp_s9)
  );

endmodule
