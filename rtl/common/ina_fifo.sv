// Synchronous first-word-fall-through FIFO in flops
module ina_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       push,
    input  logic [          WIDTH-1:0] push_data,
    input  logic                       pop,
    output logic [          WIDTH-1:0] pop_data,
    output logic                       full,
    output logic                       empty,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] PTR_LAST = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] COUNT_FULL = COUNT_W'(DEPTH);

  logic [WIDTH-1:0] storage_q[DEPTH];
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_d;
  logic full_q;
  logic empty_q;
  logic push_accept;
  logic pop_accept;

  // A push into a full FIFO or a pop from an empty one is ignored here and
  // flagged by the bound checker.
  assign push_accept = push && !full_q;
  assign pop_accept  = pop && !empty_q;

  always_comb begin
    count_d = count_q;
    if (push_accept && !pop_accept) begin
      count_d = count_q + COUNT_W'(1);
    end else if (pop_accept && !push_accept) begin
      count_d = count_q - COUNT_W'(1);
    end
  end

  // Storage
  always_ff @(posedge clk) begin
    if (push_accept) begin
      storage_q[wr_ptr_q] <= push_data;
    end
  end

  // Pointers and occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
    end else if (push_accept) begin
      wr_ptr_q <= (wr_ptr_q == PTR_LAST) ? '0 : wr_ptr_q + PTR_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
    end else if (pop_accept) begin
      rd_ptr_q <= (rd_ptr_q == PTR_LAST) ? '0 : rd_ptr_q + PTR_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      full_q  <= 1'b0;
      empty_q <= 1'b1;
    end else if (push_accept || pop_accept) begin
      count_q <= count_d;
      full_q  <= (count_d == COUNT_FULL);
      empty_q <= (count_d == '0);
    end
  end

  assign pop_data = storage_q[rd_ptr_q];
  assign full     = full_q;
  assign empty    = empty_q;
  assign count    = count_q;

endmodule
