// Bound checker of the synchronous FIFO
module ina_fifo_chk #(
    parameter int unsigned DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       push,
    input logic                       pop,
    input logic                       full,
    input logic                       empty,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  default clocking cb @(posedge clk);
  endclocking

  // The checks sample the asynchronous reset to stay quiet while it is asserted
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // Occupancy from the handshakes
  logic [COUNT_W-1:0] expected_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_count_q <= '0;
    end else begin
      expected_count_q <= expected_count_q + COUNT_W'(push && !full) - COUNT_W'(pop && !empty);
    end
  end

  a_no_push_when_full :
  assert property (push |-> !full);

  a_no_pop_when_empty :
  assert property (pop |-> !empty);

  a_count :
  assert property (count == expected_count_q);

  a_full :
  assert property (full == (count == COUNT_W'(DEPTH)));

  a_empty :
  assert property (empty == (count == '0));

  a_controls_known :
  assert property (!$isunknown(push) && !$isunknown(pop));

  c_full :
  cover property (full);

  c_push_and_pop :
  cover property (push && pop && !empty);

endmodule

bind ina_fifo ina_fifo_chk #(
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .full (full),
    .empty(empty),
    .count(count)
);
