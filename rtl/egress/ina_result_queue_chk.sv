// Result queue assertions

module ina_result_queue_chk
  import ina_pkg::*;
#(
    parameter int unsigned DEPTH = RESULT_QUEUE_DEPTH,
    parameter int unsigned INDEX_W = 7,
    parameter int unsigned FILL_W = 8,
    parameter int unsigned FLOW_COUNT_W = 8
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             push_valid,
    input ina_send_desc_t                                   push_desc,
    input logic                                             pop,
    input logic                                             head_valid,
    input ina_send_desc_t                                   head_desc,
    input logic                                             release_valid,
    input logic           [   SLOT_W-1:0]                   release_slot,
    input logic           [   FLOW_W-1:0]                   release_flow,
    input logic           [NUM_SLOTS-1:0]                   slot_pending,
    input logic           [NUM_FLOWS-1:0]                   flow_pending,
    input logic           [   FILL_W-1:0]                   fill_q,
    input logic                                             fetch_valid_q,
    input logic           [NUM_FLOWS-1:0][FLOW_COUNT_W-1:0] flow_count_q
);

  localparam int unsigned TOTAL_W = FILL_W + 1;

  // Descriptors taken by the stream whose last beat has not left yet
  logic           [TOTAL_W-1:0] streaming_q;
  logic           [TOTAL_W-1:0] held;
  logic           [TOTAL_W-1:0] pending_count;
  logic           [TOTAL_W-1:0] flow_count_sum;

  // Descriptors in push order, to check the head against
  logic           [INDEX_W-1:0] order_write_q;
  logic           [INDEX_W-1:0] order_read_q;
  ina_send_desc_t [  DEPTH-1:0] order_desc_q;
  logic                         head_load_q;

  default clocking cb @(posedge clk);
  endclocking

  // The checks sample the asynchronous reset to stay quiet while it is asserted
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      streaming_q <= '0;
    end else if (pop != release_valid) begin
      streaming_q <= pop ? streaming_q + 1'b1 : streaming_q - 1'b1;
    end
  end

  assign held = TOTAL_W'(fill_q) + TOTAL_W'(fetch_valid_q) + TOTAL_W'(head_valid);

  always_comb begin
    pending_count = '0;
    for (int unsigned slot = 0; slot < NUM_SLOTS; slot++) begin
      pending_count = pending_count + TOTAL_W'(slot_pending[slot]);
    end
  end

  always_comb begin
    flow_count_sum = '0;
    for (int unsigned flow = 0; flow < NUM_FLOWS; flow ++) begin
      flow_count_sum = flow_count_sum + TOTAL_W'(flow_count_q[flow]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_write_q <= '0;
      order_read_q  <= '0;
      for (int unsigned index = 0; index < DEPTH; index++) begin
        order_desc_q[index] <= '0;
      end
      head_load_q <= 1'b0;
    end else begin
      head_load_q <= fetch_valid_q;
      if (push_valid) begin
        order_desc_q[order_write_q] <= push_desc;
        order_write_q <= order_write_q + 1'b1;
      end
      if (head_load_q) begin
        order_read_q <= order_read_q + 1'b1;
      end
    end
  end

  // Room and one send per slot
  a_no_push_when_full :
  assert property (push_valid |-> (held < TOTAL_W'(DEPTH)));

  a_push_slot_not_pending :
  assert property (push_valid |-> !slot_pending[push_desc.slot]);

  a_release_slot_pending :
  assert property (release_valid |-> slot_pending[release_slot]);

  // Pending bits against the queue contents
  a_pending_matches_queue :
  assert property (pending_count == held + streaming_q);

  a_flow_counts_match :
  assert property (flow_count_sum == pending_count);

  a_release_flow_pending :
  assert property (release_valid |-> flow_pending[release_flow]);

  a_head_pending :
  assert property (head_valid |-> slot_pending[head_desc.slot]);

  // Every descriptor reaches the head whole and in push order
  a_head_in_push_order :
  assert property (head_load_q |-> head_valid && (head_desc == order_desc_q[order_read_q]));

  a_head_held :
  assert property (head_valid && !pop |=> head_valid && $stable(head_desc));

  a_pop_valid_head :
  assert property (pop |-> head_valid);

  a_fill_bound :
  assert property (fill_q <= FILL_W'(DEPTH));

  /* verilator lint_off SYNCASYNCNET */
  a_reset_empty :
  assert property (disable iff (1'b0) !rst_n |->
    !head_valid && (slot_pending == '0) && (flow_pending == '0));
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind ina_result_queue ina_result_queue_chk #(
    .DEPTH(DEPTH),
    .INDEX_W(INDEX_W),
    .FILL_W(FILL_W),
    .FLOW_COUNT_W(FLOW_COUNT_W)
) u_result_queue_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .push_valid   (sched_queue_push_valid),
    .push_desc    (sched_queue_push_desc),
    .pop          (stream_queue_pop),
    .head_valid   (queue_stream_head_valid),
    .head_desc    (queue_stream_head_desc),
    .release_valid(stream_queue_release_valid),
    .release_slot (stream_queue_release_slot),
    .release_flow (stream_queue_release_flow),
    .slot_pending (queue_egress_slot_pending),
    .flow_pending (queue_egress_flow_pending),
    .fill_q       (fill_q),
    .fetch_valid_q(fetch_valid_q),
    .flow_count_q (flow_count_q)
);
