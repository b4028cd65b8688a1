// Egress assertions

// The checker reads only some fields of the descriptor and result structs
/* verilator lint_off UNUSEDSIGNAL */
module ina_egress_chk
  import ina_pkg::*;
#(
    parameter int unsigned STREAM_SENDS = 6,
    parameter int unsigned SEARCH_SENDS = 15,
    parameter int unsigned CUR_SEND = 1,
    parameter int unsigned PORT_SEND = 3
) (
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic                                                     sched_egress_result_valid,
    input ina_send_desc_t                                           sched_egress_result,
    input logic                                                     commit_egress_resend_valid,
    input logic                                                     egress_commit_resend_ready,
    input logic                                                     dp_egress_result_valid,
    input ina_result_wr_t                                           dp_egress_result,
    input logic                                                     m_axis_tvalid,
    input logic                                                     m_axis_tready,
    input logic             [               BEAT_W-1:0]             m_axis_tdata,
    input logic                                                     m_axis_tlast,
    input logic             [               DEST_W-1:0]             m_axis_tdest,
    input logic             [        EGRESS_USER_W-1:0]             m_axis_tuser,
    input ina_send_event_t                                          egress_ctrl_event,
    // Slot queries and their registered answers
    input ina_slot_query_t  [              NUM_LANES:0]             sched_egress_query,
    input logic             [              NUM_LANES:0]             query_busy,
    input ina_slot_answer_t [              NUM_LANES:0]             egress_sched_answer,
    // Queues
    input logic             [            NUM_SLOTS-1:0]             result_slot_pending,
    input logic             [            NUM_FLOWS-1:0]             result_flow_pending,
    input logic             [               FLOW_W-1:0]             commit_egress_flow_query,
    input logic                                                     result_release,
    input logic             [               SLOT_W-1:0]             result_release_slot,
    input logic                                                     resend_stage_valid,
    input logic             [   RESEND_QUEUE_DEPTH-1:0]             resend_queue_entry_valid,
    input logic             [         SEARCH_SENDS-1:0]             send_valid,
    input logic             [         SEARCH_SENDS-1:0][SLOT_W-1:0] send_slot,
    input logic             [         SEARCH_SENDS-1:0][ SEQ_W-1:0] send_seq,
    input logic             [                      1:0]             queue_stream_valid,
    input ina_send_desc_t   [                      1:0]             queue_stream_head,
    input logic             [                      1:0]             stream_queue_pop,
    input logic             [                      1:0]             store_stream_valid,
    input logic             [                      1:0][FLOW_W-1:0] store_stream_flow,
    input logic             [                      1:0][ SEQ_W-1:0] store_stream_seq,
    // Stream
    input logic                                                     stream_store_rd_valid,
    input logic             [               SLOT_W-1:0]             stream_store_rd_slot,
    input logic             [$clog2(PAYLOAD_BEATS)-1:0]             stream_store_rd_beat,
    input logic             [         STREAM_SENDS-1:0]             stream_send_valid,
    input logic             [         STREAM_SENDS-1:0][FLOW_W-1:0] stream_send_flow,
    input logic             [         STREAM_SENDS-1:0][SLOT_W-1:0] stream_send_slot,
    input logic             [         STREAM_SENDS-1:0][ SEQ_W-1:0] stream_send_seq
);

  localparam int unsigned QUEUES = 2;
  localparam int unsigned BEAT_IDX_W = $clog2(PAYLOAD_BEATS);
  localparam int unsigned PICKED_DEPTH = 4;
  localparam int unsigned PICKED_W = $clog2(PICKED_DEPTH + 1);

  ina_egress_user_t                                    user;
  ina_egress_user_t                                    packet_user_q;
  logic             [      DEST_W-1:0]                 packet_dest_q;
  logic             [  BEAT_IDX_W-1:0]                 packet_beat_q;
  logic                                                handshake;

  // Groups written per slot since its last result descriptor
  logic             [   NUM_SLOTS-1:0][NUM_GROUPS-1:0] written_groups_q;
  logic             [   NUM_SLOTS-1:0][     SEQ_W-1:0] written_seq_q;
  logic             [   NUM_SLOTS-1:0][    FLOW_W-1:0] pushed_flow_q;
  logic             [   NUM_SLOTS-1:0][     SEQ_W-1:0] pushed_seq_q;
  logic             [   NUM_SLOTS-1:0]                 written_last_q;
  logic             [ GROUP_IDX_W-1:0]                 read_group;
  logic                                                overwrite_in_use;
  logic                                                clear_in_use;
  logic                                                query_flow_pending;

  // Queries, lookups and pending bits of the previous cycle
  logic                                                past_valid_q;
  ina_slot_query_t  [     NUM_LANES:0]                 query_q;
  logic             [     NUM_LANES:0]                 query_busy_q;
  logic             [   NUM_SLOTS-1:0]                 slot_pending_q;

  // Heads whose result is in the store, and round robin skips of them
  logic             [      QUEUES-1:0]                 head_stored;
  logic             [      QUEUES-1:0]                 skipped_q;

  // Sends taken from the queues whose first beat has not left the port
  ina_send_desc_t   [PICKED_DEPTH-1:0]                 picked_q;
  logic             [    PICKED_W-1:0]                 picked_count_q;
  ina_send_desc_t                                      popped_desc;
  logic                                                first_taken;
  logic             [    PICKED_W-1:0]                 picked_kept;

  default clocking cb @(posedge clk);
  endclocking

  // The checks sample the asynchronous reset to stay quiet while it is asserted
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  assign user      = ina_egress_user_t'(m_axis_tuser);
  assign handshake = m_axis_tvalid && m_axis_tready;

  // Packet tracking at the port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_beat_q <= '0;
      packet_user_q <= '0;
      packet_dest_q <= '0;
    end else if (handshake) begin
      packet_beat_q <= packet_beat_q + 1'b1;
      if (packet_beat_q == '0) begin
        packet_user_q <= user;
        packet_dest_q <= m_axis_tdest;
      end
    end
  end

  // Store tracking, cleared by the push like the store
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_groups_q <= '0;
      written_seq_q    <= '0;
      pushed_flow_q    <= '0;
      pushed_seq_q     <= '0;
      written_last_q   <= '0;
    end else begin
      for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
        written_last_q[slot] <= written_groups_q[slot][NUM_GROUPS-1];
      end
      if (sched_egress_result_valid) begin
        written_groups_q[sched_egress_result.slot] <= '0;
        pushed_flow_q[sched_egress_result.slot]    <= sched_egress_result.flow;
        pushed_seq_q[sched_egress_result.slot]     <= sched_egress_result.seq;
      end
      if (dp_egress_result_valid) begin
        if (dp_egress_result.group == '0) begin
          written_groups_q[dp_egress_result.slot] <= NUM_GROUPS'(1);
          written_seq_q[dp_egress_result.slot]    <= dp_egress_result.seq;
        end else begin
          written_groups_q[dp_egress_result.slot][dp_egress_result.group] <= 1'b1;
        end
      end
    end
  end

  assign read_group = GROUP_IDX_W'(stream_store_rd_beat / BEATS_PER_GROUP);

  // A queued or streaming send of another seq on the written slot
  always_comb begin
    overwrite_in_use = !result_slot_pending[dp_egress_result.slot]
                       || (pushed_seq_q[dp_egress_result.slot] != dp_egress_result.seq);
    for (int unsigned index = 0; index < SEARCH_SENDS; index++) begin
      if (send_valid[index] && (send_slot[index] == dp_egress_result.slot)
          && (send_seq[index] != dp_egress_result.seq)) begin
        overwrite_in_use = 1'b1;
      end
    end
  end

  // A queued or streaming send of another seq on the cleared slot
  always_comb begin
    clear_in_use = result_slot_pending[sched_egress_result.slot];
    for (int unsigned index = 0; index < SEARCH_SENDS; index++) begin
      if (send_valid[index] && (send_slot[index] == sched_egress_result.slot)
          && (send_seq[index] != sched_egress_result.seq)) begin
        clear_in_use = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_valid_q   <= 1'b0;
      query_q        <= '0;
      query_busy_q   <= '0;
      slot_pending_q <= '0;
    end else begin
      past_valid_q   <= 1'b1;
      query_q        <= sched_egress_query;
      query_busy_q   <= query_busy;
      slot_pending_q <= result_slot_pending;
    end
  end

  // Pending slots of the queried flow, from the slots' pushed flows
  always_comb begin
    query_flow_pending = 1'b0;
    for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
      if (result_slot_pending[slot] && (pushed_flow_q[slot] == commit_egress_flow_query)) begin
        query_flow_pending = 1'b1;
      end
    end
  end

  // A head can start once the datapath has written group 0 of its seq since
  // the push of its flow on the slot. We rebuild that from the pushes and
  // writes seen here rather than from the store lookup, so the stream's start
  // rule and the lookup are both checked against state of our own.
  always_comb begin
    for (int unsigned queue = 0; queue < QUEUES; queue++) begin
      head_stored[queue] = queue_stream_valid[queue]
          && written_groups_q[queue_stream_head[queue].slot][0]
          && (written_seq_q[queue_stream_head[queue].slot] == queue_stream_head[queue].seq)
          && (pushed_flow_q[queue_stream_head[queue].slot] == queue_stream_head[queue].flow);
    end
  end

  // Fairness bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skipped_q <= '0;
    end else begin
      for (int unsigned queue = 0; queue < QUEUES; queue++) begin
        if (stream_queue_pop[queue] || !head_stored[queue]) begin
          skipped_q[queue] <= 1'b0;
        end else if (stream_queue_pop[QUEUES-1-queue]) begin
          skipped_q[queue] <= 1'b1;
        end
      end
    end
  end

  // Picked sends in pick order
  assign popped_desc = stream_queue_pop[1] ? queue_stream_head[1] : queue_stream_head[0];
  assign first_taken = handshake && user.first;
  assign picked_kept = picked_count_q - PICKED_W'(first_taken);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      picked_q       <= '0;
      picked_count_q <= '0;
    end else begin
      automatic ina_send_desc_t [PICKED_DEPTH-1:0] picked = picked_q;
      if (first_taken) begin
        for (int unsigned index = 0; index < PICKED_DEPTH - 1; index++) begin
          picked[index] = picked[index+1];
        end
      end
      if ((|stream_queue_pop) && (picked_kept < PICKED_W'(PICKED_DEPTH))) begin
        picked[picked_kept[PICKED_W-2:0]] = popped_desc;
      end
      picked_q       <= picked;
      picked_count_q <= picked_kept + PICKED_W'(|stream_queue_pop);
    end
  end

  // Stream master rules
  /* verilator lint_off SYNCASYNCNET */
  a_reset_idle :
  assert property (disable iff (1'b0) !rst_n |-> !m_axis_tvalid && !egress_commit_resend_ready);
  /* verilator lint_on SYNCASYNCNET */

  a_hold_while_stalled :
  assert property (m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tdest
  ) && $stable(
      m_axis_tuser
  ));

  a_last_on_eighth :
  assert property (m_axis_tvalid |->
    (m_axis_tlast == (packet_beat_q == BEAT_IDX_W'(PAYLOAD_BEATS - 1))));

  a_first_on_first :
  assert property (m_axis_tvalid |-> (user.first == (packet_beat_q == '0)));

  a_invalid_on_last :
  assert property (m_axis_tvalid && !m_axis_tlast |-> !user.invalid);

  a_packet_fields_constant :
  assert property (m_axis_tvalid && (packet_beat_q != '0) |->
    (user.kind == packet_user_q.kind) && (user.flow == packet_user_q.flow)
    && (user.seq == packet_user_q.seq) && (user.bitmap == packet_user_q.bitmap)
    && (m_axis_tdest == packet_dest_q));

  // Sends reach the port in pick order with the fields they were picked with
  a_pick_one_queue :
  assert property ($onehot0(stream_queue_pop));

  a_picked_bounded :
  assert property ((|stream_queue_pop) |-> picked_kept < PICKED_W'(PICKED_DEPTH));

  a_first_beat_picked :
  assert property (m_axis_tvalid && user.first |->
    (picked_count_q != '0) && (user.kind == picked_q[0].kind)
    && (user.flow[FLOW_W-1:0] == picked_q[0].flow) && ((user.flow >> FLOW_W) == '0)
    && (user.seq == picked_q[0].seq)
    && (user.bitmap == picked_q[0].bitmap) && (m_axis_tdest == picked_q[0].dest));

  a_event_at_last :
  assert property ((handshake && m_axis_tlast)
    == (egress_ctrl_event.result || egress_ctrl_event.aborted || egress_ctrl_event.resend));

  a_event_one_kind :
  assert property ($onehot0(
      {egress_ctrl_event.result, egress_ctrl_event.aborted, egress_ctrl_event.resend}
  ));

  a_event_kind :
  assert property (handshake && m_axis_tlast |->
    (egress_ctrl_event.result == (user.kind == SEND_RESULT))
    && (egress_ctrl_event.aborted == (user.kind == SEND_ABORTED))
    && (egress_ctrl_event.resend == (user.kind == SEND_RESEND))
    && (egress_ctrl_event.invalid == user.invalid));

  a_event_invalid_at_last :
  assert property (egress_ctrl_event.invalid |-> handshake && m_axis_tlast);

  // Queues
  a_resend_push_fits :
  assert property (commit_egress_resend_valid |-> egress_commit_resend_ready);

  a_flow_pending_matches_slots :
  assert property (result_flow_pending[commit_egress_flow_query] == query_flow_pending);

  // The released slot is the one whose packet just ended at the port
  a_release_port_send :
  assert property (result_release |->
    stream_send_valid[PORT_SEND] && (stream_send_slot[PORT_SEND] == result_release_slot)
    && (pushed_flow_q[result_release_slot] == FLOW_W'(user.flow))
    && (pushed_seq_q[result_release_slot] == user.seq));

  a_resend_queue_no_overflow :
  assert property (resend_stage_valid && (&resend_queue_entry_valid) |-> stream_queue_pop[1]);

  a_result_push_kind :
  assert property (sched_egress_result_valid |-> (sched_egress_result.kind != SEND_RESEND));

  // Each answer is the lookup of the previous cycle, with the query it answered
  for (genvar query = 0; query <= NUM_LANES; query++) begin : g_answer
    a_answer_registered :
    assert property (past_valid_q |->
      (egress_sched_answer[query].query == query_q[query])
      && (egress_sched_answer[query].busy == query_busy_q[query]));
  end

  // The push follows the decision by a cycle, and the slot was not pending then
  a_decided_slot_not_pending :
  assert property (sched_egress_result_valid |-> !slot_pending_q[sched_egress_result.slot]);

  for (genvar queue = 0; queue < QUEUES; queue++) begin : g_queue
    a_pop_valid_head :
    assert property (stream_queue_pop[queue] |-> queue_stream_valid[queue]);

    a_pop_can_start :
    assert property (stream_queue_pop[queue] |-> head_stored[queue]);

    a_round_robin :
    assert property (skipped_q[queue] && head_stored[queue] |-> !stream_queue_pop[QUEUES-1-queue]);

    a_lookup_matches_writes :
    assert property (queue_stream_valid[queue] |->
      (store_stream_valid[queue] == written_groups_q[queue_stream_head[queue].slot][0])
      && (!store_stream_valid[queue]
          || ((store_stream_seq[queue] == written_seq_q[queue_stream_head[queue].slot])
              && (store_stream_flow[queue] == pushed_flow_q[queue_stream_head[queue].slot]))));
  end

  // Result store
  a_read_after_write :
  assert property (stream_store_rd_valid |->
    stream_send_valid[CUR_SEND] && (stream_send_slot[CUR_SEND] == stream_store_rd_slot)
    && written_groups_q[stream_store_rd_slot][read_group]
    && (written_seq_q[stream_store_rd_slot] == stream_send_seq[CUR_SEND])
    && (pushed_flow_q[stream_store_rd_slot] == stream_send_flow[CUR_SEND]));

  a_groups_in_order :
  assert property (dp_egress_result_valid && (dp_egress_result.group != '0) |->
    written_groups_q[dp_egress_result.slot][dp_egress_result.group-1'b1]
    && (written_seq_q[dp_egress_result.slot] == dp_egress_result.seq));

  a_no_clear_on_write :
  assert property (sched_egress_result_valid && dp_egress_result_valid |->
    (sched_egress_result.slot != dp_egress_result.slot));

  a_no_overwrite_in_use :
  assert property (dp_egress_result_valid |-> !overwrite_in_use);

  a_no_clear_in_use :
  assert property (sched_egress_result_valid |-> !clear_in_use);

  // The invalid flag of the last beat lands a cycle after the group 3 write
  a_invalid_flag_settled :
  assert property (stream_store_rd_valid
    && (stream_store_rd_beat == BEAT_IDX_W'(PAYLOAD_BEATS - 1)) |->
    written_last_q[stream_store_rd_slot]);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind ina_egress ina_egress_chk #(
    .STREAM_SENDS(STREAM_SENDS),
    .SEARCH_SENDS(SEARCH_SENDS),
    .PORT_SEND   (PORT_SEND)
) u_egress_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .sched_egress_result_valid (sched_egress_result_valid),
    .sched_egress_result       (sched_egress_result),
    .commit_egress_resend_valid(commit_egress_resend_valid),
    .egress_commit_resend_ready(egress_commit_resend_ready),
    .dp_egress_result_valid    (dp_egress_result_valid),
    .dp_egress_result          (dp_egress_result),
    .m_axis_tvalid             (m_axis_tvalid),
    .m_axis_tready             (m_axis_tready),
    .m_axis_tdata              (m_axis_tdata),
    .m_axis_tlast              (m_axis_tlast),
    .m_axis_tdest              (m_axis_tdest),
    .m_axis_tuser              (m_axis_tuser),
    .egress_ctrl_event         (egress_ctrl_event),
    .sched_egress_query        (sched_egress_query),
    .query_busy                (query_busy),
    .egress_sched_answer       (egress_sched_answer),
    .result_slot_pending       (result_slot_pending),
    .result_flow_pending       (result_flow_pending),
    .commit_egress_flow_query  (commit_egress_flow_query),
    .result_release            (result_release),
    .result_release_slot       (result_release_slot),
    .resend_stage_valid        (resend_stage_valid),
    .resend_queue_entry_valid  (resend_queue_entry_valid),
    .send_valid                (send_valid),
    .send_slot                 (send_slot),
    .send_seq                  (send_seq),
    .queue_stream_valid        (queue_stream_valid),
    .queue_stream_head         (queue_stream_head),
    .stream_queue_pop          (stream_queue_pop),
    .store_stream_valid        (store_stream_valid),
    .store_stream_flow         (store_stream_flow),
    .store_stream_seq          (store_stream_seq),
    .stream_store_rd_valid     (stream_store_rd_valid),
    .stream_store_rd_slot      (stream_store_rd_slot),
    .stream_store_rd_beat      (stream_store_rd_beat),
    .stream_send_valid         (stream_send_valid),
    .stream_send_flow          (stream_send_flow),
    .stream_send_slot          (stream_send_slot),
    .stream_send_seq           (stream_send_seq)
);
