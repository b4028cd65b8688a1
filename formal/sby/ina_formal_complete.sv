// A slot is done exactly when its bitmap equals the group mask

// The checks sample the asynchronous reset to stay quiet while it is
// asserted, and read only some fields of the wide structs.
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off UNUSEDSIGNAL */
module ina_formal_complete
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

  logic            [NUM_LANES-1:0][NUM_ENTRIES-1:0][FLOW_W-1:0] request_flow_q;
  ina_slot_state_e [NUM_SLOTS-1:0]                              slot_state_q;
  logic                                                         verdict_any;
  logic            [   LANE_W-1:0]                              verdict_lane;
  ina_verdict_t                                                 verdict;
  logic            [   MASK_W-1:0]                              request_mask;
  ina_slot_entry_t                                              verdict_entry;

  // Flow of each outstanding request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_flow_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        if (ingress_commit_req_valid[lane]) begin
          request_flow_q[lane][ingress_commit_req[lane].entry] <= ingress_commit_req[lane].flow;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
        slot_state_q[slot] <= SLOT_FREE;
      end
    end else begin
      for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
        slot_state_q[slot] <= slot_entries[slot].state;
      end
    end
  end

  // Verdict, the mask of its flow and the entry it wrote
  assign verdict_any  = |commit_ingress_verdict_valid;
  assign verdict_lane = commit_ingress_verdict_valid[1] ? LANE_W'(1) : LANE_W'(0);
  assign verdict      = commit_ingress_verdict[verdict_lane];

  always_comb begin
    request_mask = '0;
    for (int unsigned flow_index = 0; flow_index < NUM_FLOWS; flow_index++) begin
      if (request_flow_q[verdict_lane][verdict.entry] == FLOW_W'(flow_index)) begin
        request_mask = flow_cfg[flow_index].mask;
      end
    end
  end

  always_comb begin
    verdict_entry = '0;
    for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
      if (verdict.slot == SLOT_W'(slot)) begin
        verdict_entry = slot_entries[slot];
      end
    end
  end

  // An applied verdict completes exactly when the bitmap reaches the mask
  assert property (@(posedge clk) disable iff (!rst_n)
    !(verdict_any && verdict.applied) || (verdict.mask == request_mask));

  assert property (@(posedge clk) disable iff (!rst_n)
    !(verdict_any && verdict.applied)
    || ((verdict.complete == (verdict_entry.bitmap == request_mask))
        && (verdict.complete == (verdict_entry.state == SLOT_DONE))));

  assert property (@(posedge clk) disable iff (!rst_n)
    !(verdict_any && !verdict.applied) || !verdict.complete);

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    logic              owned;
    logic [MASK_W-1:0] owner_mask;

    always_comb begin
      owned      = 1'b0;
      owner_mask = '0;
      for (int unsigned flow_index = 0; flow_index < NUM_FLOWS; flow_index++) begin
        if (flow_owned[flow_index] && (SLOT_W'(slot) >= flow_cfg[flow_index].base)
            && ((SLOT_W + 1)'(slot) < (SLOT_W + 1)'(flow_cfg[flow_index].base)
                                     + ((SLOT_W + 1)'(1) << flow_cfg[flow_index].log2_window))) begin
          owned      = 1'b1;
          owner_mask = owner_mask | flow_cfg[flow_index].mask;
        end
      end
    end

    // Done holds the whole mask, active a proper subset of it
    assert property (@(posedge clk) disable iff (!rst_n)
      (slot_entries[slot].state != SLOT_DONE) || (owned && (slot_entries[slot].bitmap == owner_mask)));

    assert property (@(posedge clk) disable iff (!rst_n)
      (slot_entries[slot].state != SLOT_ACTIVE)
      || (owned && (slot_entries[slot].bitmap != owner_mask)
          && ((slot_entries[slot].bitmap & ~owner_mask) == '0)));

    // Done is entered only with a complete verdict for this slot
    assert property (@(posedge clk) disable iff (!rst_n)
      !((slot_entries[slot].state == SLOT_DONE) && (slot_state_q[slot] != SLOT_DONE))
      || (verdict_any && verdict.complete && (verdict.slot == SLOT_W'(slot))));
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on SYNCASYNCNET */

bind ina_commit ina_formal_complete #(
    .NUM_FLOWS(NUM_FLOWS),
    .NUM_SLOTS(NUM_SLOTS)
) u_formal_complete (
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
