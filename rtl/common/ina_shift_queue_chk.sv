// Shift queue assertions
module ina_shift_queue_chk #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 8
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        push,
    input logic [WIDTH-1:0]            push_data,
    input logic                        pop,
    input logic [DEPTH-1:0]            entry_valid,
    input logic [DEPTH-1:0][WIDTH-1:0] entry_data
);

  int               count_q;
  int               landing;
  logic [DEPTH-1:0] count_valid;

  default clocking cb @(posedge clk);
  endclocking

  // The checks sample the asynchronous reset to stay quiet while it is asserted
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // Pushes minus pops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= 0;
    end else begin
      count_q <= count_q + int'(push) - int'(pop);
    end
  end

  always_comb begin
    for (int index = 0; index < DEPTH; index++) begin
      count_valid[index] = (index < count_q);
    end
  end

  assign landing = count_q - int'(pop);

  // Push and pop rules
  a_push_not_full :
  assert property (push && (&entry_valid) |-> pop);

  a_pop_not_empty :
  assert property (pop |-> entry_valid[0]);

  // Occupancy, with the valid bits contiguous from entry 0
  a_occupancy :
  assert property (entry_valid == count_valid);

  // Order: entries move down by one on a pop, hold otherwise, and a push
  // lands right behind the last entry left after the pop
  for (genvar index = 0; index < DEPTH; index++) begin : g_entry
    if (index < DEPTH - 1) begin : g_shift
      a_shift_on_pop :
      assert property (pop && entry_valid[index+1] |=> entry_data[index] == $past(
          entry_data[index+1]
      ));
    end

    a_hold :
    assert property (!pop && entry_valid[index] |=> entry_data[index] == $past(entry_data[index]));

    a_push_lands :
    assert property (push && (landing == index) |=> entry_data[index] == $past(push_data));
  end

  // Cases the tests should reach
  c_full :
  cover property (&entry_valid);

  c_push_pop_full :
  cover property (push && pop && (&entry_valid));

  c_push_pop_one :
  cover property (push && pop && (entry_valid == DEPTH'(1)));

endmodule

bind ina_shift_queue ina_shift_queue_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_shift_queue_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .push       (push),
    .push_data  (push_data),
    .pop        (pop),
    .entry_valid(entry_valid),
    .entry_data (entry_data)
);
