// Commit pipeline with the flow and slot tables and the teardown walker.
// Requests of the two lanes enter one per cycle in tlast order, read the flow
// table in C1 and the slot table in C2, and are classified in C3, which writes
// the slot back and loads the verdict. When two commits in a row hit one slot,
// C3 forwards its new entry to C2, which is the only bypass, and nothing stalls.
// Setup and teardown take effect between two C1 reads of the flow table.
module ina_commit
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
    // Lanes
    input  logic              [NUM_LANES-1:0]                  ingress_commit_req_valid,
    input  ina_commit_req_t   [NUM_LANES-1:0]                  ingress_commit_req,
    output logic              [NUM_LANES-1:0]                  commit_ingress_verdict_valid,
    output ina_verdict_t      [NUM_LANES-1:0]                  commit_ingress_verdict,
    input  ina_entry_status_t [NUM_LANES-1:0][NUM_ENTRIES-1:0] ingress_commit_entries,
    // Re-sends
    output logic                                               commit_egress_resend_valid,
    output ina_send_desc_t                                     commit_egress_resend,
    input  logic                                               egress_commit_resend_ready,
    // Abort passes and sends of a flow in teardown
    output logic                                               commit_sched_abort_valid,
    output ina_abort_req_t                                     commit_sched_abort,
    input  logic                                               sched_commit_abort_ready,
    output logic              [   FLOW_W-1:0]                  commit_egress_flow_query,
    input  logic                                               egress_commit_flow_busy,
    // Control
    input  logic                                               ctrl_commit_op_valid,
    input  ina_op_req_t                                        ctrl_commit_op,
    output logic                                               commit_ctrl_op_ready,
    output logic                                               commit_ctrl_op_resp_valid,
    output ina_op_resp_t                                       commit_ctrl_op_resp,
    output logic                                               commit_ctrl_teardown_done_valid,
    output logic              [   FLOW_W-1:0]                  commit_ctrl_teardown_done_flow,
    output ina_flow_state_e   [NUM_FLOWS-1:0]                  commit_ctrl_flow_state,
    output logic                                               commit_ctrl_drop_valid,
    output ina_drop_e                                          commit_ctrl_drop
);

  localparam int unsigned RANGE_W = SLOT_W + 1;
  localparam int unsigned FLOW_STATE_W = $bits(ina_flow_state_e);

  typedef struct packed {
    logic [LANE_W-1:0] lane;
    ina_commit_req_t   req;
  } commit_token_t;

  // Flow entry fields used past C1
  typedef struct packed {
    ina_flow_state_e    state;
    logic [LOG2W_W-1:0] log2_window;
    logic [MASK_W-1:0]  mask;
    logic [GTAG_W-1:0]  group_tag;
  } commit_flow_t;

  // C0, lane order
  logic                               hold_valid_q;
  ina_commit_req_t                    hold_req_q;
  logic                               hold_load;
  logic                               token_valid_c0;
  commit_token_t                      token_c0;

  // C1, flow read
  logic                               valid_c1;
  commit_token_t                      token_c1;
  ina_flow_state_e                    flow_state_c1;
  ina_flow_cfg_t                      flow_cfg_c1;
  logic            [      SLOT_W-1:0] window_mask_c1;
  logic            [      SLOT_W-1:0] slot_c1;
  logic            [   NUM_SLOTS-1:0] slot_select_c1;

  // C2, slot read
  logic                               valid_c2;
  commit_token_t                      token_c2;
  commit_flow_t                       flow_c2;
  logic            [       SEQ_W-1:0] start_c2;
  logic            [       SEQ_W-1:0] seq_step_c2;
  logic            [      SLOT_W-1:0] slot_c2;
  logic            [   NUM_SLOTS-1:0] slot_select_c2;
  ina_slot_entry_t                    slot_read_c2;
  logic                               forward_c2;
  ina_slot_entry_t                    slot_entry_c2;
  logic            [       SEQ_W-1:0] read_tag_diff_c2;
  logic            [       SEQ_W-1:0] tag_diff_c2;
  logic            [       SEQ_W-1:0] start_diff_c2;
  logic                               rank_in_mask_c2;
  logic                               rank_in_bitmap_c2;

  // C3, classification and write
  logic                               valid_c3;
  commit_token_t                      token_c3;
  commit_flow_t                       flow_c3;
  logic            [      SLOT_W-1:0] slot_c3;
  ina_slot_entry_t                    slot_entry_c3;
  logic            [       SEQ_W-1:0] tag_diff_c3;
  logic            [       SEQ_W-1:0] start_diff_c3;
  logic                               rank_in_mask_c3;
  logic                               rank_in_bitmap_c3;
  ina_class_e                         class_c3;
  logic                               class_write_c3;
  logic                               new_generation_c3;
  logic                               slot_write_c3;
  ina_slot_entry_t                    slot_next_c3;
  logic            [     COUNT_W-1:0] count_c3;
  logic                               complete_c3;
  ina_drop_e                          drop_reason_c3;
  logic            [     STAMP_W-1:0] stamp_q;

  // C4, verdict, drop and re-send registers
  logic                               verdict_valid_c4;
  logic            [      LANE_W-1:0] verdict_lane_c4;
  ina_verdict_t                       verdict_c4;
  logic                               flow_active_c4;
  logic            [      FLOW_W-1:0] flow_c4;
  logic                               drop_valid_c4;
  ina_drop_e                          drop_reason_c4;
  logic                               resend_valid_c4;
  ina_send_desc_t                     resend_c4;

  // Control ops
  logic                               op_ready_q;
  logic                               op_accept;
  logic                               op_check_q;
  logic                               op_write_q;
  ina_op_req_t                        op_q;
  logic                               op_flow_known;
  logic            [FLOW_STATE_W-1:0] op_flow_bits;
  ina_flow_state_e                    op_flow_state;
  logic            [     RANGE_W-1:0] op_range_limit;
  logic                               op_setup_overlap;
  ina_op_status_e                     op_status;
  ina_op_status_e                     op_status_q;
  logic                               op_setup;
  logic                               op_drain;
  logic                               op_resp_valid_q;
  ina_op_resp_t                       op_resp_q;

  // Tables and teardown
  ina_flow_state_e [   NUM_FLOWS-1:0] flow_states;
  logic            [      FLOW_W-1:0] teardown_flow;
  logic            [      SLOT_W-1:0] teardown_base;
  logic            [     LOG2W_W-1:0] teardown_log2_window;
  logic            [      GTAG_W-1:0] teardown_group_tag;
  logic                               verdict_flow_busy;
  logic                               release_decode;
  logic                               release_valid;
  logic            [      FLOW_W-1:0] release_flow;
  logic            [      SLOT_W-1:0] release_base;
  logic            [     LOG2W_W-1:0] release_log2_window;
  ina_slot_entry_t [   NUM_SLOTS-1:0] slot_entries;

  // Lane 0 wins a tie in C0 and lane 1 waits one cycle in the hold register. A
  // lane requests at most once every nine cycles, so the hold is empty again
  // before either lane can request.
  assign hold_load      = ingress_commit_req_valid[0] && ingress_commit_req_valid[1];
  assign token_valid_c0 = hold_valid_q || (|ingress_commit_req_valid);

  always_comb begin
    if (hold_valid_q) begin
      token_c0.lane = 1'b1;
      token_c0.req  = hold_req_q;
    end else if (ingress_commit_req_valid[0]) begin
      token_c0.lane = 1'b0;
      token_c0.req  = ingress_commit_req[0];
    end else begin
      token_c0.lane = 1'b1;
      token_c0.req  = ingress_commit_req[1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
    end else begin
      hold_valid_q <= hold_load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_req_q <= '0;
    end else if (hold_load) begin
      hold_req_q <= ingress_commit_req[1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c1 <= 1'b0;
    end else begin
      valid_c1 <= token_valid_c0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_c1 <= '0;
    end else if (token_valid_c0) begin
      token_c1 <= token_c0;
    end
  end

  // C1 flow entry and slot index
  assign window_mask_c1 = (SLOT_W'(1'b1) << flow_cfg_c1.log2_window) - SLOT_W'(1'b1);
  assign slot_c1        = flow_cfg_c1.base + (token_c1.req.seq[SLOT_W-1:0] & window_mask_c1);

  // The slot table read in C2 takes a one-hot select, decoded here
  always_comb begin
    for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
      slot_select_c1[slot] = (slot_c1 == SLOT_W'(slot));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c2 <= 1'b0;
    end else begin
      valid_c2 <= valid_c1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_c2 <= '0;
      flow_c2 <= '{state: FLOW_IDLE, default: '0};
      start_c2 <= '0;
      slot_c2 <= '0;
      slot_select_c2 <= '0;
      seq_step_c2 <= '0;
    end else if (valid_c1) begin
      token_c2            <= token_c1;
      flow_c2.state       <= flow_state_c1;
      flow_c2.log2_window <= flow_cfg_c1.log2_window;
      flow_c2.mask        <= flow_cfg_c1.mask;
      flow_c2.group_tag   <= flow_cfg_c1.group_tag;
      start_c2            <= flow_cfg_c1.start;
      slot_c2             <= slot_c1;
      slot_select_c2      <= slot_select_c1;
      seq_step_c2         <= seq_diff(token_c1.req.seq, token_c2.req.seq);
    end
  end

  // C2 reads the slot entry and takes the C3 write to the same slot through the
  // forward. A new contribution always leaves its own seq as the tag (d was 0,
  // or a new generation starts), so a forwarded d is the seq step between the
  // two commits, taken in C1. The rank is tested against the bitmap that C3
  // writes in the same way. This keeps the subtractor and the rank mux out of
  // the loop through C3.
  assign forward_c2       = slot_write_c3 && (slot_c3 == slot_c2);
  assign slot_entry_c2    = forward_c2 ? slot_next_c3 : slot_read_c2;
  assign read_tag_diff_c2 = seq_diff(token_c2.req.seq, slot_read_c2.tag);
  assign tag_diff_c2      = forward_c2 ? seq_step_c2 : read_tag_diff_c2;
  assign start_diff_c2    = seq_diff(token_c2.req.seq, start_c2);
  assign rank_in_mask_c2  = flow_c2.mask[token_c2.req.rank];

  always_comb begin
    if (!forward_c2) begin
      rank_in_bitmap_c2 = slot_read_c2.bitmap[token_c2.req.rank];
    end else if (new_generation_c3) begin
      rank_in_bitmap_c2 = (token_c2.req.rank == token_c3.req.rank);
    end else begin
      rank_in_bitmap_c2 = slot_entry_c3.bitmap[token_c2.req.rank] || (token_c2.req.rank == token_c3.req.rank);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c3 <= 1'b0;
    end else begin
      valid_c3 <= valid_c2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_c3          <= '0;
      flow_c3           <= '{state: FLOW_IDLE, default: '0};
      slot_c3           <= '0;
      slot_entry_c3     <= '0;
      tag_diff_c3       <= '0;
      start_diff_c3     <= '0;
      rank_in_mask_c3   <= 1'b0;
      rank_in_bitmap_c3 <= 1'b0;
    end else if (valid_c2) begin
      token_c3          <= token_c2;
      flow_c3           <= flow_c2;
      slot_c3           <= slot_c2;
      slot_entry_c3     <= slot_entry_c2;
      tag_diff_c3       <= tag_diff_c2;
      start_diff_c3     <= start_diff_c2;
      rank_in_mask_c3   <= rank_in_mask_c2;
      rank_in_bitmap_c3 <= rank_in_bitmap_c2;
    end
  end

  // C3 classification
  ina_classify u_classify (
      .commit_classify_flow_state    (flow_c3.state),
      .commit_classify_log2_window   (flow_c3.log2_window),
      .commit_classify_mask          (flow_c3.mask),
      .commit_classify_slot_entry    (slot_entry_c3),
      .commit_classify_seq           (token_c3.req.seq),
      .commit_classify_rank          (token_c3.req.rank),
      .commit_classify_tag_diff      (tag_diff_c3),
      .commit_classify_start_diff    (start_diff_c3),
      .commit_classify_rank_in_mask  (rank_in_mask_c3),
      .commit_classify_rank_in_bitmap(rank_in_bitmap_c3),
      .classify_commit_class         (class_c3),
      .classify_commit_slot_write    (class_write_c3),
      .classify_commit_new_generation(new_generation_c3),
      .classify_commit_slot_next     (slot_next_c3),
      .classify_commit_count         (count_c3),
      .classify_commit_complete      (complete_c3)
  );

  assign slot_write_c3 = valid_c3 && class_write_c3;

  always_comb begin
    drop_reason_c3 = DROP_NONE;
    unique case (class_c3)
      CLASS_NEW:        drop_reason_c3 = DROP_NONE;
      CLASS_RETRANSMIT: drop_reason_c3 = DROP_NONE;
      CLASS_INACTIVE:   drop_reason_c3 = DROP_INACTIVE;
      CLASS_RANK:       drop_reason_c3 = DROP_RANK;
      CLASS_DUPLICATE:  drop_reason_c3 = DROP_DUPLICATE;
      CLASS_STALE:      drop_reason_c3 = DROP_STALE;
      CLASS_TOO_NEW:    drop_reason_c3 = DROP_TOO_NEW;
    endcase
  end

  // Stamps count applied commits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_q <= '0;
    end else if (slot_write_c3) begin
      stamp_q <= stamp_q + STAMP_W'(1'b1);
    end
  end

  // Verdict
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_valid_c4 <= 1'b0;
    end else begin
      verdict_valid_c4 <= valid_c3;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_lane_c4 <= '0;
      verdict_c4      <= '0;
      flow_active_c4  <= 1'b0;
      flow_c4         <= '0;
    end else if (valid_c3) begin
      verdict_lane_c4      <= token_c3.lane;
      verdict_c4.entry     <= token_c3.req.entry;
      verdict_c4.applied   <= class_write_c3;
      verdict_c4.stamp     <= stamp_q;
      verdict_c4.slot      <= slot_c3;
      verdict_c4.count     <= count_c3;
      verdict_c4.complete  <= class_write_c3 && complete_c3;
      verdict_c4.group_tag <= flow_c3.group_tag;
      verdict_c4.mask      <= flow_c3.mask;
      flow_active_c4       <= (flow_c3.state == FLOW_ACTIVE);
      flow_c4              <= token_c3.req.flow;
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      commit_ingress_verdict_valid[lane] = verdict_valid_c4 && (verdict_lane_c4 == LANE_W'(lane));
      commit_ingress_verdict[lane]       = verdict_c4;
    end
  end

  // Drop and re-send. A retransmit that finds the re-send queue full is dropped
  // in the cycle it is offered.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_valid_c4   <= 1'b0;
      resend_valid_c4 <= 1'b0;
    end else begin
      drop_valid_c4   <= valid_c3 && (drop_reason_c3 != DROP_NONE);
      resend_valid_c4 <= valid_c3 && (class_c3 == CLASS_RETRANSMIT);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_reason_c4 <= DROP_NONE;
    end else if (valid_c3) begin
      drop_reason_c4 <= drop_reason_c3;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resend_c4 <= '0;
    end else if (valid_c3 && (class_c3 == CLASS_RETRANSMIT)) begin
      resend_c4.kind   <= SEND_RESEND;
      resend_c4.flow   <= token_c3.req.flow;
      resend_c4.slot   <= slot_c3;
      resend_c4.seq    <= token_c3.req.seq;
      resend_c4.dest   <= DEST_W'(token_c3.req.rank);
      resend_c4.bitmap <= flow_c3.mask;
    end
  end

  assign commit_egress_resend_valid = resend_valid_c4 && egress_commit_resend_ready;
  assign commit_egress_resend = resend_c4;
  assign commit_ctrl_drop_valid = drop_valid_c4 || (resend_valid_c4 && !egress_commit_resend_ready);
  assign commit_ctrl_drop = drop_valid_c4 ? drop_reason_c4 : DROP_RESEND_FULL;

  // Control ops take three cycles: accept, check, write. The checks are
  // registered so that the range and overlap logic does not meet the fanout of
  // the table writes in one cycle. Commits never touch a free slot or a flow's
  // state, and the walker holds its release in the check cycle, so the checked
  // state still holds when the op lands, between the C1 read of the write
  // cycle and the next one.
  assign op_accept = op_ready_q && ctrl_commit_op_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_ready_q <= 1'b0;
      op_check_q <= 1'b0;
      op_write_q <= 1'b0;
    end else begin
      op_ready_q <= !op_accept && !op_check_q;
      op_check_q <= op_accept;
      op_write_q <= op_check_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_q <= '0;
    end else if (op_accept) begin
      op_q <= ctrl_commit_op;
    end
  end

  always_comb begin
    op_flow_bits = '0;
    for (int unsigned flow_index = 0; flow_index < NUM_FLOWS; flow_index++) begin
      if (op_q.flow == FLOW_W'(flow_index)) begin
        op_flow_bits = op_flow_bits | FLOW_STATE_W'(flow_states[flow_index]);
      end
    end
  end

  assign op_flow_state  = ina_flow_state_e'(op_flow_bits);

  assign op_flow_known  = ((FLOW_W + 1)'(op_q.flow) < (FLOW_W + 1)'(NUM_FLOWS));
  assign op_range_limit = RANGE_W'(op_q.cfg.base) + (RANGE_W'(1'b1) << op_q.cfg.log2_window);

  // The first failing check gives the status
  always_comb begin
    op_status = OP_OK;
    case (op_q.op)
      OP_SETUP: begin
        if (!op_flow_known || (op_flow_state != FLOW_IDLE)) begin
          op_status = OP_ERR_BUSY;
        end else if ((op_q.cfg.log2_window < LOG2W_W'(LOG2W_MIN))
                     || (op_q.cfg.log2_window > LOG2W_W'(LOG2W_MAX))) begin
          op_status = OP_ERR_WINDOW;
        end else if (op_range_limit > RANGE_W'(NUM_SLOTS)) begin
          op_status = OP_ERR_RANGE;
        end else if (op_q.cfg.mask == '0) begin
          op_status = OP_ERR_MASK;
        end else if (op_setup_overlap) begin
          op_status = OP_ERR_OVERLAP;
        end
      end
      OP_TEARDOWN: begin
        if (!op_flow_known || (op_flow_state != FLOW_ACTIVE)) begin
          op_status = OP_ERR_STATE;
        end
      end
      default: begin
        op_status = OP_ERR_STATE;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_status_q <= OP_OK;
    end else if (op_check_q) begin
      op_status_q <= op_status;
    end
  end

  assign op_setup = op_write_q && (op_q.op == OP_SETUP) && (op_status_q == OP_OK);
  assign op_drain = op_write_q && (op_q.op == OP_TEARDOWN) && (op_status_q == OP_OK);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_resp_valid_q <= 1'b0;
    end else begin
      op_resp_valid_q <= op_write_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_resp_q <= '0;
    end else if (op_write_q) begin
      op_resp_q.op     <= op_q.op;
      op_resp_q.flow   <= op_q.flow;
      op_resp_q.status <= op_status_q;
    end
  end

  assign commit_ctrl_op_ready      = op_ready_q;
  assign commit_ctrl_op_resp_valid = op_resp_valid_q;
  assign commit_ctrl_op_resp       = op_resp_q;

  // Tables
  ina_flow_table #(
      .NUM_FLOWS(NUM_FLOWS)
  ) u_flow_table (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .commit_flows_setup_valid  (op_setup),
      .commit_flows_setup_flow   (op_q.flow),
      .commit_flows_setup_cfg    (op_q.cfg),
      .commit_flows_drain_valid  (op_drain),
      .commit_flows_drain_flow   (op_q.flow),
      .walker_flows_release_valid(release_valid),
      .walker_flows_release_flow (release_flow),
      .commit_flows_read_flow    (token_c1.req.flow),
      .flows_commit_state        (flow_state_c1),
      .flows_commit_cfg          (flow_cfg_c1),
      .walker_flows_read_flow    (teardown_flow),
      .flows_walker_base         (teardown_base),
      .flows_walker_log2_window  (teardown_log2_window),
      .flows_walker_group_tag    (teardown_group_tag),
      .flows_commit_states       (flow_states)
  );

  ina_slot_table #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_slot_table (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .commit_slots_write_valid        (slot_write_c3),
      .commit_slots_write_slot         (slot_c3),
      .commit_slots_write_entry        (slot_next_c3),
      .commit_slots_setup_base         (op_q.cfg.base),
      .commit_slots_setup_log2_window  (op_q.cfg.log2_window),
      .slots_commit_setup_overlap      (op_setup_overlap),
      .commit_slots_setup_decode       (op_check_q),
      .commit_slots_setup_valid        (op_setup),
      .walker_slots_release_base       (release_base),
      .walker_slots_release_log2_window(release_log2_window),
      .walker_slots_release_decode     (release_decode),
      .walker_slots_release_valid      (release_valid),
      .commit_slots_read_select        (slot_select_c2),
      .slots_commit_read_entry         (slot_read_c2),
      .slots_commit_entries            (slot_entries)
  );

  assign commit_ctrl_flow_state = flow_states;

  // Teardown walker. An applied commit shows as waiting in its lane only from
  // the cycle after its verdict, so the walker also waits on a verdict of the
  // flow in C4. Commits in C2 and C3 need no check, because the walker reaches
  // its lanes step two cycles after the flow turns draining, and by then they
  // have read it as draining.
  assign verdict_flow_busy = verdict_valid_c4 && flow_active_c4 && (flow_c4 == teardown_flow);

  ina_teardown #(
      .NUM_FLOWS(NUM_FLOWS),
      .NUM_SLOTS(NUM_SLOTS)
  ) u_teardown (
      .clk                              (clk),
      .rst_n                            (rst_n),
      .flows_walker_states              (flow_states),
      .walker_flows_read_flow           (teardown_flow),
      .flows_walker_base                (teardown_base),
      .flows_walker_log2_window         (teardown_log2_window),
      .flows_walker_group_tag           (teardown_group_tag),
      .ingress_commit_entries           (ingress_commit_entries),
      .commit_walker_verdict_busy       (verdict_flow_busy),
      .slots_walker_entries             (slot_entries),
      .commit_sched_abort_valid         (commit_sched_abort_valid),
      .commit_sched_abort               (commit_sched_abort),
      .sched_commit_abort_ready         (sched_commit_abort_ready),
      .commit_egress_flow_query         (commit_egress_flow_query),
      .egress_commit_flow_busy          (egress_commit_flow_busy),
      .commit_walker_release_hold       (op_check_q),
      .walker_commit_release_decode     (release_decode),
      .walker_commit_release_valid      (release_valid),
      .walker_commit_release_flow       (release_flow),
      .walker_commit_release_base       (release_base),
      .walker_commit_release_log2_window(release_log2_window),
      .commit_ctrl_teardown_done_valid  (commit_ctrl_teardown_done_valid),
      .commit_ctrl_teardown_done_flow   (commit_ctrl_teardown_done_flow)
  );

endmodule
