// Per-flow state and configuration in flops, with read ports for the commit
// pipeline and the teardown walker. A flow index beyond the table reads as idle
// with a zero configuration.
module ina_flow_table
  import ina_pkg::*;
#(
    // These shadow the package sizes on purpose, so that the formal build can
    // shrink the tables.
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_FLOWS = ina_pkg::NUM_FLOWS
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                            clk,
    input  logic                            rst_n,
    // Setup, teardown and release
    input  logic                            commit_flows_setup_valid,
    input  logic            [   FLOW_W-1:0] commit_flows_setup_flow,
    input  ina_flow_cfg_t                   commit_flows_setup_cfg,
    input  logic                            commit_flows_drain_valid,
    input  logic            [   FLOW_W-1:0] commit_flows_drain_flow,
    input  logic                            walker_flows_release_valid,
    input  logic            [   FLOW_W-1:0] walker_flows_release_flow,
    // Commit read
    input  logic            [   FLOW_W-1:0] commit_flows_read_flow,
    output ina_flow_state_e                 flows_commit_state,
    output ina_flow_cfg_t                   flows_commit_cfg,
    // Teardown read
    input  logic            [   FLOW_W-1:0] walker_flows_read_flow,
    output logic            [   SLOT_W-1:0] flows_walker_base,
    output logic            [  LOG2W_W-1:0] flows_walker_log2_window,
    output logic            [   GTAG_W-1:0] flows_walker_group_tag,
    // Every flow's state
    output ina_flow_state_e [NUM_FLOWS-1:0] flows_commit_states
);

  localparam int unsigned FLOW_STATE_W = $bits(ina_flow_state_e);

  ina_flow_state_e [   NUM_FLOWS-1:0] flow_state_q;
  ina_flow_cfg_t   [   NUM_FLOWS-1:0] flow_cfg_q;
  logic            [FLOW_STATE_W-1:0] commit_state_bits;

  // State changes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned flow_index = 0; flow_index < NUM_FLOWS; flow_index++) begin
        flow_state_q[flow_index] <= FLOW_IDLE;
      end
    end else begin
      for (int unsigned flow_index = 0; flow_index < NUM_FLOWS; flow_index++) begin
        if (commit_flows_setup_valid && (commit_flows_setup_flow == FLOW_W'(flow_index))) begin
          flow_state_q[flow_index] <= FLOW_ACTIVE;
        end else if (commit_flows_drain_valid && (commit_flows_drain_flow == FLOW_W'(flow_index))) begin
          flow_state_q[flow_index] <= FLOW_DRAINING;
        end else if (walker_flows_release_valid && (walker_flows_release_flow == FLOW_W'(flow_index))) begin
          flow_state_q[flow_index] <= FLOW_IDLE;
        end
      end
    end
  end

  // Configuration, written by setup only
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flow_cfg_q <= '0;
    end else begin
      for (int unsigned flow_index = 0; flow_index < NUM_FLOWS; flow_index++) begin
        if (commit_flows_setup_valid && (commit_flows_setup_flow == FLOW_W'(flow_index))) begin
          flow_cfg_q[flow_index] <= commit_flows_setup_cfg;
        end
      end
    end
  end

  // Read ports, one-hot AND-OR
  always_comb begin
    commit_state_bits        = '0;
    flows_commit_cfg         = '0;
    flows_walker_base        = '0;
    flows_walker_log2_window = '0;
    flows_walker_group_tag   = '0;
    for (int unsigned flow_index = 0; flow_index < NUM_FLOWS; flow_index++) begin
      if (commit_flows_read_flow == FLOW_W'(flow_index)) begin
        commit_state_bits = commit_state_bits | FLOW_STATE_W'(flow_state_q[flow_index]);
        flows_commit_cfg  = flows_commit_cfg | flow_cfg_q[flow_index];
      end
      if (walker_flows_read_flow == FLOW_W'(flow_index)) begin
        flows_walker_base        = flows_walker_base | flow_cfg_q[flow_index].base;
        flows_walker_log2_window = flows_walker_log2_window | flow_cfg_q[flow_index].log2_window;
        flows_walker_group_tag   = flows_walker_group_tag | flow_cfg_q[flow_index].group_tag;
      end
    end
  end

  assign flows_commit_state  = ina_flow_state_e'(commit_state_bits);
  assign flows_commit_states = flow_state_q;

endmodule
