// Header checks of a data packet and the end of its address range
module ina_rdma_resp_check
  import ina_rdma_pkg::*;
(
    // Only the header fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  ina_rdma_rx_pkt_t            pkt,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                        header_invalid,
    output logic             [ADDR_W:0] end_addr
);

  localparam int unsigned END_W = OFFSET_W + 1;

  logic             is_first;
  logic             is_last;
  logic [END_W-1:0] packet_end;
  logic [END_W-1:0] msg_length;

  always_comb begin
    is_first = 1'b0;
    is_last  = 1'b0;
    case (pkt.opcode)
      OP_WRITE_FIRST: begin
        is_first = 1'b1;
      end
      OP_WRITE_LAST, OP_WRITE_LAST_IMM: begin
        is_last = 1'b1;
      end
      OP_WRITE_ONLY, OP_WRITE_ONLY_IMM: begin
        is_first = 1'b1;
        is_last  = 1'b1;
      end
      default: begin
      end
    endcase
  end

  assign packet_end = END_W'(pkt.offset) + END_W'(pkt.pay_length);
  assign msg_length = END_W'(pkt.msg_length);

  always_comb begin
    header_invalid = 1'b0;
    if (pkt.offset[MTU_SHIFT-1:0] != '0) begin
      header_invalid = 1'b1;
    end
    if ((pkt.offset == '0) != is_first) begin
      header_invalid = 1'b1;
    end
    if (!is_last && ((pkt.pay_length != PAY_LEN_W'(MTU_BYTES)) || (packet_end >= msg_length))) begin
      header_invalid = 1'b1;
    end
    if (is_last && (packet_end != msg_length)) begin
      header_invalid = 1'b1;
    end
    if ((pkt.msg_length == '0) || (pkt.msg_length[BEAT_SHIFT-1:0] != '0)) begin
      header_invalid = 1'b1;
    end
    if (pkt.remote_addr[BEAT_SHIFT-1:0] != '0) begin
      header_invalid = 1'b1;
    end
  end

  // Compared with the region limit in 65 bits, so a sum that wraps is caught
  assign end_addr = {1'b0, pkt.remote_addr} + (ADDR_W + 1)'(pkt.pay_length);

endmodule
