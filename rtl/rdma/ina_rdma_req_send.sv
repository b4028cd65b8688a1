// Send descriptor: work request read and packet build
//
// A send choice leaves the write stage with its PSN and work request. We find
// the packet's index in its message (for a packet sent again, from the
// message's first PSN), read the work request from the send-queue RAM, and
// build the descriptor from the segmentation rules a cycle later. Every send
// operation gives one outcome, in order, whether or not it sent a packet.
module ina_rdma_req_send
  import ina_rdma_pkg::*;
  import ina_rdma_req_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    // Choice in the write stage
    input  logic                                    send_valid_s3,
    input  logic                [         QP_W-1:0] send_qp_s3,
    input  req_send_t                               send_s3,
    // Only the ring head and the work-request fields are needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  req_qp_t                                 state_s3,
    /* verilator lint_on UNUSEDSIGNAL */
    // Send-queue RAM read
    output logic                                    sq_rd_en,
    output logic                [QP_W+SQ_IDX_W-1:0] sq_rd_addr,
    input  logic                [     SQ_RAM_W-1:0] sq_rd_data,
    // Outcome
    output logic                                    req_tx_send_done_valid,
    output ina_rdma_send_done_t                     req_tx_send_done,
    output ina_rdma_tx_pkt_t                        req_tx_pkt
);

  // Work request as the send-queue RAM holds it
  typedef struct packed {
    logic [IMM_W-1:0]     immediate;
    logic [MSG_LEN_W-1:0] length;
    ina_rdma_wr_kind_e    kind;
    logic [ADDR_W-1:0]    remote_addr;
    logic [ADDR_W-1:0]    local_addr;
  } sq_entry_t;

  typedef struct packed {
    logic                 sent;
    logic [QP_W-1:0]      qp;
    logic [QPN_W-1:0]     remote_qpn;
    logic [PSN_W-1:0]     psn;
    logic [MSN_W-1:0]     msn;
    logic [PKT_IDX_W-1:0] packet;
    logic                 last;
  } locate_t;

  localparam int unsigned OFFSET_PAD_W = ADDR_W - OFFSET_W;

  // Locate stage
  logic             [    PSN_W-1:0] psn_s3;
  logic             [PKT_IDX_W-1:0] first_distance;
  logic             [PKT_IDX_W-1:0] packet_s3;
  logic             [ SQ_IDX_W-1:0] msn_step_s3;
  locate_t                          locate_s3;
  logic                             valid_s4;
  locate_t                          locate_s4;

  // Build stage
  sq_entry_t                        entry_s4;
  logic             [ OFFSET_W-1:0] offset_s4;
  logic             [   ADDR_W-1:0] offset_wide_s4;
  logic             [PAY_LEN_W-1:0] last_length_s4;
  logic             [PAY_LEN_W-1:0] pay_length_s4;
  logic                             first_s4;
  logic                             with_imm_s4;
  ina_rdma_opcode_e                 opcode_s4;
  ina_rdma_tx_pkt_t                 pkt_s4;

  // Packet index and MSN
  // The PSN is rebuilt here from snd_una, which a send leaves alone, to keep
  // the 24-bit add out of stage 2
  assign psn_s3 = state_s3.snd_una + PSN_W'(send_s3.offset);
  assign first_distance = psn_s3[PKT_IDX_W-1:0] - state_s3.wr_first_psn[send_s3.wr][PKT_IDX_W-1:0];
  assign packet_s3 = send_s3.again ? first_distance : send_s3.packet;
  // The MSN is counted at the tail, and a work request lies 1 to 8 posts
  // behind it
  assign msn_step_s3 = state_s3.tail[SQ_IDX_W-1:0] - send_s3.wr - SQ_IDX_W'(1);

  always_comb begin
    locate_s3            = '0;
    locate_s3.sent       = send_s3.sent;
    locate_s3.qp         = send_qp_s3;
    locate_s3.remote_qpn = state_s3.remote_qpn;
    locate_s3.psn        = psn_s3;
    locate_s3.msn        = state_s3.tail_msn - MSN_W'(msn_step_s3) - MSN_W'(1);
    locate_s3.packet     = packet_s3;
    locate_s3.last       = (packet_s3 == state_s3.wr_last_packet[send_s3.wr]);
  end

  assign sq_rd_en   = send_valid_s3 && send_s3.sent;
  assign sq_rd_addr = {send_qp_s3, send_s3.wr};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= send_valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (send_valid_s3) begin
      locate_s4 <= locate_s3;
    end
  end

  // Packet build
  assign entry_s4 = sq_entry_t'(sq_rd_data);
  assign offset_s4 = {locate_s4.packet, MTU_SHIFT'(0)};
  assign offset_wide_s4 = {OFFSET_PAD_W'(0), offset_s4};
  assign first_s4 = (locate_s4.packet == '0);
  assign with_imm_s4 = (entry_s4.kind == WR_WRITE_IMM);

  // The last packet carries what is left after whole MTUs, a full MTU when
  // the length is a multiple of it
  assign last_length_s4 = (entry_s4.length[MTU_SHIFT-1:0] == '0) ? PAY_LEN_W'(MTU_BYTES)
      : PAY_LEN_W'(entry_s4.length[MTU_SHIFT-1:0]);
  assign pay_length_s4 = locate_s4.last ? last_length_s4 : PAY_LEN_W'(MTU_BYTES);

  always_comb begin
    if (first_s4 && locate_s4.last) begin
      opcode_s4 = with_imm_s4 ? OP_WRITE_ONLY_IMM : OP_WRITE_ONLY;
    end else if (first_s4) begin
      opcode_s4 = OP_WRITE_FIRST;
    end else if (locate_s4.last) begin
      opcode_s4 = with_imm_s4 ? OP_WRITE_LAST_IMM : OP_WRITE_LAST;
    end else begin
      opcode_s4 = OP_WRITE_MIDDLE;
    end
  end

  always_comb begin
    pkt_s4             = '0;
    pkt_s4.qp          = locate_s4.qp;
    pkt_s4.remote_qpn  = locate_s4.remote_qpn;
    pkt_s4.opcode      = opcode_s4;
    pkt_s4.ack_req     = locate_s4.last;
    pkt_s4.psn         = locate_s4.psn;
    pkt_s4.msn         = locate_s4.msn;
    pkt_s4.remote_addr = entry_s4.remote_addr + offset_wide_s4;
    pkt_s4.local_addr  = entry_s4.local_addr + offset_wide_s4;
    pkt_s4.offset      = offset_s4;
    pkt_s4.pay_length  = pay_length_s4;
    pkt_s4.msg_length  = entry_s4.length;
    pkt_s4.immediate   = with_imm_s4 ? entry_s4.immediate : '0;
    pkt_s4.beats       = PKT_BEATS_W'(pay_length_s4 >> BEAT_SHIFT);
  end

  // Outcome registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_tx_send_done_valid <= 1'b0;
      req_tx_send_done       <= '0;
      req_tx_pkt             <= '0;
    end else begin
      req_tx_send_done_valid <= valid_s4;
      if (valid_s4) begin
        req_tx_send_done.sent  <= locate_s4.sent;
        req_tx_send_done.beats <= locate_s4.sent ? pkt_s4.beats : '0;
        req_tx_pkt             <= locate_s4.sent ? pkt_s4 : '0;
      end
    end
  end

endmodule
