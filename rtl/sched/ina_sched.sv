// Pass scheduler
//
// We decide at most one pass every PASS_CYCLES cycles from the two lane heads
// and the teardown abort request. A head goes only when no older contribution
// of its slot waits in the other lane, and two heads of one slot generation
// with consecutive counts go together as one merged pass. A completing or
// abort pass also waits for the fold gap on its slot and until no send of
// another sequence still reads the slot's result, which the egress answers a
// cycle late. Its result descriptor leaves from a register in the cycle after
// the decision, together with the pass.
module ina_sched
  import ina_pkg::*;
(
    input  logic                                               clk,
    input  logic                                               rst_n,
    // Lane heads and buffer entries
    input  ina_head_t         [NUM_LANES-1:0]                  ingress_sched_head,
    input  ina_entry_status_t [NUM_LANES-1:0][NUM_ENTRIES-1:0] ingress_sched_entries,
    output logic              [NUM_LANES-1:0]                  sched_ingress_pop,
    // Teardown aborts
    input  logic                                               commit_sched_abort_valid,
    input  ina_abort_req_t                                     commit_sched_abort,
    output logic                                               sched_commit_abort_ready,
    // Passes
    output logic                                               sched_dp_pass_valid,
    output ina_pass_t                                          sched_dp_pass,
    // Result descriptors and slot queries
    output logic                                               sched_egress_result_valid,
    output ina_send_desc_t                                     sched_egress_result,
    output ina_slot_query_t   [  NUM_LANES:0]                  sched_egress_query,
    input  ina_slot_answer_t  [  NUM_LANES:0]                  egress_sched_answer
);

  localparam int unsigned WAIT_W = $clog2(PASS_CYCLES);
  localparam int unsigned HISTORY_DEPTH = PASS_FOLD_GAP - 1;
  localparam int unsigned ABORT_QUERY = NUM_LANES;

  // Issue spacing and recent pass slots
  logic              [       WAIT_W-1:0]                  issue_wait_q;
  logic                                                   issue_open;
  logic              [HISTORY_DEPTH-1:0]                  recent_valid_q;
  logic              [HISTORY_DEPTH-1:0][     SLOT_W-1:0] recent_slot_q;
  logic                                                   history_shift;

  // Ordering against the other lane
  ina_entry_status_t [    NUM_LANES-1:0][NUM_ENTRIES-1:0] other_entries;
  ina_head_t         [    NUM_LANES-1:0]                  other_head;
  logic              [    NUM_LANES-1:0][NUM_ENTRIES-1:0] head_older_waiting;
  logic              [    NUM_LANES-1:0][NUM_ENTRIES-1:0] head_partner_entry;
  logic              [    NUM_LANES-1:0]                  head_blocked;
  logic              [    NUM_LANES-1:0]                  head_blocked_by_rest;

  // Holds of completing and abort passes
  logic              [      NUM_LANES:0]                  query_recent;
  logic              [      NUM_LANES:0]                  query_answered;
  logic              [      NUM_LANES:0]                  query_clear;
  logic              [      NUM_LANES:0]                  query_hold;

  // Merge of the two heads
  logic                                                   merge_lane0_older;
  logic                                                   merge_lane1_older;
  logic                                                   merge_match;
  logic              [       LANE_W-1:0]                  merge_last_lane;
  logic                                                   merge_complete;
  logic              [    NUM_LANES-1:0]                  lane_recent;
  logic                                                   merge_hold;

  // Candidates and decision
  logic                                                   abort_go;
  logic                                                   merge_go;
  logic              [    NUM_LANES-1:0]                  single_go;
  logic                                                   lane0_first;
  logic                                                   pick_abort;
  logic                                                   pick_merge;
  logic              [    NUM_LANES-1:0]                  pick_single;
  logic                                                   decide;
  logic              [       LANE_W-1:0]                  lead_lane;
  logic              [       SLOT_W-1:0]                  lead_slot;
  logic              [        SEQ_W-1:0]                  lead_seq;
  logic              [      COUNT_W-1:0]                  lead_count;
  logic                                                   lead_complete;
  logic              [       FLOW_W-1:0]                  lead_flow;
  logic              [       GTAG_W-1:0]                  lead_group_tag;
  logic              [       MASK_W-1:0]                  lead_mask;
  ina_pass_t                                              pass_d;
  logic                                                   result_push;
  ina_send_desc_t                                         result_desc;

  assign issue_open = (issue_wait_q == '0);

  // Slot queries
  always_comb begin
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      sched_egress_query[lane].slot = ingress_sched_head[lane].slot;
      sched_egress_query[lane].seq  = ingress_sched_head[lane].seq;
    end
    sched_egress_query[ABORT_QUERY].slot = commit_sched_abort.slot;
    sched_egress_query[ABORT_QUERY].seq  = commit_sched_abort.seq;
  end

  // The other lane as seen from each lane
  always_comb begin
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      other_entries[lane] = ingress_sched_entries[NUM_LANES-1-lane];
      other_head[lane]    = ingress_sched_head[NUM_LANES-1-lane];
    end
  end

  // Older waiting entries of the other lane on the head's slot
  always_comb begin
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
        head_older_waiting[lane][entry] = other_entries[lane][entry].waiting
            && (other_entries[lane][entry].slot == ingress_sched_head[lane].slot)
            && stamp_older(other_entries[lane][entry].stamp, ingress_sched_head[lane].stamp);
        head_partner_entry[lane][entry] = other_head[lane].valid
            && (other_head[lane].entry == ENTRY_W'(entry));
      end
      head_blocked[lane] = |head_older_waiting[lane];
      head_blocked_by_rest[lane] = |(head_older_waiting[lane] & ~head_partner_entry[lane]);
    end
  end

  // Fold gap and stored result in use
  // The egress answers the query of the previous cycle. A head or abort that
  // has just changed has no answer yet and counts as busy for one cycle.
  always_comb begin
    for (int unsigned query = 0; query <= NUM_LANES; query++) begin
      query_recent[query] = 1'b0;
      for (int unsigned age = 0; age < HISTORY_DEPTH; age++) begin
        if (recent_valid_q[age] && (recent_slot_q[age] == sched_egress_query[query].slot)) begin
          query_recent[query] = 1'b1;
        end
      end
      query_answered[query] = (egress_sched_answer[query].query == sched_egress_query[query]);
      query_clear[query] = query_answered[query] && !egress_sched_answer[query].busy;
      query_hold[query] = query_recent[query] || !query_clear[query];
    end
  end

  // Merge candidate
  assign merge_lane0_older = (ingress_sched_head[0].count + 1'b1 == ingress_sched_head[1].count);
  assign merge_lane1_older = (ingress_sched_head[1].count + 1'b1 == ingress_sched_head[0].count);
  assign merge_match = ingress_sched_head[0].valid && ingress_sched_head[1].valid
                       && (ingress_sched_head[0].slot == ingress_sched_head[1].slot)
                       && (ingress_sched_head[0].seq == ingress_sched_head[1].seq)
                       && (merge_lane0_older || merge_lane1_older);
  assign merge_last_lane = merge_lane0_older;
  assign merge_complete = ingress_sched_head[merge_last_lane].complete;

  // Both heads of a merge ask for the same slot and seq, so either lane's
  // answer will do. A completing head that has just arrived merges on the older
  // head's answer, because waiting for its own would let the older head go alone.
  assign lane_recent = query_recent[NUM_LANES-1:0];
  assign merge_hold = lane_recent[merge_last_lane] || !(|query_clear[NUM_LANES-1:0]);

  // Candidates that can go now
  assign abort_go = commit_sched_abort_valid && !query_hold[ABORT_QUERY];
  assign merge_go = merge_match && !head_blocked_by_rest[0] && !head_blocked_by_rest[1]
                    && !(merge_complete && merge_hold);

  always_comb begin
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      single_go[lane] = ingress_sched_head[lane].valid && !head_blocked[lane]
                        && !(ingress_sched_head[lane].complete && query_hold[lane]);
    end
  end

  assign lane0_first = stamp_older(ingress_sched_head[0].stamp, ingress_sched_head[1].stamp);

  // Priority: abort, merged pass, older head
  assign pick_abort = issue_open && abort_go;
  assign pick_merge = issue_open && !abort_go && merge_go;
  assign pick_single[0] = issue_open && !abort_go && !merge_go && single_go[0]
                          && (!single_go[1] || lane0_first);
  assign pick_single[1] = issue_open && !abort_go && !merge_go && single_go[1]
                          && (!single_go[0] || !lane0_first);
  assign decide = pick_abort || pick_merge || (|pick_single);

  assign lead_lane = pick_merge ? merge_last_lane : pick_single[1];
  assign lead_slot = ingress_sched_head[lead_lane].slot;
  assign lead_seq = ingress_sched_head[lead_lane].seq;
  assign lead_count = ingress_sched_head[lead_lane].count;
  assign lead_complete = ingress_sched_head[lead_lane].complete;
  assign lead_flow = ingress_sched_head[lead_lane].flow;
  assign lead_group_tag = ingress_sched_head[lead_lane].group_tag;
  assign lead_mask = ingress_sched_head[lead_lane].mask;

  // Pass of the decision
  always_comb begin
    pass_d = '0;
    if (pick_abort) begin
      pass_d.kind  = PASS_ABORT;
      pass_d.slot  = commit_sched_abort.slot;
      pass_d.seq   = commit_sched_abort.seq;
      pass_d.total = commit_sched_abort.count;
    end else begin
      pass_d.kind  = lead_complete ? PASS_COMPLETE : PASS_REGULAR;
      pass_d.slot  = lead_slot;
      pass_d.seq   = lead_seq;
      pass_d.total = lead_count + 1'b1;
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        if (pick_merge || pick_single[lane]) begin
          pass_d.use_lane[lane] = 1'b1;
          pass_d.entry[lane]    = ingress_sched_head[lane].entry;
          pass_d.count[lane]    = ingress_sched_head[lane].count;
        end
      end
    end
  end

  // Decision cycle outputs
  assign sched_ingress_pop = pass_d.use_lane & {NUM_LANES{decide}};
  assign sched_commit_abort_ready = pick_abort;

  // Result descriptor of a completing or abort pass
  assign result_push = decide && (pass_d.kind != PASS_REGULAR);

  always_comb begin
    result_desc = '0;
    if (pick_abort) begin
      result_desc.kind   = SEND_ABORTED;
      result_desc.flow   = commit_sched_abort.flow;
      result_desc.slot   = commit_sched_abort.slot;
      result_desc.seq    = commit_sched_abort.seq;
      result_desc.dest   = commit_sched_abort.group_tag;
      result_desc.bitmap = commit_sched_abort.bitmap;
    end else begin
      result_desc.kind   = SEND_RESULT;
      result_desc.flow   = lead_flow;
      result_desc.slot   = lead_slot;
      result_desc.seq    = lead_seq;
      result_desc.dest   = lead_group_tag;
      result_desc.bitmap = lead_mask;
    end
  end

  // Issue spacing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_wait_q <= '0;
    end else if (decide) begin
      issue_wait_q <= WAIT_W'(PASS_CYCLES - 1);
    end else if (!issue_open) begin
      issue_wait_q <= issue_wait_q - 1'b1;
    end
  end

  // Recent decisions, youngest first
  // The history shifts every cycle while a decision is in it, so that an
  // entry's position stays its age. Shifting on decide alone would not.
  assign history_shift = decide || (|recent_valid_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_valid_q <= '0;
      recent_slot_q  <= '0;
    end else if (history_shift) begin
      recent_valid_q   <= {recent_valid_q[HISTORY_DEPTH-2:0], decide};
      recent_slot_q[0] <= pass_d.slot;
      for (int unsigned age = 1; age < HISTORY_DEPTH; age++) begin
        recent_slot_q[age] <= recent_slot_q[age-1];
      end
    end
  end

  // Pass register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_dp_pass_valid <= 1'b0;
    end else begin
      sched_dp_pass_valid <= decide;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_dp_pass <= '0;
    end else if (decide) begin
      sched_dp_pass <= pass_d;
    end
  end

  // Descriptor register
  // The descriptor leaves from flops to keep the head compares and the pick
  // off the egress port budget. The busy answer still sees its pending bit in
  // time, three cycles after the decision, because the next pass on any slot
  // is at least PASS_CYCLES away.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_egress_result_valid <= 1'b0;
    end else begin
      sched_egress_result_valid <= result_push;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_egress_result <= '0;
    end else if (result_push) begin
      sched_egress_result <= result_desc;
    end
  end

endmodule
