// Network receive unit of the host transport.
// A frame's header beat is parsed into flops and its payload beats are written
// to one of four whole-packet entries of the payload RAM. The entry is taken at
// the first payload beat, so an ACK, which is a header beat alone, never waits
// for one. At tlast a good ACK goes to the ACK queue, a good data packet queues
// for the responder and keeps its entry until the responder or placement frees
// it, and any other frame frees its entry at once.
module ina_rdma_rx
  import ina_rdma_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              s_axis_rx_tvalid,
    output logic                              s_axis_rx_tready,
    input  logic             [    BEAT_W-1:0] s_axis_rx_tdata,
    input  logic                              s_axis_rx_tlast,
    input  logic                              s_axis_rx_tuser,
    output logic                              rx_req_ack_valid,
    output ina_rdma_ack_t                     rx_req_ack,
    input  logic                              req_rx_ack_ready,
    output logic                              rx_resp_pkt_valid,
    output ina_rdma_rx_pkt_t                  rx_resp_pkt,
    input  logic                              resp_rx_pkt_ready,
    input  logic                              resp_rx_free_valid,
    input  logic             [RX_ENTRY_W-1:0] resp_rx_free_entry,
    input  logic                              place_rx_rd_valid,
    input  ina_rdma_rx_rd_t                   place_rx_rd,
    output logic             [    BEAT_W-1:0] rx_place_rd_data,
    input  logic                              place_rx_free_valid,
    input  logic             [RX_ENTRY_W-1:0] place_rx_free_entry,
    output ina_rdma_events_t                  rx_ctrl_events
);

  localparam int unsigned RAM_DEPTH = RX_ENTRIES * MTU_BEATS;
  localparam int unsigned RAM_ADDR_W = RX_ENTRY_W + BEAT_IDX_W;
  localparam int unsigned QPN_HIGH_W = QPN_W - QP_W;
  localparam logic [PKT_BEATS_W-1:0] BEAT_SATURATED = '1;
  localparam logic [PKT_BEATS_W-1:0] BEAT_FIRST_PAYLOAD = PKT_BEATS_W'(1);
  localparam logic [PKT_BEATS_W-1:0] BEAT_LAST_PAYLOAD = PKT_BEATS_W'(MTU_BEATS);
  localparam logic [PAY_LEN_W-1:0] PAY_LENGTH_MAX = PAY_LEN_W'(MTU_BYTES);

  typedef enum logic [1:0] {
    ENTRY_FREE = 2'd0,
    ENTRY_FILL = 2'd1,
    ENTRY_HELD = 2'd2
  } entry_state_e;

  // Header checks that are settled at the header beat
  typedef struct packed {
    logic                   is_ack;
    logic                   is_data;
    logic                   pay_length_ok;
    logic                   qp_known;
    logic [PKT_BEATS_W-1:0] last_beat;
  } frame_info_t;

  typedef struct packed {
    logic unknown_qp;
    logic malformed;
    logic bad;
  } drop_events_t;

  localparam int unsigned ACK_W = $bits(ina_rdma_ack_t);
  localparam int unsigned PKT_W = $bits(ina_rdma_rx_pkt_t);

  // Beat views, reserved fields are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  ina_rdma_data_hdr_t                                  beat_data_header;
  ina_rdma_ack_hdr_t                                   beat_ack_header;
  /* verilator lint_on UNUSEDSIGNAL */
  frame_info_t                                         beat_info;
  ina_rdma_rx_pkt_t                                    beat_pkt_header;
  ina_rdma_ack_t                                       beat_ack;

  // Frame state
  logic                                                rx_handshake;
  logic                                                rx_idle;
  logic                                                rx_header_beat;
  logic                                                rx_end;
  logic                                                rx_claim;
  logic               [    PKT_BEATS_W-1:0]            rx_beat_q;
  logic               [    PKT_BEATS_W-1:0]            rx_beat_d;
  logic               [    PKT_BEATS_W-1:0]            rx_next_beat;
  frame_info_t                                         rx_info_q;
  ina_rdma_rx_pkt_t                                    rx_header_q;
  logic               [     RX_ENTRY_W-1:0]            rx_entry_q;
  logic               [     RX_ENTRY_W-1:0]            rx_fill_entry;
  logic                                                rx_ready_q;
  logic                                                rx_ready_d;

  // Frame check
  frame_info_t                                         check_info;
  logic                                                check_malformed;
  logic                                                check_good;
  drop_events_t                                        drop_events_d;
  drop_events_t                                        drop_events_q;

  // Payload RAM
  logic                                                payload_write;
  logic               [     RAM_ADDR_W-1:0]            payload_wr_addr;

  // Buffer entries
  entry_state_e                                        entry_state_q    [RX_ENTRIES];
  entry_state_e                                        entry_state_d    [RX_ENTRIES];
  logic               [     RX_ENTRY_W-1:0]            alloc_entry;
  logic                                                any_free_d;

  // ACK and packet queues, only the heads are read
  logic                                                ack_push;
  logic                                                ack_pop;
  logic                                                ack_full_d;
  logic               [ACK_QUEUE_DEPTH-1:0]            ack_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic               [ACK_QUEUE_DEPTH-1:0][ACK_W-1:0] ack_data_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                pkt_push;
  logic                                                pkt_pop;
  ina_rdma_rx_pkt_t                                    pkt_push_data;
  /* verilator lint_off UNUSEDSIGNAL */
  logic               [     RX_ENTRIES-1:0]            pkt_valid_q;
  logic               [     RX_ENTRIES-1:0][PKT_W-1:0] pkt_data_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Header beat parse
  assign beat_data_header = ina_rdma_data_hdr_t'(s_axis_rx_tdata);
  assign beat_ack_header  = ina_rdma_ack_hdr_t'(s_axis_rx_tdata);

  always_comb begin
    beat_info.is_ack  = (beat_ack_header.opcode == OP_ACK)
        && (beat_ack_header.syndrome <= SYN_NAK_INVALID);
    beat_info.is_data = 1'b0;
    case (beat_data_header.opcode)
      OP_WRITE_FIRST, OP_WRITE_MIDDLE, OP_WRITE_LAST, OP_WRITE_LAST_IMM, OP_WRITE_ONLY,
          OP_WRITE_ONLY_IMM: begin
        beat_info.is_data = 1'b1;
      end
      default: begin
        beat_info.is_data = 1'b0;
      end
    endcase
    beat_info.pay_length_ok = (beat_data_header.pay_length != '0)
        && (beat_data_header.pay_length[BEAT_SHIFT-1:0] == '0)
        && (beat_data_header.pay_length <= PAY_LENGTH_MAX);
    beat_info.qp_known = (beat_data_header.dest_qpn[QPN_W-1:QP_W] == QPN_HIGH_W'(0));
    beat_info.last_beat = PKT_BEATS_W'(beat_data_header.pay_length[PAY_LEN_W-1:BEAT_SHIFT]);
  end

  always_comb begin
    beat_pkt_header.immediate   = beat_data_header.immediate;
    beat_pkt_header.msg_length  = beat_data_header.msg_length;
    beat_pkt_header.pay_length  = beat_data_header.pay_length;
    beat_pkt_header.offset      = beat_data_header.offset;
    beat_pkt_header.remote_addr = beat_data_header.remote_addr;
    beat_pkt_header.msn         = beat_data_header.msn;
    beat_pkt_header.psn         = beat_data_header.psn;
    beat_pkt_header.ack_req     = beat_data_header.ack_req;
    beat_pkt_header.opcode      = beat_data_header.opcode;
    beat_pkt_header.qp          = beat_data_header.dest_qpn[QP_W-1:0];
    beat_pkt_header.entry       = '0;
  end

  always_comb begin
    beat_ack.sack     = beat_ack_header.sack;
    beat_ack.nak_psn  = beat_ack_header.nak_psn;
    beat_ack.msn      = beat_ack_header.msn;
    beat_ack.cum_psn  = beat_ack_header.cum_psn;
    beat_ack.syndrome = beat_ack_header.syndrome;
    beat_ack.qp       = beat_ack_header.dest_qpn[QP_W-1:0];
  end

  // Beat tracking
  assign rx_handshake   = s_axis_rx_tvalid && rx_ready_q;
  assign rx_idle        = (rx_beat_q == '0);
  assign rx_header_beat = rx_handshake && rx_idle;
  assign rx_end         = rx_handshake && s_axis_rx_tlast;
  assign rx_claim       = rx_handshake && (rx_beat_q == BEAT_FIRST_PAYLOAD);

  always_comb begin
    rx_beat_d = rx_beat_q;
    if (rx_end) begin
      rx_beat_d = '0;
    end else if (rx_beat_q != BEAT_SATURATED) begin
      rx_beat_d = rx_beat_q + PKT_BEATS_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_beat_q <= '0;
    end else if (rx_handshake) begin
      rx_beat_q <= rx_beat_d;
    end
  end

  // Header capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_info_q <= '0;
    end else if (rx_header_beat) begin
      rx_info_q <= beat_info;
    end
  end

  always_ff @(posedge clk) begin
    if (rx_header_beat) begin
      rx_header_q <= beat_pkt_header;
    end
  end

  // Entry of the frame, taken at the first payload beat
  always_comb begin
    alloc_entry = '0;
    for (int entry = RX_ENTRIES - 1; entry >= 0; entry--) begin
      if (entry_state_q[entry] == ENTRY_FREE) begin
        alloc_entry = RX_ENTRY_W'(entry);
      end
    end
  end

  assign rx_fill_entry = (rx_beat_q == BEAT_FIRST_PAYLOAD) ? alloc_entry : rx_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_entry_q <= '0;
    end else if (rx_claim) begin
      rx_entry_q <= alloc_entry;
    end
  end

  // Payload write, beats past the largest payload are absorbed
  assign payload_write   = rx_handshake && !rx_idle && (rx_beat_q <= BEAT_LAST_PAYLOAD);
  assign payload_wr_addr = {rx_fill_entry, BEAT_IDX_W'(rx_beat_q - BEAT_FIRST_PAYLOAD)};

  ina_ram_1r1w #(
      .WIDTH(BEAT_W),
      .DEPTH(RAM_DEPTH)
  ) u_payload (
      .clk    (clk),
      .wr_en  (payload_write),
      .wr_addr(payload_wr_addr),
      .wr_data(s_axis_rx_tdata),
      .rd_en  (place_rx_rd_valid),
      .rd_addr({place_rx_rd.entry, place_rx_rd.beat}),
      .rd_data(rx_place_rd_data)
  );

  // Frame check at tlast
  // A frame of one beat is checked on the header beat itself, before its
  // fields reach the flops.
  assign check_info = rx_idle ? beat_info : rx_info_q;

  always_comb begin
    check_malformed = 1'b0;
    if (!check_info.is_ack && !check_info.is_data) begin
      check_malformed = 1'b1;
    end else if (check_info.is_ack && !rx_idle) begin
      check_malformed = 1'b1;
    end else if (check_info.is_data
        && (!check_info.pay_length_ok || (rx_beat_q != check_info.last_beat))) begin
      check_malformed = 1'b1;
    end
  end

  assign check_good = !s_axis_rx_tuser && !check_malformed && check_info.qp_known;

  always_comb begin
    drop_events_d.bad = rx_end && s_axis_rx_tuser;
    drop_events_d.malformed = rx_end && !s_axis_rx_tuser && check_malformed;
    drop_events_d.unknown_qp = rx_end && !s_axis_rx_tuser && !check_malformed
        && !check_info.qp_known;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_events_q <= '0;
    end else begin
      drop_events_q <= drop_events_d;
    end
  end

  always_comb begin
    rx_ctrl_events                      = '0;
    rx_ctrl_events[CNT_DROP_BAD]        = drop_events_q.bad;
    rx_ctrl_events[CNT_DROP_MALFORMED]  = drop_events_q.malformed;
    rx_ctrl_events[CNT_DROP_UNKNOWN_QP] = drop_events_q.unknown_qp;
  end

  // Entry life cycle
  always_comb begin
    for (int entry = 0; entry < RX_ENTRIES; entry++) begin
      entry_state_d[entry] = entry_state_q[entry];
      case (entry_state_q[entry])
        ENTRY_FREE: begin
          if (rx_claim && (alloc_entry == RX_ENTRY_W'(entry))) begin
            if (!s_axis_rx_tlast) begin
              entry_state_d[entry] = ENTRY_FILL;
            end else if (check_good) begin
              entry_state_d[entry] = ENTRY_HELD;
            end
          end
        end
        ENTRY_FILL: begin
          if (rx_end && (rx_entry_q == RX_ENTRY_W'(entry))) begin
            entry_state_d[entry] = check_good ? ENTRY_HELD : ENTRY_FREE;
          end
        end
        ENTRY_HELD: begin
          if ((resp_rx_free_valid && (resp_rx_free_entry == RX_ENTRY_W'(entry)))
              || (place_rx_free_valid && (place_rx_free_entry == RX_ENTRY_W'(entry)))) begin
            entry_state_d[entry] = ENTRY_FREE;
          end
        end
        default: begin
          entry_state_d[entry] = ENTRY_FREE;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < RX_ENTRIES; entry++) begin
        entry_state_q[entry] <= ENTRY_FREE;
      end
    end else begin
      for (int entry = 0; entry < RX_ENTRIES; entry++) begin
        if (entry_state_d[entry] != entry_state_q[entry]) begin
          entry_state_q[entry] <= entry_state_d[entry];
        end
      end
    end
  end

  // ACK queue
  assign ack_push = rx_end && check_good && check_info.is_ack;
  assign ack_pop  = req_rx_ack_ready && ack_valid_q[0];

  ina_shift_queue #(
      .DEPTH(ACK_QUEUE_DEPTH),
      .WIDTH(ACK_W)
  ) u_ack_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (ack_push),
      .push_data  (beat_ack),
      .pop        (ack_pop),
      .entry_valid(ack_valid_q),
      .entry_data (ack_data_q)
  );

  assign rx_req_ack_valid = ack_valid_q[0];
  assign rx_req_ack       = ina_rdma_ack_t'(ack_data_q[0]);

  // Packets for the responder, in arrival order
  // Every queued packet holds an entry, so the queue can never overflow.
  assign pkt_push         = rx_end && check_good && check_info.is_data;
  assign pkt_pop          = resp_rx_pkt_ready && pkt_valid_q[0];

  // The entry is known only once the first payload beat has claimed one
  always_comb begin
    pkt_push_data       = rx_header_q;
    pkt_push_data.entry = rx_fill_entry;
  end

  ina_shift_queue #(
      .DEPTH(RX_ENTRIES),
      .WIDTH(PKT_W)
  ) u_pkt_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (pkt_push),
      .push_data  (pkt_push_data),
      .pop        (pkt_pop),
      .entry_valid(pkt_valid_q),
      .entry_data (pkt_data_q)
  );

  assign rx_resp_pkt_valid = pkt_valid_q[0];
  assign rx_resp_pkt       = ina_rdma_rx_pkt_t'(pkt_data_q[0]);

  // Ready for the next beat
  // Between frames only the ACK queue can hold the port, because a header beat
  // needs no entry. The first payload beat waits for a free entry, and the
  // rest of a frame that holds one is always taken.
  always_comb begin
    any_free_d = 1'b0;
    for (int entry = 0; entry < RX_ENTRIES; entry++) begin
      if (entry_state_d[entry] == ENTRY_FREE) begin
        any_free_d = 1'b1;
      end
    end
  end

  always_comb begin
    if (ack_pop) begin
      ack_full_d = ack_push && (&ack_valid_q);
    end else begin
      ack_full_d = (&ack_valid_q) || (ack_push && ack_valid_q[ACK_QUEUE_DEPTH-2]);
    end
  end

  assign rx_next_beat = rx_handshake ? rx_beat_d : rx_beat_q;

  always_comb begin
    if (rx_next_beat == '0) begin
      rx_ready_d = !ack_full_d;
    end else if (rx_next_beat == BEAT_FIRST_PAYLOAD) begin
      rx_ready_d = any_free_d;
    end else begin
      rx_ready_d = 1'b1;
    end
  end

  // Ready comes from a flop that resets low, so the port is held in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_ready_q <= 1'b0;
    end else begin
      rx_ready_q <= rx_ready_d;
    end
  end

  assign s_axis_rx_tready = rx_ready_q;

endmodule
