// Transmit path: scheduler, payload fetch with its buffer, and egress
module ina_rdma_tx
  import ina_rdma_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    // Send operations
    input  logic                  [  NUM_QPS-1:0] req_tx_pending,
    output logic                                  tx_req_send_valid,
    output logic                  [     QP_W-1:0] tx_req_send_qp,
    input  logic                                  req_tx_send_ready,
    input  logic                                  req_tx_send_done_valid,
    input  ina_rdma_send_done_t                   req_tx_send_done,
    input  ina_rdma_tx_pkt_t                      req_tx_pkt,
    // Read and packet outcomes
    output logic                                  tx_req_read_done_valid,
    output logic                  [     QP_W-1:0] tx_req_read_done_qp,
    output logic                                  tx_req_fetch_error_valid,
    output ina_rdma_fetch_error_t                 tx_req_fetch_error,
    output logic                                  tx_req_pkt_done_valid,
    output logic                  [     QP_W-1:0] tx_req_pkt_done_qp,
    // Host memory reads
    output logic                                  m_axi_arvalid,
    input  logic                                  m_axi_arready,
    output logic                  [   ADDR_W-1:0] m_axi_araddr,
    output logic                  [AXI_LEN_W-1:0] m_axi_arlen,
    output logic                  [          2:0] m_axi_arsize,
    output logic                  [          1:0] m_axi_arburst,
    input  logic                                  m_axi_rvalid,
    output logic                                  m_axi_rready,
    input  logic                  [   BEAT_W-1:0] m_axi_rdata,
    input  logic                  [          1:0] m_axi_rresp,
    input  logic                                  m_axi_rlast,
    // ACKs owed by the responder
    input  logic                  [  NUM_QPS-1:0] resp_tx_ack_owed,
    output logic                  [     QP_W-1:0] tx_resp_ack_qp,
    input  ina_rdma_ack_state_t                   resp_tx_ack_state,
    output logic                                  tx_resp_ack_sent_valid,
    output logic                  [     QP_W-1:0] tx_resp_ack_sent_qp,
    // Network transmit
    output logic                                  m_axis_tx_tvalid,
    input  logic                                  m_axis_tx_tready,
    output logic                  [   BEAT_W-1:0] m_axis_tx_tdata,
    output logic                                  m_axis_tx_tlast,
    // Counter events
    output ina_rdma_events_t                      tx_ctrl_events
);

  localparam int unsigned DESC_DEPTH = 128;

  // Fetch to egress
  logic                                fetch_egress_head_valid;
  ina_rdma_tx_pkt_t                    fetch_egress_head;
  logic                                fetch_egress_head_error;
  logic                                egress_fetch_head_pop;
  logic                                egress_fetch_rd_valid;
  logic             [TXBUF_ADDR_W-1:0] egress_fetch_rd_addr;
  logic             [      BEAT_W-1:0] fetch_egress_rd_data;

  // Egress to scheduler
  logic                                egress_sched_free_valid;
  logic             [ PKT_BEATS_W-1:0] egress_sched_free_beats;

  ina_rdma_tx_sched #(
      .DESC_DEPTH(DESC_DEPTH)
  ) u_sched (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .req_tx_pending         (req_tx_pending),
      .tx_req_send_valid      (tx_req_send_valid),
      .tx_req_send_qp         (tx_req_send_qp),
      .req_tx_send_ready      (req_tx_send_ready),
      .req_tx_send_done_valid (req_tx_send_done_valid),
      .req_tx_send_done       (req_tx_send_done),
      .egress_sched_free_valid(egress_sched_free_valid),
      .egress_sched_free_beats(egress_sched_free_beats)
  );

  ina_rdma_fetch #(
      .DESC_DEPTH(DESC_DEPTH)
  ) u_fetch (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .req_tx_send_done_valid  (req_tx_send_done_valid),
      .req_tx_send_done        (req_tx_send_done),
      .req_tx_pkt              (req_tx_pkt),
      .m_axi_arvalid           (m_axi_arvalid),
      .m_axi_arready           (m_axi_arready),
      .m_axi_araddr            (m_axi_araddr),
      .m_axi_arlen             (m_axi_arlen),
      .m_axi_arsize            (m_axi_arsize),
      .m_axi_arburst           (m_axi_arburst),
      .m_axi_rvalid            (m_axi_rvalid),
      .m_axi_rready            (m_axi_rready),
      .m_axi_rdata             (m_axi_rdata),
      .m_axi_rresp             (m_axi_rresp),
      .m_axi_rlast             (m_axi_rlast),
      .tx_req_read_done_valid  (tx_req_read_done_valid),
      .tx_req_read_done_qp     (tx_req_read_done_qp),
      .tx_req_fetch_error_valid(tx_req_fetch_error_valid),
      .tx_req_fetch_error      (tx_req_fetch_error),
      .fetch_egress_head_valid (fetch_egress_head_valid),
      .fetch_egress_head       (fetch_egress_head),
      .fetch_egress_head_error (fetch_egress_head_error),
      .egress_fetch_head_pop   (egress_fetch_head_pop),
      .egress_fetch_rd_valid   (egress_fetch_rd_valid),
      .egress_fetch_rd_addr    (egress_fetch_rd_addr),
      .fetch_egress_rd_data    (fetch_egress_rd_data)
  );

  ina_rdma_tx_egress u_egress (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .fetch_egress_head_valid(fetch_egress_head_valid),
      .fetch_egress_head      (fetch_egress_head),
      .fetch_egress_head_error(fetch_egress_head_error),
      .egress_fetch_head_pop  (egress_fetch_head_pop),
      .egress_fetch_rd_valid  (egress_fetch_rd_valid),
      .egress_fetch_rd_addr   (egress_fetch_rd_addr),
      .fetch_egress_rd_data   (fetch_egress_rd_data),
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
      .tx_ctrl_events         (tx_ctrl_events)
  );

endmodule
