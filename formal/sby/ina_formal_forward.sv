// Slot table against a reference that takes one commit at a time

// The checks sample the asynchronous reset to stay quiet while it is
// asserted, and read only some fields of the wide structs.
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off UNUSEDSIGNAL */
module ina_formal_forward
  import ina_pkg::*;
  import ina_commit_reference_chk::*;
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
  input logic                            commit_egress_resend_valid,
  input ina_send_desc_t                  commit_egress_resend,
  input logic                            egress_commit_resend_ready,
  input logic                            commit_ctrl_teardown_done_valid,
  input logic            [   FLOW_W-1:0] commit_ctrl_teardown_done_flow,
  input logic                            commit_ctrl_drop_valid,
  input ina_drop_e                       commit_ctrl_drop,
  input ina_slot_entry_t [NUM_SLOTS-1:0] slot_entries,
  input ina_flow_cfg_t   [NUM_FLOWS-1:0] flow_cfg,
  input logic            [NUM_FLOWS-1:0] flow_active,
  input logic                            setup_done,
  input ina_flow_cfg_t                   setup_cfg
);

  // Flow table read in C1, verdict out of C4
  localparam int unsigned READ_TO_VERDICT = 3;

  logic            [NUM_FLOWS-1:0]                  flow_active_q           [READ_TO_VERDICT];

  ina_commit_req_t [NUM_LANES-1:0][NUM_ENTRIES-1:0] request_q;
  ina_slot_entry_t [NUM_SLOTS-1:0]                  reference_q;
  ina_slot_entry_t [NUM_SLOTS-1:0]                  reference_filled;
  ina_slot_entry_t [NUM_SLOTS-1:0]                  reference_next;

  logic                                             verdict_any;
  logic            [   LANE_W-1:0]                  verdict_lane;
  ina_verdict_t                                     verdict;
  ina_commit_req_t                                  request;
  logic                                             request_known;
  ina_flow_cfg_t                                    cfg;
  logic                                             active_seen;
  logic            [    SEQ_W-1:0]                  window;
  logic            [   SLOT_W-1:0]                  slot;
  ina_slot_entry_t                                  entry;
  logic            [   MASK_W-1:0]                  rank_bit;
  reference_class_t                                 expected;
  ina_class_e                                       expected_class;
  ina_slot_entry_t                                  expected_entry;
  logic            [  COUNT_W-1:0]                  expected_count;
  logic                                             expected_complete;

  // Requests by lane and entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        if (ingress_commit_req_valid[lane]) begin
          request_q[lane][ingress_commit_req[lane].entry] <= ingress_commit_req[lane];
        end
      end
    end
  end

  // Flow state as the commit read it in C1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned step = 0; step < READ_TO_VERDICT; step++) begin
        flow_active_q[step] <= '0;
      end
    end else begin
      flow_active_q[0] <= flow_active;
      for (int unsigned step = 1; step < READ_TO_VERDICT; step++) begin
        flow_active_q[step] <= flow_active_q[step-1];
      end
    end
  end

  // Verdict of this cycle and its request
  assign verdict_any   = |commit_ingress_verdict_valid;
  assign verdict_lane  = commit_ingress_verdict_valid[1] ? LANE_W'(1) : LANE_W'(0);
  assign verdict       = commit_ingress_verdict[verdict_lane];
  assign request       = request_q[verdict_lane][verdict.entry];
  assign request_known = (FLOW_W + 1)'(request.flow) < (FLOW_W + 1)'(NUM_FLOWS);

  always_comb begin
    cfg         = '0;
    active_seen = 1'b0;
    for (int unsigned flow_index = 0; flow_index < NUM_FLOWS; flow_index++) begin
      if (request.flow == FLOW_W'(flow_index)) begin
        cfg         = flow_cfg[flow_index];
        active_seen = flow_active_q[READ_TO_VERDICT-1][flow_index];
      end
    end
  end

  // Setup fills and teardown frees whole ranges
  always_comb begin
    reference_filled = reference_q;
    for (int unsigned slot_index = 0; slot_index < NUM_SLOTS; slot_index++) begin
      if (setup_done && (SLOT_W'(slot_index) >= setup_cfg.base)
          && ((SLOT_W + 1)'(slot_index) < (SLOT_W + 1)'(setup_cfg.base) + ((SLOT_W + 1)'(1) << setup_cfg.log2_window))) begin
        reference_filled[slot_index] = '{state: SLOT_FRESH, default: '0};
      end
      for (int unsigned flow_index = 0; flow_index < NUM_FLOWS; flow_index++) begin
        if (commit_ctrl_teardown_done_valid && (commit_ctrl_teardown_done_flow == FLOW_W'(flow_index))
            && (SLOT_W'(slot_index) >= flow_cfg[flow_index].base)
            && ((SLOT_W + 1)'(slot_index) < (SLOT_W + 1)'(flow_cfg[flow_index].base)
                                            + ((SLOT_W + 1)'(1) << flow_cfg[flow_index].log2_window))) begin
          reference_filled[slot_index] = '{state: SLOT_FREE, default: '0};
        end
      end
    end
  end

  // Classification, one commit at a time. The reference takes each commit at
  // its verdict with no pipeline, so back-to-back commits on one slot agree
  // with it only if the forward works.
  assign window   = SEQ_W'(1) << cfg.log2_window;
  assign slot     = cfg.base + SLOT_W'(request.seq & (window - SEQ_W'(1)));
  assign rank_bit = MASK_W'(1) << request.rank;

  always_comb begin
    entry = '0;
    for (int unsigned slot_index = 0; slot_index < NUM_SLOTS; slot_index++) begin
      if (slot == SLOT_W'(slot_index)) begin
        entry = reference_q[slot_index];
      end
    end
  end

  assign expected       = reference_classify(request_known && active_seen, cfg, entry, request.seq, rank_bit);
  assign expected_class = expected.verdict_class;

  // Entry after a new contribution
  assign expected_entry    = reference_update(entry, expected.new_generation, request.seq, rank_bit, cfg.mask);
  assign expected_count    = expected_entry.count - COUNT_W'(1);
  assign expected_complete = (expected_entry.state == SLOT_DONE);

  always_comb begin
    reference_next = reference_filled;
    if (verdict_any && (expected_class == CLASS_NEW)) begin
      for (int unsigned slot_index = 0; slot_index < NUM_SLOTS; slot_index++) begin
        if (slot == SLOT_W'(slot_index)) begin
          reference_next[slot_index] = expected_entry;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reference_q <= '0;
    end else begin
      reference_q <= reference_next;
    end
  end

  // Verdict agrees with the reference
  assert property (@(posedge clk) disable iff (!rst_n)
    !verdict_any || (verdict.applied == (expected_class == CLASS_NEW)));

  assert property (@(posedge clk) disable iff (!rst_n)
    !(verdict_any && (expected_class == CLASS_NEW))
    || ((verdict.slot == slot) && (verdict.count == expected_count)
        && (verdict.complete == expected_complete) && (verdict.mask == cfg.mask)));

  // Drops and re-sends agree with the reference
  assert property (@(posedge clk) disable iff (!rst_n)
    !(verdict_any && (expected_class == CLASS_NEW)) || !(commit_ctrl_drop_valid || commit_egress_resend_valid));

  assert property (@(posedge clk) disable iff (!rst_n)
    !(verdict_any && (expected_class == CLASS_RETRANSMIT))
    || (egress_commit_resend_ready
        ? (commit_egress_resend_valid && !commit_ctrl_drop_valid
           && (commit_egress_resend.slot == slot) && (commit_egress_resend.seq == request.seq)
           && (commit_egress_resend.dest == DEST_W'(request.rank)))
        : (commit_ctrl_drop_valid && (commit_ctrl_drop == DROP_RESEND_FULL))));

  assert property (@(posedge clk) disable iff (!rst_n)
    !(verdict_any && (expected_class != CLASS_NEW) && (expected_class != CLASS_RETRANSMIT))
    || (commit_ctrl_drop_valid && !commit_egress_resend_valid
        && (commit_ctrl_drop == ((expected_class == CLASS_DUPLICATE) ? DROP_DUPLICATE :
                                 (expected_class == CLASS_STALE)     ? DROP_STALE :
                                 (expected_class == CLASS_TOO_NEW)   ? DROP_TOO_NEW :
                                 (expected_class == CLASS_RANK)      ? DROP_RANK : DROP_INACTIVE))));

  assert property (@(posedge clk) disable iff (!rst_n)
    verdict_any || !(commit_ctrl_drop_valid || commit_egress_resend_valid));

  // Every slot entry agrees with the reference once this commit is in
  for (genvar slot_index = 0; slot_index < NUM_SLOTS; slot_index++) begin : g_slot
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_entries[slot_index].state == reference_next[slot_index].state);

    assert property (@(posedge clk) disable iff (!rst_n)
      (slot_entries[slot_index].state == SLOT_FREE) || (slot_entries[slot_index].state == SLOT_FRESH)
      || (slot_entries[slot_index] == reference_next[slot_index]));
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on SYNCASYNCNET */

bind ina_commit ina_formal_forward #(
    .NUM_FLOWS(NUM_FLOWS),
    .NUM_SLOTS(NUM_SLOTS)
) u_formal_forward (
  .clk                            (clk),
  .rst_n                          (rst_n),
  .ingress_commit_req_valid       (ingress_commit_req_valid),
  .ingress_commit_req             (ingress_commit_req),
  .commit_ingress_verdict_valid   (commit_ingress_verdict_valid),
  .commit_ingress_verdict         (commit_ingress_verdict),
  .commit_egress_resend_valid     (commit_egress_resend_valid),
  .commit_egress_resend           (commit_egress_resend),
  .egress_commit_resend_ready     (egress_commit_resend_ready),
  .commit_ctrl_teardown_done_valid(commit_ctrl_teardown_done_valid),
  .commit_ctrl_teardown_done_flow (commit_ctrl_teardown_done_flow),
  .commit_ctrl_drop_valid         (commit_ctrl_drop_valid),
  .commit_ctrl_drop               (commit_ctrl_drop),
  .slot_entries                   (slot_entries),
  .flow_cfg                       (u_formal_env.flow_cfg),
  .flow_active                    (u_formal_env.flow_active),
  .setup_done                     (u_formal_env.setup_done),
  .setup_cfg                      (u_formal_env.setup_cfg)
);
