// Send descriptor queue with every entry visible
//
// A push waits one cycle in an input stage and then enters the shift queue.
// The stage and every entry are flops with their own valid bit, so the egress
// compares all of them against the slot and flow queries. The registered ready
// promises room for one push in the next cycle without counting that cycle's
// pop.
module ina_send_queue
  import ina_pkg::*;
#(
    parameter int unsigned DEPTH = 8
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // Push side
    input  logic                       commit_queue_push_valid,
    input  ina_send_desc_t             commit_queue_push_desc,
    output logic                       queue_commit_push_ready,
    // Head
    input  logic                       stream_queue_pop,
    output logic                       queue_stream_head_valid,
    output ina_send_desc_t             queue_stream_head_desc,
    // Input stage and every entry
    output logic                       queue_egress_stage_valid,
    output ina_send_desc_t             queue_egress_stage_desc,
    output logic           [DEPTH-1:0] queue_egress_entry_valid,
    output ina_send_desc_t [DEPTH-1:0] queue_egress_entry_desc
);

  localparam int unsigned DESC_W = $bits(ina_send_desc_t);

  logic                       stage_valid_q;
  ina_send_desc_t             stage_desc_q;
  logic           [DEPTH-1:0] queue_valid_q;
  ina_send_desc_t [DEPTH-1:0] queue_desc_q;
  logic           [DEPTH-1:0] shifted_valid;
  logic           [DEPTH-1:0] next_valid;

  // Input stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= commit_queue_push_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (commit_queue_push_valid) begin
      stage_desc_q <= commit_queue_push_desc;
    end
  end

  ina_shift_queue #(
      .DEPTH(DEPTH),
      .WIDTH(DESC_W)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (stage_valid_q),
      .push_data  (stage_desc_q),
      .pop        (stream_queue_pop),
      .entry_valid(queue_valid_q),
      .entry_data (queue_desc_q)
  );

  // Occupancy after this cycle's pop and push, contiguous from entry 0
  assign shifted_valid = stream_queue_pop ? {1'b0, queue_valid_q[DEPTH-1:1]} : queue_valid_q;
  assign next_valid = shifted_valid | ({shifted_valid[DEPTH-2:0], 1'b1} & {DEPTH{stage_valid_q}});

  // Room for one more push counts the one now in the stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_commit_push_ready <= 1'b0;
    end else begin
      queue_commit_push_ready <= !next_valid[DEPTH-1] && !(commit_queue_push_valid && next_valid[DEPTH-2]);
    end
  end

  assign queue_stream_head_valid  = queue_valid_q[0];
  assign queue_stream_head_desc   = queue_desc_q[0];
  assign queue_egress_stage_valid = stage_valid_q;
  assign queue_egress_stage_desc  = stage_desc_q;
  assign queue_egress_entry_valid = queue_valid_q;
  assign queue_egress_entry_desc  = queue_desc_q;

endmodule
