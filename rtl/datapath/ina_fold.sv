// Fold of the four phase accumulators of one element
//
// The operands of each phase come from the RAM, from the update unit that has
// just written that phase, or are the identity (-0) for a phase that the slot
// has not reached. The tree is (u, f) = TwoSum(S0, S1), (v, g) = TwoSum(S2, S3),
// (w, h) = TwoSum(u, v), c = (C0 + C1) + (C2 + C3), t = ((f + g) + h) + c and
// r = w + t, in that order. Stage suffixes count from the group's issue.
module ina_fold
  import ina_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    // Sum operands
    input  logic [NUM_PHASES-1:0][     FP_W-1:0] dp_fold_ram_sum_s4,
    input  logic [NUM_PHASES-1:0]                dp_fold_take_ram_s4,
    input  logic [NUM_PHASES-1:0]                dp_fold_take_ram_s5,
    input  logic [NUM_PHASES-1:0]                dp_fold_take_ram_s6,
    input  logic [NUM_PHASES-1:0][NUM_LANES-1:0] dp_fold_take_update_s6,
    input  logic [ NUM_LANES-1:0][     FP_W-1:0] dp_fold_update_sum_s6,
    input  logic                                 dp_fold_valid_s6,
    // Compensation operands
    input  logic [NUM_PHASES-1:0][     FP_W-1:0] dp_fold_ram_comp_s8,
    input  logic [NUM_PHASES-1:0]                dp_fold_take_ram_s8,
    input  logic [NUM_PHASES-1:0]                dp_fold_take_ram_s9,
    input  logic [NUM_PHASES-1:0][NUM_LANES-1:0] dp_fold_take_update_s9,
    input  logic [ NUM_LANES-1:0][     FP_W-1:0] dp_fold_update_comp_s9,
    input  logic                                 dp_fold_valid_s9,
    // Rounded result
    output logic                                 fold_dp_result_valid_s24,
    output logic [      FP_W-1:0]                fold_dp_result_s24
);

  // w waits six cycles for t, and c waits two for ((f + g) + h)
  localparam int unsigned TOP_SUM_DELAY = 6;
  localparam int unsigned COMP_SUM_DELAY = 2;

  logic [    NUM_PHASES-1:0][FP_W-1:0] ram_sum_s5;
  logic [    NUM_PHASES-1:0][FP_W-1:0] ram_sum_s6;
  logic                                sum_valid_s7;
  logic [    NUM_PHASES-1:0][FP_W-1:0] sum_s7;
  logic [    NUM_PHASES-1:0][FP_W-1:0] ram_comp_s9;
  logic                                comp_valid_s10;
  logic [    NUM_PHASES-1:0][FP_W-1:0] comp_s10;

  logic                                low_valid_s11;
  logic [          FP_W-1:0]           low_sum_s11;
  logic [          FP_W-1:0]           low_error_s11;
  logic                                high_valid_s11;
  logic [          FP_W-1:0]           high_sum_s11;
  logic [          FP_W-1:0]           high_error_s11;
  logic                                pair_valid_s11;
  logic                                top_valid_s15;
  logic [          FP_W-1:0]           top_sum_s15;
  logic [          FP_W-1:0]           top_error_s15;
  logic                                error_pair_valid_s14;
  logic [          FP_W-1:0]           error_pair_s14;
  logic [          FP_W-1:0]           error_pair_s15;
  logic                                error_valid_s18;
  logic [          FP_W-1:0]           error_s18;

  logic                                comp_low_valid_s13;
  logic [          FP_W-1:0]           comp_low_s13;
  logic                                comp_high_valid_s13;
  logic [          FP_W-1:0]           comp_high_s13;
  logic                                comp_pair_valid_s13;
  logic                                comp_valid_s16;
  logic [          FP_W-1:0]           comp_sum_s16;

  logic [ TOP_SUM_DELAY-1:0]           top_valid_q;
  logic [ TOP_SUM_DELAY-1:0][FP_W-1:0] top_sum_q;
  logic [COMP_SUM_DELAY-1:0]           comp_valid_q;
  logic [COMP_SUM_DELAY-1:0][FP_W-1:0] comp_sum_q;
  logic [          FP_W-1:0]           top_sum_s21;
  logic [          FP_W-1:0]           comp_sum_s18;
  logic                                tail_valid_s18;
  logic                                tail_valid_s21;
  logic [          FP_W-1:0]           tail_s21;
  logic                                result_valid_s21;

  function automatic logic [FP_W-1:0] select_operand(
      input logic take_ram, input logic [FP_W-1:0] ram, input logic [NUM_LANES-1:0] take_update,
      input logic [NUM_LANES-1:0][FP_W-1:0] update);
    logic [FP_W-1:0] operand;
    operand = take_ram ? ram : FP32_NEG_ZERO;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (take_update[lane]) begin
        operand = update[lane];
      end
    end
    return operand;
  endfunction

  // RAM values wait for the updated phases
  always_ff @(posedge clk) begin
    for (int phase = 0; phase < NUM_PHASES; phase++) begin
      if (dp_fold_take_ram_s4[phase]) begin
        ram_sum_s5[phase] <= dp_fold_ram_sum_s4[phase];
      end
      if (dp_fold_take_ram_s5[phase]) begin
        ram_sum_s6[phase] <= ram_sum_s5[phase];
      end
      if (dp_fold_take_ram_s8[phase]) begin
        ram_comp_s9[phase] <= dp_fold_ram_comp_s8[phase];
      end
    end
  end

  // Operands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_s7   <= 1'b0;
      comp_valid_s10 <= 1'b0;
    end else begin
      sum_valid_s7   <= dp_fold_valid_s6;
      comp_valid_s10 <= dp_fold_valid_s9;
    end
  end

  always_ff @(posedge clk) begin
    for (int phase = 0; phase < NUM_PHASES; phase++) begin
      if (dp_fold_valid_s6) begin
        sum_s7[phase] <= select_operand(
            dp_fold_take_ram_s6[phase],
            ram_sum_s6[phase],
            dp_fold_take_update_s6[phase],
            dp_fold_update_sum_s6
        );
      end
      if (dp_fold_valid_s9) begin
        comp_s10[phase] <= select_operand(
            dp_fold_take_ram_s9[phase],
            ram_comp_s9[phase],
            dp_fold_take_update_s9[phase],
            dp_fold_update_comp_s9
        );
      end
    end
  end

  // Sum tree
  ina_fp32_twosum u_low (
      .clk         (clk),
      .rst_n       (rst_n),
      .op_valid_s0 (sum_valid_s7),
      .op_a_s0     (sum_s7[0]),
      .op_b_s0     (sum_s7[1]),
      .res_valid_s4(low_valid_s11),
      .res_sum_s4  (low_sum_s11),
      .res_err_s4  (low_error_s11)
  );

  ina_fp32_twosum u_high (
      .clk         (clk),
      .rst_n       (rst_n),
      .op_valid_s0 (sum_valid_s7),
      .op_a_s0     (sum_s7[2]),
      .op_b_s0     (sum_s7[3]),
      .res_valid_s4(high_valid_s11),
      .res_sum_s4  (high_sum_s11),
      .res_err_s4  (high_error_s11)
  );

  assign pair_valid_s11 = low_valid_s11 && high_valid_s11;

  ina_fp32_twosum u_top (
      .clk         (clk),
      .rst_n       (rst_n),
      .op_valid_s0 (pair_valid_s11),
      .op_a_s0     (low_sum_s11),
      .op_b_s0     (high_sum_s11),
      .res_valid_s4(top_valid_s15),
      .res_sum_s4  (top_sum_s15),
      .res_err_s4  (top_error_s15)
  );

  // Error terms
  ina_fp32_add u_error_pair (
      .clk         (clk),
      .rst_n       (rst_n),
      .op_valid_s0 (pair_valid_s11),
      .op_a_s0     (low_error_s11),
      .op_b_s0     (high_error_s11),
      .res_valid_s3(error_pair_valid_s14),
      .res_sum_s3  (error_pair_s14)
  );

  always_ff @(posedge clk) begin
    if (error_pair_valid_s14) begin
      error_pair_s15 <= error_pair_s14;
    end
  end

  ina_fp32_add u_error (
      .clk         (clk),
      .rst_n       (rst_n),
      .op_valid_s0 (top_valid_s15),
      .op_a_s0     (error_pair_s15),
      .op_b_s0     (top_error_s15),
      .res_valid_s3(error_valid_s18),
      .res_sum_s3  (error_s18)
  );

  // Compensation tree
  ina_fp32_add u_comp_low (
      .clk         (clk),
      .rst_n       (rst_n),
      .op_valid_s0 (comp_valid_s10),
      .op_a_s0     (comp_s10[0]),
      .op_b_s0     (comp_s10[1]),
      .res_valid_s3(comp_low_valid_s13),
      .res_sum_s3  (comp_low_s13)
  );

  ina_fp32_add u_comp_high (
      .clk         (clk),
      .rst_n       (rst_n),
      .op_valid_s0 (comp_valid_s10),
      .op_a_s0     (comp_s10[2]),
      .op_b_s0     (comp_s10[3]),
      .res_valid_s3(comp_high_valid_s13),
      .res_sum_s3  (comp_high_s13)
  );

  assign comp_pair_valid_s13 = comp_low_valid_s13 && comp_high_valid_s13;

  ina_fp32_add u_comp_sum (
      .clk         (clk),
      .rst_n       (rst_n),
      .op_valid_s0 (comp_pair_valid_s13),
      .op_a_s0     (comp_low_s13),
      .op_b_s0     (comp_high_s13),
      .res_valid_s3(comp_valid_s16),
      .res_sum_s3  (comp_sum_s16)
  );

  // Delay lines
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      top_valid_q  <= '0;
      comp_valid_q <= '0;
    end else begin
      top_valid_q  <= {top_valid_q[TOP_SUM_DELAY-2:0], top_valid_s15};
      comp_valid_q <= {comp_valid_q[COMP_SUM_DELAY-2:0], comp_valid_s16};
    end
  end

  always_ff @(posedge clk) begin
    if (top_valid_s15) begin
      top_sum_q[0] <= top_sum_s15;
    end
    for (int stage = 1; stage < TOP_SUM_DELAY; stage++) begin
      if (top_valid_q[stage-1]) begin
        top_sum_q[stage] <= top_sum_q[stage-1];
      end
    end
    if (comp_valid_s16) begin
      comp_sum_q[0] <= comp_sum_s16;
    end
    for (int stage = 1; stage < COMP_SUM_DELAY; stage++) begin
      if (comp_valid_q[stage-1]) begin
        comp_sum_q[stage] <= comp_sum_q[stage-1];
      end
    end
  end

  assign top_sum_s21    = top_sum_q[TOP_SUM_DELAY-1];
  assign comp_sum_s18   = comp_sum_q[COMP_SUM_DELAY-1];
  assign tail_valid_s18 = error_valid_s18 && comp_valid_q[COMP_SUM_DELAY-1];

  // Tail and rounded result
  ina_fp32_add u_tail (
      .clk         (clk),
      .rst_n       (rst_n),
      .op_valid_s0 (tail_valid_s18),
      .op_a_s0     (error_s18),
      .op_b_s0     (comp_sum_s18),
      .res_valid_s3(tail_valid_s21),
      .res_sum_s3  (tail_s21)
  );

  assign result_valid_s21 = tail_valid_s21 && top_valid_q[TOP_SUM_DELAY-1];

  ina_fp32_add u_result (
      .clk         (clk),
      .rst_n       (rst_n),
      .op_valid_s0 (result_valid_s21),
      .op_a_s0     (top_sum_s21),
      .op_b_s0     (tail_s21),
      .res_valid_s3(fold_dp_result_valid_s24),
      .res_sum_s3  (fold_dp_result_s24)
  );

endmodule
