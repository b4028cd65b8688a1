// Result store of the egress
//
// One folded result per slot, kept as eight beat memories of 128 x 256 bits,
// so a 512-bit group write from the datapath goes to two of them and a beat
// read to one. Per-slot flops hold the flow, sequence, valid and invalid flags
// of the stored result. A pushed result or aborted descriptor clears its
// slot's valid flag and records its flow, and the write of group 0 sets valid.
// The seq and invalid flags follow a cycle later.
module ina_result_store
  import ina_pkg::*;
#(
    parameter int unsigned LOOKUPS = 2
) (
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    // Result and aborted descriptors as they are pushed
    input  logic                                                   sched_store_clear_valid,
    input  logic           [               SLOT_W-1:0]             sched_store_clear_slot,
    input  logic           [               FLOW_W-1:0]             sched_store_clear_flow,
    // Folded groups from the datapath
    input  logic                                                   dp_store_wr_valid,
    input  ina_result_wr_t                                         dp_store_wr,
    // Queue head lookups
    input  logic           [              LOOKUPS-1:0][SLOT_W-1:0] stream_store_lookup_slot,
    output logic           [              LOOKUPS-1:0]             store_stream_lookup_valid,
    output logic           [              LOOKUPS-1:0][FLOW_W-1:0] store_stream_lookup_flow,
    output logic           [              LOOKUPS-1:0][ SEQ_W-1:0] store_stream_lookup_seq,
    // Beat reads, data and invalid flag one cycle later
    input  logic                                                   stream_store_rd_valid,
    input  logic           [               SLOT_W-1:0]             stream_store_rd_slot,
    input  logic           [$clog2(PAYLOAD_BEATS)-1:0]             stream_store_rd_beat,
    output logic           [               BEAT_W-1:0]             store_stream_rd_data,
    output logic                                                   store_stream_rd_invalid
);

  localparam int unsigned BEAT_IDX_W = $clog2(PAYLOAD_BEATS);

  // Per-slot flags
  logic [    NUM_SLOTS-1:0]             slot_valid_q;
  logic [    NUM_SLOTS-1:0]             slot_invalid_q;
  logic [    NUM_SLOTS-1:0][FLOW_W-1:0] slot_flow_q;
  logic [    NUM_SLOTS-1:0][ SEQ_W-1:0] slot_seq_q;

  // Flag write, one cycle behind the memory write
  logic [    NUM_SLOTS-1:0]             flag_write_q;
  logic                                 flag_first_q;
  logic                                 flag_invalid_q;
  logic [        SEQ_W-1:0]             flag_seq_q;

  // Beat memories
  logic [PAYLOAD_BEATS-1:0]             beat_wr_en;
  logic [PAYLOAD_BEATS-1:0]             beat_rd_en;
  logic [PAYLOAD_BEATS-1:0][BEAT_W-1:0] beat_rd_data;
  logic [   BEAT_IDX_W-1:0]             rd_beat_q;
  logic                                 rd_invalid_q;

  // Slot flags
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    logic clear_hit;
    logic write_hit;
    logic first_group;

    assign clear_hit   = sched_store_clear_valid && (sched_store_clear_slot == SLOT_W'(unsigned'(slot)));
    assign write_hit = dp_store_wr_valid && (dp_store_wr.slot == SLOT_W'(unsigned'(slot)));
    assign first_group = (dp_store_wr.group == '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_valid_q[slot] <= 1'b0;
      end else if (clear_hit) begin
        slot_valid_q[slot] <= 1'b0;
      end else if (write_hit && first_group) begin
        slot_valid_q[slot] <= 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flag_write_q[slot] <= 1'b0;
      end else begin
        flag_write_q[slot] <= write_hit;
      end
    end

    // Flow, seq and invalid are qualified by the reset valid flag
    always_ff @(posedge clk) begin
      if (clear_hit) begin
        slot_flow_q[slot] <= sched_store_clear_flow;
      end
    end

    always_ff @(posedge clk) begin
      if (flag_write_q[slot] && flag_first_q) begin
        slot_seq_q[slot] <= flag_seq_q;
      end
    end

    always_ff @(posedge clk) begin
      if (flag_write_q[slot]) begin
        slot_invalid_q[slot] <= flag_invalid_q || (!flag_first_q && slot_invalid_q[slot]);
      end
    end
  end

  // Fields of the flag write, qualified by the reset write bits
  always_ff @(posedge clk) begin
    if (dp_store_wr_valid) begin
      flag_first_q   <= (dp_store_wr.group == '0);
      flag_invalid_q <= dp_store_wr.invalid;
      flag_seq_q     <= dp_store_wr.seq;
    end
  end

  // Head lookups
  // The valid flag is set with the group 0 write but its seq lands a cycle
  // later, so the lookup takes that seq from the flag write meanwhile.
  always_comb begin
    for (int unsigned port = 0; port < LOOKUPS; port++) begin
      store_stream_lookup_valid[port] = slot_valid_q[stream_store_lookup_slot[port]];
      store_stream_lookup_flow[port]  = slot_flow_q[stream_store_lookup_slot[port]];
      store_stream_lookup_seq[port]   = slot_seq_q[stream_store_lookup_slot[port]];
      if (flag_write_q[stream_store_lookup_slot[port]] && flag_first_q) begin
        store_stream_lookup_seq[port] = flag_seq_q;
      end
    end
  end

  // One memory per beat, a group covers two
  for (genvar beat = 0; beat < PAYLOAD_BEATS; beat++) begin : g_beat
    localparam int unsigned BEAT_INDEX = unsigned'(beat);
    localparam int unsigned GROUP_INDEX = BEAT_INDEX / BEATS_PER_GROUP;

    assign beat_wr_en[beat] = dp_store_wr_valid && (dp_store_wr.group == GROUP_IDX_W'(GROUP_INDEX));
    assign beat_rd_en[beat] = stream_store_rd_valid
                              && (stream_store_rd_beat == BEAT_IDX_W'(BEAT_INDEX));

    ina_ram_1r1w #(
        .WIDTH(BEAT_W),
        .DEPTH(NUM_SLOTS)
    ) u_ram (
        .clk    (clk),
        .wr_en  (beat_wr_en[beat]),
        .wr_addr(dp_store_wr.slot),
        .wr_data(dp_store_wr.data[(BEAT_INDEX%BEATS_PER_GROUP)*BEAT_W+:BEAT_W]),
        .rd_en  (beat_rd_en[beat]),
        .rd_addr(stream_store_rd_slot),
        .rd_data(beat_rd_data[beat])
    );
  end

  // Beat and flag of the last read
  // The invalid flag lands a cycle after its group write, and the last beat is
  // read at the earliest seven cycles after the group 3 write.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_beat_q    <= '0;
      rd_invalid_q <= 1'b0;
    end else if (stream_store_rd_valid) begin
      rd_beat_q    <= stream_store_rd_beat;
      rd_invalid_q <= slot_invalid_q[stream_store_rd_slot];
    end
  end

  assign store_stream_rd_data    = beat_rd_data[rd_beat_q];
  assign store_stream_rd_invalid = rd_invalid_q;

endmodule
