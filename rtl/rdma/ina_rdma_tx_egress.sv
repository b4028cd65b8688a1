// Transmit egress
//
// At each packet boundary we start either the next ACK or the next data packet
// whose payload is complete in the buffer, taking turns when both wait. An
// issue stage picks one beat a cycle (ACK, data header or buffer read), and
// the beat is built in the next cycle, once the responder's ACK state or the
// buffer word is there. Beats then wait in a short output queue whose head
// drives the port, and issue stops when the queue could not take them.
module ina_rdma_tx_egress
  import ina_rdma_pkg::*;
#(
    parameter int unsigned OUT_DEPTH = 3
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    // Packets whose payload is in the buffer
    input  logic                                   fetch_egress_head_valid,
    // The local address is used by the fetch only
    /* verilator lint_off UNUSEDSIGNAL */
    input  ina_rdma_tx_pkt_t                       fetch_egress_head,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                   fetch_egress_head_error,
    output logic                                   egress_fetch_head_pop,
    // Buffer reads
    output logic                                   egress_fetch_rd_valid,
    output logic                [TXBUF_ADDR_W-1:0] egress_fetch_rd_addr,
    input  logic                [      BEAT_W-1:0] fetch_egress_rd_data,
    // Room given back
    output logic                                   egress_sched_free_valid,
    output logic                [ PKT_BEATS_W-1:0] egress_sched_free_beats,
    // ACKs owed by the responder
    input  logic                [     NUM_QPS-1:0] resp_tx_ack_owed,
    output logic                [        QP_W-1:0] tx_resp_ack_qp,
    input  ina_rdma_ack_state_t                    resp_tx_ack_state,
    output logic                                   tx_resp_ack_sent_valid,
    output logic                [        QP_W-1:0] tx_resp_ack_sent_qp,
    // Network transmit
    output logic                                   m_axis_tx_tvalid,
    input  logic                                   m_axis_tx_tready,
    output logic                [      BEAT_W-1:0] m_axis_tx_tdata,
    output logic                                   m_axis_tx_tlast,
    // Packets gone and counter events
    output logic                                   tx_req_pkt_done_valid,
    output logic                [        QP_W-1:0] tx_req_pkt_done_qp,
    output ina_rdma_events_t                       tx_ctrl_events
);

  typedef enum logic [1:0] {
    BEAT_ACK     = 2'd0,
    BEAT_HEADER  = 2'd1,
    BEAT_PAYLOAD = 2'd2,
    BEAT_SKIP    = 2'd3
  } beat_kind_e;

  typedef struct packed {
    beat_kind_e      kind;
    logic            last;
    logic [QP_W-1:0] qp;
  } beat_info_t;

  typedef struct packed {
    logic [BEAT_W-1:0] data;
    beat_info_t        info;
    logic              nak;
  } out_beat_t;

  localparam int unsigned OUT_BEAT_W = $bits(out_beat_t);

  // Issue stage
  logic                                  issue_room;
  logic                                  issue_valid;
  beat_info_t                            issue_info;
  logic                                  packet_q;
  logic               [  BEAT_IDX_W-1:0] packet_beat_q;
  logic               [  BEAT_IDX_W-1:0] packet_last_q;
  logic               [        QP_W-1:0] packet_qp_q;
  logic               [ PKT_BEATS_W-1:0] packet_beats_q;
  logic                                  packet_last_beat;
  logic               [TXBUF_ADDR_W-1:0] ring_rd_ptr_q;
  logic                                  last_ack_q;
  logic                                  ack_wait;
  logic                                  take_ack;
  logic                                  take_data;
  logic                                  take_skip;
  logic                                  take_header;
  logic                                  free_valid_q;
  logic               [ PKT_BEATS_W-1:0] free_beats_q;

  // ACK pick
  logic               [     NUM_QPS-1:0] owed_after;
  logic               [        QP_W-1:0] owed_after_qp;
  logic               [        QP_W-1:0] owed_first_qp;
  logic                                  ack_pick_valid_q;
  logic               [        QP_W-1:0] ack_pick_qp_q;
  logic               [        QP_W-1:0] ack_last_qp_q;

  // Build stage
  logic                                  build_valid_q;
  beat_info_t                            build_info_q;
  ina_rdma_data_hdr_t                    build_header_q;
  ina_rdma_data_hdr_t                    issue_header;
  ina_rdma_ack_hdr_t                     ack_header;
  logic                                  ack_nak;
  out_beat_t                             build_beat;

  // Output queue, entry 0 drives the port and is the only one read
  logic               [   OUT_DEPTH-1:0] out_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  out_beat_t          [   OUT_DEPTH-1:0] out_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  out_skip;
  logic                                  out_handshake;
  logic                                  out_pop;
  logic                                  pkt_done_valid_q;
  logic               [        QP_W-1:0] pkt_done_qp_q;
  ina_rdma_events_t                      events_q;
  ina_rdma_events_t                      events_d;

  // ACKs owed, round robin after the last one sent
  always_comb begin
    for (int unsigned qp = 0; qp < NUM_QPS; qp++) begin
      owed_after[qp] = resp_tx_ack_owed[qp] && (QP_W'(qp) > ack_last_qp_q);
    end
  end

  always_comb begin
    owed_after_qp = '0;
    for (int qp = NUM_QPS - 1; qp >= 0; qp--) begin
      if (owed_after[qp]) begin
        owed_after_qp = QP_W'(qp);
      end
    end
  end

  always_comb begin
    owed_first_qp = '0;
    for (int qp = NUM_QPS - 1; qp >= 0; qp--) begin
      if (resp_tx_ack_owed[qp]) begin
        owed_first_qp = QP_W'(qp);
      end
    end
  end

  // The pick is registered, so it lags the owed flags by a cycle. It is
  // dropped for the cycle after an ACK goes, because that cycle's flags still
  // show the flag that the ACK cleared.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_pick_valid_q <= 1'b0;
      ack_pick_qp_q    <= '0;
    end else begin
      ack_pick_valid_q <= (|resp_tx_ack_owed) && !take_ack;
      ack_pick_qp_q    <= (|owed_after) ? owed_after_qp : owed_first_qp;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_last_qp_q <= QP_W'(NUM_QPS - 1);
    end else if (take_ack) begin
      ack_last_qp_q <= ack_pick_qp_q;
    end
  end

  // Room in the output queue for the beat in the build stage and one more
  assign issue_room = build_valid_q ? !out_valid[1] : !out_valid[OUT_DEPTH-1];

  // Packet boundary choice, taking turns when both wait
  assign ack_wait = ack_pick_valid_q;
  assign take_ack = issue_room && !packet_q && ack_wait
                    && (!fetch_egress_head_valid || !last_ack_q);
  assign take_data = issue_room && !packet_q && fetch_egress_head_valid && !take_ack;
  assign take_skip = take_data && fetch_egress_head_error;
  assign take_header = take_data && !fetch_egress_head_error;
  assign packet_last_beat = (packet_beat_q == packet_last_q);

  always_comb begin
    issue_valid     = 1'b0;
    issue_info.kind = BEAT_PAYLOAD;
    issue_info.last = 1'b0;
    issue_info.qp   = packet_qp_q;
    if (issue_room && packet_q) begin
      issue_valid     = 1'b1;
      issue_info.last = packet_last_beat;
    end else if (take_ack) begin
      issue_valid     = 1'b1;
      issue_info.kind = BEAT_ACK;
      issue_info.last = 1'b1;
      issue_info.qp   = ack_pick_qp_q;
    end else if (take_data) begin
      issue_valid     = 1'b1;
      issue_info.kind = take_skip ? BEAT_SKIP : BEAT_HEADER;
      issue_info.qp   = fetch_egress_head.qp;
    end
  end

  assign egress_fetch_head_pop  = take_data;
  assign egress_fetch_rd_valid  = issue_room && packet_q;
  assign egress_fetch_rd_addr   = ring_rd_ptr_q;
  assign tx_resp_ack_qp         = ack_pick_qp_q;
  assign tx_resp_ack_sent_valid = take_ack;
  assign tx_resp_ack_sent_qp    = ack_pick_qp_q;

  // Packet in progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_q       <= 1'b0;
      packet_beat_q  <= '0;
      packet_last_q  <= '0;
      packet_qp_q    <= '0;
      packet_beats_q <= '0;
    end else if (take_header) begin
      packet_q       <= 1'b1;
      packet_beat_q  <= '0;
      packet_last_q  <= BEAT_IDX_W'(fetch_egress_head.beats - 1'b1);
      packet_qp_q    <= fetch_egress_head.qp;
      packet_beats_q <= fetch_egress_head.beats;
    end else if (egress_fetch_rd_valid) begin
      packet_q      <= !packet_last_beat;
      packet_beat_q <= packet_beat_q + 1'b1;
    end
  end

  // A skipped packet's beats were written all the same, so the ring pointer
  // moves over them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_rd_ptr_q <= '0;
    end else if (egress_fetch_rd_valid) begin
      ring_rd_ptr_q <= ring_rd_ptr_q + 1'b1;
    end else if (take_skip) begin
      ring_rd_ptr_q <= ring_rd_ptr_q + TXBUF_ADDR_W'(fetch_egress_head.beats);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_ack_q <= 1'b0;
    end else if (take_ack || take_header) begin
      last_ack_q <= take_ack;
    end
  end

  // Room back once the last payload word is read or the packet is skipped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q <= 1'b0;
      free_beats_q <= '0;
    end else begin
      free_valid_q <= (egress_fetch_rd_valid && packet_last_beat) || take_skip;
      if (take_skip) begin
        free_beats_q <= fetch_egress_head.beats;
      end else if (egress_fetch_rd_valid && packet_last_beat) begin
        free_beats_q <= packet_beats_q;
      end
    end
  end

  assign egress_sched_free_valid = free_valid_q;
  assign egress_sched_free_beats = free_beats_q;

  // Data header beat
  always_comb begin
    issue_header             = '0;
    issue_header.opcode      = fetch_egress_head.opcode;
    issue_header.ack_req     = fetch_egress_head.ack_req;
    issue_header.dest_qpn    = fetch_egress_head.remote_qpn;
    issue_header.psn         = fetch_egress_head.psn;
    issue_header.msn         = fetch_egress_head.msn;
    issue_header.remote_addr = fetch_egress_head.remote_addr;
    issue_header.offset      = fetch_egress_head.offset;
    issue_header.pay_length  = fetch_egress_head.pay_length;
    issue_header.msg_length  = fetch_egress_head.msg_length;
    issue_header.immediate   = fetch_egress_head.immediate;
  end

  // Build stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_valid_q <= 1'b0;
      build_info_q  <= '0;
    end else begin
      build_valid_q <= issue_valid;
      if (issue_valid) begin
        build_info_q <= issue_info;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_header) begin
      build_header_q <= issue_header;
    end
  end

  // ACK beat from the state that the responder shows a cycle after the pick
  assign ack_nak = (resp_tx_ack_state.syndrome == SYN_NAK_ACCESS)
                   || (resp_tx_ack_state.syndrome == SYN_NAK_INVALID);

  always_comb begin
    ack_header          = '0;
    ack_header.opcode   = OP_ACK;
    ack_header.syndrome = resp_tx_ack_state.syndrome;
    ack_header.dest_qpn = resp_tx_ack_state.remote_qpn;
    ack_header.cum_psn  = resp_tx_ack_state.cum_psn;
    ack_header.msn      = resp_tx_ack_state.msn;
    ack_header.nak_psn  = ack_nak ? resp_tx_ack_state.nak_psn : '0;
    ack_header.sack     = resp_tx_ack_state.sack;
  end

  always_comb begin
    build_beat.info = build_info_q;
    build_beat.nak  = (build_info_q.kind == BEAT_ACK) && ack_nak;
    case (build_info_q.kind)
      BEAT_ACK:     build_beat.data = ack_header;
      BEAT_HEADER:  build_beat.data = build_header_q;
      BEAT_PAYLOAD: build_beat.data = fetch_egress_rd_data;
      default:      build_beat.data = '0;
    endcase
  end

  // Output queue
  assign out_skip      = out_valid[0] && (out_beat[0].info.kind == BEAT_SKIP);
  assign out_handshake = m_axis_tx_tvalid && m_axis_tx_tready;
  assign out_pop       = out_handshake || out_skip;

  ina_shift_queue #(
      .DEPTH     (OUT_DEPTH),
      .WIDTH     (OUT_BEAT_W),
      .DATA_RESET(1'b1)
  ) u_out_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (build_valid_q),
      .push_data  (build_beat),
      .pop        (out_pop),
      .entry_valid(out_valid),
      .entry_data (out_beat)
  );

  assign m_axis_tx_tvalid = out_valid[0] && !out_skip;
  assign m_axis_tx_tdata  = out_beat[0].data;
  assign m_axis_tx_tlast  = out_beat[0].info.last;

  // Packets gone and counter events
  always_comb begin
    events_d = '0;
    if (out_handshake && m_axis_tx_tlast) begin
      events_d[CNT_DATA_SENT] = (out_beat[0].info.kind == BEAT_PAYLOAD);
      events_d[CNT_ACK_SENT]  = (out_beat[0].info.kind == BEAT_ACK) && !out_beat[0].nak;
      events_d[CNT_NAK_SENT]  = (out_beat[0].info.kind == BEAT_ACK) && out_beat[0].nak;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_done_valid_q <= 1'b0;
      pkt_done_qp_q    <= '0;
      events_q         <= '0;
    end else begin
      pkt_done_valid_q <= out_skip || (out_handshake && (out_beat[0].info.kind == BEAT_PAYLOAD)
                                       && m_axis_tx_tlast);
      if (out_pop) begin
        pkt_done_qp_q <= out_beat[0].info.qp;
      end
      events_q <= events_d;
    end
  end

  assign tx_req_pkt_done_valid = pkt_done_valid_q;
  assign tx_req_pkt_done_qp    = pkt_done_qp_q;
  assign tx_ctrl_events        = events_q;

endmodule
