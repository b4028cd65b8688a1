// Reduction datapath
//
// A pass streams its four element groups through 16 element lanes, one group
// a cycle. In each lane two update units apply the pass's contributions to
// their phase accumulators, and a completing or abort pass then folds the four
// phases of the group into its rounded result. Every step sits at a fixed
// offset from the group's issue, so nothing stalls.
module ina_datapath
  import ina_pkg::*;
#(
    // Fewer element lanes than a group holds build a narrower datapath for
    // layout alone. Elements past ELEMENT_LANES then read as zero.
    parameter int unsigned ELEMENT_LANES = GROUP_ELEMS,
    localparam int unsigned DATA_W = ELEMENT_LANES * FP_W
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        sched_dp_pass_valid,
    input  ina_pass_t                                   sched_dp_pass,
    output logic            [NUM_LANES-1:0]             dp_ingress_rd_valid,
    output ina_ingress_rd_t [NUM_LANES-1:0]             dp_ingress_rd,
    input  logic            [NUM_LANES-1:0][DATA_W-1:0] ingress_dp_rd_data,
    output logic                                        dp_egress_result_valid,
    output ina_result_wr_t                              dp_egress_result
);

  localparam int unsigned CTRL_STAGES = 9;
  localparam int unsigned RESULT_STAGE = 24;
  localparam int unsigned FRAC_W = 23;

  if (ELEMENT_LANES == 0 || ELEMENT_LANES > GROUP_ELEMS) begin : g_size_check
    $fatal(1, "ina_datapath: ELEMENT_LANES %0d is outside 1 to %0d", ELEMENT_LANES, GROUP_ELEMS);
  end

  // Per-group control, from issue to the C write
  typedef struct packed {
    logic [NUM_LANES-1:0]                 update;
    logic [NUM_LANES-1:0][PHASE_W-1:0]    phase;
    logic [NUM_LANES-1:0]                 identity;
    logic [NUM_PHASES-1:0][NUM_LANES-1:0] source;
    logic [NUM_PHASES-1:0]                load;
    logic [NUM_PHASES-1:0]                take_ram;
    logic                                 write;
    logic                                 fold;
    logic [SLOT_W-1:0]                    slot;
    logic [GROUP_IDX_W-1:0]               group;
  } group_ctrl_t;

  // Folded group, from issue to the egress
  typedef struct packed {
    logic [SLOT_W-1:0]      slot;
    logic [SEQ_W-1:0]       seq;
    logic [GROUP_IDX_W-1:0] group;
  } result_tag_t;

  // Sequencing
  logic                                           pass_active_q;
  logic        [  GROUP_IDX_W-1:0]                pass_group_q;
  ina_pass_t                                      pass_q;
  logic                                           issue_valid_s0;
  ina_pass_t                                      issue_pass_s0;
  logic        [  GROUP_IDX_W-1:0]                issue_group_s0;
  group_ctrl_t                                    issue_ctrl_s0;
  result_tag_t                                    issue_tag_s0;
  logic        [    CTRL_STAGES:1]                ctrl_valid_q;
  group_ctrl_t [    CTRL_STAGES:1]                ctrl_q;
  logic        [   RESULT_STAGE:1]                tag_valid_q;
  result_tag_t [   RESULT_STAGE:1]                tag_q;

  // Accumulator store ports
  logic        [   NUM_PHASES-1:0]                dp_acc_sum_update_rd_en;
  logic        [       SLOT_W-1:0]                dp_acc_sum_update_rd_slot;
  logic        [  GROUP_IDX_W-1:0]                dp_acc_sum_update_rd_group;
  logic        [   NUM_PHASES-1:0][   DATA_W-1:0] acc_dp_sum_update_rd_data;
  logic        [   NUM_PHASES-1:0]                dp_acc_sum_fold_rd_en;
  logic        [       SLOT_W-1:0]                dp_acc_sum_fold_rd_slot;
  logic        [  GROUP_IDX_W-1:0]                dp_acc_sum_fold_rd_group;
  logic        [   NUM_PHASES-1:0][   DATA_W-1:0] acc_dp_sum_fold_rd_data;
  logic        [   NUM_PHASES-1:0]                dp_acc_sum_wr_en;
  logic        [       SLOT_W-1:0]                dp_acc_sum_wr_slot;
  logic        [  GROUP_IDX_W-1:0]                dp_acc_sum_wr_group;
  logic        [   NUM_PHASES-1:0][   DATA_W-1:0] dp_acc_sum_wr_data;
  logic        [   NUM_PHASES-1:0]                dp_acc_comp_update_rd_en;
  logic        [       SLOT_W-1:0]                dp_acc_comp_update_rd_slot;
  logic        [  GROUP_IDX_W-1:0]                dp_acc_comp_update_rd_group;
  logic        [   NUM_PHASES-1:0][   DATA_W-1:0] acc_dp_comp_update_rd_data;
  logic        [   NUM_PHASES-1:0]                dp_acc_comp_fold_rd_en;
  logic        [       SLOT_W-1:0]                dp_acc_comp_fold_rd_slot;
  logic        [  GROUP_IDX_W-1:0]                dp_acc_comp_fold_rd_group;
  logic        [   NUM_PHASES-1:0][   DATA_W-1:0] acc_dp_comp_fold_rd_data;
  logic        [   NUM_PHASES-1:0]                dp_acc_comp_wr_en;
  logic        [       SLOT_W-1:0]                dp_acc_comp_wr_slot;
  logic        [  GROUP_IDX_W-1:0]                dp_acc_comp_wr_group;
  logic        [   NUM_PHASES-1:0][   DATA_W-1:0] dp_acc_comp_wr_data;

  // Element lanes
  logic        [    NUM_LANES-1:0]                update_valid_s1;
  logic        [    NUM_LANES-1:0][   DATA_W-1:0] update_sum_s1;
  logic        [    NUM_LANES-1:0]                update_comp_valid_s5;
  logic        [    NUM_LANES-1:0][   DATA_W-1:0] update_comp_s5;
  logic        [    NUM_LANES-1:0][   DATA_W-1:0] update_sum_s6;
  logic        [    NUM_LANES-1:0][   DATA_W-1:0] update_comp_s9;
  logic        [   NUM_PHASES-1:0]                fold_take_ram_s4;
  logic        [   NUM_PHASES-1:0]                fold_take_ram_s5;
  logic        [   NUM_PHASES-1:0]                fold_take_ram_s6;
  logic        [   NUM_PHASES-1:0]                fold_take_ram_s8;
  logic        [   NUM_PHASES-1:0]                fold_take_ram_s9;
  logic        [   NUM_PHASES-1:0][NUM_LANES-1:0] fold_take_update_s6;
  logic        [   NUM_PHASES-1:0][NUM_LANES-1:0] fold_take_update_s9;
  logic                                           fold_valid_s6;
  logic                                           fold_valid_s9;
  logic        [ELEMENT_LANES-1:0]                fold_result_valid_s24;
  logic        [ELEMENT_LANES-1:0][     FP_W-1:0] fold_result_s24;
  logic        [ELEMENT_LANES-1:0]                fold_nan_s24;

  // Result group
  logic                                           result_valid_q;
  result_tag_t                                    result_tag_q;
  logic                                           result_invalid_q;
  logic        [ELEMENT_LANES-1:0][     FP_W-1:0] result_data_q;

  // Pass sequencing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_active_q <= 1'b0;
      pass_group_q  <= '0;
    end else if (sched_dp_pass_valid) begin
      pass_active_q <= 1'b1;
      pass_group_q  <= GROUP_IDX_W'(1);
    end else if (pass_active_q) begin
      pass_active_q <= pass_group_q != GROUP_IDX_W'(NUM_GROUPS - 1);
      pass_group_q  <= pass_group_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (sched_dp_pass_valid) begin
      pass_q <= sched_dp_pass;
    end
  end

  // Group issue
  assign issue_valid_s0 = sched_dp_pass_valid || pass_active_q;
  assign issue_pass_s0  = sched_dp_pass_valid ? sched_dp_pass : pass_q;
  assign issue_group_s0 = sched_dp_pass_valid ? '0 : pass_group_q;

  always_comb begin
    issue_ctrl_s0        = '0;
    issue_ctrl_s0.write  = issue_pass_s0.kind == PASS_REGULAR;
    issue_ctrl_s0.fold   = issue_pass_s0.kind == PASS_COMPLETE || issue_pass_s0.kind == PASS_ABORT;
    issue_ctrl_s0.slot   = issue_pass_s0.slot;
    issue_ctrl_s0.group  = issue_group_s0;
    issue_ctrl_s0.update = issue_pass_s0.use_lane;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      issue_ctrl_s0.phase[lane]    = issue_pass_s0.count[lane][PHASE_W-1:0];
      issue_ctrl_s0.identity[lane] = issue_pass_s0.count[lane] < COUNT_W'(NUM_PHASES);
    end
    for (int phase = 0; phase < NUM_PHASES; phase++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        issue_ctrl_s0.source[phase][lane] = issue_pass_s0.use_lane[lane]
            && issue_ctrl_s0.phase[lane] == PHASE_W'(phase);
      end
      issue_ctrl_s0.load[phase] = |(issue_ctrl_s0.source[phase] & ~issue_ctrl_s0.identity);
      issue_ctrl_s0.take_ram[phase] = issue_ctrl_s0.fold && issue_ctrl_s0.source[phase] == '0
          && COUNT_W'(phase) < issue_pass_s0.total;
    end
  end

  assign issue_tag_s0.slot  = issue_pass_s0.slot;
  assign issue_tag_s0.seq   = issue_pass_s0.seq;
  assign issue_tag_s0.group = issue_group_s0;

  // Ingress reads
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_ingress_rd
    assign dp_ingress_rd_valid[lane] = issue_valid_s0 && issue_pass_s0.use_lane[lane];
    assign dp_ingress_rd[lane].entry = issue_pass_s0.entry[lane];
    assign dp_ingress_rd[lane].group = issue_group_s0;
    assign dp_ingress_rd[lane].last  = issue_group_s0 == GROUP_IDX_W'(NUM_GROUPS - 1);
  end

  // Control pipe
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_valid_q <= '0;
      tag_valid_q  <= '0;
    end else begin
      ctrl_valid_q <= {ctrl_valid_q[CTRL_STAGES-1:1], issue_valid_s0};
      tag_valid_q  <= {tag_valid_q[RESULT_STAGE-1:1], issue_valid_s0 && issue_ctrl_s0.fold};
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid_s0) begin
      ctrl_q[1] <= issue_ctrl_s0;
    end
    for (int stage = 2; stage <= CTRL_STAGES; stage++) begin
      if (ctrl_valid_q[stage-1]) begin
        ctrl_q[stage] <= ctrl_q[stage-1];
      end
    end
    if (issue_valid_s0 && issue_ctrl_s0.fold) begin
      tag_q[1] <= issue_tag_s0;
    end
    for (int stage = 2; stage <= RESULT_STAGE; stage++) begin
      if (tag_valid_q[stage-1]) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  // Accumulator reads and writes
  //
  // An S word read at s0 is written at s6 and a C word read at s4 is written at
  // s9, so the two loops close in seven and six cycles. A (slot, phase) pair
  // comes back at the earliest eight cycles later, after two merged passes.
  // We read the folded phases at s3 and s7, late enough that every write of a
  // pass issued four or more cycles before has landed, and still inside the
  // four-cycle read window that the group's RAM gives this pass.
  always_comb begin
    for (int phase = 0; phase < NUM_PHASES; phase++) begin
      dp_acc_sum_update_rd_en[phase] = issue_valid_s0 && issue_ctrl_s0.load[phase];
      dp_acc_sum_fold_rd_en[phase] = ctrl_valid_q[3] && ctrl_q[3].take_ram[phase];
      dp_acc_comp_update_rd_en[phase] = ctrl_valid_q[4] && ctrl_q[4].load[phase];
      dp_acc_comp_fold_rd_en[phase] = ctrl_valid_q[7] && ctrl_q[7].take_ram[phase];
      dp_acc_sum_wr_en[phase] = ctrl_valid_q[6] && ctrl_q[6].write && |ctrl_q[6].source[phase];
      dp_acc_comp_wr_en[phase] = ctrl_valid_q[9] && ctrl_q[9].write && |ctrl_q[9].source[phase];
      dp_acc_sum_wr_data[phase] = '0;
      dp_acc_comp_wr_data[phase] = '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (ctrl_q[6].source[phase][lane]) begin
          dp_acc_sum_wr_data[phase] = update_sum_s6[lane];
        end
        if (ctrl_q[9].source[phase][lane]) begin
          dp_acc_comp_wr_data[phase] = update_comp_s9[lane];
        end
      end
    end
  end

  assign dp_acc_sum_update_rd_slot   = issue_ctrl_s0.slot;
  assign dp_acc_sum_update_rd_group  = issue_ctrl_s0.group;
  assign dp_acc_sum_fold_rd_slot     = ctrl_q[3].slot;
  assign dp_acc_sum_fold_rd_group    = ctrl_q[3].group;
  assign dp_acc_sum_wr_slot          = ctrl_q[6].slot;
  assign dp_acc_sum_wr_group         = ctrl_q[6].group;
  assign dp_acc_comp_update_rd_slot  = ctrl_q[4].slot;
  assign dp_acc_comp_update_rd_group = ctrl_q[4].group;
  assign dp_acc_comp_fold_rd_slot    = ctrl_q[7].slot;
  assign dp_acc_comp_fold_rd_group   = ctrl_q[7].group;
  assign dp_acc_comp_wr_slot         = ctrl_q[9].slot;
  assign dp_acc_comp_wr_group        = ctrl_q[9].group;

  ina_acc_store #(
      .ELEMENT_LANES(ELEMENT_LANES)
  ) u_acc_store (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .dp_acc_sum_update_rd_en    (dp_acc_sum_update_rd_en),
      .dp_acc_sum_update_rd_slot  (dp_acc_sum_update_rd_slot),
      .dp_acc_sum_update_rd_group (dp_acc_sum_update_rd_group),
      .acc_dp_sum_update_rd_data  (acc_dp_sum_update_rd_data),
      .dp_acc_sum_fold_rd_en      (dp_acc_sum_fold_rd_en),
      .dp_acc_sum_fold_rd_slot    (dp_acc_sum_fold_rd_slot),
      .dp_acc_sum_fold_rd_group   (dp_acc_sum_fold_rd_group),
      .acc_dp_sum_fold_rd_data    (acc_dp_sum_fold_rd_data),
      .dp_acc_sum_wr_en           (dp_acc_sum_wr_en),
      .dp_acc_sum_wr_slot         (dp_acc_sum_wr_slot),
      .dp_acc_sum_wr_group        (dp_acc_sum_wr_group),
      .dp_acc_sum_wr_data         (dp_acc_sum_wr_data),
      .dp_acc_comp_update_rd_en   (dp_acc_comp_update_rd_en),
      .dp_acc_comp_update_rd_slot (dp_acc_comp_update_rd_slot),
      .dp_acc_comp_update_rd_group(dp_acc_comp_update_rd_group),
      .acc_dp_comp_update_rd_data (acc_dp_comp_update_rd_data),
      .dp_acc_comp_fold_rd_en     (dp_acc_comp_fold_rd_en),
      .dp_acc_comp_fold_rd_slot   (dp_acc_comp_fold_rd_slot),
      .dp_acc_comp_fold_rd_group  (dp_acc_comp_fold_rd_group),
      .acc_dp_comp_fold_rd_data   (acc_dp_comp_fold_rd_data),
      .dp_acc_comp_wr_en          (dp_acc_comp_wr_en),
      .dp_acc_comp_wr_slot        (dp_acc_comp_wr_slot),
      .dp_acc_comp_wr_group       (dp_acc_comp_wr_group),
      .dp_acc_comp_wr_data        (dp_acc_comp_wr_data)
  );

  // Update operands, each lane picking the bank of its phase
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_update_operand
    assign update_valid_s1[lane]      = ctrl_valid_q[1] && ctrl_q[1].update[lane];
    assign update_sum_s1[lane]        = acc_dp_sum_update_rd_data[ctrl_q[1].phase[lane]];
    assign update_comp_valid_s5[lane] = ctrl_valid_q[5] && ctrl_q[5].update[lane];
    assign update_comp_s5[lane]       = acc_dp_comp_update_rd_data[ctrl_q[5].phase[lane]];
  end

  // Fold operand selects
  assign fold_take_ram_s4    = ctrl_valid_q[4] ? ctrl_q[4].take_ram : '0;
  assign fold_take_ram_s5    = ctrl_valid_q[5] ? ctrl_q[5].take_ram : '0;
  assign fold_take_ram_s6    = ctrl_q[6].take_ram;
  assign fold_take_ram_s8    = ctrl_valid_q[8] ? ctrl_q[8].take_ram : '0;
  assign fold_take_ram_s9    = ctrl_q[9].take_ram;
  assign fold_take_update_s6 = ctrl_q[6].fold ? ctrl_q[6].source : '0;
  assign fold_take_update_s9 = ctrl_q[9].fold ? ctrl_q[9].source : '0;
  assign fold_valid_s6       = ctrl_valid_q[6] && ctrl_q[6].fold;
  assign fold_valid_s9       = ctrl_valid_q[9] && ctrl_q[9].fold;

  // Element lanes
  for (genvar element = 0; element < ELEMENT_LANES; element++) begin : g_element
    logic [NUM_PHASES-1:0][FP_W-1:0] ram_sum_s4;
    logic [NUM_PHASES-1:0][FP_W-1:0] ram_comp_s8;
    logic [ NUM_LANES-1:0][FP_W-1:0] lane_sum_s6;
    logic [ NUM_LANES-1:0][FP_W-1:0] lane_comp_s9;

    for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_update
      ina_phase_update u_phase_update (
          .clk                    (clk),
          .rst_n                  (rst_n),
          .dp_update_valid_s1     (update_valid_s1[lane]),
          .dp_update_element_s1   (ingress_dp_rd_data[lane][element*FP_W+:FP_W]),
          .dp_update_sum_s1       (update_sum_s1[lane][element*FP_W+:FP_W]),
          .dp_update_identity_s1  (ctrl_q[1].identity[lane]),
          .dp_update_comp_valid_s5(update_comp_valid_s5[lane]),
          .dp_update_comp_s5      (update_comp_s5[lane][element*FP_W+:FP_W]),
          .dp_update_identity_s5  (ctrl_q[5].identity[lane]),
          .update_dp_sum_s6       (lane_sum_s6[lane]),
          .update_dp_comp_s9      (lane_comp_s9[lane])
      );

      assign update_sum_s6[lane][element*FP_W+:FP_W]  = lane_sum_s6[lane];
      assign update_comp_s9[lane][element*FP_W+:FP_W] = lane_comp_s9[lane];
    end

    for (genvar phase = 0; phase < NUM_PHASES; phase++) begin : g_phase
      assign ram_sum_s4[phase]  = acc_dp_sum_fold_rd_data[phase][element*FP_W+:FP_W];
      assign ram_comp_s8[phase] = acc_dp_comp_fold_rd_data[phase][element*FP_W+:FP_W];
    end

    ina_fold u_fold (
        .clk                     (clk),
        .rst_n                   (rst_n),
        .dp_fold_ram_sum_s4      (ram_sum_s4),
        .dp_fold_take_ram_s4     (fold_take_ram_s4),
        .dp_fold_take_ram_s5     (fold_take_ram_s5),
        .dp_fold_take_ram_s6     (fold_take_ram_s6),
        .dp_fold_take_update_s6  (fold_take_update_s6),
        .dp_fold_update_sum_s6   (lane_sum_s6),
        .dp_fold_valid_s6        (fold_valid_s6),
        .dp_fold_ram_comp_s8     (ram_comp_s8),
        .dp_fold_take_ram_s8     (fold_take_ram_s8),
        .dp_fold_take_ram_s9     (fold_take_ram_s9),
        .dp_fold_take_update_s9  (fold_take_update_s9),
        .dp_fold_update_comp_s9  (lane_comp_s9),
        .dp_fold_valid_s9        (fold_valid_s9),
        .fold_dp_result_valid_s24(fold_result_valid_s24[element]),
        .fold_dp_result_s24      (fold_result_s24[element])
    );

    assign fold_nan_s24[element] = fold_result_s24[element][FP_W-2:FRAC_W] == '1
        && fold_result_s24[element][FRAC_W-1:0] != '0;
  end

  // Result group out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= tag_valid_q[RESULT_STAGE];
    end
  end

  always_ff @(posedge clk) begin
    if (tag_valid_q[RESULT_STAGE]) begin
      result_tag_q     <= tag_q[RESULT_STAGE];
      result_invalid_q <= |(fold_nan_s24 & fold_result_valid_s24);
    end
    for (int element = 0; element < ELEMENT_LANES; element++) begin
      if (fold_result_valid_s24[element]) begin
        result_data_q[element] <= fold_result_s24[element];
      end
    end
  end

  assign dp_egress_result_valid   = result_valid_q;
  assign dp_egress_result.slot    = result_tag_q.slot;
  assign dp_egress_result.seq     = result_tag_q.seq;
  assign dp_egress_result.group   = result_tag_q.group;
  assign dp_egress_result.invalid = result_invalid_q;
  assign dp_egress_result.data    = GROUP_W'(result_data_q);

endmodule
