// Result descriptor queue of the egress
//
// Descriptors of completing and abort passes wait here in push order until the
// stream master takes them. They sit in a RAM ring, and the head is fetched
// ahead into flops, so the stream master sees it straight from a register. A
// pending bit per slot and a pending count per flow are raised by the push and
// lowered when the last beat of that send leaves the port, which answers the
// slot and flow queries by index. The scheduler never pushes a slot that is
// pending, so a ring of NUM_SLOTS entries cannot overflow and the queue needs
// no ready.
module ina_result_queue
  import ina_pkg::*;
#(
    parameter int unsigned DEPTH = RESULT_QUEUE_DEPTH
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // Push from the scheduler's descriptor register
    input  logic                           sched_queue_push_valid,
    input  ina_send_desc_t                 sched_queue_push_desc,
    // Head
    input  logic                           stream_queue_pop,
    output logic                           queue_stream_head_valid,
    output ina_send_desc_t                 queue_stream_head_desc,
    // Last beat of a result or aborted send at the port
    input  logic                           stream_queue_release_valid,
    input  logic           [   SLOT_W-1:0] stream_queue_release_slot,
    input  logic           [   FLOW_W-1:0] stream_queue_release_flow,
    // Slots and flows with a result send queued or streaming
    output logic           [NUM_SLOTS-1:0] queue_egress_slot_pending,
    output logic           [NUM_FLOWS-1:0] queue_egress_flow_pending
);

  localparam int unsigned INDEX_W = $clog2(DEPTH);
  localparam int unsigned FILL_W = $clog2(DEPTH + 1);
  localparam int unsigned DESC_W = $bits(ina_send_desc_t);
  localparam int unsigned WORD_W = 64;
  localparam int unsigned RING_W = ((DESC_W + WORD_W - 1) / WORD_W) * WORD_W;
  localparam int unsigned FLOW_COUNT_W = $clog2(NUM_SLOTS + 1);

  if (DEPTH != (1 << INDEX_W)) begin : g_depth_check
    $fatal(1, "ina_result_queue: DEPTH %0d is not a power of two", DEPTH);
  end

  // Ring
  logic           [  INDEX_W-1:0]                   write_index_q;
  logic           [  INDEX_W-1:0]                   read_index_q;
  logic           [   FILL_W-1:0]                   fill_q;
  logic           [   RING_W-1:0]                   ring_wr_data;
  // Only the descriptor bits of a ring word are read back
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [   RING_W-1:0]                   ring_rd_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // Fetch and head
  logic                                             fetch;
  logic                                             fetch_valid_q;
  logic                                             head_valid_q;
  ina_send_desc_t                                   head_desc_q;

  // Pending slots
  logic           [NUM_SLOTS-1:0]                   pending_q;
  logic           [NUM_SLOTS-1:0]                   pending_set;
  logic           [NUM_SLOTS-1:0]                   pending_clear;

  // Pending sends per flow
  logic           [NUM_FLOWS-1:0][FLOW_COUNT_W-1:0] flow_count_q;

  // The fetch reads the ring only when the head will be free as its data
  // arrives, so the RAM output never has to be held.
  assign fetch = (fill_q != '0) && !fetch_valid_q && (!head_valid_q || stream_queue_pop);

  // Ring pointers and fill
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_index_q <= '0;
    end else if (sched_queue_push_valid) begin
      write_index_q <= write_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_index_q <= '0;
    end else if (fetch) begin
      read_index_q <= read_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (sched_queue_push_valid != fetch) begin
      fill_q <= sched_queue_push_valid ? fill_q + 1'b1 : fill_q - 1'b1;
    end
  end

  assign ring_wr_data = RING_W'(sched_queue_push_desc);

  ina_ram_1r1w #(
      .WIDTH(RING_W),
      .DEPTH(DEPTH)
  ) u_ring (
      .clk    (clk),
      .wr_en  (sched_queue_push_valid),
      .wr_addr(write_index_q),
      .wr_data(ring_wr_data),
      .rd_en  (fetch),
      .rd_addr(read_index_q),
      .rd_data(ring_rd_data)
  );

  // Head register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid_q <= 1'b0;
    end else begin
      fetch_valid_q <= fetch;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else if (fetch_valid_q || stream_queue_pop) begin
      head_valid_q <= fetch_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_desc_q <= '0;
    end else if (fetch_valid_q) begin
      head_desc_q <= ina_send_desc_t'(ring_rd_data[DESC_W-1:0]);
    end
  end

  assign queue_stream_head_valid = head_valid_q;
  assign queue_stream_head_desc  = head_desc_q;

  // Pending bit per slot
  always_comb begin
    pending_set   = '0;
    pending_clear = '0;
    if (sched_queue_push_valid) begin
      pending_set[sched_queue_push_desc.slot] = 1'b1;
    end
    if (stream_queue_release_valid) begin
      pending_clear[stream_queue_release_slot] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if (sched_queue_push_valid || stream_queue_release_valid) begin
      pending_q <= (pending_q & ~pending_clear) | pending_set;
    end
  end

  assign queue_egress_slot_pending = pending_q;

  // Pending count per flow
  for (genvar flow = 0; flow < NUM_FLOWS; flow ++) begin : g_flow
    logic count_up;
    logic count_down;

    assign count_up   = sched_queue_push_valid && (sched_queue_push_desc.flow == FLOW_W'(unsigned'(flow)));
    assign count_down = stream_queue_release_valid && (stream_queue_release_flow == FLOW_W'(unsigned'(flow)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flow_count_q[flow] <= '0;
      end else if (count_up != count_down) begin
        flow_count_q[flow] <= count_up ? flow_count_q[flow] + 1'b1 : flow_count_q[flow] - 1'b1;
      end
    end

    assign queue_egress_flow_pending[flow] = (flow_count_q[flow] != '0);
  end

endmodule
