// Bound checker of the requester
module ina_rdma_requester_chk
  import ina_rdma_pkg::*;
  import ina_rdma_req_pkg::*;
(
    // Only some fields of the pipeline's structures are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                              clk,
    input logic                              rst_n,
    input logic                              ctrl_req_cmd_valid,
    input logic                              req_ctrl_cmd_ready,
    input logic                              s_wr_valid,
    input logic                              s_wr_ready,
    input logic                              rx_req_ack_valid,
    input logic                              req_rx_ack_ready,
    input logic                              timers_req_expiry_valid,
    input logic                              req_timers_expiry_ready,
    input logic                              tx_req_send_valid,
    input logic                              req_tx_send_ready,
    input logic                              req_tx_send_done_valid,
    input ina_rdma_send_done_t               req_tx_send_done,
    input ina_rdma_tx_pkt_t                  req_tx_pkt,
    input logic                              tx_req_read_done_valid,
    input logic                [   QP_W-1:0] tx_req_read_done_qp,
    input logic                              tx_req_fetch_error_valid,
    input logic                              ctrl_req_credit_ok,
    input logic                              req_ctrl_cqe_valid,
    input ina_rdma_cqe_t                     req_ctrl_cqe,
    input logic                [NUM_OPS-1:0] pick,
    input logic                              fetch_full,
    input logic                              valid_s2,
    input req_op_t                           op_s2,
    input req_qp_t                           state_s2,
    input req_decision_t                     decision_s2,
    input logic                              cqe_valid_s2,
    input ina_rdma_cqe_t                     cqe_s2,
    input logic                              req_ctrl_credit_reserve,
    input logic                              req_ctrl_credit_release,
    input logic                              other_valid,
    input req_op_e                           other_kind,
    input logic                              forward_s2,
    input logic                              valid_s3,
    input logic                [   QP_W-1:0] qp_s3
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned SEND_LATENCY = 4;

  default clocking cb @(posedge clk);
  endclocking

  // The checks sample the asynchronous reset to stay quiet while it is asserted
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  logic                cmd_taken;
  logic                post_taken;
  logic                ack_taken;
  logic                expiry_taken;
  logic                send_taken;
  logic [         6:0] taken;
  logic                decided_send;
  logic [FLIGHT_W-1:0] window_size;
  logic [   PSN_W-1:0] send_distance;
  logic [   POS_W-1:0] send_pos;
  logic                send_acked;
  logic                completion_pushed;
  logic                read_open_at_push;
  logic                out_of_order;

  // Work requests of each QP in posting order, and the slot of every read out
  logic [ WR_ID_W-1:0] posted_q          [NUM_QPS][$];
  logic [SQ_IDX_W-1:0] read_slots_q      [NUM_QPS][$];

  assign cmd_taken = ctrl_req_cmd_valid && req_ctrl_cmd_ready;
  assign post_taken = s_wr_valid && s_wr_ready;
  assign ack_taken = rx_req_ack_valid && req_rx_ack_ready;
  assign expiry_taken = timers_req_expiry_valid && req_timers_expiry_ready;
  assign send_taken = tx_req_send_valid && req_tx_send_ready;
  assign taken = {
    cmd_taken,
    post_taken,
    ack_taken,
    expiry_taken,
    send_taken,
    pick[REQ_FETCH],
    pick[REQ_COMPLETION]
  };

  // Send decision against the window
  assign decided_send = valid_s2 && (op_s2.kind == REQ_SEND) && decision_s2.send.sent;
  assign window_size = FLIGHT_W'(1) << state_s2.log2_window;
  assign send_distance = PSN_W'(decision_s2.send.offset);
  assign send_pos = state_s2.snd_una[POS_W-1:0] + POS_W'(decision_s2.send.offset);
  assign send_acked = (state_s2.psn_state[send_pos] == PSN_ACKED);

  // Reference bookkeeping of posts, reads and completions
  assign completion_pushed = valid_s2 && cqe_valid_s2;

  always_comb begin
    read_open_at_push = 1'b0;
    out_of_order      = 1'b0;
    if (completion_pushed) begin
      for (int index = 0; index < read_slots_q[cqe_s2.qp].size(); index++) begin
        if (read_slots_q[cqe_s2.qp][index] == state_s2.head[SQ_IDX_W-1:0]) begin
          read_open_at_push = 1'b1;
        end
      end
      out_of_order = (posted_q[cqe_s2.qp].size() == 0) || (posted_q[cqe_s2.qp][0] != cqe_s2.wr_id);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int qp = 0; qp < NUM_QPS; qp++) begin
        posted_q[qp].delete();
        read_slots_q[qp].delete();
      end
    end else begin
      if (tx_req_read_done_valid && (read_slots_q[tx_req_read_done_qp].size() != 0)) begin
        void'(read_slots_q[tx_req_read_done_qp].pop_front());
      end
      if (decided_send) begin
        read_slots_q[op_s2.qp].push_back(decision_s2.send.wr);
      end
      if (completion_pushed && (posted_q[cqe_s2.qp].size() != 0)) begin
        void'(posted_q[cqe_s2.qp].pop_front());
      end
      if (valid_s2 && decision_s2.post_accept) begin
        posted_q[op_s2.qp].push_back(op_s2.wr.wr_id);
      end
      if (valid_s2 && (op_s2.kind == REQ_CMD)) begin
        posted_q[op_s2.qp].delete();
      end
    end
  end

  // One operation a cycle
  a_one_operation :
  assert property ($onehot0(taken));

  // Credit is used only with the credit flag, or on the reserve of a post
  // that its refusal turns into an entry, and one take a cycle
  a_credit :
  assert property (req_ctrl_cqe_valid && !req_ctrl_credit_release |-> ctrl_req_credit_ok);

  a_reserve_credit :
  assert property (req_ctrl_credit_reserve |-> ctrl_req_credit_ok);

  a_one_take :
  assert property (!(req_ctrl_credit_reserve && req_ctrl_cqe_valid && !req_ctrl_credit_release));

  a_post_reserves :
  assert property (post_taken |-> req_ctrl_credit_reserve);

  // The state read starts from the pick without the post, so the two must
  // agree whenever no post is taken
  a_other_pick :
  assert property (!pick[REQ_POST] |-> (other_valid == (pick != '0))
                   && (!other_valid || pick[other_kind]));

  // Registered forward select against the compare it stands for
  a_forward_select :
  assert property (valid_s2 |-> forward_s2 == (valid_s3 && (qp_s3 == op_s2.qp)));

  a_refusal_on_reserve :
  assert property (req_ctrl_cqe_valid && (req_ctrl_cqe.status inside {CQE_REFUSED_STATE,
      CQE_REFUSED_FULL, CQE_REFUSED_INVALID}) |-> req_ctrl_credit_release);

  // Exactly one outcome per send operation, a fixed time later
  a_send_outcome :
  assert property (send_taken |-> ##SEND_LATENCY req_tx_send_done_valid);

  a_outcome_of_send :
  assert property (req_tx_send_done_valid |-> $past(send_taken, SEND_LATENCY));

  a_outcome_beats :
  assert property (
      req_tx_send_done_valid |-> (req_tx_send_done.sent ? (req_tx_send_done.beats == req_tx_pkt.beats)
      : (req_tx_send_done.beats == '0)));

  // Nothing at or beyond snd_una + W is sent
  a_window :
  assert property (decided_send |-> (send_distance < PSN_W'(window_size)));

  // An acknowledged PSN is never chosen again, other than the probe of
  // snd_una that an expiry asks for when every PSN is acknowledged
  a_acked_not_chosen :
  assert property (
      decided_send && decision_s2.send.again && send_acked |->
      state_s2.probe_due && (decision_s2.send.offset == '0));

  // No work request completes with a read outstanding
  a_reads_returned :
  assert property (!read_open_at_push);

  // Completions of a QP leave in posting order
  a_posting_order :
  assert property (!out_of_order);

  // The fetch error queue never overflows
  a_fetch_queue :
  assert property (fetch_full && tx_req_fetch_error_valid |-> pick[REQ_FETCH]);

  // Cases the tests should reach
  c_back_to_back :
  cover property (valid_s2 && (op_s2.kind == REQ_ACK) && pick[REQ_SEND]);

  c_retransmit :
  cover property (decided_send && decision_s2.send.again);

  c_refusal_without_credit :
  cover property (req_ctrl_credit_release && req_ctrl_cqe_valid && !ctrl_req_credit_ok);

endmodule

bind ina_rdma_requester ina_rdma_requester_chk u_requester_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .ctrl_req_cmd_valid      (ctrl_req_cmd_valid),
    .req_ctrl_cmd_ready      (req_ctrl_cmd_ready),
    .s_wr_valid              (s_wr_valid),
    .s_wr_ready              (s_wr_ready),
    .rx_req_ack_valid        (rx_req_ack_valid),
    .req_rx_ack_ready        (req_rx_ack_ready),
    .timers_req_expiry_valid (timers_req_expiry_valid),
    .req_timers_expiry_ready (req_timers_expiry_ready),
    .tx_req_send_valid       (tx_req_send_valid),
    .req_tx_send_ready       (req_tx_send_ready),
    .req_tx_send_done_valid  (req_tx_send_done_valid),
    .req_tx_send_done        (req_tx_send_done),
    .req_tx_pkt              (req_tx_pkt),
    .tx_req_read_done_valid  (tx_req_read_done_valid),
    .tx_req_read_done_qp     (tx_req_read_done_qp),
    .tx_req_fetch_error_valid(tx_req_fetch_error_valid),
    .ctrl_req_credit_ok      (ctrl_req_credit_ok),
    .req_ctrl_cqe_valid      (req_ctrl_cqe_valid),
    .req_ctrl_cqe            (req_ctrl_cqe),
    .pick                    (pick),
    .fetch_full              (fetch_full),
    .valid_s2                (valid_s2),
    .op_s2                   (op_s2),
    .state_s2                (state_s2),
    .decision_s2             (decision_s2),
    .cqe_valid_s2            (cqe_valid_s2),
    .cqe_s2                  (cqe_s2),
    .req_ctrl_credit_reserve (req_ctrl_credit_reserve),
    .req_ctrl_credit_release (req_ctrl_credit_release),
    .other_valid             (other_valid),
    .other_kind              (other_kind),
    .forward_s2              (forward_s2),
    .valid_s3                (valid_s3),
    .qp_s3                   (qp_s3)
);
