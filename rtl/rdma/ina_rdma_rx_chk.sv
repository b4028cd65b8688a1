// Bound checker of the receive unit
// We check every frame again from the stream and keep the ACKs and packets
// that it must hand on, in order, and the owner of every buffer entry: the
// frame being received, the packet queue, or the responder and placement.
module ina_rdma_rx_chk
  import ina_rdma_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         s_axis_rx_tvalid,
    input logic                                         s_axis_rx_tready,
    input logic             [               BEAT_W-1:0] s_axis_rx_tdata,
    input logic                                         s_axis_rx_tlast,
    input logic                                         s_axis_rx_tuser,
    input logic                                         rx_req_ack_valid,
    input ina_rdma_ack_t                                rx_req_ack,
    input logic                                         req_rx_ack_ready,
    input logic                                         rx_resp_pkt_valid,
    input ina_rdma_rx_pkt_t                             rx_resp_pkt,
    input logic                                         resp_rx_pkt_ready,
    input logic                                         resp_rx_free_valid,
    input logic             [           RX_ENTRY_W-1:0] resp_rx_free_entry,
    input logic                                         place_rx_rd_valid,
    input ina_rdma_rx_rd_t                              place_rx_rd,
    input logic                                         place_rx_free_valid,
    input logic             [           RX_ENTRY_W-1:0] place_rx_free_entry,
    input ina_rdma_events_t                             rx_ctrl_events,
    input logic                                         payload_write,
    input logic             [RX_ENTRY_W+BEAT_IDX_W-1:0] payload_wr_addr
);

  localparam int unsigned SLOTS = 8;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam logic [PKT_BEATS_W-1:0] BEATS_MAX = '1;

  default clocking cb @(posedge clk);
  endclocking

  // The checks sample the asynchronous reset to stay quiet while it is asserted
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // Reserved header fields are not looked at
  /* verilator lint_off UNUSEDSIGNAL */
  ina_rdma_data_hdr_t                   frame_header;
  ina_rdma_data_hdr_t                   header_q;
  ina_rdma_ack_hdr_t                    ack_header;
  /* verilator lint_on UNUSEDSIGNAL */

  // Frame tracking
  logic                                 handshake;
  logic                                 frame_end;
  logic                                 in_frame;
  logic                                 frame_is_ack;
  logic                                 frame_is_data;
  logic                                 frame_malformed;
  logic                                 frame_unknown;
  logic                                 frame_ack_good;
  logic                                 frame_data_good;
  logic               [PKT_BEATS_W-1:0] beats_q;
  logic                                 settled_q;
  ina_rdma_events_t                     events_expected_q;
  logic                                 frame_entry_valid_q;
  logic               [ RX_ENTRY_W-1:0] frame_entry_q;
  logic               [ RX_ENTRY_W-1:0] write_entry;

  // Expected hand-overs, in order
  ina_rdma_ack_t                        ack_expected_q      [SLOTS];
  logic               [       SLOT_W:0] ack_wr_q;
  logic               [       SLOT_W:0] ack_rd_q;
  logic               [       SLOT_W:0] ack_count;
  ina_rdma_rx_pkt_t                     pkt_expected_q      [SLOTS];
  logic               [       SLOT_W:0] pkt_wr_q;
  logic               [       SLOT_W:0] pkt_rd_q;
  logic               [       SLOT_W:0] pkt_count;
  ina_rdma_ack_t                        ack_expected;
  ina_rdma_rx_pkt_t                     pkt_expected;

  // Entry owners
  logic               [ RX_ENTRIES-1:0] queued_q;
  logic               [ RX_ENTRIES-1:0] handed_q;
  int unsigned                          entries_used;

  assign handshake = s_axis_rx_tvalid && s_axis_rx_tready;
  assign frame_end = handshake && s_axis_rx_tlast;
  assign in_frame = (beats_q != '0);
  assign frame_header = in_frame ? header_q : ina_rdma_data_hdr_t'(s_axis_rx_tdata);
  assign ack_header = ina_rdma_ack_hdr_t'(s_axis_rx_tdata);

  // Reference frame check
  always_comb begin
    frame_is_ack = (frame_header.opcode == OP_ACK)
        && (frame_header[7:4] <= 4'(SYN_NAK_INVALID));
    frame_is_data = (frame_header.opcode inside {OP_WRITE_FIRST, OP_WRITE_MIDDLE, OP_WRITE_LAST,
        OP_WRITE_LAST_IMM, OP_WRITE_ONLY, OP_WRITE_ONLY_IMM});
    frame_malformed = !(frame_is_ack || frame_is_data) || (frame_is_ack && in_frame)
        || (frame_is_data && ((frame_header.pay_length == '0)
        || (frame_header.pay_length > PAY_LEN_W'(MTU_BYTES))
        || (frame_header.pay_length % PAY_LEN_W'(BEAT_BYTES) != '0)
        || (int'(beats_q) + 1 != 1 + int'(frame_header.pay_length) / BEAT_BYTES)));
    frame_unknown = (frame_header.dest_qpn >= QPN_W'(NUM_QPS));
    frame_ack_good = frame_end && !s_axis_rx_tuser && !frame_malformed && !frame_unknown
        && frame_is_ack;
    frame_data_good = frame_end && !s_axis_rx_tuser && !frame_malformed && !frame_unknown
        && frame_is_data;
  end

  assign write_entry = payload_wr_addr[RX_ENTRY_W+BEAT_IDX_W-1:BEAT_IDX_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_q             <= '0;
      header_q            <= '0;
      settled_q           <= 1'b0;
      events_expected_q   <= '0;
      frame_entry_valid_q <= 1'b0;
      frame_entry_q       <= '0;
    end else begin
      settled_q <= 1'b1;
      if (frame_end) begin
        beats_q <= '0;
      end else if (handshake && (beats_q != BEATS_MAX)) begin
        beats_q <= beats_q + PKT_BEATS_W'(1);
      end
      if (handshake && !in_frame) begin
        header_q <= ina_rdma_data_hdr_t'(s_axis_rx_tdata);
      end
      events_expected_q <= '0;
      if (frame_end) begin
        if (s_axis_rx_tuser) begin
          events_expected_q[CNT_DROP_BAD] <= 1'b1;
        end else if (frame_malformed) begin
          events_expected_q[CNT_DROP_MALFORMED] <= 1'b1;
        end else if (frame_unknown) begin
          events_expected_q[CNT_DROP_UNKNOWN_QP] <= 1'b1;
        end
      end
      if (frame_end) begin
        frame_entry_valid_q <= 1'b0;
      end else if (payload_write && (beats_q == PKT_BEATS_W'(1))) begin
        frame_entry_valid_q <= 1'b1;
        frame_entry_q       <= write_entry;
      end
    end
  end

  // Expected ACKs and packets
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_wr_q <= '0;
      ack_rd_q <= '0;
      pkt_wr_q <= '0;
      pkt_rd_q <= '0;
      queued_q <= '0;
      handed_q <= '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        ack_expected_q[slot] <= '0;
        pkt_expected_q[slot] <= '0;
      end
    end else begin
      if (frame_ack_good) begin
        ack_expected_q[ack_wr_q[SLOT_W-1:0]].sack     <= ack_header.sack;
        ack_expected_q[ack_wr_q[SLOT_W-1:0]].nak_psn  <= ack_header.nak_psn;
        ack_expected_q[ack_wr_q[SLOT_W-1:0]].msn      <= ack_header.msn;
        ack_expected_q[ack_wr_q[SLOT_W-1:0]].cum_psn  <= ack_header.cum_psn;
        ack_expected_q[ack_wr_q[SLOT_W-1:0]].syndrome <= ack_header.syndrome;
        ack_expected_q[ack_wr_q[SLOT_W-1:0]].qp       <= ack_header.dest_qpn[QP_W-1:0];
        ack_wr_q                                      <= ack_wr_q + 1'b1;
      end
      if (rx_req_ack_valid && req_rx_ack_ready) begin
        ack_rd_q <= ack_rd_q + 1'b1;
      end
      if (frame_data_good) begin
        pkt_expected_q[pkt_wr_q[SLOT_W-1:0]].immediate   <= header_q.immediate;
        pkt_expected_q[pkt_wr_q[SLOT_W-1:0]].msg_length  <= header_q.msg_length;
        pkt_expected_q[pkt_wr_q[SLOT_W-1:0]].pay_length  <= header_q.pay_length;
        pkt_expected_q[pkt_wr_q[SLOT_W-1:0]].offset      <= header_q.offset;
        pkt_expected_q[pkt_wr_q[SLOT_W-1:0]].remote_addr <= header_q.remote_addr;
        pkt_expected_q[pkt_wr_q[SLOT_W-1:0]].msn         <= header_q.msn;
        pkt_expected_q[pkt_wr_q[SLOT_W-1:0]].psn         <= header_q.psn;
        pkt_expected_q[pkt_wr_q[SLOT_W-1:0]].ack_req     <= header_q.ack_req;
        pkt_expected_q[pkt_wr_q[SLOT_W-1:0]].opcode      <= header_q.opcode;
        pkt_expected_q[pkt_wr_q[SLOT_W-1:0]].qp          <= header_q.dest_qpn[QP_W-1:0];
        pkt_expected_q[pkt_wr_q[SLOT_W-1:0]].entry       <= write_entry;
        pkt_wr_q                                         <= pkt_wr_q + 1'b1;
        queued_q[write_entry]                            <= 1'b1;
      end
      if (rx_resp_pkt_valid && resp_rx_pkt_ready) begin
        pkt_rd_q                    <= pkt_rd_q + 1'b1;
        queued_q[rx_resp_pkt.entry] <= 1'b0;
        handed_q[rx_resp_pkt.entry] <= 1'b1;
      end
      if (resp_rx_free_valid) begin
        handed_q[resp_rx_free_entry] <= 1'b0;
      end
      if (place_rx_free_valid) begin
        handed_q[place_rx_free_entry] <= 1'b0;
      end
    end
  end

  assign ack_count    = ack_wr_q - ack_rd_q;
  assign pkt_count    = pkt_wr_q - pkt_rd_q;
  assign ack_expected = ack_expected_q[ack_rd_q[SLOT_W-1:0]];
  assign pkt_expected = pkt_expected_q[pkt_rd_q[SLOT_W-1:0]];

  always_comb begin
    entries_used = int'(frame_entry_valid_q);
    for (int entry = 0; entry < RX_ENTRIES; entry++) begin
      entries_used += int'(queued_q[entry] || handed_q[entry]);
    end
  end

  // Slave side of the stream
  // This check samples the reset on purpose, because it covers the reset itself.
  // It skips the first edge of the run, because a reset that is low from time
  // zero gives the flops no falling edge before it.
  /* verilator lint_off SYNCASYNCNET */
  a_tready_low_in_reset :
  assert property (disable iff (1'b0) 1'b1 ##1 !rst_n |-> !s_axis_rx_tready);
  /* verilator lint_on SYNCASYNCNET */

  a_tvalid_known :
  assert property (!$isunknown(s_axis_rx_tvalid) && !$isunknown(s_axis_rx_tready));

  a_tvalid_held :
  assert property (s_axis_rx_tvalid && !s_axis_rx_tready |=> s_axis_rx_tvalid);

  a_beat_stable :
  assert property (s_axis_rx_tvalid && !s_axis_rx_tready |=> $stable(
      s_axis_rx_tdata
  ) && $stable(
      s_axis_rx_tlast
  ) && $stable(
      s_axis_rx_tuser
  ));

  // Ready is low only for a full buffer or a full ACK queue
  a_tready_rule :
  assert property (settled_q && !s_axis_rx_tready |->
      (entries_used == RX_ENTRIES) || (ack_count == (SLOT_W + 1)'(ACK_QUEUE_DEPTH)));

  a_tready_with_entry :
  assert property (frame_entry_valid_q |-> s_axis_rx_tready);

  // Drops and counter events
  a_events :
  assert property (rx_ctrl_events == events_expected_q);

  // ACKs and packets in arrival order
  a_ack_count :
  assert property (ack_count <= (SLOT_W + 1)'(ACK_QUEUE_DEPTH));

  a_ack_valid :
  assert property (rx_req_ack_valid == (ack_count != '0));

  a_ack_fields :
  assert property (rx_req_ack_valid |-> rx_req_ack == ack_expected);

  a_pkt_valid :
  assert property (rx_resp_pkt_valid == (pkt_count != '0));

  a_pkt_fields :
  assert property (rx_resp_pkt_valid |-> rx_resp_pkt == pkt_expected);

  a_ack_held :
  assert property (rx_req_ack_valid && !req_rx_ack_ready |=> rx_req_ack_valid && $stable(
      rx_req_ack
  ));

  a_pkt_held :
  assert property (rx_resp_pkt_valid && !resp_rx_pkt_ready |=> rx_resp_pkt_valid && $stable(
      rx_resp_pkt
  ));

  // Entries
  a_write_owned_entry :
  assert property (payload_write |->
      !queued_q[write_entry] && !handed_q[write_entry]
      && (!frame_entry_valid_q || (write_entry == frame_entry_q)));

  a_write_address :
  assert property (payload_write |->
      payload_wr_addr[BEAT_IDX_W-1:0] == BEAT_IDX_W'(beats_q - PKT_BEATS_W'(1)));

  a_read_handed_entry :
  assert property (place_rx_rd_valid |-> handed_q[place_rx_rd.entry]);

  a_read_write_apart :
  assert property (place_rx_rd_valid && payload_write |->
      {place_rx_rd.entry, place_rx_rd.beat} != payload_wr_addr);

  a_resp_free_once :
  assert property (resp_rx_free_valid |-> handed_q[resp_rx_free_entry]);

  a_place_free_once :
  assert property (place_rx_free_valid |-> handed_q[place_rx_free_entry]);

  a_frees_apart :
  assert property (resp_rx_free_valid && place_rx_free_valid |->
      resp_rx_free_entry != place_rx_free_entry);

  a_entries_bounded :
  assert property (entries_used <= RX_ENTRIES);

  // Cases the tests should reach
  c_buffer_full :
  cover property (!s_axis_rx_tready && (entries_used == RX_ENTRIES));

  c_ack_queue_full :
  cover property (!s_axis_rx_tready && (ack_count == (SLOT_W + 1)'(ACK_QUEUE_DEPTH)));

  c_two_frees :
  cover property (resp_rx_free_valid && place_rx_free_valid);

  c_read_and_write :
  cover property (place_rx_rd_valid && payload_write);

  c_back_to_back_frames :
  cover property (frame_end ##1 handshake && s_axis_rx_tready);

endmodule

bind ina_rdma_rx ina_rdma_rx_chk u_rx_chk (
    .clk                (clk),
    .rst_n              (rst_n),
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
    .place_rx_free_valid(place_rx_free_valid),
    .place_rx_free_entry(place_rx_free_entry),
    .rx_ctrl_events     (rx_ctrl_events),
    .payload_write      (payload_write),
    .payload_wr_addr    (payload_wr_addr)
);
