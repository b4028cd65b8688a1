// ACK preparation in the select stage
//
// We turn the SACK bitmap of the ACK at the head of the ACK queue into window
// positions (PSN mod 64) before the QP's state is known. Bit i of the SACK
// stands for cum_psn + 1 + i. The loss candidates are the positions at least
// reorder_threshold below the highest PSN that the ACK acknowledges, counted
// from cum_psn. Stage 2 then only masks both with the window.
module ina_rdma_req_ack
  import ina_rdma_pkg::*;
  import ina_rdma_req_pkg::*;
(
    // The QP and MSN of the ACK are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  ina_rdma_ack_t                   rx_req_ack,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [THRESHOLD_W-1:0] reorder_threshold,
    output req_ack_t                        ack_prepared
);

  localparam int unsigned REL_W = POS_W + 2;

  logic        [     POS_W-1:0]            cum_pos;
  logic                                    sack_any;
  logic        [     POS_W-1:0]            sack_high;
  logic signed [     REL_W-1:0]            top_rel;
  logic signed [     REL_W-1:0]            lost_limit;
  logic        [WINDOW_MAX-1:0]            sack_rel;
  logic        [WINDOW_MAX-1:0]            lost_rel;
  logic        [WINDOW_MAX-1:0][POS_W-1:0] rel_of_pos;
  logic        [WINDOW_MAX-1:0]            sack_mask;
  logic        [WINDOW_MAX-1:0]            lost_mask;
  logic                                    held;

  assign cum_pos  = rx_req_ack.cum_psn[POS_W-1:0];
  assign sack_any = |rx_req_ack.sack;
  assign held     = (rx_req_ack.syndrome == SYN_HELD);

  // Highest SACK bit
  always_comb begin
    sack_high = '0;
    for (int unsigned bit_index = 0; bit_index < WINDOW_MAX; bit_index++) begin
      if (rx_req_ack.sack[bit_index]) begin
        sack_high = POS_W'(bit_index);
      end
    end
  end

  // Highest acknowledged PSN and the loss limit, relative to cum_psn
  always_comb begin
    if (sack_any) begin
      top_rel = REL_W'(sack_high) + REL_W'(1);
    end else if (held) begin
      top_rel = '0;
    end else begin
      top_rel = -REL_W'(1);
    end
  end

  assign lost_limit = top_rel - $signed(REL_W'(reorder_threshold));

  // Relative masks, position r stands for cum_psn + r
  always_comb begin
    for (int unsigned rel = 0; rel < WINDOW_MAX; rel++) begin
      sack_rel[rel] = (rel != 0) && rx_req_ack.sack[rel-1];
      lost_rel[rel] = ($signed(REL_W'(rel)) <= lost_limit);
    end
  end

  // Rotated into window positions, so position j holds relative bit j - cum_pos
  always_comb begin
    for (int unsigned pos = 0; pos < WINDOW_MAX; pos++) begin
      rel_of_pos[pos] = POS_W'(pos) - cum_pos;
      sack_mask[pos]  = sack_rel[rel_of_pos[pos]];
      lost_mask[pos]  = lost_rel[rel_of_pos[pos]];
    end
  end

  always_comb begin
    ack_prepared              = '0;
    ack_prepared.syndrome     = rx_req_ack.syndrome;
    ack_prepared.cum          = near_psn(rx_req_ack.cum_psn);
    ack_prepared.nak          = near_psn(rx_req_ack.nak_psn);
    ack_prepared.nak_from_cum = rx_req_ack.nak_psn - rx_req_ack.cum_psn;
    ack_prepared.sack_any     = sack_any;
    ack_prepared.sack_top     = {1'b0, sack_high};
    ack_prepared.sack_mask    = sack_mask;
    ack_prepared.lost_mask    = lost_mask;
  end

endmodule
