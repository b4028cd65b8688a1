// Send descriptor queue with every entry visible
//
// A push is first taken into an input stage and enters the shift queue in the
// next cycle, which keeps the late push from the scheduler's decision off the
// wide entry enables. The head is always entry 0, and the stage and every
// entry are flops with their own valid bit, so the egress compares all of them
// against the slot and flow queries. The registered ready promises room for
// one push in the next cycle without counting that cycle's pop.
module ina_send_queue
  import ina_pkg::*;
#(
    parameter int unsigned DEPTH = 8
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // Push side
    input  logic                       push_valid,
    input  ina_send_desc_t             push_desc,
    output logic                       push_ready,
    // Head
    input  logic                       pop,
    output logic                       head_valid,
    output ina_send_desc_t             head_desc,
    // Input stage and every entry
    output logic                       stage_valid,
    output ina_send_desc_t             stage_desc,
    output logic           [DEPTH-1:0] entry_valid,
    output ina_send_desc_t [DEPTH-1:0] entry_desc
);

  logic                       stage_valid_q;
  ina_send_desc_t             stage_desc_q;
  logic           [DEPTH-1:0] valid_q;
  ina_send_desc_t [DEPTH-1:0] desc_q;
  logic           [DEPTH-1:0] shifted_valid;
  ina_send_desc_t [DEPTH-1:0] shifted_desc;
  logic           [DEPTH-1:0] write_here;
  logic           [DEPTH-1:0] valid_d;
  logic           [DEPTH-1:0] desc_enable;

  // Input stage, the descriptor flops load every cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= push_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage_desc_q <= push_desc;
  end

  // Shift on pop, then fill the first free entry from the stage
  always_comb begin
    for (int unsigned index = 0; index < DEPTH; index++) begin
      if (index == DEPTH - 1) begin
        shifted_valid[index] = pop ? 1'b0 : valid_q[index];
        shifted_desc[index]  = desc_q[index];
      end else begin
        shifted_valid[index] = pop ? valid_q[index+1] : valid_q[index];
        shifted_desc[index]  = pop ? desc_q[index+1] : desc_q[index];
      end
    end

    for (int unsigned index = 0; index < DEPTH; index++) begin
      if (index == 0) begin
        write_here[index] = stage_valid_q && !shifted_valid[index];
      end else begin
        write_here[index] = stage_valid_q && !shifted_valid[index] && shifted_valid[index-1];
      end
      valid_d[index]     = shifted_valid[index] || write_here[index];
      desc_enable[index] = pop || write_here[index];
    end
  end

  // Room for one more push counts the one now in the stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q    <= '0;
      push_ready <= 1'b0;
    end else begin
      valid_q    <= valid_d;
      push_ready <= !valid_d[DEPTH-1] && !(push_valid && valid_d[DEPTH-2]);
    end
  end

  // Descriptors carry no reset because every use is qualified by a valid bit
  for (genvar index = 0; index < DEPTH; index++) begin : g_entry
    always_ff @(posedge clk) begin
      if (desc_enable[index]) begin
        desc_q[index] <= write_here[index] ? stage_desc_q : shifted_desc[index];
      end
    end
  end

  assign head_valid  = valid_q[0];
  assign head_desc   = desc_q[0];
  assign stage_valid = stage_valid_q;
  assign stage_desc  = stage_desc_q;
  assign entry_valid = valid_q;
  assign entry_desc  = desc_q;

endmodule
