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
    input  logic                            setup_valid,
    input  logic            [   FLOW_W-1:0] setup_flow,
    input  ina_flow_cfg_t                   setup_cfg,
    input  logic                            drain_valid,
    input  logic            [   FLOW_W-1:0] drain_flow,
    input  logic                            release_valid,
    input  logic            [   FLOW_W-1:0] release_flow,
    // Commit read
    input  logic            [   FLOW_W-1:0] commit_flow,
    output ina_flow_state_e                 commit_state,
    output ina_flow_cfg_t                   commit_cfg,
    // Teardown read
    input  logic            [   FLOW_W-1:0] teardown_flow,
    output logic            [   SLOT_W-1:0] teardown_base,
    output logic            [  LOG2W_W-1:0] teardown_log2_window,
    output logic            [   GTAG_W-1:0] teardown_group_tag,
    // Every flow's state
    output ina_flow_state_e [NUM_FLOWS-1:0] flow_states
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
        if (setup_valid && (setup_flow == FLOW_W'(flow_index))) begin
          flow_state_q[flow_index] <= FLOW_ACTIVE;
        end else if (drain_valid && (drain_flow == FLOW_W'(flow_index))) begin
          flow_state_q[flow_index] <= FLOW_DRAINING;
        end else if (release_valid && (release_flow == FLOW_W'(flow_index))) begin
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
        if (setup_valid && (setup_flow == FLOW_W'(flow_index))) begin
          flow_cfg_q[flow_index] <= setup_cfg;
        end
      end
    end
  end

  // Read ports, one-hot AND-OR
  always_comb begin
    commit_state_bits    = '0;
    commit_cfg           = '0;
    teardown_base        = '0;
    teardown_log2_window = '0;
    teardown_group_tag   = '0;
    for (int unsigned flow_index = 0; flow_index < NUM_FLOWS; flow_index++) begin
      if (commit_flow == FLOW_W'(flow_index)) begin
        commit_state_bits = commit_state_bits | FLOW_STATE_W'(flow_state_q[flow_index]);
        commit_cfg = commit_cfg | flow_cfg_q[flow_index];
      end
      if (teardown_flow == FLOW_W'(flow_index)) begin
        teardown_base        = teardown_base | flow_cfg_q[flow_index].base;
        teardown_log2_window = teardown_log2_window | flow_cfg_q[flow_index].log2_window;
        teardown_group_tag   = teardown_group_tag | flow_cfg_q[flow_index].group_tag;
      end
    end
  end

  assign commit_state = ina_flow_state_e'(commit_state_bits);
  assign flow_states  = flow_state_q;

endmodule
