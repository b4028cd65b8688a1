// Receive unit: a frame claims a buffer entry only while one is free

// The payload RAM's read data is free, because no property here reads it
module ina_ram_1r1w #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 128
) (
    input  logic                     clk,
    input  logic                     wr_en,
    input  logic [$clog2(DEPTH)-1:0] wr_addr,
    input  logic [        WIDTH-1:0] wr_data,
    input  logic                     rd_en,
    input  logic [$clog2(DEPTH)-1:0] rd_addr,
    output logic [        WIDTH-1:0] rd_data
);
  (* anyseq *) logic [WIDTH-1:0] free_data;
  assign rd_data = free_data;
endmodule

module ina_formal_rdma_rx (
    input logic clk,
    input logic rst_n,
    input logic claim,
    input logic any_free
);
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  // Reset first
  always_comb if (!started) assume (!rst_n);

  always_comb if (started && rst_n) assert (!claim || any_free);
endmodule

bind ina_rdma_rx ina_formal_rdma_rx u_formal (
    .clk     (clk),
    .rst_n   (rst_n),
    .claim   (rx_claim),
    .any_free(entry_state_q[0] == ENTRY_FREE || entry_state_q[1] == ENTRY_FREE
              || entry_state_q[2] == ENTRY_FREE || entry_state_q[3] == ENTRY_FREE)
);
