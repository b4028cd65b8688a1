// Environment and flow view of the commit unit proofs

// The checks sample the asynchronous reset to stay quiet while it is
// asserted, and each job reads only the part of the flow view it needs.
/* verilator lint_off SYNCASYNCNET */
/* verilator lint_off UNUSEDSIGNAL */
module ina_formal_env
  import ina_pkg::*;
#(
  // Shadows the package size on purpose, as in the commit unit
  /* verilator lint_off VARHIDDEN */
  parameter int unsigned NUM_FLOWS = ina_pkg::NUM_FLOWS,
  /* verilator lint_on VARHIDDEN */
  parameter int unsigned WORKERS   = 3
) (
  input logic                            clk,
  input logic                            rst_n,
  // Lanes
  input logic            [NUM_LANES-1:0] ingress_commit_req_valid,
  input ina_commit_req_t [NUM_LANES-1:0] ingress_commit_req,
  input logic            [NUM_LANES-1:0] commit_ingress_verdict_valid,
  input ina_verdict_t    [NUM_LANES-1:0] commit_ingress_verdict,
  // Control
  input logic                            ctrl_commit_op_valid,
  input ina_op_req_t                     ctrl_commit_op,
  input logic                            commit_ctrl_op_ready,
  input logic                            commit_ctrl_op_resp_valid,
  input ina_op_resp_t                    commit_ctrl_op_resp,
  input logic                            commit_ctrl_teardown_done_valid,
  input logic            [   FLOW_W-1:0] commit_ctrl_teardown_done_flow
);

  // The proofs need a known first cycle. This module never runs in the
  // simulator, so the initial value is safe here.
  /* verilator lint_off PROCASSINIT */
  logic                                           first_q = 1'b1;
  /* verilator lint_on PROCASSINIT */
  logic                                           op_waiting_q;
  ina_op_req_t                                    op_held_q;
  ina_op_req_t                                    op_accepted_q;
  logic                                           op_accept;
  logic                                           tie_q;
  logic                                           teardown_taken;
  logic          [NUM_FLOWS-1:0]                  flow_active_q;

  // Flow view, read by the harnesses and the lemmas
  logic          [NUM_FLOWS-1:0]                  flow_owned;
  ina_flow_cfg_t [NUM_FLOWS-1:0]                  flow_cfg;
  logic          [NUM_FLOWS-1:0]                  flow_active;
  logic                                           setup_done;
  ina_flow_cfg_t                                  setup_cfg;
  logic          [NUM_LANES-1:0][NUM_ENTRIES-1:0] entry_pending;

  // Reset in the first cycle
  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  assume property (@(posedge clk) !first_q || !rst_n);

  // Control ops hold until taken
  assign op_accept = ctrl_commit_op_valid && commit_ctrl_op_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_waiting_q <= 1'b0;
      op_held_q    <= '0;
    end else begin
      op_waiting_q <= ctrl_commit_op_valid && !commit_ctrl_op_ready;
      op_held_q    <= ctrl_commit_op;
    end
  end

  assume property (@(posedge clk)
    !(rst_n && op_waiting_q) || (ctrl_commit_op_valid && (ctrl_commit_op == op_held_q)));

  // Windows of 2 or 4 and a few workers
  assume property (@(posedge clk)
    (ctrl_commit_op.cfg.log2_window == LOG2W_W'(1)) || (ctrl_commit_op.cfg.log2_window == LOG2W_W'(2)));
  assume property (@(posedge clk) (ctrl_commit_op.cfg.mask >> WORKERS) == '0);
  assume property (@(posedge clk) ctrl_commit_op.cfg.group_tag == '0);

  // Lane 1 waits a cycle after a tie, and no entry is committed again before
  // its verdict
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tie_q <= 1'b0;
    end else begin
      tie_q <= &ingress_commit_req_valid;
    end
  end

  assume property (@(posedge clk) !(rst_n && tie_q && (|ingress_commit_req_valid)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_pending <= '0;
    end else begin
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
          if (ingress_commit_req_valid[lane] && (ingress_commit_req[lane].entry == ENTRY_W'(entry))) begin
            entry_pending[lane][entry] <= 1'b1;
          end else if (commit_ingress_verdict_valid[lane]
                       && (commit_ingress_verdict[lane].entry == ENTRY_W'(entry))) begin
            entry_pending[lane][entry] <= 1'b0;
          end
        end
      end
    end
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    assume property (@(posedge clk)
      !(rst_n && ingress_commit_req_valid[lane]) || !entry_pending[lane][ingress_commit_req[lane].entry]);
  end

  // Accepted op and its answer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_accepted_q <= '0;
    end else if (op_accept) begin
      op_accepted_q <= ctrl_commit_op;
    end
  end

  assign setup_done     = commit_ctrl_op_resp_valid && (commit_ctrl_op_resp.op == OP_SETUP)
                       && (commit_ctrl_op_resp.status == OP_OK);
  assign teardown_taken = commit_ctrl_op_resp_valid && (commit_ctrl_op_resp.op == OP_TEARDOWN)
                       && (commit_ctrl_op_resp.status == OP_OK);
  assign setup_cfg = op_accepted_q.cfg;

  // Active from the setup answer to the teardown answer, which is how the
  // commit pipeline sees the flow in C1
  always_comb begin
    for (int unsigned flow_index = 0; flow_index < NUM_FLOWS; flow_index++) begin
      flow_active[flow_index] = flow_active_q[flow_index];
      if (commit_ctrl_op_resp.flow == FLOW_W'(flow_index)) begin
        if (setup_done) begin
          flow_active[flow_index] = 1'b1;
        end else if (teardown_taken) begin
          flow_active[flow_index] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flow_active_q <= '0;
    end else begin
      flow_active_q <= flow_active;
    end
  end

  // Owned from the setup answer to teardown-done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flow_owned <= '0;
      flow_cfg   <= '0;
    end else begin
      for (int unsigned flow_index = 0; flow_index < NUM_FLOWS; flow_index++) begin
        if (setup_done && (commit_ctrl_op_resp.flow == FLOW_W'(flow_index))) begin
          flow_owned[flow_index] <= 1'b1;
          flow_cfg[flow_index]   <= setup_cfg;
        end else if (commit_ctrl_teardown_done_valid
                     && (commit_ctrl_teardown_done_flow == FLOW_W'(flow_index))) begin
          flow_owned[flow_index] <= 1'b0;
        end
      end
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on SYNCASYNCNET */

bind ina_commit ina_formal_env #(
    .NUM_FLOWS(NUM_FLOWS)
) u_formal_env (
  .clk                            (clk),
  .rst_n                          (rst_n),
  .ingress_commit_req_valid       (ingress_commit_req_valid),
  .ingress_commit_req             (ingress_commit_req),
  .commit_ingress_verdict_valid   (commit_ingress_verdict_valid),
  .commit_ingress_verdict         (commit_ingress_verdict),
  .ctrl_commit_op_valid           (ctrl_commit_op_valid),
  .ctrl_commit_op                 (ctrl_commit_op),
  .commit_ctrl_op_ready           (commit_ctrl_op_ready),
  .commit_ctrl_op_resp_valid      (commit_ctrl_op_resp_valid),
  .commit_ctrl_op_resp            (commit_ctrl_op_resp),
  .commit_ctrl_teardown_done_valid(commit_ctrl_teardown_done_valid),
  .commit_ctrl_teardown_done_flow (commit_ctrl_teardown_done_flow)
);
