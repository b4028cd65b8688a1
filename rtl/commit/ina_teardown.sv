// Drain and abort walker for flows in teardown.
// We take the lowest draining flow and wait until none of its contributions is
// in the commit pipeline or waiting in a lane. Then we walk its slot range one
// slot per cycle and offer an abort pass for every active slot. Once the egress
// holds no send of the flow, its range is freed and the flow goes idle.
module ina_teardown
  import ina_pkg::*;
#(
    // These shadow the package sizes on purpose, so that the formal build can
    // shrink the tables.
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_FLOWS = ina_pkg::NUM_FLOWS,
    parameter int unsigned NUM_SLOTS = ina_pkg::NUM_SLOTS
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    // Flow table
    input  ina_flow_state_e   [NUM_FLOWS-1:0]                  flows_walker_states,
    output logic              [   FLOW_W-1:0]                  walker_flows_read_flow,
    input  logic              [   SLOT_W-1:0]                  flows_walker_base,
    input  logic              [  LOG2W_W-1:0]                  flows_walker_log2_window,
    input  logic              [   GTAG_W-1:0]                  flows_walker_group_tag,
    // Contributions still on their way
    input  ina_entry_status_t [NUM_LANES-1:0][NUM_ENTRIES-1:0] ingress_commit_entries,
    input  logic                                               commit_walker_verdict_busy,
    // Slot table
    input  ina_slot_entry_t   [NUM_SLOTS-1:0]                  slots_walker_entries,
    // Abort passes
    output logic                                               commit_sched_abort_valid,
    output ina_abort_req_t                                     commit_sched_abort,
    input  logic                                               sched_commit_abort_ready,
    // Sends of the flow
    output logic              [   FLOW_W-1:0]                  commit_egress_flow_query,
    input  logic                                               egress_commit_flow_busy,
    // Release of the flow and its range
    input  logic                                               commit_walker_release_hold,
    output logic                                               walker_commit_release_decode,
    output logic                                               walker_commit_release_valid,
    output logic              [   FLOW_W-1:0]                  walker_commit_release_flow,
    output logic              [   SLOT_W-1:0]                  walker_commit_release_base,
    output logic              [  LOG2W_W-1:0]                  walker_commit_release_log2_window,
    output logic                                               commit_ctrl_teardown_done_valid,
    output logic              [   FLOW_W-1:0]                  commit_ctrl_teardown_done_flow
);

  ina_walk_state_e                 walk_state_q;
  ina_walk_state_e                 walk_state_d;
  logic            [NUM_FLOWS-1:0] flow_draining;
  logic            [   FLOW_W-1:0] draining_first;
  logic            [   FLOW_W-1:0] walk_flow_q;
  logic            [   SLOT_W-1:0] walk_base_q;
  logic            [  LOG2W_W-1:0] walk_log2_window_q;
  logic            [   GTAG_W-1:0] walk_group_tag_q;
  logic            [   SLOT_W-1:0] walk_slot_q;
  logic            [   SLOT_W-1:0] walk_last_q;
  ina_slot_entry_t                 walk_entry;
  logic                            walk_slot_last;
  logic                            walk_slot_active;
  logic                            walk_step;
  logic                            lanes_busy;
  logic                            release_valid;
  logic            [   FLOW_W-1:0] release_flow;
  logic                            abort_valid_q;
  ina_abort_req_t                  abort_q;
  logic                            done_valid_q;
  logic            [   FLOW_W-1:0] done_flow_q;

  // Lowest draining flow
  always_comb begin
    for (int unsigned flow_index = 0; flow_index < NUM_FLOWS; flow_index++) begin
      flow_draining[flow_index] = (flows_walker_states[flow_index] == FLOW_DRAINING);
    end
  end

  always_comb begin
    draining_first = '0;
    for (int unsigned step = 0; step < NUM_FLOWS; step++) begin
      if (flow_draining[NUM_FLOWS-1-step]) begin
        draining_first = FLOW_W'(NUM_FLOWS - 1 - step);
      end
    end
  end

  // Contributions of the flow still waiting in a lane or in C4
  always_comb begin
    lanes_busy = commit_walker_verdict_busy;
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
        if (ingress_commit_entries[lane][entry].waiting
            && (ingress_commit_entries[lane][entry].flow == walk_flow_q)) begin
          lanes_busy = 1'b1;
        end
      end
    end
  end

  // Slot walk
  always_comb begin
    walk_entry = '0;
    for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
      if (walk_slot_q == SLOT_W'(slot)) begin
        walk_entry = walk_entry | slots_walker_entries[slot];
      end
    end
  end

  assign walk_slot_last = (walk_slot_q == walk_last_q);
  assign walk_slot_active = (walk_entry.state == SLOT_ACTIVE);
  assign walk_step        = ((walk_state_q == WALK_SCAN) && !walk_slot_active)
                         || ((walk_state_q == WALK_ABORT) && sched_commit_abort_ready);

  always_comb begin
    walk_state_d = walk_state_q;
    case (walk_state_q)
      WALK_IDLE: begin
        if (|flow_draining) begin
          walk_state_d = WALK_LOAD;
        end
      end
      WALK_LOAD: begin
        walk_state_d = WALK_LANES;
      end
      WALK_LANES: begin
        if (!lanes_busy) begin
          walk_state_d = WALK_SCAN;
        end
      end
      WALK_SCAN: begin
        if (walk_slot_active) begin
          walk_state_d = WALK_ABORT;
        end else if (walk_slot_last) begin
          walk_state_d = WALK_SETTLE;
        end
      end
      WALK_ABORT: begin
        if (sched_commit_abort_ready) begin
          walk_state_d = walk_slot_last ? WALK_SETTLE : WALK_SCAN;
        end
      end
      // The last abort's descriptor is in the scheduler's register for this cycle
      // and in the result queue from the next. The flow query covers both.
      WALK_SETTLE: begin
        walk_state_d = WALK_EGRESS;
      end
      WALK_EGRESS: begin
        if (!egress_commit_flow_busy) begin
          walk_state_d = WALK_RELEASE;
        end
      end
      WALK_RELEASE: begin
        if (!commit_walker_release_hold) begin
          walk_state_d = WALK_IDLE;
        end
      end
      default: begin
        walk_state_d = WALK_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state_q <= WALK_IDLE;
    end else if (walk_state_d != walk_state_q) begin
      walk_state_q <= walk_state_d;
    end
  end

  // Flow under teardown and its range
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_flow_q <= '0;
    end else if ((walk_state_q == WALK_IDLE) && (|flow_draining)) begin
      walk_flow_q <= draining_first;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_base_q        <= '0;
      walk_log2_window_q <= '0;
      walk_group_tag_q   <= '0;
      walk_last_q        <= '0;
    end else if (walk_state_q == WALK_LOAD) begin
      walk_base_q <= flows_walker_base;
      walk_log2_window_q <= flows_walker_log2_window;
      walk_group_tag_q <= flows_walker_group_tag;
      walk_last_q <= flows_walker_base + ((SLOT_W'(1'b1) << flows_walker_log2_window) - SLOT_W'(1'b1));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_slot_q <= '0;
    end else if (walk_state_q == WALK_LOAD) begin
      walk_slot_q <= flows_walker_base;
    end else if (walk_step && !walk_slot_last) begin
      walk_slot_q <= walk_slot_q + SLOT_W'(1'b1);
    end
  end

  // Abort request, held until the scheduler takes it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_valid_q <= 1'b0;
    end else if ((walk_state_q == WALK_SCAN) && walk_slot_active) begin
      abort_valid_q <= 1'b1;
    end else if (abort_valid_q && sched_commit_abort_ready) begin
      abort_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= '0;
    end else if ((walk_state_q == WALK_SCAN) && walk_slot_active) begin
      abort_q.slot      <= walk_slot_q;
      abort_q.flow      <= walk_flow_q;
      abort_q.seq       <= walk_entry.tag;
      abort_q.count     <= walk_entry.count;
      abort_q.bitmap    <= walk_entry.bitmap;
      abort_q.group_tag <= walk_group_tag_q;
    end
  end

  // Release of the flow and its range, decoded in the egress step ahead of it
  assign release_valid = (walk_state_q == WALK_RELEASE) && !commit_walker_release_hold;
  assign walker_commit_release_decode = (walk_state_q == WALK_EGRESS);
  assign walker_commit_release_valid = release_valid;
  assign walker_commit_release_flow = release_flow;
  assign walker_commit_release_base = walk_base_q;
  assign walker_commit_release_log2_window = walk_log2_window_q;

  // Teardown done, one cycle after the release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
      done_flow_q  <= '0;
    end else begin
      done_valid_q <= release_valid;
      if (release_valid) begin
        done_flow_q <= release_flow;
      end
    end
  end

  assign walker_flows_read_flow          = walk_flow_q;
  assign commit_sched_abort_valid        = abort_valid_q;
  assign commit_sched_abort              = abort_q;
  assign commit_egress_flow_query        = walk_flow_q;
  assign release_flow                    = walk_flow_q;
  assign commit_ctrl_teardown_done_valid = done_valid_q;
  assign commit_ctrl_teardown_done_flow  = done_flow_q;

endmodule
