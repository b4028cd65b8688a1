// Flags and counts beside the requester's pipeline
//
// The write stage keeps the scheduler's pending flags and the completion and
// read flags of every QP. Returned reads and packets leaving the transmit path
// are counted here as they come, because they are not operations, and the
// quiet flag of a QP is high while neither its reads nor its packets are out.
module ina_rdma_req_flags
  import ina_rdma_pkg::*;
  import ina_rdma_req_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // Write stage
    input  logic                           wr_valid,
    input  logic [   QP_W-1:0]             wr_qp,
    input  logic                           wr_pending,
    input  logic                           wr_cq_due_set,
    input  logic                           wr_cq_due_clear,
    input  logic                           wr_wait_reads_set,
    input  logic [ READ_W-1:0]             wr_reads_sampled,
    input  logic                           wr_packet_sent,
    input  logic [NUM_QPS-1:0][READ_W-1:0] reads_issued,
    // Completion operation picked
    input  logic                           pick_send,
    input  logic [   QP_W-1:0]             pick_qp,
    input  logic                           send_in_decide,
    input  logic [   QP_W-1:0]             decide_qp,
    input  logic                           pick_completion,
    input  logic [   QP_W-1:0]             completion_qp,
    // Transmit path
    input  logic                           tx_req_read_done_valid,
    input  logic [   QP_W-1:0]             tx_req_read_done_qp,
    input  logic                           tx_req_pkt_done_valid,
    input  logic [   QP_W-1:0]             tx_req_pkt_done_qp,
    // Flags
    output logic [NUM_QPS-1:0]             req_tx_pending,
    output logic [NUM_QPS-1:0]             cq_due,
    output logic [NUM_QPS-1:0][READ_W-1:0] reads_returned,
    output logic [NUM_QPS-1:0]             req_ctrl_quiet
);

  logic [NUM_QPS-1:0]                 pending_q;
  logic [NUM_QPS-1:0]                 cq_due_q;
  logic [NUM_QPS-1:0]                 wait_reads_q;
  logic [NUM_QPS-1:0][    READ_W-1:0] returned_q;
  logic [NUM_QPS-1:0][TX_COUNT_W-1:0] tx_count_q;
  logic [NUM_QPS-1:0]                 quiet_q;
  logic                               wr_read_moved;

  // A read that returned after the write stage's sample can be the one that
  // the head waited for, so the completion flag is set at once then
  assign wr_read_moved = (returned_q[wr_qp] != wr_reads_sampled)
      || (tx_req_read_done_valid && (tx_req_read_done_qp == wr_qp));

  for (genvar qp = 0; qp < NUM_QPS; qp++) begin : g_qp
    logic here;
    logic read_here;
    logic packet_here;
    logic pick_here;
    logic send_here;
    logic send_decided_here;
    logic wait_set;
    logic wake;

    assign here = wr_valid && (wr_qp == QP_W'(qp));
    assign read_here = tx_req_read_done_valid && (tx_req_read_done_qp == QP_W'(qp));
    assign packet_here = tx_req_pkt_done_valid && (tx_req_pkt_done_qp == QP_W'(qp));
    assign pick_here = pick_completion && (completion_qp == QP_W'(qp));
    assign send_here = pick_send && (pick_qp == QP_W'(qp));
    assign send_decided_here = send_in_decide && (decide_qp == QP_W'(qp));
    assign wait_set = here && wr_wait_reads_set && !wr_read_moved;
    assign wake = (here && wr_wait_reads_set && wr_read_moved) || (wait_reads_q[qp] && read_here);

    // Pending flag, dropped while a send operation of the QP is on its way,
    // which decides it again, so that the scheduler offers no stale sends
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q[qp] <= 1'b0;
      end else if (send_here) begin
        pending_q[qp] <= 1'b0;
      end else if (here) begin
        pending_q[qp] <= wr_pending && !send_decided_here;
      end
    end

    // Completion flag, cleared when its operation is picked
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cq_due_q[qp] <= 1'b0;
      end else if (pick_here || (here && wr_cq_due_clear)) begin
        cq_due_q[qp] <= 1'b0;
      end else if ((here && wr_cq_due_set) || wake) begin
        cq_due_q[qp] <= 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_reads_q[qp] <= 1'b0;
      end else if ((here && wr_cq_due_clear) || wake || wait_set) begin
        wait_reads_q[qp] <= wait_set && !(here && wr_cq_due_clear);
      end
    end

    // Returned reads and packets in the transmit path
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        returned_q[qp] <= '0;
      end else if (read_here) begin
        returned_q[qp] <= returned_q[qp] + READ_W'(1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tx_count_q[qp] <= '0;
      end else if ((here && wr_packet_sent) != packet_here) begin
        tx_count_q[qp] <= packet_here ? tx_count_q[qp] - TX_COUNT_W'(1)
            : tx_count_q[qp] + TX_COUNT_W'(1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        quiet_q[qp] <= 1'b1;
      end else begin
        quiet_q[qp] <= (reads_issued[qp] == returned_q[qp]) && (tx_count_q[qp] == '0);
      end
    end
  end

  assign req_tx_pending = pending_q;
  assign cq_due         = cq_due_q;
  assign reads_returned = returned_q;
  assign req_ctrl_quiet = quiet_q;

endmodule
