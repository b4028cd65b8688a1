// Shift queue with every entry visible
//
// Entry 0 is the head. A pop moves every entry down by one, and a push then
// fills the first entry left free, so the valid bits stay contiguous from
// entry 0 and every entry, the head included, is a flop. Users must not push
// into a full queue unless the same cycle pops, because such a push is lost.
module ina_shift_queue #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 8,
    parameter bit DATA_RESET = 1'b0
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        push,
    input  logic [WIDTH-1:0]            push_data,
    input  logic                        pop,
    output logic [DEPTH-1:0]            entry_valid,
    output logic [DEPTH-1:0][WIDTH-1:0] entry_data
);

  logic [DEPTH-1:0]            valid_q;
  logic [DEPTH-1:0]            valid_d;
  logic [DEPTH-1:0][WIDTH-1:0] data_q;
  logic [DEPTH-1:0][WIDTH-1:0] data_d;
  logic [DEPTH-1:0]            data_enable;
  logic [DEPTH-1:0]            shifted_valid;
  logic [DEPTH-1:0][WIDTH-1:0] shifted_data;
  logic [DEPTH-1:0]            write_here;

  if (DEPTH < 2) begin : g_depth_check
    $fatal(1, "ina_shift_queue: DEPTH %0d is below 2", DEPTH);
  end

  // Shift on pop
  always_comb begin
    for (int unsigned index = 0; index < DEPTH; index++) begin
      if (index == DEPTH - 1) begin
        shifted_valid[index] = pop ? 1'b0 : valid_q[index];
        shifted_data[index]  = data_q[index];
      end else begin
        shifted_valid[index] = pop ? valid_q[index+1] : valid_q[index];
        shifted_data[index]  = pop ? data_q[index+1] : data_q[index];
      end
    end
  end

  // Fill the first free entry
  always_comb begin
    for (int unsigned index = 0; index < DEPTH; index++) begin
      if (index == 0) begin
        write_here[index] = push && !shifted_valid[index];
      end else begin
        write_here[index] = push && !shifted_valid[index] && shifted_valid[index-1];
      end
      valid_d[index]     = shifted_valid[index] || write_here[index];
      data_enable[index] = pop || write_here[index];
      data_d[index]      = write_here[index] ? push_data : shifted_data[index];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  // Data flops are qualified by the valid bits and normally carry no reset.
  // A user whose entries drive block outputs resets them, so that those
  // outputs are known from reset on.
  for (genvar index = 0; index < DEPTH; index++) begin : g_entry
    if (DATA_RESET) begin : g_reset
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          data_q[index] <= '0;
        end else if (data_enable[index]) begin
          data_q[index] <= data_d[index];
        end
      end
    end else begin : g_no_reset
      always_ff @(posedge clk) begin
        if (data_enable[index]) begin
          data_q[index] <= data_d[index];
        end
      end
    end
  end

  assign entry_valid = valid_q;
  assign entry_data  = data_q;

endmodule
