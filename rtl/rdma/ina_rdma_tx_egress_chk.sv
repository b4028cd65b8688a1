// Transmit egress assertions
//
// The checker lists every ACK and data packet as the egress takes it and
// expects them at the port in that order, each beat built from the state or
// descriptor that it was taken with.

// The checker reads only some fields of the descriptor struct
/* verilator lint_off UNUSEDSIGNAL */
module ina_rdma_tx_egress_chk
  import ina_rdma_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  fetch_egress_head_valid,
    input ina_rdma_tx_pkt_t                      fetch_egress_head,
    input logic                                  fetch_egress_head_error,
    input logic                                  egress_fetch_head_pop,
    input logic                                  egress_sched_free_valid,
    input logic                [PKT_BEATS_W-1:0] egress_sched_free_beats,
    input logic                [    NUM_QPS-1:0] resp_tx_ack_owed,
    input logic                [       QP_W-1:0] tx_resp_ack_qp,
    input ina_rdma_ack_state_t                   resp_tx_ack_state,
    input logic                                  tx_resp_ack_sent_valid,
    input logic                [       QP_W-1:0] tx_resp_ack_sent_qp,
    input logic                                  m_axis_tx_tvalid,
    input logic                                  m_axis_tx_tready,
    input logic                [     BEAT_W-1:0] m_axis_tx_tdata,
    input logic                                  m_axis_tx_tlast,
    input logic                                  tx_req_pkt_done_valid,
    input logic                [       QP_W-1:0] tx_req_pkt_done_qp,
    input ina_rdma_events_t                      tx_ctrl_events,
    input logic                                  ack_wait,
    input logic                                  take_header
);

  localparam int unsigned MODEL_DEPTH = 64;

  typedef struct packed {
    logic                is_ack;
    ina_rdma_ack_state_t ack_state;
    ina_rdma_tx_pkt_t    pkt;
  } item_t;

  item_t                             item_q              [MODEL_DEPTH];
  ina_rdma_tx_pkt_t                  popped_q            [MODEL_DEPTH];
  int unsigned                       items_in_q;
  int unsigned                       items_out_q;
  int unsigned                       pops_q;
  int unsigned                       dones_q;
  int unsigned                       frees_q;
  int unsigned                       port_beat_q;
  logic                              ack_taken_q;
  int unsigned                       ack_index_q;
  int unsigned                       headers_while_ack_q;
  int unsigned                       acks_while_data_q;
  logic                [NUM_QPS-1:0] owed_past_q;
  logic                              handshake;
  logic                              data_end;
  logic                              ack_end;
  logic                              nak_end;
  item_t                             port_item;
  ina_rdma_data_hdr_t                port_data_hdr;
  ina_rdma_ack_hdr_t                 port_ack_hdr;
  ina_rdma_ack_state_t               port_state;
  ina_rdma_tx_pkt_t                  port_pkt;
  logic                              port_nak;

  default clocking cb @(posedge clk);
  endclocking

  // The checks sample the asynchronous reset to stay quiet while it is asserted
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  assign handshake = m_axis_tx_tvalid && m_axis_tx_tready;
  assign port_item = item_q[items_out_q%MODEL_DEPTH];
  assign port_state = port_item.ack_state;
  assign port_pkt = port_item.pkt;
  assign port_data_hdr = ina_rdma_data_hdr_t'(m_axis_tx_tdata);
  assign port_ack_hdr = ina_rdma_ack_hdr_t'(m_axis_tx_tdata);
  assign port_nak      = (port_state.syndrome == SYN_NAK_ACCESS)
                         || (port_state.syndrome == SYN_NAK_INVALID);
  assign data_end = handshake && m_axis_tx_tlast && !port_item.is_ack;
  assign ack_end = handshake && port_item.is_ack && !port_nak;
  assign nak_end = handshake && port_item.is_ack && port_nak;

  // Items in the order taken, and the ACK state a cycle after each ACK
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      items_in_q  <= 0;
      items_out_q <= 0;
      pops_q      <= 0;
      dones_q     <= 0;
      frees_q     <= 0;
      port_beat_q <= 0;
      ack_taken_q <= 1'b0;
      owed_past_q <= '0;
      ack_index_q <= 0;
    end else begin
      ack_taken_q <= tx_resp_ack_sent_valid;
      owed_past_q <= resp_tx_ack_owed;
      if (ack_taken_q) begin
        item_q[ack_index_q%MODEL_DEPTH].ack_state <= resp_tx_ack_state;
      end
      if (tx_resp_ack_sent_valid) begin
        item_q[items_in_q%MODEL_DEPTH] <= '{is_ack: 1'b1, ack_state: '0, pkt: '0};
        ack_index_q <= items_in_q;
        items_in_q <= items_in_q + 1;
      end else if (egress_fetch_head_pop && !fetch_egress_head_error) begin
        item_q[items_in_q%MODEL_DEPTH] <= '{is_ack: 1'b0, ack_state: '0, pkt: fetch_egress_head};
        items_in_q <= items_in_q + 1;
      end
      if (egress_fetch_head_pop) begin
        popped_q[pops_q%MODEL_DEPTH] <= fetch_egress_head;
        pops_q <= pops_q + 1;
      end
      if (tx_req_pkt_done_valid) begin
        dones_q <= dones_q + 1;
      end
      if (egress_sched_free_valid) begin
        frees_q <= frees_q + 1;
      end
      if (handshake) begin
        if (m_axis_tx_tlast) begin
          port_beat_q <= 0;
          items_out_q <= items_out_q + 1;
        end else begin
          port_beat_q <= port_beat_q + 1;
        end
      end
    end
  end

  // Stream handshake, and no gap inside a packet
  a_tvalid_held :
  assert property (m_axis_tx_tvalid && !m_axis_tx_tready |=> m_axis_tx_tvalid && $stable(
      m_axis_tx_tdata
  ) && $stable(
      m_axis_tx_tlast
  ));

  a_no_gap :
  assert property (port_beat_q != 0 |-> m_axis_tx_tvalid);

  // From the second edge of the run, because a reset that is low from time zero
  // gives the flops no falling edge before the first
  a_tvalid_in_reset :
  assert property (disable iff (1'b0) 1'b1 ##1 !rst_n |-> !m_axis_tx_tvalid);

  // Every beat at the port is the next one taken
  a_port_taken :
  assert property (m_axis_tx_tvalid |-> items_out_q < items_in_q);

  a_ack_beat :
  assert property (m_axis_tx_tvalid && port_item.is_ack |-> m_axis_tx_tlast
                   && (port_ack_hdr.opcode == OP_ACK)
                   && (port_ack_hdr.syndrome == port_state.syndrome)
                   && (port_ack_hdr.dest_qpn == port_state.remote_qpn)
                   && (port_ack_hdr.cum_psn == port_state.cum_psn)
                   && (port_ack_hdr.msn == port_state.msn)
                   && (port_ack_hdr.nak_psn == (port_nak ? port_state.nak_psn : '0))
                   && (port_ack_hdr.sack == port_state.sack)
                   && (port_ack_hdr.reserved_104 == '0) && (port_ack_hdr.reserved_192 == '0));

  a_data_header :
  assert property (m_axis_tx_tvalid && !port_item.is_ack && (port_beat_q == 0) |->
                   !m_axis_tx_tlast
                   && (port_data_hdr.opcode == port_pkt.opcode)
                   && (port_data_hdr.ack_req == port_pkt.ack_req)
                   && (port_data_hdr.dest_qpn == port_pkt.remote_qpn)
                   && (port_data_hdr.psn == port_pkt.psn)
                   && (port_data_hdr.msn == port_pkt.msn)
                   && (port_data_hdr.remote_addr == port_pkt.remote_addr)
                   && (port_data_hdr.offset == port_pkt.offset)
                   && (port_data_hdr.pay_length == port_pkt.pay_length)
                   && (port_data_hdr.msg_length == port_pkt.msg_length)
                   && (port_data_hdr.immediate == port_pkt.immediate)
                   && (port_data_hdr.reserved_5 == '0) && (port_data_hdr.reserved_175 == '0)
                   && (port_data_hdr.reserved_187 == '0) && (port_data_hdr.reserved_223 == '0));

  a_data_length :
  assert property (m_axis_tx_tvalid && !port_item.is_ack && (port_beat_q != 0) |->
                   m_axis_tx_tlast == (port_beat_q == int'(port_pkt.beats)));

  // ACK pick: a QP owed in the cycle of the pick, presented as it is sent
  a_ack_owed :
  assert property (tx_resp_ack_sent_valid |-> owed_past_q[tx_resp_ack_sent_qp]
                   && (tx_resp_ack_qp == tx_resp_ack_sent_qp));

  // Turns: while an ACK waits, at most one data packet starts, and while a
  // data packet waits, at most one ACK goes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      headers_while_ack_q <= 0;
      acks_while_data_q   <= 0;
    end else begin
      if (tx_resp_ack_sent_valid || !ack_wait) begin
        headers_while_ack_q <= 0;
      end else if (take_header) begin
        headers_while_ack_q <= headers_while_ack_q + 1;
      end
      if (egress_fetch_head_pop || !fetch_egress_head_valid) begin
        acks_while_data_q <= 0;
      end else if (tx_resp_ack_sent_valid) begin
        acks_while_data_q <= acks_while_data_q + 1;
      end
    end
  end

  a_turns_ack :
  assert property (take_header && ack_wait |-> headers_while_ack_q == 0);

  a_turns_data :
  assert property (tx_resp_ack_sent_valid && fetch_egress_head_valid |-> acks_while_data_q == 0);

  // Packets gone, in order, skipped ones included, and their room given back
  a_done_order :
  assert property (tx_req_pkt_done_valid |-> (dones_q < pops_q)
                   && (tx_req_pkt_done_qp == popped_q[dones_q%MODEL_DEPTH].qp));

  a_done_after_tlast :
  assert property (data_end |=> tx_req_pkt_done_valid);

  a_free_order :
  assert property (egress_sched_free_valid |-> (frees_q < pops_q)
                   && (egress_sched_free_beats == popped_q[frees_q%MODEL_DEPTH].beats));

  // Counter events a cycle after the beat
  a_events :
  assert property ((tx_ctrl_events[CNT_DATA_SENT] == $past(
      data_end
  )) && (tx_ctrl_events[CNT_ACK_SENT] == $past(
      ack_end
  )) && (tx_ctrl_events[CNT_NAK_SENT] == $past(
      nak_end
  )));

  a_events_own :
  assert property ((tx_ctrl_events & ~((NUM_COUNTERS'(1) << CNT_DATA_SENT)
                                       | (NUM_COUNTERS'(1) << CNT_ACK_SENT)
                                       | (NUM_COUNTERS'(1) << CNT_NAK_SENT))) == '0);

  // Cases the tests should reach
  c_ack_between_packets :
  cover property (data_end ##1 (handshake && port_item.is_ack));

  c_skip :
  cover property (egress_fetch_head_pop && fetch_egress_head_error);

  c_nak :
  cover property (nak_end);

  c_stall_in_packet :
  cover property (m_axis_tx_tvalid && !m_axis_tx_tready && (port_beat_q != 0));

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind ina_rdma_tx_egress ina_rdma_tx_egress_chk u_tx_egress_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .fetch_egress_head_valid(fetch_egress_head_valid),
    .fetch_egress_head      (fetch_egress_head),
    .fetch_egress_head_error(fetch_egress_head_error),
    .egress_fetch_head_pop  (egress_fetch_head_pop),
    .egress_sched_free_valid(egress_sched_free_valid),
    .egress_sched_free_beats(egress_sched_free_beats),
    .resp_tx_ack_owed       (resp_tx_ack_owed),
    .tx_resp_ack_qp         (tx_resp_ack_qp),
    .resp_tx_ack_state      (resp_tx_ack_state),
    .tx_resp_ack_sent_valid (tx_resp_ack_sent_valid),
    .tx_resp_ack_sent_qp    (tx_resp_ack_sent_qp),
    .m_axis_tx_tvalid       (m_axis_tx_tvalid),
    .m_axis_tx_tready       (m_axis_tx_tready),
    .m_axis_tx_tdata        (m_axis_tx_tdata),
    .m_axis_tx_tlast        (m_axis_tx_tlast),
    .tx_req_pkt_done_valid  (tx_req_pkt_done_valid),
    .tx_req_pkt_done_qp     (tx_req_pkt_done_qp),
    .tx_ctrl_events         (tx_ctrl_events),
    .ack_wait               (ack_wait),
    .take_header            (take_header)
);
