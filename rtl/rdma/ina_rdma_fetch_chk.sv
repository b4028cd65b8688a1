// Payload fetch assertions
//
// The checker keeps its own list of the packets sent, splits each into the
// bursts that it expects on the address channel, and follows the ring with
// absolute beat counts, so a write or read outside the room shows at once.

// The checker reads only some fields of the descriptor structs
/* verilator lint_off UNUSEDSIGNAL */
module ina_rdma_fetch_chk
  import ina_rdma_pkg::*;
#(
    parameter int unsigned DESC_DEPTH = 128
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     req_tx_send_done_valid,
    input ina_rdma_send_done_t                      req_tx_send_done,
    input ina_rdma_tx_pkt_t                         req_tx_pkt,
    input logic                                     m_axi_arvalid,
    input logic                                     m_axi_arready,
    input logic                  [      ADDR_W-1:0] m_axi_araddr,
    input logic                  [   AXI_LEN_W-1:0] m_axi_arlen,
    input logic                  [             2:0] m_axi_arsize,
    input logic                  [             1:0] m_axi_arburst,
    input logic                                     m_axi_rvalid,
    input logic                                     m_axi_rready,
    input logic                  [             1:0] m_axi_rresp,
    input logic                                     m_axi_rlast,
    input logic                                     tx_req_read_done_valid,
    input logic                  [        QP_W-1:0] tx_req_read_done_qp,
    input logic                                     tx_req_fetch_error_valid,
    input ina_rdma_fetch_error_t                    tx_req_fetch_error,
    input logic                                     fetch_egress_head_valid,
    input ina_rdma_tx_pkt_t                         fetch_egress_head,
    input logic                                     fetch_egress_head_error,
    input logic                                     egress_fetch_head_pop,
    input logic                                     egress_fetch_rd_valid,
    input logic                  [TXBUF_ADDR_W-1:0] egress_fetch_rd_addr,
    input logic                                     buffer_wr_en,
    input logic                  [TXBUF_ADDR_W-1:0] buffer_wr_addr
);

  localparam int unsigned MODEL_DEPTH = 256;
  localparam int unsigned BURST_DEPTH = 512;
  localparam int unsigned PAGE_BYTES = 1 << PAGE_SHIFT;

  typedef struct packed {
    logic [ADDR_W-1:0] local_addr;
    logic [QP_W-1:0]   qp;
    logic [PSN_W-1:0]  psn;
    int unsigned       beats;
  } model_pkt_t;

  model_pkt_t  sent_q            [MODEL_DEPTH];
  logic        error_q           [MODEL_DEPTH];
  int unsigned burst_last_q      [BURST_DEPTH];

  // Counts since reset
  int unsigned accepted_q;
  int unsigned ar_pkt_q;
  int unsigned ar_beats_q;
  int unsigned bursts_issued_q;
  int unsigned bursts_returned_q;
  int unsigned burst_beat_q;
  int unsigned r_pkt_q;
  int unsigned r_beat_q;
  logic        r_error_q;
  int unsigned returned_q;
  int unsigned reported_q;
  int unsigned popped_q;
  longint      alloc_beats_q;
  longint      written_beats_q;
  longint      landed_beats_q;
  longint      freed_beats_q;

  logic        accept;
  logic        ar_taken;
  logic        r_taken;
  logic        r_pkt_end;
  model_pkt_t  ar_pkt;
  model_pkt_t  r_pkt;
  model_pkt_t  report_pkt;
  model_pkt_t  pop_pkt;
  int unsigned ar_remaining;
  int unsigned ar_page_left;
  int unsigned ar_expected_beats;
  longint      ar_expected_addr;

  default clocking cb @(posedge clk);
  endclocking

  // The checks sample the asynchronous reset to stay quiet while it is asserted
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  assign accept     = req_tx_send_done_valid && req_tx_send_done.sent;
  assign ar_taken   = m_axi_arvalid && m_axi_arready;
  assign r_taken    = m_axi_rvalid && m_axi_rready;
  assign ar_pkt     = sent_q[ar_pkt_q%MODEL_DEPTH];
  assign r_pkt      = sent_q[r_pkt_q%MODEL_DEPTH];
  assign report_pkt = sent_q[reported_q%MODEL_DEPTH];
  assign pop_pkt    = sent_q[popped_q%MODEL_DEPTH];
  assign r_pkt_end  = r_taken && (r_beat_q + 1 == r_pkt.beats);

  // Expected next burst: the rest of the packet up to the page end
  always_comb begin
    ar_expected_addr  = longint'(ar_pkt.local_addr) + longint'(ar_beats_q * BEAT_BYTES);
    ar_remaining      = ar_pkt.beats - ar_beats_q;
    ar_page_left      = (PAGE_BYTES - int'(ar_expected_addr % longint'(PAGE_BYTES))) / BEAT_BYTES;
    ar_expected_beats = (ar_remaining < ar_page_left) ? ar_remaining : ar_page_left;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_q        <= 0;
      ar_pkt_q          <= 0;
      ar_beats_q        <= 0;
      bursts_issued_q   <= 0;
      bursts_returned_q <= 0;
      burst_beat_q      <= 0;
      r_pkt_q           <= 0;
      r_beat_q          <= 0;
      r_error_q         <= 1'b0;
      returned_q        <= 0;
      reported_q        <= 0;
      popped_q          <= 0;
      alloc_beats_q     <= 0;
      written_beats_q   <= 0;
      landed_beats_q    <= 0;
      freed_beats_q     <= 0;
    end else begin
      // Packets sent
      if (accept) begin
        sent_q[accepted_q%MODEL_DEPTH] <= '{
            local_addr: req_tx_pkt.local_addr,
            qp: req_tx_pkt.qp,
            psn: req_tx_pkt.psn,
            beats: int'(req_tx_pkt.beats)
        };
        accepted_q <= accepted_q + 1;
        alloc_beats_q <= alloc_beats_q + longint'(req_tx_pkt.beats);
      end

      // Bursts issued
      if (ar_taken) begin
        burst_last_q[bursts_issued_q%BURST_DEPTH] <= int'(m_axi_arlen);
        bursts_issued_q <= bursts_issued_q + 1;
        if (ar_beats_q + int'(m_axi_arlen) + 1 == ar_pkt.beats) begin
          ar_pkt_q   <= ar_pkt_q + 1;
          ar_beats_q <= 0;
        end else begin
          ar_beats_q <= ar_beats_q + int'(m_axi_arlen) + 1;
        end
      end

      // Beats returned, by burst and by packet
      if (r_taken) begin
        written_beats_q <= written_beats_q + 1;
        if (m_axi_rlast) begin
          bursts_returned_q <= bursts_returned_q + 1;
          burst_beat_q      <= 0;
        end else begin
          burst_beat_q <= burst_beat_q + 1;
        end
        if (r_pkt_end) begin
          error_q[r_pkt_q%MODEL_DEPTH] <= r_error_q || (m_axi_rresp != 2'b00);
          r_pkt_q    <= r_pkt_q + 1;
          r_beat_q   <= 0;
          r_error_q  <= 1'b0;
          returned_q <= returned_q + 1;
        end else begin
          r_beat_q  <= r_beat_q + 1;
          r_error_q <= r_error_q || (m_axi_rresp != 2'b00);
        end
      end

      if (buffer_wr_en) begin
        landed_beats_q <= landed_beats_q + 1;
      end
      if (tx_req_read_done_valid) begin
        reported_q <= reported_q + 1;
      end

      // Room given back by the egress, a word at a time or a skipped packet
      if (egress_fetch_head_pop) begin
        popped_q <= popped_q + 1;
      end
      if (egress_fetch_rd_valid) begin
        freed_beats_q <= freed_beats_q + 1;
      end else if (egress_fetch_head_pop && fetch_egress_head_error) begin
        freed_beats_q <= freed_beats_q + longint'(fetch_egress_head.beats);
      end
    end
  end

  // Address channel
  a_ar_held :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ));

  a_ar_shape :
  assert property (m_axi_arvalid |-> (m_axi_arlen <= AXI_LEN_W'(MTU_BEATS - 1))
                   && (m_axi_arsize == 3'(AXI_SIZE_BEAT)) && (m_axi_arburst == 2'b01)
                   && (m_axi_araddr[BEAT_SHIFT-1:0] == '0));

  a_ar_page :
  assert property (m_axi_arvalid |-> (int'(m_axi_araddr[PAGE_SHIFT-1:0])
                   + (int'(m_axi_arlen) + 1) * BEAT_BYTES) <= PAGE_BYTES);

  a_ar_sent_packet :
  assert property (ar_taken |-> ar_pkt_q < accepted_q);

  a_ar_expected :
  assert property (ar_taken |-> (longint'(m_axi_araddr) == ar_expected_addr)
                   && (int'(m_axi_arlen) + 1 == ar_expected_beats));

  // Read data: only for bursts issued, with rlast on each burst's last beat
  a_r_issued :
  assert property (r_taken |-> bursts_returned_q < bursts_issued_q);

  a_r_last :
  assert property (r_taken |-> m_axi_rlast == (burst_beat_q == burst_last_q[bursts_returned_q%BURST_DEPTH]));

  // From the second edge of the run, because a reset that is low from time zero
  // gives the flops no falling edge before the first
  a_rready_in_reset :
  assert property (disable iff (1'b0) 1'b1 ##1 !rst_n |-> !m_axi_rready && !m_axi_arvalid);

  // Read outcomes in order, with the error of any beat
  a_done_returned :
  assert property (tx_req_read_done_valid |-> reported_q < returned_q);

  a_done_qp :
  assert property (tx_req_read_done_valid |-> tx_req_read_done_qp == report_pkt.qp);

  a_error_with_done :
  assert property (tx_req_fetch_error_valid |-> tx_req_read_done_valid);

  a_error_flag :
  assert property (tx_req_read_done_valid |->
                   tx_req_fetch_error_valid == error_q[reported_q%MODEL_DEPTH]);

  a_error_fields :
  assert property (tx_req_fetch_error_valid |-> (tx_req_fetch_error.qp == report_pkt.qp)
                   && (tx_req_fetch_error.psn == report_pkt.psn));

  // Packets reach the egress in order, once their reads are reported
  a_head_complete :
  assert property (egress_fetch_head_pop |-> fetch_egress_head_valid && (popped_q < reported_q));

  a_head_order :
  assert property (fetch_egress_head_valid |-> (fetch_egress_head.qp == pop_pkt.qp)
                   && (fetch_egress_head.psn == pop_pkt.psn)
                   && (int'(fetch_egress_head.beats) == pop_pkt.beats)
                   && (fetch_egress_head_error == error_q[popped_q%MODEL_DEPTH]));

  a_entries :
  assert property (accepted_q - popped_q <= DESC_DEPTH);

  a_pkt_beats :
  assert property (accept |-> (req_tx_pkt.beats == req_tx_send_done.beats)
                   && (req_tx_pkt.beats >= 1) && (int'(req_tx_pkt.beats) <= MTU_BEATS)
                   && (req_tx_pkt.pay_length == PAY_LEN_W'(req_tx_pkt.beats * BEAT_BYTES))
                   && (req_tx_pkt.local_addr[BEAT_SHIFT-1:0] == '0));

  // Ring: room allocated never exceeds the buffer, data lands only in room
  // allocated and not yet given back, and reads take only data that landed
  a_ring_room :
  assert property (alloc_beats_q - freed_beats_q <= longint'(TXBUF_BEATS));

  a_ring_write :
  assert property (buffer_wr_en |->
                   (longint'(buffer_wr_addr) == landed_beats_q % longint'(TXBUF_BEATS))
                   && (landed_beats_q < alloc_beats_q) && (landed_beats_q >= freed_beats_q));

  a_r_in_room :
  assert property (r_taken |-> written_beats_q < alloc_beats_q);

  a_ring_read :
  assert property (egress_fetch_rd_valid |->
                   (longint'(egress_fetch_rd_addr) == freed_beats_q % longint'(TXBUF_BEATS))
                   && (freed_beats_q < landed_beats_q));

  // Cases the tests should reach
  c_split :
  cover property (ar_taken && (ar_expected_beats < ar_remaining));

  c_read_error :
  cover property (tx_req_fetch_error_valid);

  c_ring_wrap :
  cover property (buffer_wr_en && (buffer_wr_addr == '1));

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind ina_rdma_fetch ina_rdma_fetch_chk #(
    .DESC_DEPTH(DESC_DEPTH)
) u_fetch_chk (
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
    .buffer_wr_en            (r_valid_q),
    .buffer_wr_addr          (ring_wr_ptr_q)
);
