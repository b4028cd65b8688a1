// Pass scheduler assertions

// The checker reads only some fields of the pass and descriptor structs
/* verilator lint_off UNUSEDSIGNAL */
module ina_sched_chk
  import ina_pkg::*;
(
    input logic                                               clk,
    input logic                                               rst_n,
    input ina_head_t         [NUM_LANES-1:0]                  ingress_sched_head,
    input ina_entry_status_t [NUM_LANES-1:0][NUM_ENTRIES-1:0] ingress_sched_entries,
    input logic              [NUM_LANES-1:0]                  sched_ingress_pop,
    input logic                                               commit_sched_abort_valid,
    input ina_abort_req_t                                     commit_sched_abort,
    input logic                                               sched_commit_abort_ready,
    input logic                                               sched_dp_pass_valid,
    input ina_pass_t                                          sched_dp_pass,
    input logic                                               sched_egress_result_valid,
    input ina_send_desc_t                                     sched_egress_result,
    input ina_slot_query_t   [  NUM_LANES:0]                  sched_egress_query,
    input ina_slot_answer_t  [  NUM_LANES:0]                  egress_sched_answer
);

  localparam int unsigned GAP_DEPTH = PASS_FOLD_GAP - 1;

  ina_entry_status_t [NUM_LANES-1:0][NUM_ENTRIES-1:0] other_entries;
  ina_head_t         [NUM_LANES-1:0]                  other_head;
  logic                                               decision;
  logic              [NUM_LANES-1:0]                  order_violation;
  logic              [  NUM_LANES:0]                  answer_busy;
  logic              [  NUM_LANES:0]                  answer_stale;
  logic              [NUM_LANES-1:0]                  answered_own;
  logic              [NUM_LANES-1:0]                  answered_partner;
  logic              [  NUM_LANES:0]                  held_pass_taken;
  logic              [  NUM_LANES:0]                  unanswered_pass_taken;
  logic              [GAP_DEPTH-1:0]                  pass_history_valid_q;
  logic              [GAP_DEPTH-1:0][     SLOT_W-1:0] pass_history_slot_q;
  logic                                               gap_violation;
  logic                                               merge_consecutive;

  // Decision cycle, one cycle late
  logic                                               decision_q;
  logic              [NUM_LANES-1:0]                  pop_q;
  logic                                               abort_ready_q;
  ina_head_t         [NUM_LANES-1:0]                  head_q;
  ina_abort_req_t                                     abort_q;
  logic              [   LANE_W-1:0]                  lead_lane_q;

  default clocking cb @(posedge clk);
  endclocking

  // The checks sample the asynchronous reset to stay quiet while it is asserted
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  assign decision = (|sched_ingress_pop) || sched_commit_abort_ready;

  always_comb begin
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      other_entries[lane] = ingress_sched_entries[NUM_LANES-1-lane];
      other_head[lane]    = ingress_sched_head[NUM_LANES-1-lane];
    end
  end

  // Older waiting contribution of the slot left behind
  always_comb begin
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      order_violation[lane] = 1'b0;
      for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
        if (sched_ingress_pop[lane] && other_entries[lane][entry].waiting
            && (other_entries[lane][entry].slot == ingress_sched_head[lane].slot)
            && stamp_older(
                other_entries[lane][entry].stamp, ingress_sched_head[lane].stamp
            ) && !(sched_ingress_pop[NUM_LANES-1-lane] &&
                   (other_head[lane].entry == ENTRY_W'(entry)))) begin
          order_violation[lane] = 1'b1;
        end
      end
    end
  end

  assign merge_consecutive =
      (ingress_sched_head[0].count + 1'b1 == ingress_sched_head[1].count)
      || (ingress_sched_head[1].count + 1'b1 == ingress_sched_head[0].count);

  // Passes of the last PASS_FOLD_GAP - 1 cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_history_valid_q <= '0;
      pass_history_slot_q  <= '0;
    end else begin
      pass_history_valid_q   <= {pass_history_valid_q[GAP_DEPTH-2:0], sched_dp_pass_valid};
      pass_history_slot_q[0] <= sched_dp_pass.slot;
      for (int unsigned age = 1; age < GAP_DEPTH; age++) begin
        pass_history_slot_q[age] <= pass_history_slot_q[age-1];
      end
    end
  end

  always_comb begin
    gap_violation = 1'b0;
    for (int unsigned age = 0; age < GAP_DEPTH; age++) begin
      if (pass_history_valid_q[age] && (pass_history_slot_q[age] == sched_dp_pass.slot)) begin
        gap_violation = 1'b1;
      end
    end
  end

  // Completing or abort pass decided while a send of another sequence reads
  // the slot, or on an answer to an earlier query. A merged pass can also be
  // answered through the other lane, which asks for the same slot and seq.
  always_comb begin
    for (int unsigned query = 0; query <= NUM_LANES; query++) begin
      answer_busy[query]  = egress_sched_answer[query].busy;
      answer_stale[query] = (egress_sched_answer[query].query != sched_egress_query[query]);
    end
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      answered_own[lane] = !answer_stale[lane];
      answered_partner[lane] = (&sched_ingress_pop)
          && (egress_sched_answer[NUM_LANES-1-lane].query == sched_egress_query[lane]);
      held_pass_taken[lane] = sched_ingress_pop[lane] && ingress_sched_head[lane].complete
          && ((answered_own[lane] && answer_busy[lane])
              || (answered_partner[lane] && answer_busy[NUM_LANES-1-lane]));
      unanswered_pass_taken[lane] = sched_ingress_pop[lane] && ingress_sched_head[lane].complete
                                    && !answered_own[lane] && !answered_partner[lane];
    end
    held_pass_taken[NUM_LANES] = sched_commit_abort_ready && answer_busy[NUM_LANES];
    unanswered_pass_taken[NUM_LANES] = sched_commit_abort_ready && answer_stale[NUM_LANES];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision_q    <= 1'b0;
      pop_q         <= '0;
      abort_ready_q <= 1'b0;
      head_q        <= '0;
      abort_q       <= '0;
    end else begin
      decision_q    <= decision;
      pop_q         <= sched_ingress_pop;
      abort_ready_q <= sched_commit_abort_ready;
      head_q        <= ingress_sched_head;
      abort_q       <= commit_sched_abort;
    end
  end

  // The merged pass leads with its later count, a single pass with its lane
  assign lead_lane_q = (&pop_q) ? (head_q[1].count == head_q[0].count + 1'b1) : pop_q[1];

  // Issue rate
  a_pass_spacing :
  assert property (sched_dp_pass_valid |=> !sched_dp_pass_valid [* (PASS_CYCLES - 1)]);

  // Pass one cycle after its decision
  a_pass_after_decision :
  assert property (sched_dp_pass_valid == decision_q);

  a_pass_lanes_popped :
  assert property (sched_dp_pass_valid |-> (sched_dp_pass.use_lane == pop_q));

  a_pass_abort_kind :
  assert property (sched_dp_pass_valid |-> ((sched_dp_pass.kind == PASS_ABORT) == abort_ready_q));

  a_abort_alone :
  assert property (sched_commit_abort_ready |->
    commit_sched_abort_valid && (sched_ingress_pop == '0));

  // Pops
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    a_pop_valid_head :
    assert property (sched_ingress_pop[lane] |-> ingress_sched_head[lane].valid);

    a_pop_in_order :
    assert property (!order_violation[lane]);

    a_pass_entry :
    assert property (sched_dp_pass_valid && pop_q[lane] |->
      (sched_dp_pass.entry[lane] == head_q[lane].entry)
      && (sched_dp_pass.count[lane] == head_q[lane].count));
  end

  // Merged passes
  a_merge_same_generation :
  assert property ((&sched_ingress_pop) |->
    (ingress_sched_head[0].slot == ingress_sched_head[1].slot)
    && (ingress_sched_head[0].seq == ingress_sched_head[1].seq) && merge_consecutive);

  // Completing and abort passes
  a_fold_gap :
  assert property (sched_dp_pass_valid && (sched_dp_pass.kind != PASS_REGULAR) |-> !gap_violation);

  // Result descriptors leave with their pass
  a_result_push_with_pass :
  assert property (sched_egress_result_valid == (sched_dp_pass_valid
    && (sched_dp_pass.kind != PASS_REGULAR)));

  a_result_push_fields :
  assert property (sched_egress_result_valid |->
    (sched_dp_pass.slot == sched_egress_result.slot)
    && (sched_dp_pass.seq == sched_egress_result.seq));

  a_result_push_kind :
  assert property (sched_egress_result_valid |->
    ((sched_egress_result.kind == SEND_ABORTED) == abort_ready_q)
    && (sched_egress_result.kind != SEND_RESEND));

  a_result_push_abort_fields :
  assert property (sched_egress_result_valid && abort_ready_q |->
    (sched_egress_result.flow == abort_q.flow) && (sched_egress_result.bitmap == abort_q.bitmap)
    && (sched_egress_result.dest == abort_q.group_tag));

  a_result_push_head_fields :
  assert property (sched_egress_result_valid && !abort_ready_q |->
    (sched_egress_result.flow == head_q[lead_lane_q].flow)
    && (sched_egress_result.dest == head_q[lead_lane_q].group_tag)
    && (sched_egress_result.bitmap == head_q[lead_lane_q].mask));

  a_held_pass_not_taken :
  assert property (held_pass_taken == '0);

  a_unanswered_pass_not_taken :
  assert property (unanswered_pass_taken == '0);

  // Reset
  /* verilator lint_off SYNCASYNCNET */
  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n |->
    !sched_dp_pass_valid && (sched_ingress_pop == '0) && !sched_commit_abort_ready
    && !sched_egress_result_valid);
  /* verilator lint_on SYNCASYNCNET */

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind ina_sched ina_sched_chk u_sched_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .ingress_sched_head       (ingress_sched_head),
    .ingress_sched_entries    (ingress_sched_entries),
    .sched_ingress_pop        (sched_ingress_pop),
    .commit_sched_abort_valid (commit_sched_abort_valid),
    .commit_sched_abort       (commit_sched_abort),
    .sched_commit_abort_ready (sched_commit_abort_ready),
    .sched_dp_pass_valid      (sched_dp_pass_valid),
    .sched_dp_pass            (sched_dp_pass),
    .sched_egress_result_valid(sched_egress_result_valid),
    .sched_egress_result      (sched_egress_result),
    .sched_egress_query       (sched_egress_query),
    .egress_sched_answer      (egress_sched_answer)
);
