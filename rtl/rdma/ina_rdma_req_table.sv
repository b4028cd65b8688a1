// Per-QP send state table in flops, with two read ports
module ina_rdma_req_table
  import ina_rdma_pkg::*;
  import ina_rdma_req_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic    [   QP_W-1:0]             rd_qp,
    output req_qp_t                           rd_state,
    input  logic    [   QP_W-1:0]             rd_post_qp,
    output req_qp_t                           rd_post_state,
    input  logic                              wr_valid,
    input  logic    [   QP_W-1:0]             wr_qp,
    input  req_qp_t                           wr_state,
    output logic    [NUM_QPS-1:0][READ_W-1:0] reads_issued
);

  req_qp_t [NUM_QPS-1:0] table_q;

  for (genvar qp = 0; qp < NUM_QPS; qp++) begin : g_entry
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        table_q[qp] <= '0;
      end else if (wr_valid && (wr_qp == QP_W'(qp))) begin
        table_q[qp] <= wr_state;
      end
    end

    assign reads_issued[qp] = table_q[qp].reads_issued;
  end

  // A read of the QP being written takes the new state, because the entry
  // still holds the old one in that cycle. Posts get a read port of their
  // own, because their QP and valid come from the host port late in the cycle.
  assign rd_state = (wr_valid && (wr_qp == rd_qp)) ? wr_state : table_q[rd_qp];
  assign rd_post_state = (wr_valid && (wr_qp == rd_post_qp)) ? wr_state : table_q[rd_post_qp];

endmodule
