// Decide stage: read marks and the completion at the ring head
//
// Every operation first closes the read mark of each work request whose last
// read has returned. ACK, expiry, fetch error and completion operations then
// try to complete the work request at the ring head, one per operation, on
// the credit of this cycle. When more could complete, or the credit was not
// there, the QP's completion flag is set. When the head waits only for its
// reads, the QP's read flag is set instead.
module ina_rdma_req_complete
  import ina_rdma_pkg::*;
  import ina_rdma_req_pkg::*;
(
    input  req_op_e                      kind,
    input  logic          [    QP_W-1:0] qp,
    // The ring, marks, acknowledged bits and snd_nxt are read from the state
    // before the window logic, which leaves them alone in every operation
    // that completes
    /* verilator lint_off UNUSEDSIGNAL */
    input  req_qp_t                      state_before,
    /* verilator lint_on UNUSEDSIGNAL */
    input  req_qp_t                      state,
    input  logic          [FLIGHT_W-1:0] in_flight_after,
    input  req_mode_e                    mode_after,
    input  logic          [  READ_W-1:0] reads_returned,
    input  logic          [ WR_ID_W-1:0] head_wr_id,
    input  logic                         credit_free,
    output req_qp_t                      state_next,
    output logic                         cqe_valid,
    output ina_rdma_cqe_t                cqe,
    output logic                         cq_due_set,
    output logic                         wait_reads_set
);

  localparam logic [SQ_PTR_W-1:0] ONE_SLOT = SQ_PTR_W'(1);
  localparam logic [SQ_PTR_W-1:0] TWO_SLOTS = SQ_PTR_W'(2);

  logic                 [SQ_DEPTH-1:0][  READ_W-1:0] mark_gap;
  logic                 [SQ_DEPTH-1:0]               read_open;
  logic                 [SQ_DEPTH-1:0]               read_open_stored;
  logic                 [SQ_DEPTH-1:0]               acked_stored;
  logic                 [SQ_IDX_W-1:0]               head_slot;
  logic                 [SQ_IDX_W-1:0]               next_slot;
  logic                 [SQ_PTR_W-1:0]               posted;
  logic                 [SQ_PTR_W-1:0]               segmented;
  logic                 [SQ_DEPTH-1:0][SQ_IDX_W-1:0] slot_rel;
  logic                 [SQ_DEPTH-1:0][SQ_PTR_W-1:0] next_rel;
  logic                 [SQ_DEPTH-1:0]               fully_sent;
  logic                 [SQ_DEPTH-1:0]               next_started;
  logic                 [SQ_DEPTH-1:0][FLIGHT_W-1:0] end_low;
  logic                 [SQ_DEPTH-1:0][FLIGHT_W-1:0] end_gap;
  logic                 [SQ_DEPTH-1:0]               acked_now;
  logic                 [SQ_DEPTH-1:0]               acked;
  logic                                              head_acked;
  logic                                              next_acked;
  logic                                              head_reads_done;
  logic                                              tries;
  logic                                              ready;
  logic                                              error;
  logic                                              eligible;
  logic                                              more;
  ina_rdma_cqe_status_e                              status;
  logic                 [SQ_PTR_W-1:0]               head_after;

  // Read marks, open while they lie in (returned, issued]. They are tested
  // ahead of the window logic, which changes them only for operations that do
  // not complete: a post or a command closes marks, and stage 3 opens the mark
  // of a send's work request. Every operation stores them closed once passed.
  always_comb begin
    for (int unsigned slot = 0; slot < SQ_DEPTH; slot++) begin
      mark_gap[slot] = state_before.wr_read_mark[slot] - reads_returned;
      read_open[slot] = state_before.wr_read_open[slot] && (mark_gap[slot] != '0)
          && !mark_gap[slot][READ_W-1];
      read_open_stored[slot] = state.wr_read_open[slot] && read_open[slot];
    end
  end

  // Ring positions
  assign head_slot = state_before.head[SQ_IDX_W-1:0];
  assign next_slot = head_slot + SQ_IDX_W'(1);
  assign posted = state_before.tail - state_before.head;
  assign segmented = state_before.seg - state_before.head;

  // A work request ends where the next one starts, or at snd_nxt when the
  // next has not started, and is acknowledged once snd_una is past its end.
  // One not yet acknowledged ends above snd_una, so the gap from its end to
  // snd_nxt fits in 7 bits. Once set, its bit holds until the slot is posted
  // again. Only operations that can complete look, and they leave the ring,
  // snd_nxt and the first PSNs alone.
  always_comb begin
    for (int unsigned slot = 0; slot < SQ_DEPTH; slot++) begin
      slot_rel[slot] = SQ_IDX_W'(slot) - head_slot;
      next_rel[slot] = {1'b0, slot_rel[slot]} + ONE_SLOT;
      fully_sent[slot] = {1'b0, slot_rel[slot]} < segmented;
      next_started[slot] = (next_rel[slot] < segmented)
          || ((next_rel[slot] == segmented) && (state_before.seg_packet != '0));
      end_low[slot] = next_started[slot]
          ? state_before.wr_first_psn[SQ_IDX_W'(slot+1)][FLIGHT_W-1:0]
          : state_before.snd_nxt[FLIGHT_W-1:0];
      end_gap[slot] = state_before.snd_nxt[FLIGHT_W-1:0] - end_low[slot];
      acked_now[slot] = tries && fully_sent[slot] && (end_gap[slot] >= in_flight_after);
      acked[slot] = state_before.wr_acked[slot] || acked_now[slot];
      acked_stored[slot] = state.wr_acked[slot] || acked_now[slot];
    end
  end

  assign head_acked = acked[head_slot];
  assign next_acked = (posted >= TWO_SLOTS) && acked[next_slot];
  assign head_reads_done = !read_open[head_slot];

  // Completion of the head
  assign tries = (kind == REQ_ACK) || (kind == REQ_EXPIRY) || (kind == REQ_FETCH)
      || (kind == REQ_COMPLETION);
  assign ready = (mode_after == MODE_READY);
  assign error = (mode_after == MODE_ERROR);

  always_comb begin
    if (head_acked) begin
      status = CQE_OK;
    end else if (state.error_wr_valid && (state.error_wr == head_slot)) begin
      status = state.error_status;
    end else begin
      status = CQE_FLUSHED;
    end
  end

  assign eligible = tries && (posted != '0) && head_reads_done && ((ready && head_acked) || error);
  assign cqe_valid = eligible && credit_free;
  assign more = error ? (posted >= TWO_SLOTS) : next_acked;

  assign cq_due_set = (eligible && !credit_free) || (cqe_valid && more);
  assign wait_reads_set = tries && (posted != '0) && !head_reads_done
      && ((ready && head_acked) || error);

  always_comb begin
    cqe        = '0;
    cqe.kind   = CQE_SEND;
    cqe.qp     = qp;
    cqe.status = status;
    cqe.wr_id  = head_wr_id;
  end

  // The head after a completion is formed ahead of it
  assign head_after = state.head + ONE_SLOT;

  always_comb begin
    state_next              = state;
    state_next.wr_read_open = read_open_stored;
    state_next.wr_acked     = acked_stored;
    state_next.head         = cqe_valid ? head_after : state.head;

    // A flush can pass work requests not yet sent, and the segmentation
    // point moves along so that it never falls behind the head
    if (cqe_valid && (segmented == '0)) begin
      state_next.seg        = head_after;
      state_next.seg_packet = '0;
    end
  end

endmodule
