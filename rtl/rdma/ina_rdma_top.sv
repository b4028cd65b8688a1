// Host transport top level
//
// Host work requests enter the requester's state pipeline, which decides
// every packet that the tx path fetches from host memory and sends. Received
// data packets go from the rx buffer through the responder's state pipeline
// to the placement master, and ACKs go straight to the requester. The control
// unit sets QPs up and resets them through both pipelines and merges their
// completions onto one output.
module ina_rdma_top
  import ina_rdma_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // Network receive
    input  logic                           s_axis_rx_tvalid,
    output logic                           s_axis_rx_tready,
    input  logic          [    BEAT_W-1:0] s_axis_rx_tdata,
    input  logic                           s_axis_rx_tlast,
    input  logic                           s_axis_rx_tuser,
    // Network transmit
    output logic                           m_axis_tx_tvalid,
    input  logic                           m_axis_tx_tready,
    output logic          [    BEAT_W-1:0] m_axis_tx_tdata,
    output logic                           m_axis_tx_tlast,
    // Work requests
    input  logic                           s_wr_valid,
    output logic                           s_wr_ready,
    input  ina_rdma_wr_t                   s_wr_data,
    // Completions
    output logic                           m_cqe_valid,
    input  logic                           m_cqe_ready,
    output ina_rdma_cqe_t                  m_cqe_data,
    // Host memory reads
    output logic                           m_axi_arvalid,
    input  logic                           m_axi_arready,
    output logic          [    ADDR_W-1:0] m_axi_araddr,
    output logic          [ AXI_LEN_W-1:0] m_axi_arlen,
    output logic          [           2:0] m_axi_arsize,
    output logic          [           1:0] m_axi_arburst,
    input  logic                           m_axi_rvalid,
    output logic                           m_axi_rready,
    input  logic          [    BEAT_W-1:0] m_axi_rdata,
    input  logic          [           1:0] m_axi_rresp,
    input  logic                           m_axi_rlast,
    // Host memory writes
    output logic                           m_axi_awvalid,
    input  logic                           m_axi_awready,
    output logic          [    ADDR_W-1:0] m_axi_awaddr,
    output logic          [ AXI_LEN_W-1:0] m_axi_awlen,
    output logic          [           2:0] m_axi_awsize,
    output logic          [           1:0] m_axi_awburst,
    output logic                           m_axi_wvalid,
    input  logic                           m_axi_wready,
    output logic          [    BEAT_W-1:0] m_axi_wdata,
    output logic          [BEAT_BYTES-1:0] m_axi_wstrb,
    output logic                           m_axi_wlast,
    input  logic                           m_axi_bvalid,
    output logic                           m_axi_bready,
    input  logic          [           1:0] m_axi_bresp,
    // Control port
    input  logic                           psel,
    input  logic                           penable,
    input  logic                           pwrite,
    input  logic          [APB_ADDR_W-1:0] paddr,
    input  logic          [APB_DATA_W-1:0] pwdata,
    input  logic          [APB_STRB_W-1:0] pstrb,
    input  logic          [           2:0] pprot,
    output logic                           pready,
    output logic          [APB_DATA_W-1:0] prdata,
    output logic                           pslverr,
    output logic                           irq
);

  logic                                   rst_sync_n;

  // QP commands and settings
  ina_rdma_qp_cmd_t                       ctrl_pipes_cmd;
  logic                                   ctrl_req_cmd_valid;
  logic                                   req_ctrl_cmd_ready;
  logic                                   ctrl_resp_cmd_valid;
  logic                                   resp_ctrl_cmd_ready;
  logic                  [   NUM_QPS-1:0] req_ctrl_quiet;
  logic                  [   NUM_QPS-1:0] resp_ctrl_quiet;
  ina_rdma_settings_t                     ctrl_units_settings;
  logic                                   ctrl_timers_cfg_valid;
  logic                  [      QP_W-1:0] ctrl_timers_cfg_qp;
  logic                  [ TIMEOUT_W-1:0] ctrl_timers_cfg_timeout;

  // Completions and errors
  logic                                   ctrl_req_credit_ok;
  logic                                   req_ctrl_credit_reserve;
  logic                                   req_ctrl_credit_release;
  logic                                   ctrl_resp_credit_ok;
  logic                                   req_ctrl_cqe_valid;
  ina_rdma_cqe_t                          req_ctrl_cqe;
  logic                                   resp_ctrl_cqe_valid;
  ina_rdma_cqe_t                          resp_ctrl_cqe;
  logic                                   req_ctrl_error_valid;
  logic                  [      QP_W-1:0] req_ctrl_error_qp;
  logic                                   resp_ctrl_error_valid;
  logic                  [      QP_W-1:0] resp_ctrl_error_qp;

  // Counter events
  ina_rdma_events_t                       rx_ctrl_events;
  ina_rdma_events_t                       resp_ctrl_events;
  ina_rdma_events_t                       req_ctrl_events;
  ina_rdma_events_t                       tx_ctrl_events;

  // Rx to requester and responder
  logic                                   rx_req_ack_valid;
  ina_rdma_ack_t                          rx_req_ack;
  logic                                   req_rx_ack_ready;
  logic                                   rx_resp_pkt_valid;
  ina_rdma_rx_pkt_t                       rx_resp_pkt;
  logic                                   resp_rx_pkt_ready;
  logic                                   resp_rx_free_valid;
  logic                  [RX_ENTRY_W-1:0] resp_rx_free_entry;

  // Placement
  logic                                   resp_place_req_valid;
  ina_rdma_place_req_t                    resp_place_req;
  logic                                   place_resp_req_ready;
  logic                                   place_rx_rd_valid;
  ina_rdma_rx_rd_t                        place_rx_rd;
  logic                  [    BEAT_W-1:0] rx_place_rd_data;
  logic                                   place_rx_free_valid;
  logic                  [RX_ENTRY_W-1:0] place_rx_free_entry;
  logic                                   place_resp_placed_valid;
  ina_rdma_placed_t                       place_resp_placed;
  logic                                   resp_place_placed_ready;

  // ACKs out
  logic                  [   NUM_QPS-1:0] resp_tx_ack_owed;
  logic                  [      QP_W-1:0] tx_resp_ack_qp;
  ina_rdma_ack_state_t                    resp_tx_ack_state;
  logic                                   tx_resp_ack_sent_valid;
  logic                  [      QP_W-1:0] tx_resp_ack_sent_qp;

  // Timers
  logic                                   req_timers_cmd_valid;
  ina_rdma_timer_cmd_t                    req_timers_cmd;
  logic                                   timers_req_expiry_valid;
  ina_rdma_expiry_t                       timers_req_expiry;
  logic                                   req_timers_expiry_ready;
  logic                                   timers_resp_tick;

  // Sends and fetches
  logic                  [   NUM_QPS-1:0] req_tx_pending;
  logic                                   tx_req_send_valid;
  logic                  [      QP_W-1:0] tx_req_send_qp;
  logic                                   req_tx_send_ready;
  logic                                   req_tx_send_done_valid;
  ina_rdma_send_done_t                    req_tx_send_done;
  ina_rdma_tx_pkt_t                       req_tx_pkt;
  logic                                   tx_req_read_done_valid;
  logic                  [      QP_W-1:0] tx_req_read_done_qp;
  logic                                   tx_req_fetch_error_valid;
  ina_rdma_fetch_error_t                  tx_req_fetch_error;
  logic                                   tx_req_pkt_done_valid;
  logic                  [      QP_W-1:0] tx_req_pkt_done_qp;

  ina_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  ina_rdma_ctrl u_ctrl (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .psel                   (psel),
      .penable                (penable),
      .pwrite                 (pwrite),
      .paddr                  (paddr),
      .pwdata                 (pwdata),
      .pstrb                  (pstrb),
      .pprot                  (pprot),
      .pready                 (pready),
      .prdata                 (prdata),
      .pslverr                (pslverr),
      .irq                    (irq),
      .ctrl_pipes_cmd         (ctrl_pipes_cmd),
      .ctrl_req_cmd_valid     (ctrl_req_cmd_valid),
      .req_ctrl_cmd_ready     (req_ctrl_cmd_ready),
      .ctrl_resp_cmd_valid    (ctrl_resp_cmd_valid),
      .resp_ctrl_cmd_ready    (resp_ctrl_cmd_ready),
      .req_ctrl_quiet         (req_ctrl_quiet),
      .resp_ctrl_quiet        (resp_ctrl_quiet),
      .ctrl_units_settings    (ctrl_units_settings),
      .ctrl_timers_cfg_valid  (ctrl_timers_cfg_valid),
      .ctrl_timers_cfg_qp     (ctrl_timers_cfg_qp),
      .ctrl_timers_cfg_timeout(ctrl_timers_cfg_timeout),
      .ctrl_req_credit_ok     (ctrl_req_credit_ok),
      .req_ctrl_credit_reserve(req_ctrl_credit_reserve),
      .req_ctrl_credit_release(req_ctrl_credit_release),
      .ctrl_resp_credit_ok    (ctrl_resp_credit_ok),
      .req_ctrl_cqe_valid     (req_ctrl_cqe_valid),
      .req_ctrl_cqe           (req_ctrl_cqe),
      .resp_ctrl_cqe_valid    (resp_ctrl_cqe_valid),
      .resp_ctrl_cqe          (resp_ctrl_cqe),
      .m_cqe_valid            (m_cqe_valid),
      .m_cqe_ready            (m_cqe_ready),
      .m_cqe_data             (m_cqe_data),
      .req_ctrl_error_valid   (req_ctrl_error_valid),
      .req_ctrl_error_qp      (req_ctrl_error_qp),
      .resp_ctrl_error_valid  (resp_ctrl_error_valid),
      .resp_ctrl_error_qp     (resp_ctrl_error_qp),
      .rx_ctrl_events         (rx_ctrl_events),
      .resp_ctrl_events       (resp_ctrl_events),
      .req_ctrl_events        (req_ctrl_events),
      .tx_ctrl_events         (tx_ctrl_events)
  );

  ina_rdma_rx u_rx (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .s_axis_rx_tvalid   (s_axis_rx_tvalid),
      .s_axis_rx_tready   (s_axis_rx_tready),
      .s_axis_rx_tdata    (s_axis_rx_tdata),
      .s_axis_rx_tlast    (s_axis_rx_tlast),
      .s_axis_rx_tuser    (s_axis_rx_tuser),
      .rx_req_ack_valid   (rx_req_ack_valid),
      .rx_req_ack         (rx_req_ack),
      .req_rx_ack_ready   (req_rx_ack_ready),
      .rx_resp_pkt_valid  (rx_resp_pkt_valid),
      .rx_resp_pkt        (rx_resp_pkt),
      .resp_rx_pkt_ready  (resp_rx_pkt_ready),
      .resp_rx_free_valid (resp_rx_free_valid),
      .resp_rx_free_entry (resp_rx_free_entry),
      .place_rx_rd_valid  (place_rx_rd_valid),
      .place_rx_rd        (place_rx_rd),
      .rx_place_rd_data   (rx_place_rd_data),
      .place_rx_free_valid(place_rx_free_valid),
      .place_rx_free_entry(place_rx_free_entry),
      .rx_ctrl_events     (rx_ctrl_events)
  );

  ina_rdma_responder u_responder (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .ctrl_pipes_cmd         (ctrl_pipes_cmd),
      .ctrl_resp_cmd_valid    (ctrl_resp_cmd_valid),
      .resp_ctrl_cmd_ready    (resp_ctrl_cmd_ready),
      .resp_ctrl_quiet        (resp_ctrl_quiet),
      .ctrl_units_settings    (ctrl_units_settings),
      .timers_resp_tick       (timers_resp_tick),
      .rx_resp_pkt_valid      (rx_resp_pkt_valid),
      .rx_resp_pkt            (rx_resp_pkt),
      .resp_rx_pkt_ready      (resp_rx_pkt_ready),
      .resp_rx_free_valid     (resp_rx_free_valid),
      .resp_rx_free_entry     (resp_rx_free_entry),
      .resp_place_req_valid   (resp_place_req_valid),
      .resp_place_req         (resp_place_req),
      .place_resp_req_ready   (place_resp_req_ready),
      .place_resp_placed_valid(place_resp_placed_valid),
      .place_resp_placed      (place_resp_placed),
      .resp_place_placed_ready(resp_place_placed_ready),
      .ctrl_resp_credit_ok    (ctrl_resp_credit_ok),
      .resp_ctrl_cqe_valid    (resp_ctrl_cqe_valid),
      .resp_ctrl_cqe          (resp_ctrl_cqe),
      .resp_tx_ack_owed       (resp_tx_ack_owed),
      .tx_resp_ack_qp         (tx_resp_ack_qp),
      .resp_tx_ack_state      (resp_tx_ack_state),
      .tx_resp_ack_sent_valid (tx_resp_ack_sent_valid),
      .tx_resp_ack_sent_qp    (tx_resp_ack_sent_qp),
      .resp_ctrl_error_valid  (resp_ctrl_error_valid),
      .resp_ctrl_error_qp     (resp_ctrl_error_qp),
      .resp_ctrl_events       (resp_ctrl_events)
  );

  ina_rdma_place u_place (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .resp_place_req_valid   (resp_place_req_valid),
      .resp_place_req         (resp_place_req),
      .place_resp_req_ready   (place_resp_req_ready),
      .place_rx_rd_valid      (place_rx_rd_valid),
      .place_rx_rd            (place_rx_rd),
      .rx_place_rd_data       (rx_place_rd_data),
      .place_rx_free_valid    (place_rx_free_valid),
      .place_rx_free_entry    (place_rx_free_entry),
      .place_resp_placed_valid(place_resp_placed_valid),
      .place_resp_placed      (place_resp_placed),
      .resp_place_placed_ready(resp_place_placed_ready),
      .m_axi_awvalid          (m_axi_awvalid),
      .m_axi_awready          (m_axi_awready),
      .m_axi_awaddr           (m_axi_awaddr),
      .m_axi_awlen            (m_axi_awlen),
      .m_axi_awsize           (m_axi_awsize),
      .m_axi_awburst          (m_axi_awburst),
      .m_axi_wvalid           (m_axi_wvalid),
      .m_axi_wready           (m_axi_wready),
      .m_axi_wdata            (m_axi_wdata),
      .m_axi_wstrb            (m_axi_wstrb),
      .m_axi_wlast            (m_axi_wlast),
      .m_axi_bvalid           (m_axi_bvalid),
      .m_axi_bready           (m_axi_bready),
      .m_axi_bresp            (m_axi_bresp)
  );

  ina_rdma_requester u_requester (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .ctrl_pipes_cmd          (ctrl_pipes_cmd),
      .ctrl_req_cmd_valid      (ctrl_req_cmd_valid),
      .req_ctrl_cmd_ready      (req_ctrl_cmd_ready),
      .req_ctrl_quiet          (req_ctrl_quiet),
      .ctrl_units_settings     (ctrl_units_settings),
      .s_wr_valid              (s_wr_valid),
      .s_wr_ready              (s_wr_ready),
      .s_wr_data               (s_wr_data),
      .rx_req_ack_valid        (rx_req_ack_valid),
      .rx_req_ack              (rx_req_ack),
      .req_rx_ack_ready        (req_rx_ack_ready),
      .req_timers_cmd_valid    (req_timers_cmd_valid),
      .req_timers_cmd          (req_timers_cmd),
      .timers_req_expiry_valid (timers_req_expiry_valid),
      .timers_req_expiry       (timers_req_expiry),
      .req_timers_expiry_ready (req_timers_expiry_ready),
      .req_tx_pending          (req_tx_pending),
      .tx_req_send_valid       (tx_req_send_valid),
      .tx_req_send_qp          (tx_req_send_qp),
      .req_tx_send_ready       (req_tx_send_ready),
      .req_tx_send_done_valid  (req_tx_send_done_valid),
      .req_tx_send_done        (req_tx_send_done),
      .req_tx_pkt              (req_tx_pkt),
      .tx_req_read_done_valid  (tx_req_read_done_valid),
      .tx_req_read_done_qp     (tx_req_read_done_qp),
      .tx_req_fetch_error_valid(tx_req_fetch_error_valid),
      .tx_req_fetch_error      (tx_req_fetch_error),
      .tx_req_pkt_done_valid   (tx_req_pkt_done_valid),
      .tx_req_pkt_done_qp      (tx_req_pkt_done_qp),
      .ctrl_req_credit_ok      (ctrl_req_credit_ok),
      .req_ctrl_credit_reserve (req_ctrl_credit_reserve),
      .req_ctrl_credit_release (req_ctrl_credit_release),
      .req_ctrl_cqe_valid      (req_ctrl_cqe_valid),
      .req_ctrl_cqe            (req_ctrl_cqe),
      .req_ctrl_error_valid    (req_ctrl_error_valid),
      .req_ctrl_error_qp       (req_ctrl_error_qp),
      .req_ctrl_events         (req_ctrl_events)
  );

  ina_rdma_timers u_timers (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .ctrl_units_settings    (ctrl_units_settings),
      .ctrl_timers_cfg_valid  (ctrl_timers_cfg_valid),
      .ctrl_timers_cfg_qp     (ctrl_timers_cfg_qp),
      .ctrl_timers_cfg_timeout(ctrl_timers_cfg_timeout),
      .req_timers_cmd_valid   (req_timers_cmd_valid),
      .req_timers_cmd         (req_timers_cmd),
      .timers_req_expiry_valid(timers_req_expiry_valid),
      .timers_req_expiry      (timers_req_expiry),
      .req_timers_expiry_ready(req_timers_expiry_ready),
      .timers_resp_tick       (timers_resp_tick)
  );

  ina_rdma_tx u_tx (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .req_tx_pending          (req_tx_pending),
      .tx_req_send_valid       (tx_req_send_valid),
      .tx_req_send_qp          (tx_req_send_qp),
      .req_tx_send_ready       (req_tx_send_ready),
      .req_tx_send_done_valid  (req_tx_send_done_valid),
      .req_tx_send_done        (req_tx_send_done),
      .req_tx_pkt              (req_tx_pkt),
      .tx_req_read_done_valid  (tx_req_read_done_valid),
      .tx_req_read_done_qp     (tx_req_read_done_qp),
      .tx_req_fetch_error_valid(tx_req_fetch_error_valid),
      .tx_req_fetch_error      (tx_req_fetch_error),
      .tx_req_pkt_done_valid   (tx_req_pkt_done_valid),
      .tx_req_pkt_done_qp      (tx_req_pkt_done_qp),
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
      .resp_tx_ack_owed        (resp_tx_ack_owed),
      .tx_resp_ack_qp          (tx_resp_ack_qp),
      .resp_tx_ack_state       (resp_tx_ack_state),
      .tx_resp_ack_sent_valid  (tx_resp_ack_sent_valid),
      .tx_resp_ack_sent_qp     (tx_resp_ack_sent_qp),
      .m_axis_tx_tvalid        (m_axis_tx_tvalid),
      .m_axis_tx_tready        (m_axis_tx_tready),
      .m_axis_tx_tdata         (m_axis_tx_tdata),
      .m_axis_tx_tlast         (m_axis_tx_tlast),
      .tx_ctrl_events          (tx_ctrl_events)
  );

endmodule
