// Bound checker of the responder
// We check the pipeline's invariants on the state that S2 decides from and
// writes, and the handshakes and flags at the ports.
module ina_rdma_responder_chk
  import ina_rdma_pkg::*;
  import ina_rdma_resp_pkg::*;
// Each check reads a few fields of the pipeline's structs
/* verilator lint_off UNUSEDSIGNAL */
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 run_q,
    input logic                                 take_cmd,
    input logic                                 take_data,
    input logic                                 take_placed,
    input logic                                 take_completion,
    input logic                                 resp_ctrl_cmd_ready,
    input logic                                 resp_rx_pkt_ready,
    input logic                                 resp_place_placed_ready,
    input logic                                 resp_place_req_valid,
    input ina_rdma_place_req_t                  resp_place_req,
    input logic                                 place_resp_req_ready,
    input logic                                 ctrl_resp_credit_ok,
    input logic                                 resp_ctrl_cqe_valid,
    input ina_rdma_cqe_t                        resp_ctrl_cqe,
    input logic                [   NUM_QPS-1:0] resp_tx_ack_owed,
    input logic                                 tx_resp_ack_sent_valid,
    input logic                [      QP_W-1:0] tx_resp_ack_sent_qp,
    input logic                [   NUM_QPS-1:0] resp_ctrl_quiet,
    input ina_rdma_events_t                     resp_ctrl_events,
    input logic                                 s2_valid_q,
    input resp_op_t                             s2_op_q,
    input resp_state_t                          s2_state,
    input logic                                 s2_forward,
    input logic                                 s2_capture,
    input resp_state_t                          s2_state_next,
    input resp_outcome_t                        s2_outcome,
    input logic                                 s2_place,
    input logic                                 s2_completion,
    input logic                [     SLOTS-1:0] s2_passed_last,
    input logic                                 s3_valid_q,
    input resp_op_t                             s3_op_q,
    input resp_state_t                          s3_state_q,
    input resp_outcome_t                        s3_outcome_q,
    input logic                [RX_ENTRIES-1:0] place_valid_q,
    input logic                                 place_pop
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam ina_rdma_events_t OWN_EVENTS = (ina_rdma_events_t'(1) << CNT_DROP_QP_STATE)
      | (ina_rdma_events_t'(1) << CNT_DROP_DUPLICATE) | (ina_rdma_events_t'(1) << CNT_DROP_TOO_NEW)
      | (ina_rdma_events_t'(1) << CNT_DROP_STALE) | (ina_rdma_events_t'(1) << CNT_DROP_ERROR_STATE)
      | (ina_rdma_events_t'(1) << CNT_PLACED) | (ina_rdma_events_t'(1) << CNT_RECV_ERROR);

  default clocking cb @(posedge clk);
  endclocking

  // The checks sample the asynchronous reset to stay quiet while it is asserted
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  logic [  SLOTS-1:0] slot_onehot;
  logic [  SLOTS-1:0] placed_before;
  logic [  PSN_W-1:0] moved;
  logic               passed_only_placed;
  logic [  SLOTS-1:0] first_expected;
  logic               first_ok;
  logic [  MSN_W-1:0] last_cqe_msn_q     [NUM_QPS];
  logic [NUM_QPS-1:0] cqe_seen_q;
  logic               cqe_in_order;
  logic [ SLOT_W-1:0] passed_slot;
  logic [ SLOT_W-1:0] end_slot;

  assign slot_onehot = SLOTS'(1) << s2_op_q.pkt.psn[SLOT_W-1:0];

  // Every slot that rcv_nxt passes was placed
  always_comb begin
    placed_before = s2_state.view.placed | ((s2_op_q.kind == RESP_PLACED) ? slot_onehot : '0);
    moved = s2_state_next.view.rcv_nxt - s2_state.view.rcv_nxt;
    passed_only_placed = 1'b1;
    for (int unsigned step = 0; step < SLOTS; step++) begin
      passed_slot = s2_state.view.rcv_nxt[SLOT_W-1:0] + SLOT_W'(step);
      if ((PSN_W'(step) < moved) && !placed_before[passed_slot]) begin
        passed_only_placed = 1'b0;
      end
    end
  end

  // The first pending immediate end is the first one from rcv_nxt
  always_comb begin
    first_expected = '0;
    for (int step = SLOTS - 1; step >= 0; step--) begin
      end_slot = s2_state.view.rcv_nxt[SLOT_W-1:0] + SLOT_W'(step);
      if (s2_state.track.imm_end[end_slot]) begin
        first_expected = SLOTS'(1) << end_slot;
      end
    end
    first_ok = (s2_state.track.first_valid == |s2_state.track.imm_end)
        && (!s2_state.track.first_valid
            || (first_expected == (SLOTS'(1) << s2_state.track.first_slot)));
  end

  // Completions of a QP in MSN order, counted from its setup
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cqe_seen_q <= '0;
    end else begin
      if (s3_valid_q && (s3_op_q.kind == RESP_SETUP)) begin
        cqe_seen_q[s3_op_q.pkt.qp] <= 1'b0;
      end
      if (resp_ctrl_cqe_valid) begin
        cqe_seen_q[resp_ctrl_cqe.qp] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (resp_ctrl_cqe_valid) begin
      last_cqe_msn_q[resp_ctrl_cqe.qp] <= resp_ctrl_cqe.msn;
    end
  end

  always_comb begin
    logic [MSN_W-1:0] step;
    step = resp_ctrl_cqe.msn - last_cqe_msn_q[resp_ctrl_cqe.qp];
    cqe_in_order = !cqe_seen_q[resp_ctrl_cqe.qp] || (!step[MSN_W-1] && (step != '0));
  end

  // One operation a cycle, and none in reset
  assert property ($onehot0({take_cmd, take_data, take_placed, take_completion}))
  else $error("responder: more than one operation taken in a cycle");

  assert property (!run_q |-> !resp_ctrl_cmd_ready && !resp_rx_pkt_ready && !resp_place_placed_ready)
  else $error("responder: a port is ready before the pipeline runs");

  // Placement requests: held until taken, one per PSN, never past the queue
  assert property (resp_place_req_valid && !place_resp_req_ready
                   |=> resp_place_req_valid && $stable(
      resp_place_req
  ))
  else $error("responder: placement request changed while waiting");

  // Registered forward selects against the compares they stand for
  assert property (s2_valid_q |-> s2_forward == (s3_valid_q && (s3_op_q.pkt.qp == s2_op_q.pkt.qp)))
  else $error("responder: S2 forward select wrong");

  assert property (s2_valid_q |-> s2_capture == ($past(
      s3_valid_q
  ) && ($past(
      s3_op_q.pkt.qp
  ) == s2_op_q.pkt.qp)))
  else $error("responder: S1 forward select wrong");

  assert property (s2_valid_q && s2_place
                   |-> (s2_state.view.mode == MODE_READY) && !(|(s2_state.track.seen & slot_onehot)))
  else $error("responder: placement request for a PSN already seen");

  assert property (s2_valid_q && s2_place |-> !place_valid_q[RX_ENTRIES-1] || place_pop)
  else $error("responder: placement queue overflow");

  assert property (s2_valid_q && (s2_op_q.kind == RESP_DATA) |-> s2_place != s2_outcome.free)
  else $error("responder: a data packet neither placed nor freed");

  // rcv_nxt moves only over placed slots, and only by an advance or a setup
  assert property (s2_valid_q && (s2_op_q.kind != RESP_SETUP) |-> passed_only_placed)
  else $error("responder: rcv_nxt passed a slot that was not placed");

  assert property (s2_valid_q && (s2_state_next.view.rcv_nxt != s2_state.view.rcv_nxt)
                   |-> s2_op_q.kind inside {RESP_SETUP, RESP_PLACED, RESP_COMPLETION})
  else $error("responder: rcv_nxt moved on an operation that cannot advance it");

  assert property (s2_valid_q && (s2_state.view.mode == MODE_READY) && s2_state.view.held
                   |-> s2_state.view.placed[s2_state.view.rcv_nxt[SLOT_W-1:0]])
  else $error("responder: held while the PSN at rcv_nxt is not placed");

  assert property (s2_valid_q && (s2_state.view.mode == MODE_READY) |-> first_ok)
  else $error("responder: first pending immediate end is not the first from rcv_nxt");

  assert property (s2_valid_q && (s2_op_q.kind == RESP_PLACED) |-> s2_state.view.outstanding != '0)
  else $error("responder: placed report with nothing outstanding");

  // Completions: on credit, one per operation, in MSN order
  assert property (resp_ctrl_cqe_valid |-> ctrl_resp_credit_ok)
  else $error("responder: completion without credit");

  assert property (resp_ctrl_cqe_valid |-> s2_valid_q && (s2_state.view.mode == MODE_READY))
  else $error("responder: completion outside a ready QP's operation");

  assert property (resp_ctrl_cqe_valid |-> cqe_in_order)
  else $error("responder: receive completions out of MSN order");

  assert property (s2_valid_q && s2_completion |-> (s2_passed_last != '0))
  else $error("responder: completion without a message end passed");

  // Owed flags: a set by S3 wins over the egress's clear
  assert property (s3_valid_q && s3_outcome_q.due && !s3_outcome_q.clear_ack
                   |=> resp_tx_ack_owed[$past(
      s3_op_q.pkt.qp
  )])
  else $error("responder: owed ACK not set");

  for (genvar qp = 0; qp < NUM_QPS; qp++) begin : g_qp
    assert property (resp_tx_ack_owed[qp]
                     && !(tx_resp_ack_sent_valid && (tx_resp_ack_sent_qp == QP_W'(qp)))
                     && !(s3_valid_q && s3_outcome_q.clear_ack && (s3_op_q.pkt.qp == QP_W'(qp)))
                     |=> resp_tx_ack_owed[qp])
    else $error("responder: owed ACK of QP %0d cleared without an ACK", qp);

    assert property (s3_valid_q && (s3_op_q.pkt.qp == QP_W'(qp)) |=> resp_ctrl_quiet[qp] == $past(
        (s3_state_q.view.mode == MODE_RESET) && (s3_state_q.view.outstanding == '0)
    ))
    else $error("responder: quiet flag of QP %0d wrong", qp);
  end

  // Counter events: our own, one at a time
  assert property ((resp_ctrl_events & ~OWN_EVENTS) == '0)
  else $error("responder: counter event of another unit");

  assert property ($onehot0(resp_ctrl_events))
  else $error("responder: two counter events of one operation");

endmodule

bind ina_rdma_responder ina_rdma_responder_chk u_responder_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .run_q                  (run_q),
    .take_cmd               (take_cmd),
    .take_data              (take_data),
    .take_placed            (take_placed),
    .take_completion        (take_completion),
    .resp_ctrl_cmd_ready    (resp_ctrl_cmd_ready),
    .resp_rx_pkt_ready      (resp_rx_pkt_ready),
    .resp_place_placed_ready(resp_place_placed_ready),
    .resp_place_req_valid   (resp_place_req_valid),
    .resp_place_req         (resp_place_req),
    .place_resp_req_ready   (place_resp_req_ready),
    .ctrl_resp_credit_ok    (ctrl_resp_credit_ok),
    .resp_ctrl_cqe_valid    (resp_ctrl_cqe_valid),
    .resp_ctrl_cqe          (resp_ctrl_cqe),
    .resp_tx_ack_owed       (resp_tx_ack_owed),
    .tx_resp_ack_sent_valid (tx_resp_ack_sent_valid),
    .tx_resp_ack_sent_qp    (tx_resp_ack_sent_qp),
    .resp_ctrl_quiet        (resp_ctrl_quiet),
    .resp_ctrl_events       (resp_ctrl_events),
    .s2_valid_q             (s2_valid_q),
    .s2_op_q                (s2_op_q),
    .s2_state               (s2_state),
    .s2_forward             (s2_forward),
    .s2_capture             (s2_capture),
    .s2_state_next          (s2_state_next),
    .s2_outcome             (s2_outcome),
    .s2_place               (s2_place),
    .s2_completion          (s2_completion),
    .s2_passed_last         (s2_passed_last),
    .s3_valid_q             (s3_valid_q),
    .s3_op_q                (s3_op_q),
    .s3_state_q             (s3_state_q),
    .s3_outcome_q           (s3_outcome_q),
    .place_valid_q          (place_valid_q),
    .place_pop              (place_pop)
);
