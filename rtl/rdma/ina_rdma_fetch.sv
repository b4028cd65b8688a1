// Payload fetch and transmit buffer
//
// Every packet that the requester sends gets the next descriptor entry and the
// next beats of the ring buffer, whose room the scheduler reserved before the
// send. Three RAMs hold each descriptor, one for each reader that walks them
// in order: the read master, the return side and the egress. Read data is
// written to the ring in arrival order, which is the order of the room, and a
// packet goes to the egress once its last beat is back.
module ina_rdma_fetch
  import ina_rdma_pkg::*;
#(
    parameter int unsigned DESC_DEPTH = 128
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    // Packets sent by the requester
    input  logic                                     req_tx_send_done_valid,
    // The scheduler takes the beat count of the outcome, and we take the
    // packet's own
    /* verilator lint_off UNUSEDSIGNAL */
    input  ina_rdma_send_done_t                      req_tx_send_done,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ina_rdma_tx_pkt_t                         req_tx_pkt,
    // Host memory reads
    output logic                                     m_axi_arvalid,
    input  logic                                     m_axi_arready,
    output logic                  [      ADDR_W-1:0] m_axi_araddr,
    output logic                  [   AXI_LEN_W-1:0] m_axi_arlen,
    output logic                  [             2:0] m_axi_arsize,
    output logic                  [             1:0] m_axi_arburst,
    input  logic                                     m_axi_rvalid,
    output logic                                     m_axi_rready,
    input  logic                  [      BEAT_W-1:0] m_axi_rdata,
    input  logic                  [             1:0] m_axi_rresp,
    // rlast is redundant with the beat counts and is checked only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                     m_axi_rlast,
    /* verilator lint_on UNUSEDSIGNAL */
    // Read outcomes
    output logic                                     tx_req_read_done_valid,
    output logic                  [        QP_W-1:0] tx_req_read_done_qp,
    output logic                                     tx_req_fetch_error_valid,
    output ina_rdma_fetch_error_t                    tx_req_fetch_error,
    // Packets whose payload is in the buffer
    output logic                                     fetch_egress_head_valid,
    output ina_rdma_tx_pkt_t                         fetch_egress_head,
    output logic                                     fetch_egress_head_error,
    input  logic                                     egress_fetch_head_pop,
    // Buffer reads, data one cycle later
    input  logic                                     egress_fetch_rd_valid,
    input  logic                  [TXBUF_ADDR_W-1:0] egress_fetch_rd_addr,
    output logic                  [      BEAT_W-1:0] fetch_egress_rd_data
);

  localparam int unsigned DESC_IDX_W = $clog2(DESC_DEPTH);
  localparam int unsigned DESC_PTR_W = DESC_IDX_W + 1;
  localparam int unsigned BEAT_ADDR_W = ADDR_W - BEAT_SHIFT;
  localparam int unsigned PAGE_BEATS = (1 << PAGE_SHIFT) / BEAT_BYTES;
  localparam int unsigned PAGE_IDX_W = PAGE_SHIFT - BEAT_SHIFT;
  localparam int unsigned PAGE_W = ADDR_W - PAGE_SHIFT;
  localparam int unsigned PAGE_LEFT_W = PAGE_IDX_W + 1;
  localparam int unsigned HEADER_RAM_W = 256;
  localparam int unsigned SIDE_RAM_W = 64;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;

  typedef struct packed {
    logic [QP_W-1:0]      qp;
    logic [QPN_W-1:0]     remote_qpn;
    ina_rdma_opcode_e     opcode;
    logic                 ack_req;
    logic [PSN_W-1:0]     psn;
    logic [MSN_W-1:0]     msn;
    logic [ADDR_W-1:0]    remote_addr;
    logic [OFFSET_W-1:0]  offset;
    logic [PAY_LEN_W-1:0] pay_length;
    logic [MSG_LEN_W-1:0] msg_length;
    logic [IMM_W-1:0]     immediate;
  } header_entry_t;

  typedef struct packed {
    logic [BEAT_ADDR_W-1:0] beat_addr;
    logic [BEAT_IDX_W-1:0]  last_beat;
  } read_entry_t;

  typedef struct packed {
    logic [QP_W-1:0]       qp;
    logic [PSN_W-1:0]      psn;
    logic [BEAT_IDX_W-1:0] last_beat;
  } return_entry_t;

  localparam int unsigned HEADER_PAD_W = HEADER_RAM_W - $bits(header_entry_t);
  localparam int unsigned RETURN_PAD_W = SIDE_RAM_W - $bits(return_entry_t);

  // Descriptor writes
  logic                                     accept;
  logic                  [  DESC_PTR_W-1:0] wr_ptr_q;
  header_entry_t                            accept_header;
  read_entry_t                              accept_read;
  return_entry_t                            accept_return;

  // Read master side
  logic                  [  DESC_PTR_W-1:0] read_ptr_q;
  logic                                     read_head_valid_q;
  logic                                     read_fetch;
  logic                                     read_pop;
  read_entry_t                              read_head;
  logic                  [  PAGE_IDX_W-1:0] read_page_index;
  logic                  [ PAGE_LEFT_W-1:0] read_page_left;
  logic                                     read_split;
  logic                                     ar_load;
  logic                                     ar_valid_q;
  logic                  [      ADDR_W-1:0] ar_addr_q;
  logic                  [  BEAT_IDX_W-1:0] ar_last_q;
  logic                                     second_valid_q;
  logic                  [      PAGE_W-1:0] second_page_q;
  logic                  [  BEAT_IDX_W-1:0] second_last_q;
  logic                                     r_ready_q;

  // Return side
  logic                                     r_valid_q;
  logic                  [      BEAT_W-1:0] r_data_q;
  logic                                     r_error_q;
  logic                  [TXBUF_ADDR_W-1:0] ring_wr_ptr_q;
  logic                  [  DESC_PTR_W-1:0] return_ptr_q;
  logic                                     return_head_valid_q;
  logic                                     return_fetch;
  logic                                     return_pop;
  return_entry_t                            return_head;
  logic                  [  BEAT_IDX_W-1:0] return_beat_q;
  logic                                     return_error_q;
  logic                                     return_error;
  logic                  [  DESC_PTR_W-1:0] complete_ptr_q;
  logic                  [  DESC_DEPTH-1:0] error_flag_q;
  logic                                     read_done_valid_q;
  logic                  [        QP_W-1:0] read_done_qp_q;
  logic                                     fetch_error_valid_q;
  ina_rdma_fetch_error_t                    fetch_error_q;

  // Egress side
  logic                  [  DESC_PTR_W-1:0] egress_ptr_q;
  logic                                     egress_head_valid_q;
  logic                                     egress_head_error_q;
  logic                                     egress_fetch;
  header_entry_t                            egress_head;

  // RAM words, with pad bits that are never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  [HEADER_RAM_W-1:0] header_rd_word;
  logic                  [  SIDE_RAM_W-1:0] return_rd_word;
  /* verilator lint_on UNUSEDSIGNAL */

  // Descriptor of a packet sent
  assign accept = req_tx_send_done_valid && req_tx_send_done.sent;

  always_comb begin
    accept_header.qp          = req_tx_pkt.qp;
    accept_header.remote_qpn  = req_tx_pkt.remote_qpn;
    accept_header.opcode      = req_tx_pkt.opcode;
    accept_header.ack_req     = req_tx_pkt.ack_req;
    accept_header.psn         = req_tx_pkt.psn;
    accept_header.msn         = req_tx_pkt.msn;
    accept_header.remote_addr = req_tx_pkt.remote_addr;
    accept_header.offset      = req_tx_pkt.offset;
    accept_header.pay_length  = req_tx_pkt.pay_length;
    accept_header.msg_length  = req_tx_pkt.msg_length;
    accept_header.immediate   = req_tx_pkt.immediate;
    accept_read.beat_addr     = req_tx_pkt.local_addr[ADDR_W-1:BEAT_SHIFT];
    accept_read.last_beat     = BEAT_IDX_W'(req_tx_pkt.beats - 1'b1);
    accept_return.qp          = req_tx_pkt.qp;
    accept_return.psn         = req_tx_pkt.psn;
    accept_return.last_beat   = accept_read.last_beat;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
    end else if (accept) begin
      wr_ptr_q <= wr_ptr_q + 1'b1;
    end
  end

  ina_ram_1r1w #(
      .WIDTH(HEADER_RAM_W),
      .DEPTH(DESC_DEPTH)
  ) u_header_ram (
      .clk    (clk),
      .wr_en  (accept),
      .wr_addr(wr_ptr_q[DESC_IDX_W-1:0]),
      .wr_data({HEADER_PAD_W'(0), accept_header}),
      .rd_en  (egress_fetch),
      .rd_addr(egress_ptr_q[DESC_IDX_W-1:0]),
      .rd_data(header_rd_word)
  );

  ina_ram_1r1w #(
      .WIDTH(SIDE_RAM_W),
      .DEPTH(DESC_DEPTH)
  ) u_read_ram (
      .clk    (clk),
      .wr_en  (accept),
      .wr_addr(wr_ptr_q[DESC_IDX_W-1:0]),
      .wr_data(accept_read),
      .rd_en  (read_fetch),
      .rd_addr(read_ptr_q[DESC_IDX_W-1:0]),
      .rd_data(read_head)
  );

  ina_ram_1r1w #(
      .WIDTH(SIDE_RAM_W),
      .DEPTH(DESC_DEPTH)
  ) u_return_ram (
      .clk    (clk),
      .wr_en  (accept),
      .wr_addr(wr_ptr_q[DESC_IDX_W-1:0]),
      .wr_data({RETURN_PAD_W'(0), accept_return}),
      .rd_en  (return_fetch),
      .rd_addr(return_ptr_q[DESC_IDX_W-1:0]),
      .rd_data(return_rd_word)
  );

  // Each reader keeps its next entry in the RAM's own output register, and
  // reads the one after in the cycle that it takes the current one.

  // Read master head
  assign read_fetch = (read_ptr_q != wr_ptr_q) && (!read_head_valid_q || read_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ptr_q        <= '0;
      read_head_valid_q <= 1'b0;
    end else begin
      if (read_fetch) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      if (read_fetch || read_pop) begin
        read_head_valid_q <= read_fetch;
      end
    end
  end

  // Split at a 4 KiB page
  assign read_page_index = read_head.beat_addr[PAGE_IDX_W-1:0];
  assign read_page_left  = PAGE_LEFT_W'(PAGE_BEATS) - PAGE_LEFT_W'(read_page_index);
  assign read_split      = PAGE_LEFT_W'(read_head.last_beat) >= read_page_left;

  // Address channel
  assign ar_load         = !ar_valid_q || m_axi_arready;
  assign read_pop        = ar_load && !second_valid_q && read_head_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q     <= 1'b0;
      second_valid_q <= 1'b0;
    end else if (ar_load) begin
      ar_valid_q     <= second_valid_q || read_head_valid_q;
      second_valid_q <= !second_valid_q && read_head_valid_q && read_split;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load && second_valid_q) begin
      ar_addr_q <= {second_page_q, PAGE_SHIFT'(0)};
      ar_last_q <= second_last_q;
    end else if (read_pop) begin
      ar_addr_q <= {read_head.beat_addr, BEAT_SHIFT'(0)};
      ar_last_q <= read_split ? BEAT_IDX_W'(read_page_left - 1'b1) : read_head.last_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (read_pop) begin
      second_page_q <= read_head.beat_addr[BEAT_ADDR_W-1:PAGE_IDX_W] + 1'b1;
      second_last_q <= BEAT_IDX_W'(PAGE_LEFT_W'(read_head.last_beat) - read_page_left);
    end
  end

  assign m_axi_arvalid = ar_valid_q;
  assign m_axi_araddr  = ar_addr_q;
  assign m_axi_arlen   = AXI_LEN_W'(ar_last_q);
  assign m_axi_arsize  = 3'(AXI_SIZE_BEAT);
  assign m_axi_arburst = AXI_BURST_INCR;

  // Read data always has its room, so it is never held off
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_ready_q <= 1'b0;
    end else begin
      r_ready_q <= 1'b1;
    end
  end

  assign m_axi_rready = r_ready_q;

  // Return beats, registered off the port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= m_axi_rvalid && r_ready_q;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_rvalid && r_ready_q) begin
      r_data_q  <= m_axi_rdata;
      r_error_q <= (m_axi_rresp != AXI_RESP_OKAY);
    end
  end

  // Return head
  assign return_head  = return_entry_t'(return_rd_word[$bits(return_entry_t)-1:0]);
  assign return_pop   = r_valid_q && (return_beat_q == return_head.last_beat);
  assign return_fetch = (return_ptr_q != wr_ptr_q) && (!return_head_valid_q || return_pop);
  assign return_error = return_error_q || r_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_ptr_q        <= '0;
      return_head_valid_q <= 1'b0;
    end else begin
      if (return_fetch) begin
        return_ptr_q <= return_ptr_q + 1'b1;
      end
      if (return_fetch || return_pop) begin
        return_head_valid_q <= return_fetch;
      end
    end
  end

  // Beat count and error of the packet being returned
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_beat_q  <= '0;
      return_error_q <= 1'b0;
      ring_wr_ptr_q  <= '0;
    end else if (r_valid_q) begin
      return_beat_q  <= return_pop ? '0 : return_beat_q + 1'b1;
      return_error_q <= return_error && !return_pop;
      ring_wr_ptr_q  <= ring_wr_ptr_q + 1'b1;
    end
  end

  // Packet complete
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      complete_ptr_q <= '0;
    end else if (return_pop) begin
      complete_ptr_q <= complete_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_flag_q <= '0;
    end else if (return_pop) begin
      error_flag_q[complete_ptr_q[DESC_IDX_W-1:0]] <= return_error;
    end
  end

  // Read outcomes to the requester
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_done_valid_q   <= 1'b0;
      read_done_qp_q      <= '0;
      fetch_error_valid_q <= 1'b0;
      fetch_error_q       <= '0;
    end else begin
      read_done_valid_q   <= return_pop;
      fetch_error_valid_q <= return_pop && return_error;
      if (return_pop) begin
        read_done_qp_q    <= return_head.qp;
        fetch_error_q.qp  <= return_head.qp;
        fetch_error_q.psn <= return_head.psn;
      end
    end
  end

  assign tx_req_read_done_valid   = read_done_valid_q;
  assign tx_req_read_done_qp      = read_done_qp_q;
  assign tx_req_fetch_error_valid = fetch_error_valid_q;
  assign tx_req_fetch_error       = fetch_error_q;

  // Ring buffer
  ina_ram_1r1w #(
      .WIDTH(BEAT_W),
      .DEPTH(TXBUF_BEATS)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (r_valid_q),
      .wr_addr(ring_wr_ptr_q),
      .wr_data(r_data_q),
      .rd_en  (egress_fetch_rd_valid),
      .rd_addr(egress_fetch_rd_addr),
      .rd_data(fetch_egress_rd_data)
  );

  // Egress head, complete packets only
  assign egress_fetch = (egress_ptr_q != complete_ptr_q)
                        && (!egress_head_valid_q || egress_fetch_head_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egress_ptr_q        <= '0;
      egress_head_valid_q <= 1'b0;
      egress_head_error_q <= 1'b0;
    end else begin
      if (egress_fetch) begin
        egress_ptr_q        <= egress_ptr_q + 1'b1;
        egress_head_error_q <= error_flag_q[egress_ptr_q[DESC_IDX_W-1:0]];
      end
      if (egress_fetch || egress_fetch_head_pop) begin
        egress_head_valid_q <= egress_fetch;
      end
    end
  end

  assign egress_head = header_entry_t'(header_rd_word[$bits(header_entry_t)-1:0]);

  always_comb begin
    fetch_egress_head             = '0;
    fetch_egress_head.qp          = egress_head.qp;
    fetch_egress_head.remote_qpn  = egress_head.remote_qpn;
    fetch_egress_head.opcode      = egress_head.opcode;
    fetch_egress_head.ack_req     = egress_head.ack_req;
    fetch_egress_head.psn         = egress_head.psn;
    fetch_egress_head.msn         = egress_head.msn;
    fetch_egress_head.remote_addr = egress_head.remote_addr;
    fetch_egress_head.offset      = egress_head.offset;
    fetch_egress_head.pay_length  = egress_head.pay_length;
    fetch_egress_head.msg_length  = egress_head.msg_length;
    fetch_egress_head.immediate   = egress_head.immediate;
    fetch_egress_head.beats       = egress_head.pay_length[PAY_LEN_W-1:BEAT_SHIFT];
  end

  assign fetch_egress_head_valid = egress_head_valid_q;
  assign fetch_egress_head_error = egress_head_error_q;

endmodule
