// Result stream master of the egress
//
// We take the result and re-send queue heads round-robin at packet boundaries,
// but only a head whose stored result is ready, so a waiting re-send never
// holds up results. A picked send waits in a one-entry stage while the current
// one is read from the store beat by beat, so packets leave back to back. The
// reads run ahead of the port through a small output queue whose first entry
// drives the stream outputs, and a read issues only when its data has room.
module ina_egress_stream
  import ina_pkg::*;
#(
    parameter int unsigned OUT_DEPTH = 3,
    localparam int unsigned QUEUES = 2,
    localparam int unsigned SENDS = OUT_DEPTH + STREAM_STAGE_SENDS
) (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    // Queue heads, results in 0 and re-sends in 1
    input  logic             [               QUEUES-1:0]             queue_stream_valid,
    input  ina_send_desc_t   [               QUEUES-1:0]             queue_stream_head,
    output logic             [               QUEUES-1:0]             stream_queue_pop,
    // Stored result of each head
    input  logic             [               QUEUES-1:0]             store_stream_valid,
    input  logic             [               QUEUES-1:0][FLOW_W-1:0] store_stream_flow,
    input  logic             [               QUEUES-1:0][ SEQ_W-1:0] store_stream_seq,
    // Beat reads
    output logic                                                     stream_store_rd_valid,
    output logic             [               SLOT_W-1:0]             stream_store_rd_slot,
    output logic             [$clog2(PAYLOAD_BEATS)-1:0]             stream_store_rd_beat,
    input  logic             [               BEAT_W-1:0]             store_stream_rd_data,
    input  logic                                                     store_stream_rd_invalid,
    // Sends picked or in flight: next, current, read stage, output queue
    output logic             [                SENDS-1:0]             stream_send_valid,
    output logic             [                SENDS-1:0][FLOW_W-1:0] stream_send_flow,
    output logic             [                SENDS-1:0][SLOT_W-1:0] stream_send_slot,
    output logic             [                SENDS-1:0][ SEQ_W-1:0] stream_send_seq,
    // Result port
    output logic                                                     m_axis_tvalid,
    input  logic                                                     m_axis_tready,
    output logic             [               BEAT_W-1:0]             m_axis_tdata,
    output logic                                                     m_axis_tlast,
    output logic             [               DEST_W-1:0]             m_axis_tdest,
    output ina_egress_user_t                                         m_axis_tuser,
    output ina_send_event_t                                          egress_ctrl_event
);

  localparam int unsigned BEAT_IDX_W = $clog2(PAYLOAD_BEATS);
  localparam int unsigned QUEUE_IDX_W = 1;
  localparam int unsigned OCC_W = $clog2(OUT_DEPTH + 2);
  localparam int unsigned NEXT_SEND = 0;
  localparam int unsigned CUR_SEND = 1;
  localparam int unsigned READ_SEND = 2;
  localparam int unsigned OUT_SEND = 3;
  localparam logic [BEAT_IDX_W-1:0] LAST_BEAT = BEAT_IDX_W'(PAYLOAD_BEATS - 1);

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [DEST_W-1:0] dest;
    ina_egress_user_t  user;
    logic              last;
  } beat_info_t;

  typedef struct packed {
    logic [BEAT_W-1:0] data;
    beat_info_t        info;
  } out_beat_t;

  localparam int unsigned OUT_BEAT_W = $bits(out_beat_t);

  // Pick
  logic           [     QUEUES-1:0] start_ok;
  logic           [     QUEUES-1:0] start_ok_q;
  logic           [QUEUE_IDX_W-1:0] rr_last_q;
  logic           [QUEUE_IDX_W-1:0] pick_queue;
  logic                             pick_open;
  logic                             pick_any;
  ina_send_desc_t                   pick_desc;

  // Next and current send
  logic                             next_valid_q;
  ina_send_desc_t                   next_desc_q;
  logic                             next_load;
  logic                             cur_valid_q;
  ina_send_desc_t                   cur_desc_q;
  logic           [     SLOT_W-1:0] cur_rd_slot_q;
  logic           [ BEAT_IDX_W-1:0] cur_beat_q;
  logic                             cur_last_beat;
  logic                             cur_free;
  logic                             cur_load;

  // Read stage
  logic                             issue;
  logic                             issue_room;
  beat_info_t                       issue_info;
  logic                             rd_valid_q;
  beat_info_t                       rd_info_q;

  // Output queue, entry 0 drives the port
  logic           [  OUT_DEPTH-1:0] out_valid_q;
  out_beat_t      [  OUT_DEPTH-1:0] out_beat_q;
  logic           [      OCC_W-1:0] out_count;
  logic                             out_pop;
  out_beat_t                        out_push_beat;
  logic                             handshake_last;

  // Heads whose stored result is ready
  always_comb begin
    for (int unsigned queue = 0; queue < QUEUES; queue++) begin
      start_ok[queue] = queue_stream_valid[queue] && store_stream_valid[queue]
                        && (store_stream_flow[queue] == queue_stream_head[queue].flow)
                        && (store_stream_seq[queue] == queue_stream_head[queue].seq);
    end
  end

  // The check is registered to keep the store lookup off the pick path. A head
  // that was just popped is not offered again until its successor is checked.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_ok_q <= '0;
    end else begin
      start_ok_q <= start_ok & ~stream_queue_pop;
    end
  end

  // Round robin over ready heads
  assign pick_open  = !next_valid_q || cur_free;
  assign pick_any   = pick_open && (|start_ok_q);
  assign pick_queue = start_ok_q[1] && (!start_ok_q[0] || (rr_last_q == '0));
  assign pick_desc  = queue_stream_head[pick_queue];

  always_comb begin
    for (int unsigned queue = 0; queue < QUEUES; queue++) begin
      stream_queue_pop[queue] = pick_any && (pick_queue == QUEUE_IDX_W'(queue));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_last_q <= QUEUE_IDX_W'(1);
    end else if (pick_any) begin
      rr_last_q <= pick_queue;
    end
  end

  // Read issue with room for the data in the output queue
  assign issue_room    = (out_count + OCC_W'(rd_valid_q)) < OCC_W'(OUT_DEPTH);
  assign issue         = cur_valid_q && issue_room;
  assign cur_last_beat = (cur_beat_q == LAST_BEAT);
  assign cur_free      = !cur_valid_q || (issue && cur_last_beat);
  assign cur_load      = cur_free && (next_valid_q || pick_any);
  assign next_load     = pick_any && (next_valid_q == cur_free);

  // Next send
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q <= 1'b0;
    end else begin
      next_valid_q <= next_load || (next_valid_q && !cur_free);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_desc_q <= '0;
    end else if (next_load) begin
      next_desc_q <= pick_desc;
    end
  end

  // Current send
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q <= 1'b0;
    end else begin
      cur_valid_q <= cur_load || (cur_valid_q && !cur_free);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_desc_q <= '0;
    end else if (cur_load) begin
      cur_desc_q <= next_valid_q ? next_desc_q : pick_desc;
    end
  end

  // The read address has its own copy of the slot because it fans out to
  // every beat memory, which keeps that load off the slot query compares.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_rd_slot_q <= '0;
    end else if (cur_load) begin
      cur_rd_slot_q <= next_valid_q ? next_desc_q.slot : pick_desc.slot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_beat_q <= '0;
    end else if (cur_load) begin
      cur_beat_q <= '0;
    end else if (issue) begin
      cur_beat_q <= cur_beat_q + 1'b1;
    end
  end

  // Beat read
  assign stream_store_rd_valid = issue;
  assign stream_store_rd_slot  = cur_rd_slot_q;
  assign stream_store_rd_beat  = cur_beat_q;

  always_comb begin
    issue_info             = '0;
    issue_info.slot        = cur_desc_q.slot;
    issue_info.dest        = cur_desc_q.dest;
    issue_info.user.bitmap = cur_desc_q.bitmap;
    issue_info.user.seq    = cur_desc_q.seq;
    issue_info.user.flow   = PORT_FLOW_W'(cur_desc_q.flow);
    issue_info.user.kind   = cur_desc_q.kind;
    issue_info.user.first  = (cur_beat_q == '0);
    issue_info.last        = cur_last_beat;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= issue;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_info_q <= '0;
    end else if (issue) begin
      rd_info_q <= issue_info;
    end
  end

  // Output queue
  always_comb begin
    out_push_beat                   = '0;
    out_push_beat.data              = store_stream_rd_data;
    out_push_beat.info              = rd_info_q;
    out_push_beat.info.user.invalid = rd_info_q.last && store_stream_rd_invalid;
  end

  assign out_pop = out_valid_q[0] && m_axis_tready;

  always_comb begin
    out_count = '0;
    for (int unsigned index = 0; index < OUT_DEPTH; index++) begin
      out_count = out_count + OCC_W'(out_valid_q[index]);
    end
  end

  // The entries drive the port, so they are reset to keep it known out of reset
  ina_shift_queue #(
      .DEPTH     (OUT_DEPTH),
      .WIDTH     (OUT_BEAT_W),
      .DATA_RESET(1'b1)
  ) u_out_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (rd_valid_q),
      .push_data  (out_push_beat),
      .pop        (out_pop),
      .entry_valid(out_valid_q),
      .entry_data (out_beat_q)
  );

  // Port
  assign m_axis_tvalid             = out_valid_q[0];
  assign m_axis_tdata              = out_beat_q[0].data;
  assign m_axis_tlast              = out_beat_q[0].info.last;
  assign m_axis_tdest              = out_beat_q[0].info.dest;
  assign m_axis_tuser              = out_beat_q[0].info.user;

  // Events at the last handshake
  assign handshake_last            = out_pop && m_axis_tlast;
  assign egress_ctrl_event.result  = handshake_last && (m_axis_tuser.kind == SEND_RESULT);
  assign egress_ctrl_event.aborted = handshake_last && (m_axis_tuser.kind == SEND_ABORTED);
  assign egress_ctrl_event.resend  = handshake_last && (m_axis_tuser.kind == SEND_RESEND);
  assign egress_ctrl_event.invalid = handshake_last && m_axis_tuser.invalid;

  // Sends for the slot and flow queries
  always_comb begin
    stream_send_valid[NEXT_SEND] = next_valid_q;
    stream_send_flow[NEXT_SEND]  = next_desc_q.flow;
    stream_send_slot[NEXT_SEND]  = next_desc_q.slot;
    stream_send_seq[NEXT_SEND]   = next_desc_q.seq;

    stream_send_valid[CUR_SEND]  = cur_valid_q;
    stream_send_flow[CUR_SEND]   = cur_desc_q.flow;
    stream_send_slot[CUR_SEND]   = cur_desc_q.slot;
    stream_send_seq[CUR_SEND]    = cur_desc_q.seq;

    stream_send_valid[READ_SEND] = rd_valid_q;
    stream_send_flow[READ_SEND]  = rd_info_q.user.flow[FLOW_W-1:0];
    stream_send_slot[READ_SEND]  = rd_info_q.slot;
    stream_send_seq[READ_SEND]   = rd_info_q.user.seq;

    for (int unsigned index = 0; index < OUT_DEPTH; index++) begin
      stream_send_valid[OUT_SEND+index] = out_valid_q[index];
      stream_send_flow[OUT_SEND+index]  = out_beat_q[index].info.user.flow[FLOW_W-1:0];
      stream_send_slot[OUT_SEND+index]  = out_beat_q[index].info.slot;
      stream_send_seq[OUT_SEND+index]   = out_beat_q[index].info.user.seq;
    end
  end

endmodule
