// Miter of the commit unit against its copy with mutant m13, from reset

module ina_formal_m13
  import ina_pkg::*;
#(
  parameter int unsigned NUM_FLOWS = 2,
  parameter int unsigned NUM_SLOTS = 4
) (
  input logic                                               clk,
  input logic                                               rst_n,
  input logic              [NUM_LANES-1:0]                  ingress_commit_req_valid,
  input ina_commit_req_t   [NUM_LANES-1:0]                  ingress_commit_req,
  input ina_entry_status_t [NUM_LANES-1:0][NUM_ENTRIES-1:0] ingress_commit_entries,
  input logic                                               egress_commit_resend_ready,
  input logic                                               sched_commit_abort_ready,
  input logic                                               egress_commit_flow_busy,
  input logic                                               ctrl_commit_op_valid,
  input ina_op_req_t                                        ctrl_commit_op
);

  // Outputs of one copy
  typedef struct packed {
    logic [NUM_LANES-1:0]            verdict_valid;
    ina_verdict_t [NUM_LANES-1:0]    verdict;
    logic                            resend_valid;
    ina_send_desc_t                  resend;
    logic                            abort_valid;
    ina_abort_req_t                  abort;
    logic [FLOW_W-1:0]               flow_query;
    logic                            op_ready;
    logic                            op_resp_valid;
    ina_op_resp_t                    op_resp;
    logic                            teardown_done_valid;
    logic [FLOW_W-1:0]               teardown_done_flow;
    ina_flow_state_e [NUM_FLOWS-1:0] flow_state;
    logic                            drop_valid;
    ina_drop_e                       drop;
  } commit_outputs_t;

  // The proof starts in reset. This module never runs in the simulator, so
  // the initial value is safe here.
  /* verilator lint_off PROCASSINIT */
  logic            first_q = 1'b1;
  /* verilator lint_on PROCASSINIT */
  commit_outputs_t design_outputs;
  commit_outputs_t mutant_outputs;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  assume property (@(posedge clk) !first_q || !rst_n);

  ina_commit #(
    .NUM_FLOWS(NUM_FLOWS),
    .NUM_SLOTS(NUM_SLOTS)
  ) u_design (
    .clk                            (clk),
    .rst_n                          (rst_n),
    .ingress_commit_req_valid       (ingress_commit_req_valid),
    .ingress_commit_req             (ingress_commit_req),
    .commit_ingress_verdict_valid   (design_outputs.verdict_valid),
    .commit_ingress_verdict         (design_outputs.verdict),
    .ingress_commit_entries         (ingress_commit_entries),
    .commit_egress_resend_valid     (design_outputs.resend_valid),
    .commit_egress_resend           (design_outputs.resend),
    .egress_commit_resend_ready     (egress_commit_resend_ready),
    .commit_sched_abort_valid       (design_outputs.abort_valid),
    .commit_sched_abort             (design_outputs.abort),
    .sched_commit_abort_ready       (sched_commit_abort_ready),
    .commit_egress_flow_query       (design_outputs.flow_query),
    .egress_commit_flow_busy        (egress_commit_flow_busy),
    .ctrl_commit_op_valid           (ctrl_commit_op_valid),
    .ctrl_commit_op                 (ctrl_commit_op),
    .commit_ctrl_op_ready           (design_outputs.op_ready),
    .commit_ctrl_op_resp_valid      (design_outputs.op_resp_valid),
    .commit_ctrl_op_resp            (design_outputs.op_resp),
    .commit_ctrl_teardown_done_valid(design_outputs.teardown_done_valid),
    .commit_ctrl_teardown_done_flow (design_outputs.teardown_done_flow),
    .commit_ctrl_flow_state         (design_outputs.flow_state),
    .commit_ctrl_drop_valid         (design_outputs.drop_valid),
    .commit_ctrl_drop               (design_outputs.drop)
  );

  ina_commit_m13 #(
    .NUM_FLOWS(NUM_FLOWS),
    .NUM_SLOTS(NUM_SLOTS)
  ) u_mutant (
    .clk                            (clk),
    .rst_n                          (rst_n),
    .ingress_commit_req_valid       (ingress_commit_req_valid),
    .ingress_commit_req             (ingress_commit_req),
    .commit_ingress_verdict_valid   (mutant_outputs.verdict_valid),
    .commit_ingress_verdict         (mutant_outputs.verdict),
    .ingress_commit_entries         (ingress_commit_entries),
    .commit_egress_resend_valid     (mutant_outputs.resend_valid),
    .commit_egress_resend           (mutant_outputs.resend),
    .egress_commit_resend_ready     (egress_commit_resend_ready),
    .commit_sched_abort_valid       (mutant_outputs.abort_valid),
    .commit_sched_abort             (mutant_outputs.abort),
    .sched_commit_abort_ready       (sched_commit_abort_ready),
    .commit_egress_flow_query       (mutant_outputs.flow_query),
    .egress_commit_flow_busy        (egress_commit_flow_busy),
    .ctrl_commit_op_valid           (ctrl_commit_op_valid),
    .ctrl_commit_op                 (ctrl_commit_op),
    .commit_ctrl_op_ready           (mutant_outputs.op_ready),
    .commit_ctrl_op_resp_valid      (mutant_outputs.op_resp_valid),
    .commit_ctrl_op_resp            (mutant_outputs.op_resp),
    .commit_ctrl_teardown_done_valid(mutant_outputs.teardown_done_valid),
    .commit_ctrl_teardown_done_flow (mutant_outputs.teardown_done_flow),
    .commit_ctrl_flow_state         (mutant_outputs.flow_state),
    .commit_ctrl_drop_valid         (mutant_outputs.drop_valid),
    .commit_ctrl_drop               (mutant_outputs.drop)
  );

  // Same outputs in every cycle out of reset. The other checks are the
  // induction lemmas: both copies hold the same state, except that the mutated
  // register may differ while C3 is empty. They name every register of the
  // commit unit, so a register added there must be added here, or the
  // induction fails.
  always_comb begin
    if (rst_n) begin
      assert (design_outputs == mutant_outputs);
      assert (u_design.u_teardown.done_flow_q == u_mutant.u_teardown.done_flow_q);
      assert (u_design.u_teardown.done_valid_q == u_mutant.u_teardown.done_valid_q);
      assert (u_design.u_teardown.abort_q == u_mutant.u_teardown.abort_q);
      assert (u_design.u_teardown.abort_valid_q == u_mutant.u_teardown.abort_valid_q);
      assert (u_design.u_teardown.walk_last_q == u_mutant.u_teardown.walk_last_q);
      assert (u_design.u_teardown.walk_slot_q == u_mutant.u_teardown.walk_slot_q);
      assert (u_design.u_teardown.walk_group_tag_q == u_mutant.u_teardown.walk_group_tag_q);
      assert (u_design.u_teardown.walk_log2_window_q == u_mutant.u_teardown.walk_log2_window_q);
      assert (u_design.u_teardown.walk_base_q == u_mutant.u_teardown.walk_base_q);
      assert (u_design.u_teardown.walk_flow_q == u_mutant.u_teardown.walk_flow_q);
      assert (u_design.u_teardown.walk_state_q == u_mutant.u_teardown.walk_state_q);
      assert (u_design.u_slot_table.release_range_q == u_mutant.u_slot_table.release_range_q);
      assert (u_design.u_slot_table.setup_range_q == u_mutant.u_slot_table.setup_range_q);
      assert (u_design.u_slot_table.slot_entry_q == u_mutant.u_slot_table.slot_entry_q);
      assert (u_design.u_flow_table.flow_cfg_q == u_mutant.u_flow_table.flow_cfg_q);
      assert (u_design.u_flow_table.flow_state_q == u_mutant.u_flow_table.flow_state_q);
      assert (u_design.op_resp_q == u_mutant.op_resp_q);
      assert (u_design.op_resp_valid_q == u_mutant.op_resp_valid_q);
      assert (u_design.op_status_q == u_mutant.op_status_q);
      assert (u_design.op_q == u_mutant.op_q);
      assert (u_design.op_write_q == u_mutant.op_write_q);
      assert (u_design.op_check_q == u_mutant.op_check_q);
      assert (u_design.op_ready_q == u_mutant.op_ready_q);
      assert (u_design.resend_c4 == u_mutant.resend_c4);
      assert (u_design.resend_valid_c4 == u_mutant.resend_valid_c4);
      assert (u_design.drop_reason_c4 == u_mutant.drop_reason_c4);
      assert (u_design.drop_valid_c4 == u_mutant.drop_valid_c4);
      assert (u_design.flow_c4 == u_mutant.flow_c4);
      assert (u_design.flow_active_c4 == u_mutant.flow_active_c4);
      assert (u_design.verdict_c4 == u_mutant.verdict_c4);
      assert (u_design.verdict_lane_c4 == u_mutant.verdict_lane_c4);
      assert (u_design.verdict_valid_c4 == u_mutant.verdict_valid_c4);
      assert (u_design.stamp_q == u_mutant.stamp_q);
      assert (u_design.rank_in_mask_c3 == u_mutant.rank_in_mask_c3);
      assert (u_design.start_diff_c3 == u_mutant.start_diff_c3);
      assert (u_design.tag_diff_c3 == u_mutant.tag_diff_c3);
      assert (u_design.slot_entry_c3 == u_mutant.slot_entry_c3);
      assert (u_design.slot_c3 == u_mutant.slot_c3);
      assert (u_design.flow_c3 == u_mutant.flow_c3);
      assert (u_design.token_c3 == u_mutant.token_c3);
      assert (u_design.valid_c3 == u_mutant.valid_c3);
      assert (u_design.slot_select_c2 == u_mutant.slot_select_c2);
      assert (u_design.slot_c2 == u_mutant.slot_c2);
      assert (u_design.seq_step_c2 == u_mutant.seq_step_c2);
      assert (u_design.start_c2 == u_mutant.start_c2);
      assert (u_design.flow_c2 == u_mutant.flow_c2);
      assert (u_design.token_c2 == u_mutant.token_c2);
      assert (u_design.valid_c2 == u_mutant.valid_c2);
      assert (u_design.token_c1 == u_mutant.token_c1);
      assert (u_design.valid_c1 == u_mutant.valid_c1);
      assert (u_design.hold_req_q == u_mutant.hold_req_q);
      assert (u_design.hold_valid_q == u_mutant.hold_valid_q);
      assert (!u_design.valid_c3 || (u_design.rank_in_bitmap_c3 == u_mutant.rank_in_bitmap_c3));
    end
  end

endmodule
