// Transmit scheduler
//
// We offer the requester one send operation at a time, for the next QP in
// round-robin order whose pending flag is set, and hold the offer until it is
// taken. An offer reserves room for a packet of the largest size and one
// descriptor entry. Its outcome keeps the packet's own beats, or gives all of
// it back when nothing was sent, and the egress returns the rest once the
// packet has left the buffer.
module ina_rdma_tx_sched
  import ina_rdma_pkg::*;
#(
    parameter int unsigned DESC_DEPTH = 128
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    // Send operations
    input  logic                [    NUM_QPS-1:0] req_tx_pending,
    output logic                                  tx_req_send_valid,
    output logic                [       QP_W-1:0] tx_req_send_qp,
    input  logic                                  req_tx_send_ready,
    input  logic                                  req_tx_send_done_valid,
    input  ina_rdma_send_done_t                   req_tx_send_done,
    // Room given back by the egress
    input  logic                                  egress_sched_free_valid,
    input  logic                [PKT_BEATS_W-1:0] egress_sched_free_beats
);

  localparam int unsigned ROOM_W = $clog2(TXBUF_BEATS + 1);
  localparam int unsigned DESC_COUNT_W = $clog2(DESC_DEPTH + 1);
  localparam logic [ROOM_W-1:0] OFFER_BEATS = ROOM_W'(MTU_BEATS);
  localparam logic [ROOM_W-1:0] ROOM_LIMIT = ROOM_W'(TXBUF_BEATS - MTU_BEATS);
  localparam logic [DESC_COUNT_W-1:0] DESC_LIMIT = DESC_COUNT_W'(DESC_DEPTH - 1);

  // Offer
  logic                    offer_valid_q;
  logic [        QP_W-1:0] offer_qp_q;
  logic                    offer_taken;
  logic                    offer_load;
  logic [     NUM_QPS-1:0] pending_after;
  logic                    pending_after_any;
  logic [        QP_W-1:0] pick_after_qp;
  logic [        QP_W-1:0] pick_first_qp;
  logic [        QP_W-1:0] pick_qp;

  // Reservations
  logic [      ROOM_W-1:0] room_used_q;
  logic [      ROOM_W-1:0] room_used_d;
  logic [      ROOM_W-1:0] room_back;
  logic [DESC_COUNT_W-1:0] desc_used_q;
  logic [DESC_COUNT_W-1:0] desc_used_d;
  logic                    desc_back;
  logic                    room_ok_q;

  // Round robin, starting after the QP offered last
  always_comb begin
    for (int unsigned qp = 0; qp < NUM_QPS; qp++) begin
      pending_after[qp] = req_tx_pending[qp] && (QP_W'(qp) > offer_qp_q);
    end
  end

  always_comb begin
    pick_after_qp = '0;
    for (int qp = NUM_QPS - 1; qp >= 0; qp--) begin
      if (pending_after[qp]) begin
        pick_after_qp = QP_W'(qp);
      end
    end
  end

  always_comb begin
    pick_first_qp = '0;
    for (int qp = NUM_QPS - 1; qp >= 0; qp--) begin
      if (req_tx_pending[qp]) begin
        pick_first_qp = QP_W'(qp);
      end
    end
  end

  assign pending_after_any = |pending_after;
  assign pick_qp           = pending_after_any ? pick_after_qp : pick_first_qp;

  // Offer register
  assign offer_taken       = offer_valid_q && req_tx_send_ready;
  assign offer_load        = (!offer_valid_q || offer_taken) && room_ok_q && (|req_tx_pending);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q <= 1'b0;
    end else if (offer_load || offer_taken) begin
      offer_valid_q <= offer_load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_qp_q <= QP_W'(NUM_QPS - 1);
    end else if (offer_load) begin
      offer_qp_q <= pick_qp;
    end
  end

  assign tx_req_send_valid = offer_valid_q;
  assign tx_req_send_qp    = offer_qp_q;

  // Room and descriptor entries given back
  always_comb begin
    room_back = '0;
    desc_back = 1'b0;
    if (req_tx_send_done_valid) begin
      if (req_tx_send_done.sent) begin
        room_back = OFFER_BEATS - ROOM_W'(req_tx_send_done.beats);
      end else begin
        room_back = OFFER_BEATS;
        desc_back = 1'b1;
      end
    end
  end

  assign room_used_d = room_used_q + (offer_load ? OFFER_BEATS : '0) - room_back
                       - (egress_sched_free_valid ? ROOM_W'(egress_sched_free_beats) : '0);
  assign desc_used_d = desc_used_q + DESC_COUNT_W'(offer_load) - DESC_COUNT_W'(desc_back)
                       - DESC_COUNT_W'(egress_sched_free_valid);

  // The room check is registered to keep the sums off the offer path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_used_q <= '0;
      desc_used_q <= '0;
      room_ok_q   <= 1'b0;
    end else begin
      room_used_q <= room_used_d;
      desc_used_q <= desc_used_d;
      room_ok_q   <= (room_used_d <= ROOM_LIMIT) && (desc_used_d <= DESC_LIMIT);
    end
  end

endmodule
