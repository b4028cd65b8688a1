// Bound checker of the reduction datapath
// We rebuild the schedule from the passes alone: a regular pass claims the S
// word of each updated phase when its group issues and the C word four
// cycles later, and the claim holds until the write lands. The assertions
// compare the accumulator ports and the result groups against that shadow.
module ina_datapath_chk
  import ina_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              sched_dp_pass_valid,
    input ina_pass_t                         sched_dp_pass,
    input logic            [  NUM_LANES-1:0] dp_ingress_rd_valid,
    input ina_ingress_rd_t [  NUM_LANES-1:0] dp_ingress_rd,
    input logic                              dp_egress_result_valid,
    input ina_result_wr_t                    dp_egress_result,
    input logic            [ NUM_PHASES-1:0] dp_acc_sum_update_rd_en,
    input logic            [     SLOT_W-1:0] dp_acc_sum_update_rd_slot,
    input logic            [GROUP_IDX_W-1:0] dp_acc_sum_update_rd_group,
    input logic            [ NUM_PHASES-1:0] dp_acc_sum_fold_rd_en,
    input logic            [     SLOT_W-1:0] dp_acc_sum_fold_rd_slot,
    input logic            [GROUP_IDX_W-1:0] dp_acc_sum_fold_rd_group,
    input logic            [ NUM_PHASES-1:0] dp_acc_sum_wr_en,
    input logic            [     SLOT_W-1:0] dp_acc_sum_wr_slot,
    input logic            [GROUP_IDX_W-1:0] dp_acc_sum_wr_group,
    input logic            [ NUM_PHASES-1:0] dp_acc_comp_update_rd_en,
    input logic            [     SLOT_W-1:0] dp_acc_comp_update_rd_slot,
    input logic            [GROUP_IDX_W-1:0] dp_acc_comp_update_rd_group,
    input logic            [ NUM_PHASES-1:0] dp_acc_comp_fold_rd_en,
    input logic            [     SLOT_W-1:0] dp_acc_comp_fold_rd_slot,
    input logic            [GROUP_IDX_W-1:0] dp_acc_comp_fold_rd_group,
    input logic            [ NUM_PHASES-1:0] dp_acc_comp_wr_en,
    input logic            [     SLOT_W-1:0] dp_acc_comp_wr_slot,
    input logic            [GROUP_IDX_W-1:0] dp_acc_comp_wr_group
);

  // Offsets from a group's issue, and from a pass's issue to its first result
  localparam int unsigned COMP_TAKE_DELAY = 4;
  localparam int unsigned SUM_WRITE_DELAY = 6;
  localparam int unsigned COMP_WRITE_DELAY = 9;
  localparam int unsigned RESULT_LATENCY = 25;

  typedef struct packed {
    logic              valid;
    logic [SLOT_W-1:0] slot;
    logic [SEQ_W-1:0]  seq;
  } fold_t;

  typedef struct packed {
    logic [NUM_PHASES-1:0]  phases;
    logic [SLOT_W-1:0]      slot;
    logic [GROUP_IDX_W-1:0] group;
  } claim_t;

  logic      [    NUM_GROUPS-1:1]                                history_valid_q;
  ina_pass_t [    NUM_GROUPS-1:1]                                history_q;
  logic      [    NUM_GROUPS-1:0]                                group_valid;
  ina_pass_t [    NUM_GROUPS-1:0]                                group_pass;
  claim_t                                                        sum_claim;
  claim_t    [COMP_WRITE_DELAY:1]                                claim_q;
  claim_t                                                        comp_claim;
  claim_t                                                        sum_write_claim;
  claim_t                                                        comp_write_claim;
  logic      [    NUM_PHASES-1:0][NUM_GROUPS-1:0][NUM_SLOTS-1:0] sum_pending_q;
  logic      [    NUM_PHASES-1:0][NUM_GROUPS-1:0][NUM_SLOTS-1:0] comp_pending_q;
  fold_t     [  RESULT_LATENCY:1]                                fold_q;

  // Passes of the last three cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_valid_q <= '0;
    end else begin
      history_valid_q <= {history_valid_q[NUM_GROUPS-2:1], sched_dp_pass_valid};
    end
  end

  always_ff @(posedge clk) begin
    history_q <= {history_q[NUM_GROUPS-2:1], sched_dp_pass};
  end

  assign group_valid = {history_valid_q, sched_dp_pass_valid};
  assign group_pass  = {history_q, sched_dp_pass};

  // S claims at group issue
  always_comb begin
    sum_claim = '0;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      if (group_valid[group]) begin
        sum_claim.slot  = group_pass[group].slot;
        sum_claim.group = GROUP_IDX_W'(group);
        if (group_pass[group].kind == PASS_REGULAR) begin
          for (int lane = 0; lane < NUM_LANES; lane++) begin
            if (group_pass[group].use_lane[lane]) begin
              sum_claim.phases[group_pass[group].count[lane][PHASE_W-1:0]] = 1'b1;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_q <= '0;
    end else begin
      claim_q <= {claim_q[COMP_WRITE_DELAY-1:1], sum_claim};
    end
  end

  assign comp_claim       = claim_q[COMP_TAKE_DELAY];
  assign sum_write_claim  = claim_q[SUM_WRITE_DELAY];
  assign comp_write_claim = claim_q[COMP_WRITE_DELAY];

  // Words with a write in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_pending_q  <= '0;
      comp_pending_q <= '0;
    end else begin
      for (int phase = 0; phase < NUM_PHASES; phase++) begin
        if (dp_acc_sum_wr_en[phase]) begin
          sum_pending_q[phase][dp_acc_sum_wr_group][dp_acc_sum_wr_slot] <= 1'b0;
        end
        if (sum_claim.phases[phase]) begin
          sum_pending_q[phase][sum_claim.group][sum_claim.slot] <= 1'b1;
        end
        if (dp_acc_comp_wr_en[phase]) begin
          comp_pending_q[phase][dp_acc_comp_wr_group][dp_acc_comp_wr_slot] <= 1'b0;
        end
        if (comp_claim.phases[phase]) begin
          comp_pending_q[phase][comp_claim.group][comp_claim.slot] <= 1'b1;
        end
      end
    end
  end

  // Folding passes on their way to the egress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fold_q <= '0;
    end else begin
      fold_q <= {
        fold_q[RESULT_LATENCY-1:1],
        fold_t
'{
            valid: sched_dp_pass_valid && sched_dp_pass.kind != PASS_REGULAR,
            slot: sched_dp_pass.slot,
            seq: sched_dp_pass.seq
        }
      };
    end
  end

  // Lint counts the disable condition as a synchronous use of the reset
  /* verilator lint_off SYNCASYNCNET */

  // Passes as the scheduler promises them
  a_pass_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_dp_pass_valid |-> history_valid_q == '0)
  else $error("pass issued less than %0d cycles after the previous one", PASS_CYCLES);

  a_merged_phases :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_dp_pass_valid && sched_dp_pass.use_lane == '1
        |-> sched_dp_pass.count[0][PHASE_W-1:0] != sched_dp_pass.count[1][PHASE_W-1:0])
  else $error("merged pass updates one phase twice");

  a_abort_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
    sched_dp_pass_valid && sched_dp_pass.kind == PASS_ABORT |-> sched_dp_pass.use_lane == '0)
  else $error("abort pass reads an ingress entry");

  // Ingress reads, one group a cycle
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    logic                   expect_valid;
    logic [GROUP_IDX_W-1:0] expect_group;
    logic [    ENTRY_W-1:0] expect_entry;

    always_comb begin
      expect_valid = 1'b0;
      expect_group = '0;
      expect_entry = '0;
      for (int group = 0; group < NUM_GROUPS; group++) begin
        if (group_valid[group] && group_pass[group].use_lane[lane]) begin
          expect_valid = 1'b1;
          expect_group = GROUP_IDX_W'(group);
          expect_entry = group_pass[group].entry[lane];
        end
      end
    end

    a_ingress_rd :
    assert property (@(posedge clk) disable iff (!rst_n)
      dp_ingress_rd_valid[lane] == expect_valid
          && (!expect_valid || (dp_ingress_rd[lane].group == expect_group
              && dp_ingress_rd[lane].entry == expect_entry
              && dp_ingress_rd[lane].last == (expect_group == GROUP_IDX_W'(NUM_GROUPS - 1)))))
    else $error("lane %0d ingress read out of sequence", lane);
  end

  // No accumulator word is read while a write to it is in flight
  for (genvar phase = 0; phase < NUM_PHASES; phase++) begin : g_phase
    a_sum_update_rd :
    assert property (@(posedge clk) disable iff (!rst_n)
      dp_acc_sum_update_rd_en[phase]
          |-> !sum_pending_q[phase][dp_acc_sum_update_rd_group][dp_acc_sum_update_rd_slot])
    else $error("S phase %0d read for update with a write in flight", phase);

    a_sum_fold_rd :
    assert property (@(posedge clk) disable iff (!rst_n)
      dp_acc_sum_fold_rd_en[phase]
          |-> !sum_pending_q[phase][dp_acc_sum_fold_rd_group][dp_acc_sum_fold_rd_slot])
    else $error("S phase %0d read for fold with a write in flight", phase);

    a_comp_update_rd :
    assert property (@(posedge clk) disable iff (!rst_n)
      dp_acc_comp_update_rd_en[phase]
          |-> !comp_pending_q[phase][dp_acc_comp_update_rd_group][dp_acc_comp_update_rd_slot])
    else $error("C phase %0d read for update with a write in flight", phase);

    a_comp_fold_rd :
    assert property (@(posedge clk) disable iff (!rst_n)
      dp_acc_comp_fold_rd_en[phase]
          |-> !comp_pending_q[phase][dp_acc_comp_fold_rd_group][dp_acc_comp_fold_rd_slot])
    else $error("C phase %0d read for fold with a write in flight", phase);

    // One update of a word at a time
    a_sum_claim :
    assert property (@(posedge clk) disable iff (!rst_n)
      sum_claim.phases[phase] |-> !sum_pending_q[phase][sum_claim.group][sum_claim.slot])
    else $error("S phase %0d claimed again before its write", phase);

    a_comp_claim :
    assert property (@(posedge clk) disable iff (!rst_n)
      comp_claim.phases[phase] |-> !comp_pending_q[phase][comp_claim.group][comp_claim.slot])
    else $error("C phase %0d claimed again before its write", phase);

    // The two read ports of a bank never meet on one group RAM
    a_sum_rd_ports :
    assert property (@(posedge clk) disable iff (!rst_n)
      dp_acc_sum_update_rd_en[phase] && dp_acc_sum_fold_rd_en[phase]
          |-> dp_acc_sum_update_rd_group != dp_acc_sum_fold_rd_group)
    else $error("S phase %0d read twice in one group RAM", phase);

    a_comp_rd_ports :
    assert property (@(posedge clk) disable iff (!rst_n)
      dp_acc_comp_update_rd_en[phase] && dp_acc_comp_fold_rd_en[phase]
          |-> dp_acc_comp_update_rd_group != dp_acc_comp_fold_rd_group)
    else $error("C phase %0d read twice in one group RAM", phase);
  end

  // Writes land exactly as claimed
  a_sum_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    dp_acc_sum_wr_en == sum_write_claim.phases
        && (sum_write_claim.phases == '0 || (dp_acc_sum_wr_slot == sum_write_claim.slot
            && dp_acc_sum_wr_group == sum_write_claim.group)))
  else $error("S write does not match its claim");

  a_comp_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    dp_acc_comp_wr_en == comp_write_claim.phases
        && (comp_write_claim.phases == '0 || (dp_acc_comp_wr_slot == comp_write_claim.slot
            && dp_acc_comp_wr_group == comp_write_claim.group)))
  else $error("C write does not match its claim");

  // Result groups, 0 to 3 on consecutive cycles, passes in issue order
  a_result_next :
  assert property (@(posedge clk) disable iff (!rst_n)
    dp_egress_result_valid && dp_egress_result.group != GROUP_IDX_W'(NUM_GROUPS - 1)
        |=> dp_egress_result_valid && dp_egress_result.group == $past(
      dp_egress_result.group
  ) + 1'b1 && dp_egress_result.slot == $past(
      dp_egress_result.slot
  ) && dp_egress_result.seq == $past(
      dp_egress_result.seq
  ))
  else $error("result group %0d not followed by the next group", $past(dp_egress_result.group));

  a_result_previous :
  assert property (@(posedge clk) disable iff (!rst_n)
    dp_egress_result_valid && dp_egress_result.group != '0
        |-> $past(
      dp_egress_result_valid
  ) && $past(
      dp_egress_result.group
  ) + 1'b1 == dp_egress_result.group)
  else $error("result group %0d without its predecessor", dp_egress_result.group);

  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) dp_egress_result_valid |-> !$isunknown(
      dp_egress_result
  ))
  else $error("result group %0d carries unknown bits", dp_egress_result.group);

  a_result_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
    fold_q[RESULT_LATENCY].valid
        |-> dp_egress_result_valid && dp_egress_result.group == '0
            && dp_egress_result.slot == fold_q[RESULT_LATENCY].slot
            && dp_egress_result.seq == fold_q[RESULT_LATENCY].seq)
  else $error("folding pass without its result %0d cycles later", RESULT_LATENCY);

  a_result_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    dp_egress_result_valid && dp_egress_result.group == '0 |-> fold_q[RESULT_LATENCY].valid)
  else $error("result group 0 without a folding pass");

endmodule

bind ina_datapath ina_datapath_chk u_datapath_chk (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .sched_dp_pass_valid        (sched_dp_pass_valid),
    .sched_dp_pass              (sched_dp_pass),
    .dp_ingress_rd_valid        (dp_ingress_rd_valid),
    .dp_ingress_rd              (dp_ingress_rd),
    .dp_egress_result_valid     (dp_egress_result_valid),
    .dp_egress_result           (dp_egress_result),
    .dp_acc_sum_update_rd_en    (dp_acc_sum_update_rd_en),
    .dp_acc_sum_update_rd_slot  (dp_acc_sum_update_rd_slot),
    .dp_acc_sum_update_rd_group (dp_acc_sum_update_rd_group),
    .dp_acc_sum_fold_rd_en      (dp_acc_sum_fold_rd_en),
    .dp_acc_sum_fold_rd_slot    (dp_acc_sum_fold_rd_slot),
    .dp_acc_sum_fold_rd_group   (dp_acc_sum_fold_rd_group),
    .dp_acc_sum_wr_en           (dp_acc_sum_wr_en),
    .dp_acc_sum_wr_slot         (dp_acc_sum_wr_slot),
    .dp_acc_sum_wr_group        (dp_acc_sum_wr_group),
    .dp_acc_comp_update_rd_en   (dp_acc_comp_update_rd_en),
    .dp_acc_comp_update_rd_slot (dp_acc_comp_update_rd_slot),
    .dp_acc_comp_update_rd_group(dp_acc_comp_update_rd_group),
    .dp_acc_comp_fold_rd_en     (dp_acc_comp_fold_rd_en),
    .dp_acc_comp_fold_rd_slot   (dp_acc_comp_fold_rd_slot),
    .dp_acc_comp_fold_rd_group  (dp_acc_comp_fold_rd_group),
    .dp_acc_comp_wr_en          (dp_acc_comp_wr_en),
    .dp_acc_comp_wr_slot        (dp_acc_comp_wr_slot),
    .dp_acc_comp_wr_group       (dp_acc_comp_wr_group)
);
