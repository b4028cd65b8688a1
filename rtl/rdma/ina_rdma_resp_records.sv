// Completion records of messages with an immediate, and the receive completion
// One RAM per MSN mod 8 holds every QP's record of that index, so S1 reads all
// eight records of its QP and S2 picks the one of the first pending immediate
// end. S3 writes a record when a packet that ends such a message is accepted.
module ina_rdma_resp_records
  import ina_rdma_pkg::*;
  import ina_rdma_resp_pkg::*;
(
    input  logic                          clk,
    // S1 read
    input  logic                          read_valid,
    input  logic          [     QP_W-1:0] read_qp,
    // S2 completion
    input  logic          [     QP_W-1:0] decide_qp,
    input  logic          [ RECORD_W-1:0] decide_record,
    input  logic          [    MSN_W-1:0] decide_msn_done,
    output ina_rdma_cqe_t                 cqe,
    // S3 write
    input  logic                          write_valid,
    input  logic          [     QP_W-1:0] write_qp,
    input  logic          [ RECORD_W-1:0] write_record,
    input  logic          [    IMM_W-1:0] write_immediate,
    input  logic          [MSG_LEN_W-1:0] write_length
);

  localparam int unsigned RAM_W = 64;
  localparam int unsigned RAM_DEPTH = 128;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);

  typedef struct packed {
    logic                 spare;
    logic [MSG_LEN_W-1:0] length;
    logic [IMM_W-1:0]     immediate;
  } record_t;

  record_t                           write_data;
  logic    [ RECORDS-1:0][RAM_W-1:0] read_data;
  /* verilator lint_off UNUSEDSIGNAL */
  record_t                           picked;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [RECORD_W-1:0]            record_gap;

  assign write_data = '{spare: 1'b0, length: write_length, immediate: write_immediate};

  // A RAM that S3 writes at the QP being read skips its read, so no RAM sees a
  // read and a write of one address in a cycle. The record being written
  // belongs to a packet not yet placed, so S2 never needs it.
  for (genvar index = 0; index < RECORDS; index++) begin : g_record
    logic write_here;
    logic read_here;
    assign write_here = write_valid && (write_record == RECORD_W'(index));
    assign read_here  = read_valid && !(write_here && (write_qp == read_qp));

    ina_ram_1r1w #(
        .WIDTH(RAM_W),
        .DEPTH(RAM_DEPTH)
    ) u_record (
        .clk    (clk),
        .wr_en  (write_here),
        .wr_addr(RAM_ADDR_W'(write_qp)),
        .wr_data(write_data),
        .rd_en  (read_here),
        .rd_addr(RAM_ADDR_W'(read_qp)),
        .rd_data(read_data[index])
    );
  end

  assign picked = record_t'(read_data[decide_record]);

  // The message's MSN is the one above the last completed MSN with the
  // record's index as its low bits. The MSN read in S1 may miss the two
  // operations ahead, which is exact while a sender has at most eight messages
  // outstanding, as the records already require.
  assign record_gap = decide_record - decide_msn_done[RECORD_W-1:0] - RECORD_W'(1);

  always_comb begin
    cqe           = '0;
    cqe.kind      = CQE_RECV;
    cqe.qp        = decide_qp;
    cqe.status    = CQE_OK;
    cqe.msn       = decide_msn_done + MSN_W'(1) + MSN_W'(record_gap);
    cqe.immediate = picked.immediate;
    cqe.length    = picked.length;
  end

endmodule
