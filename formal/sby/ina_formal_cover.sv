// Cases the proof environment must reach

// The checks sample the asynchronous reset to stay quiet while it is
// asserted, and read only some fields of the wide structs.
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off UNUSEDSIGNAL */
module ina_formal_cover
  import ina_pkg::*;
#(
  // These shadow the package sizes on purpose, as in the commit unit
  /* verilator lint_off VARHIDDEN */
  parameter int unsigned NUM_FLOWS = ina_pkg::NUM_FLOWS,
  parameter int unsigned NUM_SLOTS = ina_pkg::NUM_SLOTS
  /* verilator lint_on VARHIDDEN */
) (
  input logic                            clk,
  input logic                            rst_n,
  input logic            [NUM_LANES-1:0] ingress_commit_req_valid,
  input logic            [NUM_LANES-1:0] commit_ingress_verdict_valid,
  input ina_verdict_t    [NUM_LANES-1:0] commit_ingress_verdict,
  input logic                            commit_egress_resend_valid,
  input logic                            commit_ctrl_drop_valid,
  input ina_drop_e                       commit_ctrl_drop,
  input logic                            commit_ctrl_teardown_done_valid,
  input ina_slot_entry_t [NUM_SLOTS-1:0] slot_entries,
  input logic                            forward,
  input logic            [NUM_FLOWS-1:0] flow_owned,
  input logic                            setup_done,
  input ina_flow_cfg_t                   setup_cfg
);

  logic                            verdict_any;
  logic            [   LANE_W-1:0] verdict_lane;
  ina_verdict_t                    verdict;
  logic                            applied_q;
  logic            [   SLOT_W-1:0] applied_slot_q;
  ina_slot_entry_t [NUM_SLOTS-1:0] slot_entries_q;

  assign verdict_any  = |commit_ingress_verdict_valid;
  assign verdict_lane = commit_ingress_verdict_valid[1] ? LANE_W'(1) : LANE_W'(0);
  assign verdict      = commit_ingress_verdict[verdict_lane];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      applied_q      <= 1'b0;
      applied_slot_q <= '0;
      slot_entries_q <= '0;
    end else begin
      applied_q      <= verdict_any && verdict.applied;
      applied_slot_q <= verdict.slot;
      slot_entries_q <= slot_entries;
    end
  end

  // Both flows set up, a window of 4 and a three-worker group
  cover property (@(posedge clk) rst_n && (&flow_owned));
  cover property (@(posedge clk) rst_n && setup_done && (setup_cfg.log2_window == LOG2W_W'(2)));
  cover property (@(posedge clk) rst_n && setup_done && (setup_cfg.mask == MASK_W'(3'b111)));

  // A tie, and two applied verdicts in a row on one slot through the forward
  cover property (@(posedge clk) rst_n && (&ingress_commit_req_valid));
  cover property (@(posedge clk)
    rst_n && verdict_any && verdict.applied && applied_q && (verdict.slot == applied_slot_q));
  cover property (@(posedge clk) rst_n && forward);

  // Completion, the next generation and a retransmit
  cover property (@(posedge clk) rst_n && verdict_any && verdict.complete);
  cover property (@(posedge clk)
    rst_n && (slot_entries_q[0].state == SLOT_DONE) && (slot_entries[0].state == SLOT_ACTIVE));
  cover property (@(posedge clk) rst_n && commit_egress_resend_valid);

  // Sequence wrap inside a window, a rank outside the mask and a teardown
  cover property (@(posedge clk)
    rst_n && (slot_entries_q[1].state == SLOT_DONE) && (slot_entries[1].state != SLOT_DONE)
    && (slot_entries[1].state != SLOT_FREE) && (slot_entries[1].tag < slot_entries_q[1].tag));
  cover property (@(posedge clk) rst_n && commit_ctrl_drop_valid && (commit_ctrl_drop == DROP_RANK));
  cover property (@(posedge clk) rst_n && commit_ctrl_teardown_done_valid);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on SYNCASYNCNET */

bind ina_commit ina_formal_cover #(
    .NUM_FLOWS(NUM_FLOWS),
    .NUM_SLOTS(NUM_SLOTS)
) u_formal_cover (
  .clk                            (clk),
  .rst_n                          (rst_n),
  .ingress_commit_req_valid       (ingress_commit_req_valid),
  .commit_ingress_verdict_valid   (commit_ingress_verdict_valid),
  .commit_ingress_verdict         (commit_ingress_verdict),
  .commit_egress_resend_valid     (commit_egress_resend_valid),
  .commit_ctrl_drop_valid         (commit_ctrl_drop_valid),
  .commit_ctrl_drop               (commit_ctrl_drop),
  .commit_ctrl_teardown_done_valid(commit_ctrl_teardown_done_valid),
  .slot_entries                   (slot_entries),
  .forward                        (valid_c2 && forward_c2),
  .flow_owned                     (u_formal_env.flow_owned),
  .setup_done                     (u_formal_env.setup_done),
  .setup_cfg                      (u_formal_env.setup_cfg)
);
