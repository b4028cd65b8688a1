// Bound checker of the placement unit
// We cut every request into bursts again and follow them from the ports: the
// address bursts and the beat reads in request order, the read data through to
// W, the entry frees, and the write responses into the placed reports.
module ina_rdma_place_chk
  import ina_rdma_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 resp_place_req_valid,
    input ina_rdma_place_req_t                  resp_place_req,
    input logic                                 place_resp_req_ready,
    input logic                                 place_rx_rd_valid,
    input ina_rdma_rx_rd_t                      place_rx_rd,
    input logic                [    BEAT_W-1:0] rx_place_rd_data,
    input logic                                 place_rx_free_valid,
    input logic                [RX_ENTRY_W-1:0] place_rx_free_entry,
    input logic                                 place_resp_placed_valid,
    input ina_rdma_placed_t                     place_resp_placed,
    input logic                                 resp_place_placed_ready,
    input logic                                 m_axi_awvalid,
    input logic                                 m_axi_awready,
    input logic                [    ADDR_W-1:0] m_axi_awaddr,
    input logic                [ AXI_LEN_W-1:0] m_axi_awlen,
    input logic                [           2:0] m_axi_awsize,
    input logic                [           1:0] m_axi_awburst,
    input logic                                 m_axi_wvalid,
    input logic                                 m_axi_wready,
    input logic                [    BEAT_W-1:0] m_axi_wdata,
    input logic                [BEAT_BYTES-1:0] m_axi_wstrb,
    input logic                                 m_axi_wlast,
    input logic                                 m_axi_bvalid,
    input logic                                 m_axi_bready,
    input logic                [           1:0] m_axi_bresp
);

  // Requests in flight are bounded by the records, plus the queues around them
  localparam int unsigned SLOTS = 128;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned DATA_SLOTS = 8;
  localparam int unsigned DATA_SLOT_W = $clog2(DATA_SLOTS);
  localparam int unsigned PAGE_BYTES = 1 << PAGE_SHIFT;
  localparam int unsigned PAGE_BEATS = PAGE_BYTES / BEAT_BYTES;

  typedef struct packed {
    logic [ADDR_W-1:0]      remote_addr;
    logic [PKT_BEATS_W-1:0] beats;
    logic [PSN_W-1:0]       psn;
    logic [QP_W-1:0]        qp;
    logic [RX_ENTRY_W-1:0]  entry;
    logic [1:0]             bursts;
    logic [1:0]             responses;
    logic                   error;
  } request_t;

  default clocking cb @(posedge clk);
  endclocking

  // The checks sample the asynchronous reset to stay quiet while it is asserted
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // Requests and their progress, as pointers into one array
  request_t                      request_q         [     SLOTS];
  logic        [       SLOT_W:0] req_wr_q;
  logic        [       SLOT_W:0] aw_ptr_q;
  logic                          aw_second_q;
  logic        [       SLOT_W:0] read_ptr_q;
  logic        [PKT_BEATS_W-1:0] read_beat_q;
  logic        [       SLOT_W:0] w_ptr_q;
  logic        [PKT_BEATS_W-1:0] w_beat_q;
  logic        [       SLOT_W:0] b_ptr_q;
  logic        [       SLOT_W:0] report_ptr_q;
  // Each view reads a few fields only
  /* verilator lint_off UNUSEDSIGNAL */
  request_t                      aw_request;
  request_t                      read_request;
  request_t                      w_request;
  request_t                      b_request;
  request_t                      report_request;
  /* verilator lint_on UNUSEDSIGNAL */

  // Expected bursts of the request at the address pointer
  int unsigned                   aw_room;
  logic        [     ADDR_W-1:0] aw_expected_addr;
  int unsigned                   aw_expected_beats;
  int unsigned                   w_room;
  logic                          w_expected_last;

  // Read data on its way to W
  logic        [     BEAT_W-1:0] data_q            [DATA_SLOTS];
  logic        [  DATA_SLOT_W:0] data_wr_q;
  logic        [  DATA_SLOT_W:0] data_rd_q;
  logic                          read_landing_q;

  // Bursts seen at the ports
  int unsigned                   aw_outstanding_q;
  logic                          settled_q;
  logic                          aw_handshake;
  logic                          w_handshake;
  logic                          b_handshake;

  assign aw_handshake   = m_axi_awvalid && m_axi_awready;
  assign w_handshake    = m_axi_wvalid && m_axi_wready;
  assign b_handshake    = m_axi_bvalid && m_axi_bready;

  assign aw_request     = request_q[aw_ptr_q[SLOT_W-1:0]];
  assign read_request   = request_q[read_ptr_q[SLOT_W-1:0]];
  assign w_request      = request_q[w_ptr_q[SLOT_W-1:0]];
  assign b_request      = request_q[b_ptr_q[SLOT_W-1:0]];
  assign report_request = request_q[report_ptr_q[SLOT_W-1:0]];

  // Reference split
  always_comb begin
    aw_room = PAGE_BEATS - int'(aw_request.remote_addr[PAGE_SHIFT-1:BEAT_SHIFT]);
    if (!aw_second_q) begin
      aw_expected_addr  = aw_request.remote_addr;
      aw_expected_beats = (int'(aw_request.beats) > aw_room) ? aw_room : int'(aw_request.beats);
    end else begin
      aw_expected_addr  = aw_request.remote_addr + ADDR_W'(aw_room * BEAT_BYTES);
      aw_expected_beats = int'(aw_request.beats) - aw_room;
    end
    w_room = PAGE_BEATS - int'(w_request.remote_addr[PAGE_SHIFT-1:BEAT_SHIFT]);
    w_expected_last = (int'(w_beat_q) + 1 == int'(w_request.beats))
        || (int'(w_beat_q) + 1 == w_room);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_wr_q         <= '0;
      aw_ptr_q         <= '0;
      aw_second_q      <= 1'b0;
      read_ptr_q       <= '0;
      read_beat_q      <= '0;
      w_ptr_q          <= '0;
      w_beat_q         <= '0;
      b_ptr_q          <= '0;
      report_ptr_q     <= '0;
      data_wr_q        <= '0;
      data_rd_q        <= '0;
      read_landing_q   <= 1'b0;
      aw_outstanding_q <= 0;
      settled_q        <= 1'b0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        request_q[slot] <= '0;
      end
      for (int slot = 0; slot < DATA_SLOTS; slot++) begin
        data_q[slot] <= '0;
      end
    end else begin
      settled_q <= 1'b1;

      // Requests
      if (resp_place_req_valid && place_resp_req_ready) begin
        request_q[req_wr_q[SLOT_W-1:0]].remote_addr <= resp_place_req.remote_addr;
        request_q[req_wr_q[SLOT_W-1:0]].beats <= resp_place_req.beats;
        request_q[req_wr_q[SLOT_W-1:0]].psn <= resp_place_req.psn;
        request_q[req_wr_q[SLOT_W-1:0]].qp <= resp_place_req.qp;
        request_q[req_wr_q[SLOT_W-1:0]].entry <= resp_place_req.entry;
        request_q[req_wr_q[SLOT_W-1:0]].bursts <= (int'(resp_place_req.beats) > PAGE_BEATS
            - int'(resp_place_req.remote_addr[PAGE_SHIFT-1:BEAT_SHIFT])) ? 2'd2 : 2'd1;
        request_q[req_wr_q[SLOT_W-1:0]].responses <= '0;
        request_q[req_wr_q[SLOT_W-1:0]].error <= 1'b0;
        req_wr_q <= req_wr_q + 1'b1;
      end

      // Address bursts
      if (aw_handshake) begin
        if (aw_second_q || (aw_request.bursts == 2'd1)) begin
          aw_second_q <= 1'b0;
          aw_ptr_q    <= aw_ptr_q + 1'b1;
        end else begin
          aw_second_q <= 1'b1;
        end
        aw_outstanding_q <= aw_outstanding_q + 1 - int'(b_handshake);
      end else if (b_handshake) begin
        aw_outstanding_q <= aw_outstanding_q - 1;
      end

      // Beat reads
      if (place_rx_rd_valid) begin
        if (int'(read_beat_q) + 1 == int'(read_request.beats)) begin
          read_beat_q <= '0;
          read_ptr_q  <= read_ptr_q + 1'b1;
        end else begin
          read_beat_q <= read_beat_q + 1'b1;
        end
      end
      read_landing_q <= place_rx_rd_valid;
      if (read_landing_q) begin
        data_q[data_wr_q[DATA_SLOT_W-1:0]] <= rx_place_rd_data;
        data_wr_q <= data_wr_q + 1'b1;
      end

      // Write beats
      if (w_handshake) begin
        data_rd_q <= data_rd_q + 1'b1;
        if (int'(w_beat_q) + 1 == int'(w_request.beats)) begin
          w_beat_q <= '0;
          w_ptr_q  <= w_ptr_q + 1'b1;
        end else begin
          w_beat_q <= w_beat_q + 1'b1;
        end
      end

      // Responses in burst order
      if (b_handshake) begin
        request_q[b_ptr_q[SLOT_W-1:0]].responses <= b_request.responses + 2'd1;
        request_q[b_ptr_q[SLOT_W-1:0]].error <= b_request.error || (m_axi_bresp != 2'b00);
        if (b_request.responses + 2'd1 == b_request.bursts) begin
          b_ptr_q <= b_ptr_q + 1'b1;
        end
      end

      // Reports
      if (place_resp_placed_valid && resp_place_placed_ready) begin
        report_ptr_q <= report_ptr_q + 1'b1;
      end
    end
  end

  // Reset and request port
  // These checks sample the reset on purpose, because they cover the reset itself.
  // They skip the first edge of the run, because a reset that is low from time
  // zero gives the flops no falling edge before it.
  /* verilator lint_off SYNCASYNCNET */
  a_quiet_in_reset :
  assert property (disable iff (1'b0) 1'b1 ##1 !rst_n |->
      !place_resp_req_ready && !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready);
  /* verilator lint_on SYNCASYNCNET */

  a_request_valid_held :
  assert property (resp_place_req_valid && !place_resp_req_ready |=> resp_place_req_valid);

  a_request_beats :
  assert property (resp_place_req_valid |->
      (resp_place_req.beats != '0) && (resp_place_req.beats <= PKT_BEATS_W'(MTU_BEATS)));

  a_requests_bounded :
  assert property ((req_wr_q - report_ptr_q) <= (SLOT_W + 1)'(SLOTS));

  // Address channel
  a_aw_held :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ));

  a_aw_shape :
  assert property (m_axi_awvalid |->
      (m_axi_awsize == 3'(AXI_SIZE_BEAT)) && (m_axi_awburst == 2'b01)
      && (m_axi_awlen < AXI_LEN_W'(MTU_BEATS))
      && (m_axi_awaddr[BEAT_SHIFT-1:0] == '0));

  a_aw_in_page :
  assert property (m_axi_awvalid |->
      int'(m_axi_awaddr[PAGE_SHIFT-1:0]) + (int'(m_axi_awlen) + 1) * BEAT_BYTES <= PAGE_BYTES);

  a_aw_expected :
  assert property (aw_handshake |->
      (aw_ptr_q != req_wr_q) && (m_axi_awaddr == aw_expected_addr)
      && (int'(m_axi_awlen) + 1 == aw_expected_beats));

  a_outstanding_bounded :
  assert property (aw_outstanding_q <= PLACE_BURSTS_MAX);

  // Beat reads and write data
  a_read_expected :
  assert property (place_rx_rd_valid |->
      (read_ptr_q != req_wr_q) && (place_rx_rd.entry == read_request.entry)
      && (place_rx_rd.beat == BEAT_IDX_W'(read_beat_q)));

  a_w_held :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ));

  a_w_strobes :
  assert property (m_axi_wvalid |-> (&m_axi_wstrb));

  a_w_read_first :
  assert property (m_axi_wvalid |-> data_rd_q != data_wr_q);

  a_w_data :
  assert property (w_handshake |-> m_axi_wdata == data_q[data_rd_q[DATA_SLOT_W-1:0]]);

  a_w_last :
  assert property (m_axi_wvalid |-> (w_ptr_q != req_wr_q) && (m_axi_wlast == w_expected_last));

  // Entry frees, once per request and in request order
  a_free_expected :
  assert property (place_rx_free_valid == (w_handshake
      && (int'(w_beat_q) + 1 == int'(w_request.beats))));

  a_free_entry :
  assert property (place_rx_free_valid |-> place_rx_free_entry == w_request.entry);

  // Write responses and reports
  a_b_expected :
  assert property (m_axi_bvalid |-> aw_outstanding_q != 0);

  a_report_after_responses :
  assert property (place_resp_placed_valid |->
      (report_ptr_q != b_ptr_q) && (report_ptr_q != w_ptr_q));

  a_report_fields :
  assert property (place_resp_placed_valid |->
      (place_resp_placed.qp == report_request.qp) && (place_resp_placed.psn == report_request.psn)
      && (place_resp_placed.write_error == report_request.error));

  a_report_held :
  assert property (place_resp_placed_valid && !resp_place_placed_ready |=>
      place_resp_placed_valid && $stable(
      place_resp_placed
  ));

  a_bready_after_reset :
  assert property (settled_q |-> m_axi_bready);

  // Cases the tests should reach
  c_two_bursts :
  cover property (aw_handshake && aw_second_q);

  c_outstanding_full :
  cover property (aw_outstanding_q == PLACE_BURSTS_MAX);

  c_write_error :
  cover property (place_resp_placed_valid && place_resp_placed.write_error);

  c_report_held_b_taken :
  cover property (place_resp_placed_valid && !resp_place_placed_ready && b_handshake);

endmodule

bind ina_rdma_place ina_rdma_place_chk u_place_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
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
