// Transmit scheduler assertions
module ina_rdma_tx_sched_chk
  import ina_rdma_pkg::*;
#(
    parameter int unsigned DESC_DEPTH = 128
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                [    NUM_QPS-1:0] req_tx_pending,
    input logic                                  tx_req_send_valid,
    input logic                [       QP_W-1:0] tx_req_send_qp,
    input logic                                  req_tx_send_ready,
    input logic                                  req_tx_send_done_valid,
    input ina_rdma_send_done_t                   req_tx_send_done,
    input logic                                  egress_sched_free_valid,
    input logic                [PKT_BEATS_W-1:0] egress_sched_free_beats,
    input logic                                  offer_load,
    input logic                [       QP_W-1:0] pick_qp
);

  int   ops_open_q;
  int   packets_held_q;
  int   beats_held_q;
  int   reserved_beats;
  int   reserved_entries;
  logic send_taken;

  default clocking cb @(posedge clk);
  endclocking

  // The checks sample the asynchronous reset to stay quiet while it is asserted
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  assign send_taken = tx_req_send_valid && req_tx_send_ready;

  // Operations taken and not answered, and packets sent and still in the buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ops_open_q     <= 0;
      packets_held_q <= 0;
      beats_held_q   <= 0;
    end else begin
      ops_open_q <= ops_open_q + int'(send_taken) - int'(req_tx_send_done_valid);
      packets_held_q <= packets_held_q
                        + int'(req_tx_send_done_valid && req_tx_send_done.sent)
                        - int'(egress_sched_free_valid);
      beats_held_q <= beats_held_q
                      + (req_tx_send_done_valid && req_tx_send_done.sent ?
                         int'(req_tx_send_done.beats) : 0)
                      - (egress_sched_free_valid ? int'(egress_sched_free_beats) : 0);
    end
  end

  // Every offer and open operation holds a whole packet's room
  assign reserved_beats   = MTU_BEATS * (int'(tx_req_send_valid) + ops_open_q) + beats_held_q;
  assign reserved_entries = int'(tx_req_send_valid) + ops_open_q + packets_held_q;

  // Send operation handshake
  a_offer_held :
  assert property (tx_req_send_valid && !req_tx_send_ready |=> tx_req_send_valid && $stable(
      tx_req_send_qp
  ));

  a_offer_pending :
  assert property (offer_load |-> req_tx_pending[pick_qp]);

  // Exactly one outcome per operation, after the operation
  a_done_after_op :
  assert property (req_tx_send_done_valid |-> ops_open_q > 0);

  a_done_beats :
  assert property (req_tx_send_done_valid && req_tx_send_done.sent |->
                   (req_tx_send_done.beats >= 1) && (int'(req_tx_send_done.beats) <= MTU_BEATS));

  // Room is given back only for packets that hold it
  a_free_held :
  assert property (egress_sched_free_valid |-> (packets_held_q > 0)
                   && (int'(egress_sched_free_beats) <= beats_held_q)
                   && (egress_sched_free_beats >= 1));

  // Reservations never exceed the buffer or the descriptor store
  a_room :
  assert property (reserved_beats <= TXBUF_BEATS);

  a_entries :
  assert property (reserved_entries <= DESC_DEPTH);

  // Nothing offered in reset
  // From the second edge of the run, because a reset that is low from time zero
  // gives the flops no falling edge before the first
  a_quiet_in_reset :
  assert property (disable iff (1'b0) 1'b1 ##1 !rst_n |-> !tx_req_send_valid);

  // Cases the tests should reach
  c_back_to_back :
  cover property (send_taken ##1 send_taken);

  c_room_full :
  cover property (reserved_beats > TXBUF_BEATS - MTU_BEATS);

  c_not_sent :
  cover property (req_tx_send_done_valid && !req_tx_send_done.sent);

endmodule

bind ina_rdma_tx_sched ina_rdma_tx_sched_chk #(
    .DESC_DEPTH(DESC_DEPTH)
) u_tx_sched_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .req_tx_pending         (req_tx_pending),
    .tx_req_send_valid      (tx_req_send_valid),
    .tx_req_send_qp         (tx_req_send_qp),
    .req_tx_send_ready      (req_tx_send_ready),
    .req_tx_send_done_valid (req_tx_send_done_valid),
    .req_tx_send_done       (req_tx_send_done),
    .egress_sched_free_valid(egress_sched_free_valid),
    .egress_sched_free_beats(egress_sched_free_beats),
    .offer_load             (offer_load),
    .pick_qp                (pick_qp)
);
