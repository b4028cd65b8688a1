// Applied at most once, for a (flow, seq, rank) that the solver picks

// The checks sample the asynchronous reset to stay quiet while it is
// asserted, and read only some fields of the wide structs.
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off UNUSEDSIGNAL */
module ina_formal_once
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
  input ina_commit_req_t [NUM_LANES-1:0] ingress_commit_req,
  input logic            [NUM_LANES-1:0] commit_ingress_verdict_valid,
  input ina_verdict_t    [NUM_LANES-1:0] commit_ingress_verdict,
  input ina_slot_entry_t [NUM_SLOTS-1:0] slot_entries,
  input logic            [NUM_FLOWS-1:0] flow_owned,
  input ina_flow_cfg_t   [NUM_FLOWS-1:0] flow_cfg
);

  // The pick, chosen once at the start
  logic            [   FLOW_W-1:0]                  pick_flow;
  logic            [    SEQ_W-1:0]                  pick_seq;
  logic            [   RANK_W-1:0]                  pick_rank;

  logic            [NUM_LANES-1:0][NUM_ENTRIES-1:0] is_pick_q;
  logic                                             pick_applied_q;
  logic                                             pick_owned;
  ina_flow_cfg_t                                    pick_cfg;
  logic            [   SLOT_W-1:0]                  pick_slot;
  ina_slot_entry_t                                  pick_entry;
  logic                                             generation_held;
  logic                                             verdict_any;
  logic            [   LANE_W-1:0]                  verdict_lane;
  ina_verdict_t                                     verdict;
  logic                                             verdict_pick;

  // Never reset and never loaded, so the solver picks the initial value
  always_ff @(posedge clk) begin
    pick_flow <= pick_flow;
    pick_seq  <= pick_seq;
    pick_rank <= pick_rank;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      is_pick_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        if (ingress_commit_req_valid[lane]) begin
          is_pick_q[lane][ingress_commit_req[lane].entry] <= (ingress_commit_req[lane].flow == pick_flow)
            && (ingress_commit_req[lane].seq == pick_seq) && (ingress_commit_req[lane].rank == pick_rank);
        end
      end
    end
  end

  // Slot of the pick and whether it still holds the generation of its seq
  always_comb begin
    pick_owned = 1'b0;
    pick_cfg   = '0;
    for (int unsigned flow_index = 0; flow_index < NUM_FLOWS; flow_index++) begin
      if (pick_flow == FLOW_W'(flow_index)) begin
        pick_owned = flow_owned[flow_index];
        pick_cfg   = flow_cfg[flow_index];
      end
    end
  end

  assign pick_slot = pick_cfg.base + SLOT_W'(pick_seq & ((SEQ_W'(1) << pick_cfg.log2_window) - SEQ_W'(1)));

  always_comb begin
    pick_entry = '0;
    for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
      if (pick_slot == SLOT_W'(slot)) begin
        pick_entry = slot_entries[slot];
      end
    end
  end

  assign generation_held = pick_owned && (pick_entry.tag == pick_seq)
                        && ((pick_entry.state == SLOT_ACTIVE) || (pick_entry.state == SLOT_DONE));

  // NEW verdicts of the pick in this generation
  assign verdict_any = |commit_ingress_verdict_valid;
  assign verdict_lane = commit_ingress_verdict_valid[1] ? LANE_W'(1) : LANE_W'(0);
  assign verdict = commit_ingress_verdict[verdict_lane];
  assign verdict_pick = verdict_any && verdict.applied && is_pick_q[verdict_lane][verdict.entry];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_applied_q <= 1'b0;
    end else begin
      pick_applied_q <= verdict_pick || (pick_applied_q && generation_held);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !(verdict_pick && pick_applied_q));

  // The rank bit of an applied pick stays set for the generation
  assert property (@(posedge clk) disable iff (!rst_n)
    !(pick_applied_q && generation_held) || pick_entry.bitmap[pick_rank]);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on SYNCASYNCNET */

bind ina_commit ina_formal_once #(
    .NUM_FLOWS(NUM_FLOWS),
    .NUM_SLOTS(NUM_SLOTS)
) u_formal_once (
  .clk                         (clk),
  .rst_n                       (rst_n),
  .ingress_commit_req_valid    (ingress_commit_req_valid),
  .ingress_commit_req          (ingress_commit_req),
  .commit_ingress_verdict_valid(commit_ingress_verdict_valid),
  .commit_ingress_verdict      (commit_ingress_verdict),
  .slot_entries                (slot_entries),
  .flow_owned                  (u_formal_env.flow_owned),
  .flow_cfg                    (u_formal_env.flow_cfg)
);
