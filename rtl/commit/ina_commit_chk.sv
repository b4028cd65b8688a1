// Commit pipeline assertions
module ina_commit_chk
  import ina_pkg::*;
#(
    // These shadow the package sizes on purpose, so that the formal build can
    // shrink the tables.
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_FLOWS = ina_pkg::NUM_FLOWS,
    parameter int unsigned NUM_SLOTS = ina_pkg::NUM_SLOTS
    /* verilator lint_on VARHIDDEN */
) (
    input logic                                               clk,
    input logic                                               rst_n,
    // Lane handshakes
    input logic              [NUM_LANES-1:0]                  ingress_commit_req_valid,
    input ina_commit_req_t   [NUM_LANES-1:0]                  ingress_commit_req,
    input logic              [NUM_LANES-1:0]                  commit_ingress_verdict_valid,
    input ina_verdict_t      [NUM_LANES-1:0]                  commit_ingress_verdict,
    input ina_entry_status_t [NUM_LANES-1:0][NUM_ENTRIES-1:0] ingress_commit_entries,
    input logic                                               hold_valid,
    // Classification stage
    input logic                                               commit_valid,
    input logic              [   FLOW_W-1:0]                  commit_flow,
    input logic              [    SEQ_W-1:0]                  commit_seq,
    input logic              [   RANK_W-1:0]                  commit_rank,
    input ina_flow_state_e                                    commit_flow_state,
    input logic              [  LOG2W_W-1:0]                  commit_log2_window,
    input logic              [   MASK_W-1:0]                  commit_mask,
    input logic              [   SLOT_W-1:0]                  commit_slot,
    input ina_slot_entry_t                                    commit_slot_entry,
    input logic              [    SEQ_W-1:0]                  commit_tag_diff,
    input logic                                               commit_rank_in_mask,
    input logic                                               commit_rank_in_bitmap,
    input ina_class_e                                         commit_class,
    input logic                                               commit_forward,
    input logic                                               commit_slot_write,
    input ina_slot_entry_t                                    commit_slot_next,
    input logic              [  COUNT_W-1:0]                  commit_count,
    // Tables
    input ina_slot_entry_t   [NUM_SLOTS-1:0]                  slot_entries,
    input ina_flow_state_e   [NUM_FLOWS-1:0]                  flow_states,
    // Slot ranges of the fills, as registered and as decoded now
    input logic                                               setup_fill,
    input logic              [NUM_SLOTS-1:0]                  setup_range_q,
    input logic              [NUM_SLOTS-1:0]                  setup_range,
    input logic              [NUM_SLOTS-1:0]                  release_range_q,
    input logic              [NUM_SLOTS-1:0]                  release_range,

    // Drops and re-sends
    input logic                        commit_egress_resend_valid,
    input logic                        egress_commit_resend_ready,
    input logic                        commit_ctrl_drop_valid,
    // Op responses
    input logic                        ctrl_commit_op_valid,
    input ina_op_req_t                 ctrl_commit_op,
    input logic                        commit_ctrl_op_ready,
    input logic                        commit_ctrl_op_resp_valid,
    // Teardown
    input logic                        commit_sched_abort_valid,
    input ina_abort_req_t              commit_sched_abort,
    input logic                        sched_commit_abort_ready,
    input logic                        release_valid,
    input logic           [FLOW_W-1:0] release_flow,
    input logic           [FLOW_W-1:0] commit_egress_flow_query,
    input logic                        egress_commit_flow_busy
);

  // Request to verdict: C0, the lane 1 hold, C1, C2 and C3
  localparam int unsigned VERDICT_LATENCY_MAX = 5;
  localparam int unsigned AGE_W = 3;
  // Order numbers stay unique over every request that can be pending at once
  localparam int unsigned ORDER_W = $clog2(NUM_LANES * NUM_ENTRIES) + 1;

  typedef logic [ORDER_W-1:0] order_t;

  // Previous cycle
  ina_slot_entry_t [NUM_SLOTS-1:0]                             slot_entries_q;
  ina_flow_state_e [NUM_FLOWS-1:0]                             flow_states_q;
  logic                                                        slot_write_q;
  logic            [   SLOT_W-1:0]                             slot_write_slot_q;
  logic                                                        abort_waiting_q;
  ina_abort_req_t                                              abort_q;
  logic                                                        op_waiting_q;
  ina_op_req_t                                                 op_q;
  logic            [NUM_LANES-1:0]                             applied_q;
  logic            [NUM_LANES-1:0][    ENTRY_W-1:0]            applied_entry_q;

  // Reference state
  logic            [  STAMP_W-1:0]                             expected_stamp_q;
  logic            [NUM_LANES-1:0][NUM_ENTRIES-1:0]            pending_q;
  logic            [NUM_LANES-1:0][NUM_ENTRIES-1:0][AGE_W-1:0] pending_age_q;
  logic                                                        op_outstanding_q;

  // Commit order and flow starts
  order_t          [NUM_LANES-1:0][NUM_ENTRIES-1:0]            pending_order_q;
  order_t          [NUM_LANES-1:0]                             request_order;
  order_t                                                      request_order_d;
  order_t                                                      request_order_q;
  order_t                                                      verdict_order_q;
  logic            [    SEQ_W-1:0]                             op_start_q;
  logic            [NUM_FLOWS-1:0][      SEQ_W-1:0]            flow_starts_q;

  logic                                                        verdict_any;
  logic                                                        verdict_applied;
  logic            [  STAMP_W-1:0]                             verdict_stamp;
  logic                                                        verdict_complete;
  logic            [   SLOT_W-1:0]                             verdict_slot;
  logic                                                        op_accept;
  logic            [    SEQ_W-1:0]                             window;
  ina_slot_entry_t                                             table_entry;
  ina_slot_state_e                                             verdict_slot_state;
  logic            [    SEQ_W-1:0]                             commit_start;
  ina_slot_state_e                                             abort_state;
  logic            [    SEQ_W-1:0]                             abort_tag;
  logic            [   MASK_W-1:0]                             abort_bitmap;
  logic            [  COUNT_W-1:0]                             abort_count;
  ina_flow_state_e                                             abort_flow_state;
  logic                                                        abort_lane_busy;
  logic                                                        release_lane_busy;

  assign verdict_any = |commit_ingress_verdict_valid;
  assign op_accept   = ctrl_commit_op_valid && commit_ctrl_op_ready;
  assign window      = SEQ_W'(1'b1) << commit_log2_window;

  // Fields of the one verdict in this cycle
  always_comb begin
    verdict_applied  = commit_ingress_verdict[0].applied;
    verdict_stamp    = commit_ingress_verdict[0].stamp;
    verdict_complete = commit_ingress_verdict[0].complete;
    verdict_slot     = commit_ingress_verdict[0].slot;
    for (int unsigned lane = 1; lane < NUM_LANES; lane++) begin
      if (commit_ingress_verdict_valid[lane]) begin
        verdict_applied  = commit_ingress_verdict[lane].applied;
        verdict_stamp    = commit_ingress_verdict[lane].stamp;
        verdict_complete = commit_ingress_verdict[lane].complete;
        verdict_slot     = commit_ingress_verdict[lane].slot;
      end
    end
  end

  always_comb begin
    table_entry = '0;
    verdict_slot_state = SLOT_FREE;
    abort_state = SLOT_FREE;
    abort_tag = '0;
    abort_bitmap = '0;
    abort_count = '0;
    for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
      if (commit_slot == SLOT_W'(slot)) begin
        table_entry = slot_entries[slot];
      end
      if (verdict_slot == SLOT_W'(slot)) begin
        verdict_slot_state = slot_entries[slot].state;
      end
      if (commit_sched_abort.slot == SLOT_W'(slot)) begin
        abort_state  = slot_entries[slot].state;
        abort_tag    = slot_entries[slot].tag;
        abort_bitmap = slot_entries[slot].bitmap;
        abort_count  = slot_entries[slot].count;
      end
    end
  end

  always_comb begin
    abort_flow_state = FLOW_IDLE;
    commit_start     = '0;
    for (int unsigned flow_index = 0; flow_index < NUM_FLOWS; flow_index++) begin
      if (commit_sched_abort.flow == FLOW_W'(flow_index)) begin
        abort_flow_state = flow_states[flow_index];
      end
      if (commit_flow == FLOW_W'(flow_index)) begin
        commit_start = flow_starts_q[flow_index];
      end
    end
  end

  // An applied entry of the flow still waits in a lane
  function automatic logic lanes_hold_flow(
      input ina_entry_status_t [NUM_LANES-1:0][NUM_ENTRIES-1:0] entries,
      input logic [FLOW_W-1:0] flow);
    logic held = 1'b0;
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
        if (entries[lane][entry].waiting && (entries[lane][entry].flow == flow)) begin
          held = 1'b1;
        end
      end
    end
    return held;
  endfunction

  assign abort_lane_busy   = lanes_hold_flow(ingress_commit_entries, commit_sched_abort.flow);
  assign release_lane_busy = lanes_hold_flow(ingress_commit_entries, release_flow);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
        slot_entries_q[slot] <= '0;
      end
      flow_states_q     <= '0;
      slot_write_q      <= 1'b0;
      slot_write_slot_q <= '0;
      abort_waiting_q   <= 1'b0;
      abort_q           <= '0;
      op_waiting_q      <= 1'b0;
      op_q              <= '0;
      applied_q         <= '0;
      applied_entry_q   <= '0;
    end else begin
      slot_entries_q    <= slot_entries;
      flow_states_q     <= flow_states;
      slot_write_q      <= commit_slot_write;
      slot_write_slot_q <= commit_slot;
      abort_waiting_q   <= commit_sched_abort_valid && !sched_commit_abort_ready;
      abort_q           <= commit_sched_abort;
      op_waiting_q      <= ctrl_commit_op_valid && !commit_ctrl_op_ready;
      op_q              <= ctrl_commit_op;
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        applied_q[lane]       <= commit_ingress_verdict_valid[lane] && commit_ingress_verdict[lane].applied;
        applied_entry_q[lane] <= commit_ingress_verdict[lane].entry;
      end
    end
  end

  // Request order numbers, lane 0 first in a tie
  always_comb begin
    request_order_d = request_order_q;
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      request_order[lane] = request_order_d;
      request_order_d     = request_order_d + ORDER_W'(ingress_commit_req_valid[lane]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_order_q <= '0;
    end else if (|ingress_commit_req_valid) begin
      request_order_q <= request_order_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_order_q <= '0;
    end else if (verdict_any) begin
      verdict_order_q <= verdict_order_q + ORDER_W'(1'b1);
    end
  end

  // Start sequence of each flow, taken from the setup op when the flow turns
  // active
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_start_q <= '0;
    end else if (op_accept) begin
      op_start_q <= ctrl_commit_op.cfg.start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flow_starts_q <= '0;
    end else begin
      for (int unsigned flow_index = 0; flow_index < NUM_FLOWS; flow_index++) begin
        if ((flow_states_q[flow_index] == FLOW_IDLE) && (flow_states[flow_index] == FLOW_ACTIVE)) begin
          flow_starts_q[flow_index] <= op_start_q;
        end
      end
    end
  end

  // Stamps and outstanding requests
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_stamp_q <= '0;
    end else if (verdict_any && verdict_applied) begin
      expected_stamp_q <= expected_stamp_q + STAMP_W'(1'b1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q       <= '0;
      pending_age_q   <= '0;
      pending_order_q <= '0;
    end else begin
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
          if (ingress_commit_req_valid[lane] && (ingress_commit_req[lane].entry == ENTRY_W'(entry))) begin
            pending_q[lane][entry]       <= 1'b1;
            pending_age_q[lane][entry]   <= '0;
            pending_order_q[lane][entry] <= request_order[lane];
          end else if (commit_ingress_verdict_valid[lane]
                       && (commit_ingress_verdict[lane].entry == ENTRY_W'(entry))) begin
            pending_q[lane][entry] <= 1'b0;
          end else if (pending_q[lane][entry] && (pending_age_q[lane][entry] != '1)) begin
            pending_age_q[lane][entry] <= pending_age_q[lane][entry] + AGE_W'(1'b1);
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_outstanding_q <= 1'b0;
    end else if (op_accept) begin
      op_outstanding_q <= 1'b1;
    end else if (commit_ctrl_op_resp_valid) begin
      op_outstanding_q <= 1'b0;
    end
  end

  // Every check samples the asynchronous reset to stay quiet while it is asserted
  /* verilator lint_off SYNCASYNCNET */

  // Applied at most once per generation
  a_new_rank_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(commit_slot_write && (commit_slot_entry.state == SLOT_ACTIVE))
    || !commit_slot_entry.bitmap[commit_rank]);

  a_write_keeps_bits :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(commit_slot_write && (commit_slot_entry.state == SLOT_ACTIVE))
    || (((commit_slot_entry.bitmap & ~commit_slot_next.bitmap) == '0)
        && (commit_slot_next.tag == commit_slot_entry.tag)));

  // New generation only from fresh, or from done at d = W
  a_new_generation :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(commit_slot_write && (commit_slot_entry.state != SLOT_ACTIVE))
    || (commit_slot_entry.state == SLOT_FRESH)
    || ((commit_slot_entry.state == SLOT_DONE) && (commit_tag_diff == window)));

  // A new generation takes the commit's seq as its tag, W on from a done
  // slot, and the first after setup lies in [start, start + W)
  a_generation_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(commit_slot_write && (commit_slot_entry.state != SLOT_ACTIVE)) || (commit_slot_next.tag == commit_seq));

  a_generation_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(commit_slot_write && (commit_slot_entry.state == SLOT_DONE))
    || (commit_slot_next.tag == commit_slot_entry.tag + window));

  a_first_generation :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(commit_slot_write && (commit_slot_entry.state == SLOT_FRESH))
    || ((commit_seq - commit_start) < window));

  // Done exactly when the bitmap equals the mask
  a_done_iff_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
    !commit_slot_write
    || ((commit_slot_next.state == SLOT_DONE) == (commit_slot_next.bitmap == commit_mask)));

  // Next entry of an applied contribution
  a_next_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    !commit_slot_write || (commit_slot_next.count == commit_count + COUNT_W'(1'b1)));

  a_next_prev_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    !commit_slot_write
    || (commit_slot_next.prev_held == ((commit_slot_entry.state == SLOT_ACTIVE)
                                       ? commit_slot_entry.prev_held
                                       : (commit_slot_entry.state == SLOT_DONE))));

  // Phase count of an applied contribution
  a_count_before :
  assert property (@(posedge clk) disable iff (!rst_n)
    !commit_slot_write
    || (commit_count == ((commit_slot_entry.state == SLOT_ACTIVE) ? commit_slot_entry.count : '0)));

  // Every commit sees every earlier one, through the table or the forward
  a_sees_table :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(commit_valid && (commit_flow_state == FLOW_ACTIVE)) || (commit_slot_entry == table_entry));

  a_tag_diff :
  assert property (@(posedge clk) disable iff (!rst_n)
    !commit_valid || (commit_tag_diff == (commit_seq - commit_slot_entry.tag)));

  a_rank_tests :
  assert property (@(posedge clk) disable iff (!rst_n)
    !commit_valid
    || ((commit_rank_in_mask == commit_mask[commit_rank])
        && (commit_rank_in_bitmap == commit_slot_entry.bitmap[commit_rank])));

  a_write_by_class :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_slot_write == (commit_valid && (commit_class == CLASS_NEW)));

  a_write_active_flow :
  assert property (@(posedge clk) disable iff (!rst_n)
    !commit_slot_write || (commit_flow_state == FLOW_ACTIVE));

  // Slot invariants
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    logic entry_held;
    logic entry_held_q;
    logic written_q;
    logic [COUNT_W-1:0] entry_ones;
    logic entry_done;

    assign entry_held = (slot_entries[slot].state == SLOT_ACTIVE) || (slot_entries[slot].state == SLOT_DONE);
    assign entry_held_q = (slot_entries_q[slot].state == SLOT_ACTIVE) || (slot_entries_q[slot].state == SLOT_DONE);
    assign written_q = slot_write_q && (slot_write_slot_q == SLOT_W'(unsigned'(slot)));
    assign entry_ones = COUNT_W'(unsigned'($countones(slot_entries[slot].bitmap)));
    assign entry_done = (slot_entries[slot].state == SLOT_DONE)
                     && ((slot_entries_q[slot].state != SLOT_DONE)
                         || (slot_entries[slot].tag != slot_entries_q[slot].tag));

    a_bits_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(entry_held_q && entry_held && (slot_entries[slot].tag == slot_entries_q[slot].tag))
      || ((slot_entries_q[slot].bitmap & ~slot_entries[slot].bitmap) == '0));

    a_active_keeps_tag :
    assert property (@(posedge clk) disable iff (!rst_n)
      !((slot_entries_q[slot].state == SLOT_ACTIVE) && (slot_entries[slot].state != SLOT_FREE))
      || (slot_entries[slot].tag == slot_entries_q[slot].tag));

    a_count_matches_bitmap :
    assert property (@(posedge clk) disable iff (!rst_n)
      !entry_held || (slot_entries[slot].count == entry_ones));

    a_change_by_commit :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(entry_held && (slot_entries[slot] != slot_entries_q[slot])) || written_q);

    a_fresh_from_free :
    assert property (@(posedge clk) disable iff (!rst_n)
      !((slot_entries[slot].state == SLOT_FRESH) && (slot_entries_q[slot].state != SLOT_FRESH))
      || (slot_entries_q[slot].state == SLOT_FREE));

    a_done_by_verdict :
    assert property (@(posedge clk) disable iff (!rst_n)
      !entry_done || (verdict_any && verdict_complete && (verdict_slot == SLOT_W'(unsigned'(slot)))));
  end

  // Flow life cycle
  for (genvar flow_index = 0; flow_index < NUM_FLOWS; flow_index++) begin : g_flow
    a_flow_transition :
    assert property (@(posedge clk) disable iff (!rst_n)
      (flow_states[flow_index] == flow_states_q[flow_index])
      || ((flow_states_q[flow_index] == FLOW_IDLE) && (flow_states[flow_index] == FLOW_ACTIVE))
      || ((flow_states_q[flow_index] == FLOW_ACTIVE) && (flow_states[flow_index] == FLOW_DRAINING))
      || ((flow_states_q[flow_index] == FLOW_DRAINING) && (flow_states[flow_index] == FLOW_IDLE)));
  end

  // One verdict per request, stamps in commit order
  a_stamp_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(verdict_any && verdict_applied) || (verdict_stamp == expected_stamp_q));

  a_one_verdict_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
    (commit_ingress_verdict_valid & (commit_ingress_verdict_valid - NUM_LANES'(1'b1))) == '0);

  // Complete exactly when the verdict's own commit left its slot done
  a_complete_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(verdict_any && verdict_applied) || (verdict_complete == (verdict_slot_state == SLOT_DONE)));

  a_complete_applied :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(verdict_any && !verdict_applied) || !verdict_complete);

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    a_verdict_requested :
    assert property (@(posedge clk) disable iff (!rst_n)
      !commit_ingress_verdict_valid[lane] || pending_q[lane][commit_ingress_verdict[lane].entry]);

    // Verdicts leave in commit order
    a_verdict_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      !commit_ingress_verdict_valid[lane]
      || (pending_order_q[lane][commit_ingress_verdict[lane].entry] == verdict_order_q));

    for (genvar entry = 0; entry < NUM_ENTRIES; entry++) begin : g_entry
      a_verdict_latency :
      assert property (@(posedge clk) disable iff (!rst_n)
        !pending_q[lane][entry] || (pending_age_q[lane][entry] < AGE_W'(VERDICT_LATENCY_MAX)));
    end
  end

  // Rules that the neighbours keep. A formal harness takes these as assumptions.
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane_rules
    a_lane_entry_free :
    assert property (@(posedge clk) disable iff (!rst_n)
      !ingress_commit_req_valid[lane] || !pending_q[lane][ingress_commit_req[lane].entry]);

    a_lane_applied_waits :
    assert property (@(posedge clk) disable iff (!rst_n)
      !applied_q[lane] || ingress_commit_entries[lane][applied_entry_q[lane]].waiting);
  end

  a_lane_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(hold_valid && (|ingress_commit_req_valid)));

  a_ctrl_op_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    !op_waiting_q || (ctrl_commit_op_valid && (ctrl_commit_op == op_q)));

  a_ctrl_one_op :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(op_accept && op_outstanding_q && !commit_ctrl_op_resp_valid));

  // Drops and re-sends
  a_drop_per_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_ctrl_drop_valid == (verdict_any && !verdict_applied && !commit_egress_resend_valid));

  a_resend_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    !commit_egress_resend_valid || (egress_commit_resend_ready && verdict_any && !verdict_applied));

  // Op responses

  a_op_resp_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
    !commit_ctrl_op_resp_valid || op_outstanding_q);

  // Teardown
  a_abort_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    !abort_waiting_q || (commit_sched_abort_valid && (commit_sched_abort == abort_q)));

  a_abort_draining :
  assert property (@(posedge clk) disable iff (!rst_n)
    !commit_sched_abort_valid || (abort_flow_state == FLOW_DRAINING));

  a_abort_active_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    !commit_sched_abort_valid
    || ((abort_state == SLOT_ACTIVE) && (abort_tag == commit_sched_abort.seq)
        && (abort_bitmap == commit_sched_abort.bitmap)
        && (abort_count == commit_sched_abort.count)));

  a_abort_lanes_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    !commit_sched_abort_valid || !abort_lane_busy);

  a_release_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    !release_valid
    || (!release_lane_busy && !egress_commit_flow_busy && !commit_sched_abort_valid
        && (commit_egress_flow_query == release_flow)));

  // Cases worth seeing
  c_forward :
  cover property (@(posedge clk) disable iff (!rst_n) commit_forward);

  c_new_generation :
  cover property (@(posedge clk) disable iff (!rst_n)
    commit_slot_write && (commit_slot_entry.state == SLOT_DONE));

  c_resend_full :
  cover property (@(posedge clk) disable iff (!rst_n)
    commit_ctrl_drop_valid && verdict_any && !verdict_applied && !egress_commit_resend_ready);

  c_abort :
  cover property (@(posedge clk) disable iff (!rst_n) commit_sched_abort_valid && sched_commit_abort_ready);

  c_release :
  cover property (@(posedge clk) disable iff (!rst_n) release_valid);

  // A fill takes the range of the base and window that stand in the registers
  a_setup_range_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    setup_fill |-> (setup_range_q == setup_range));

  a_release_range_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    release_valid |-> (release_range_q == release_range));

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind ina_commit ina_commit_chk #(
    .NUM_FLOWS(NUM_FLOWS),
    .NUM_SLOTS(NUM_SLOTS)
) u_commit_chk (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .ingress_commit_req_valid    (ingress_commit_req_valid),
    .ingress_commit_req          (ingress_commit_req),
    .commit_ingress_verdict_valid(commit_ingress_verdict_valid),
    .commit_ingress_verdict      (commit_ingress_verdict),
    .ingress_commit_entries      (ingress_commit_entries),
    .hold_valid                  (hold_valid_q),
    .commit_valid                (valid_c3),
    .commit_flow                 (token_c3.req.flow),
    .commit_seq                  (token_c3.req.seq),
    .commit_rank                 (token_c3.req.rank),
    .commit_flow_state           (flow_c3.state),
    .commit_log2_window          (flow_c3.log2_window),
    .commit_mask                 (flow_c3.mask),
    .commit_slot                 (slot_c3),
    .commit_slot_entry           (slot_entry_c3),
    .commit_tag_diff             (tag_diff_c3),
    .commit_rank_in_mask         (rank_in_mask_c3),
    .commit_rank_in_bitmap       (rank_in_bitmap_c3),
    .commit_class                (class_c3),
    .commit_forward              (forward_c2),
    .commit_slot_write           (slot_write_c3),
    .commit_slot_next            (slot_next_c3),
    .commit_count                (count_c3),
    .slot_entries                (slot_entries),
    .flow_states                 (flow_states),
    .setup_fill                  (op_setup),
    .setup_range_q               (u_slot_table.setup_range_q),
    .setup_range                 (u_slot_table.setup_range),
    .release_range_q             (u_slot_table.release_range_q),
    .release_range               (u_slot_table.release_range),
    .commit_egress_resend_valid  (commit_egress_resend_valid),
    .egress_commit_resend_ready  (egress_commit_resend_ready),
    .commit_ctrl_drop_valid      (commit_ctrl_drop_valid),
    .ctrl_commit_op_valid        (ctrl_commit_op_valid),
    .ctrl_commit_op              (ctrl_commit_op),
    .commit_ctrl_op_ready        (commit_ctrl_op_ready),
    .commit_ctrl_op_resp_valid   (commit_ctrl_op_resp_valid),
    .commit_sched_abort_valid    (commit_sched_abort_valid),
    .commit_sched_abort          (commit_sched_abort),
    .sched_commit_abort_ready    (sched_commit_abort_ready),
    .release_valid               (release_valid),
    .release_flow                (release_flow),
    .commit_egress_flow_query    (commit_egress_flow_query),
    .egress_commit_flow_busy     (egress_commit_flow_busy)
);
