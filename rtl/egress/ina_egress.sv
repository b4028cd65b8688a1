// Result egress
//
// Completing and abort passes queue a descriptor in the result queue and the
// commit queues re-sends in the re-send queue. The datapath writes folded
// results into the result store, and the stream master sends a queued
// descriptor once its stored result is there. Result sends answer the slot
// and flow queries through their pending state by slot and by flow, while
// re-sends and the sends in the stream are few and are searched. The slot
// answers leave from a register, together with the query they answered.
module ina_egress
  import ina_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    // Result descriptors and slot queries from the scheduler
    input  logic                                 sched_egress_result_valid,
    input  ina_send_desc_t                       sched_egress_result,
    input  ina_slot_query_t  [      NUM_LANES:0] sched_egress_query,
    output ina_slot_answer_t [      NUM_LANES:0] egress_sched_answer,
    // Re-sends and the teardown flow query from the commit
    input  logic                                 commit_egress_resend_valid,
    input  ina_send_desc_t                       commit_egress_resend,
    output logic                                 egress_commit_resend_ready,
    input  logic             [       FLOW_W-1:0] commit_egress_flow_query,
    output logic                                 egress_commit_flow_busy,
    // Folded groups
    input  logic                                 dp_egress_result_valid,
    input  ina_result_wr_t                       dp_egress_result,
    // Result port
    output logic                                 m_axis_tvalid,
    input  logic                                 m_axis_tready,
    output logic             [       BEAT_W-1:0] m_axis_tdata,
    output logic                                 m_axis_tlast,
    output logic             [       DEST_W-1:0] m_axis_tdest,
    output logic             [EGRESS_USER_W-1:0] m_axis_tuser,
    output ina_send_event_t                      egress_ctrl_event
);

  localparam int unsigned QUEUES = 2;
  localparam int unsigned RESULT_QUEUE = 0;
  localparam int unsigned RESEND_QUEUE = 1;
  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned STREAM_SENDS = OUT_DEPTH + STREAM_STAGE_SENDS;
  localparam int unsigned PORT_SEND = STREAM_SENDS - OUT_DEPTH;
  localparam int unsigned RESEND_SENDS = RESEND_QUEUE_DEPTH + 1;
  localparam int unsigned SEARCH_SENDS = RESEND_SENDS + STREAM_SENDS;

  // Result queue
  logic                                                     result_queue_valid;
  ina_send_desc_t                                           result_queue_head;
  logic                                                     result_release;
  logic             [               SLOT_W-1:0]             result_release_slot;
  logic             [               FLOW_W-1:0]             result_release_flow;
  logic             [            NUM_SLOTS-1:0]             result_slot_pending;
  logic             [            NUM_FLOWS-1:0]             result_flow_pending;

  // Re-send queue
  logic                                                     resend_queue_valid;
  ina_send_desc_t                                           resend_queue_head;
  logic                                                     resend_stage_valid;
  // The queries read only the flow, slot and seq of a staged re-send
  /* verilator lint_off UNUSEDSIGNAL */
  ina_send_desc_t                                           resend_stage;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [   RESEND_QUEUE_DEPTH-1:0]             resend_queue_entry_valid;
  ina_send_desc_t   [   RESEND_QUEUE_DEPTH-1:0]             resend_queue_entry;

  // Stream and store
  logic             [               QUEUES-1:0]             queue_stream_valid;
  ina_send_desc_t   [               QUEUES-1:0]             queue_stream_head;
  logic             [               QUEUES-1:0]             stream_queue_pop;
  logic             [               QUEUES-1:0][SLOT_W-1:0] stream_store_lookup_slot;
  logic             [               QUEUES-1:0]             store_stream_valid;
  logic             [               QUEUES-1:0][FLOW_W-1:0] store_stream_flow;
  logic             [               QUEUES-1:0][ SEQ_W-1:0] store_stream_seq;
  logic                                                     stream_store_rd_valid;
  logic             [               SLOT_W-1:0]             stream_store_rd_slot;
  logic             [$clog2(PAYLOAD_BEATS)-1:0]             stream_store_rd_beat;
  logic             [               BEAT_W-1:0]             store_stream_rd_data;
  logic                                                     store_stream_rd_invalid;
  logic             [         STREAM_SENDS-1:0]             stream_send_valid;
  logic             [         STREAM_SENDS-1:0][FLOW_W-1:0] stream_send_flow;
  logic             [         STREAM_SENDS-1:0][SLOT_W-1:0] stream_send_slot;
  logic             [         STREAM_SENDS-1:0][ SEQ_W-1:0] stream_send_seq;
  ina_egress_user_t                                         stream_user;

  // Re-sends and stream sends, searched by the queries
  logic             [         SEARCH_SENDS-1:0]             send_valid;
  logic             [         SEARCH_SENDS-1:0][FLOW_W-1:0] send_flow;
  logic             [         SEARCH_SENDS-1:0][SLOT_W-1:0] send_slot;
  logic             [         SEARCH_SENDS-1:0][ SEQ_W-1:0] send_seq;

  // Slot answers
  logic             [              NUM_LANES:0]             query_busy;
  ina_slot_answer_t [              NUM_LANES:0]             answer_q;

  // Result queue
  ina_result_queue u_result_queue (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .sched_queue_push_valid    (sched_egress_result_valid),
      .sched_queue_push_desc     (sched_egress_result),
      .stream_queue_pop          (stream_queue_pop[RESULT_QUEUE]),
      .queue_stream_head_valid   (result_queue_valid),
      .queue_stream_head_desc    (result_queue_head),
      .stream_queue_release_valid(result_release),
      .stream_queue_release_slot (result_release_slot),
      .stream_queue_release_flow (result_release_flow),
      .queue_egress_slot_pending (result_slot_pending),
      .queue_egress_flow_pending (result_flow_pending)
  );

  // A result send ends with its last beat at the port, which is the front
  // entry of the stream's output queue.
  assign result_release      = egress_ctrl_event.result || egress_ctrl_event.aborted;
  assign result_release_slot = stream_send_slot[PORT_SEND];
  assign result_release_flow = stream_send_flow[PORT_SEND];

  // Re-send queue
  ina_send_queue #(
      .DEPTH(RESEND_QUEUE_DEPTH)
  ) u_resend_queue (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .commit_queue_push_valid (commit_egress_resend_valid),
      .commit_queue_push_desc  (commit_egress_resend),
      .queue_commit_push_ready (egress_commit_resend_ready),
      .stream_queue_pop        (stream_queue_pop[RESEND_QUEUE]),
      .queue_stream_head_valid (resend_queue_valid),
      .queue_stream_head_desc  (resend_queue_head),
      .queue_egress_stage_valid(resend_stage_valid),
      .queue_egress_stage_desc (resend_stage),
      .queue_egress_entry_valid(resend_queue_entry_valid),
      .queue_egress_entry_desc (resend_queue_entry)
  );

  assign queue_stream_valid[RESULT_QUEUE]       = result_queue_valid;
  assign queue_stream_valid[RESEND_QUEUE]       = resend_queue_valid;
  assign queue_stream_head[RESULT_QUEUE]        = result_queue_head;
  assign queue_stream_head[RESEND_QUEUE]        = resend_queue_head;
  assign stream_store_lookup_slot[RESULT_QUEUE] = result_queue_head.slot;
  assign stream_store_lookup_slot[RESEND_QUEUE] = resend_queue_head.slot;

  // Result store
  // The push clears the slot's valid flag in the cycle after the decision. No
  // send reads the slot then, because busy held the pass while one did.
  ina_result_store u_store (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .sched_store_clear_valid  (sched_egress_result_valid),
      .sched_store_clear_slot   (sched_egress_result.slot),
      .sched_store_clear_flow   (sched_egress_result.flow),
      .dp_store_wr_valid        (dp_egress_result_valid),
      .dp_store_wr              (dp_egress_result),
      .stream_store_lookup_slot (stream_store_lookup_slot),
      .store_stream_lookup_valid(store_stream_valid),
      .store_stream_lookup_flow (store_stream_flow),
      .store_stream_lookup_seq  (store_stream_seq),
      .stream_store_rd_valid    (stream_store_rd_valid),
      .stream_store_rd_slot     (stream_store_rd_slot),
      .stream_store_rd_beat     (stream_store_rd_beat),
      .store_stream_rd_data     (store_stream_rd_data),
      .store_stream_rd_invalid  (store_stream_rd_invalid)
  );

  // Stream master
  ina_egress_stream #(
      .OUT_DEPTH(OUT_DEPTH)
  ) u_stream (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .queue_stream_valid     (queue_stream_valid),
      .queue_stream_head      (queue_stream_head),
      .stream_queue_pop       (stream_queue_pop),
      .store_stream_valid     (store_stream_valid),
      .store_stream_flow      (store_stream_flow),
      .store_stream_seq       (store_stream_seq),
      .stream_store_rd_valid  (stream_store_rd_valid),
      .stream_store_rd_slot   (stream_store_rd_slot),
      .stream_store_rd_beat   (stream_store_rd_beat),
      .store_stream_rd_data   (store_stream_rd_data),
      .store_stream_rd_invalid(store_stream_rd_invalid),
      .stream_send_valid      (stream_send_valid),
      .stream_send_flow       (stream_send_flow),
      .stream_send_slot       (stream_send_slot),
      .stream_send_seq        (stream_send_seq),
      .m_axis_tvalid          (m_axis_tvalid),
      .m_axis_tready          (m_axis_tready),
      .m_axis_tdata           (m_axis_tdata),
      .m_axis_tlast           (m_axis_tlast),
      .m_axis_tdest           (m_axis_tdest),
      .m_axis_tuser           (stream_user),
      .egress_ctrl_event      (egress_ctrl_event)
  );

  assign m_axis_tuser = stream_user;

  // Re-sends and stream sends in one list
  always_comb begin
    for (int unsigned index = 0; index < RESEND_QUEUE_DEPTH; index++) begin
      send_valid[index] = resend_queue_entry_valid[index];
      send_flow[index]  = resend_queue_entry[index].flow;
      send_slot[index]  = resend_queue_entry[index].slot;
      send_seq[index]   = resend_queue_entry[index].seq;
    end
    send_valid[RESEND_QUEUE_DEPTH] = resend_stage_valid;
    send_flow[RESEND_QUEUE_DEPTH]  = resend_stage.flow;
    send_slot[RESEND_QUEUE_DEPTH]  = resend_stage.slot;
    send_seq[RESEND_QUEUE_DEPTH]   = resend_stage.seq;

    for (int unsigned index = 0; index < STREAM_SENDS; index++) begin
      send_valid[RESEND_SENDS+index] = stream_send_valid[index];
      send_flow[RESEND_SENDS+index]  = stream_send_flow[index];
      send_slot[RESEND_SENDS+index]  = stream_send_slot[index];
      send_seq[RESEND_SENDS+index]   = stream_send_seq[index];
    end
  end

  // Slot queries
  // A pending result send makes its slot busy for every query seq, because a
  // head or abort of the pending seq itself cannot exist once it completed.
  // Re-sends count only with another seq, so a re-send that waits for its own
  // fold never holds that fold back.
  always_comb begin
    for (int unsigned query = 0; query <= NUM_LANES; query++) begin
      query_busy[query] = result_slot_pending[sched_egress_query[query].slot];
      for (int unsigned index = 0; index < SEARCH_SENDS; index++) begin
        if (send_valid[index] && (send_slot[index] == sched_egress_query[query].slot)
            && (send_seq[index] != sched_egress_query[query].seq)) begin
          query_busy[query] = 1'b1;
        end
      end
    end
  end

  // The answers are registered to keep the lookup and the search off the
  // scheduler's pick, so they describe the previous cycle. The pending bit of
  // a push reaches them three cycles after the decision, one before the
  // scheduler can decide again. They reset to busy.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned query = 0; query <= NUM_LANES; query++) begin
        answer_q[query].query <= '0;
        answer_q[query].busy  <= 1'b1;
      end
    end else begin
      for (int unsigned query = 0; query <= NUM_LANES; query++) begin
        answer_q[query].query <= sched_egress_query[query];
        answer_q[query].busy  <= query_busy[query];
      end
    end
  end

  assign egress_sched_answer = answer_q;

  // Flow query of the teardown
  always_comb begin
    egress_commit_flow_busy = result_flow_pending[commit_egress_flow_query]
        || (sched_egress_result_valid && (sched_egress_result.flow == commit_egress_flow_query));
    for (int unsigned index = 0; index < SEARCH_SENDS; index++) begin
      if (send_valid[index] && (send_flow[index] == commit_egress_flow_query)) begin
        egress_commit_flow_busy = 1'b1;
      end
    end
  end

endmodule
