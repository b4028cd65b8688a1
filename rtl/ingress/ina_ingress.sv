// Contribution lane with a four-entry packet buffer.
// A frame lands in a free entry, with its header fields in flops and its payload
// in two RAM banks of even and odd beats, so that a 512-bit element group is read
// in one cycle. At tlast a good frame requests a commit and a bad or malformed one
// frees its entry again. Applied entries queue in verdict order for the scheduler,
// and the datapath read of the last group frees the entry.
module ina_ingress
  import ina_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                s_axis_tvalid,
    output logic                                s_axis_tready,
    input  logic              [     BEAT_W-1:0] s_axis_tdata,
    input  logic                                s_axis_tlast,
    input  logic                                s_axis_tuser,
    output logic                                ingress_commit_req_valid,
    output ina_commit_req_t                     ingress_commit_req,
    input  logic                                commit_ingress_verdict_valid,
    input  ina_verdict_t                        commit_ingress_verdict,
    output ina_head_t                           ingress_sched_head,
    output ina_entry_status_t [NUM_ENTRIES-1:0] ingress_sched_entries,
    input  logic                                sched_ingress_pop,
    input  logic                                dp_ingress_rd_valid,
    input  ina_ingress_rd_t                     dp_ingress_rd,
    output logic              [    GROUP_W-1:0] ingress_dp_rd_data,
    output logic                                ingress_ctrl_drop_valid,
    output ina_drop_e                           ingress_ctrl_drop
);

  localparam int unsigned BANK_DEPTH = NUM_ENTRIES * NUM_GROUPS;
  localparam int unsigned BANK_ADDR_W = ENTRY_W + GROUP_IDX_W;
  localparam int unsigned PAYLOAD_IDX_W = $clog2(PAYLOAD_BEATS);
  localparam logic [BEAT_CNT_W-1:0] BEAT_TLAST = BEAT_CNT_W'(FRAME_BEATS - 1);
  localparam logic [BEAT_CNT_W-1:0] BEAT_OVERLONG = BEAT_CNT_W'(FRAME_BEATS);
  localparam logic [BEAT_CNT_W-1:0] BEAT_PAYLOAD_LAST = BEAT_CNT_W'(PAYLOAD_BEATS);

  typedef enum logic [2:0] {
    ENTRY_FREE   = 3'd0,
    ENTRY_FILL   = 3'd1,
    ENTRY_COMMIT = 3'd2,
    ENTRY_QUEUED = 3'd3,
    ENTRY_READ   = 3'd4
  } entry_state_e;

  typedef struct packed {
    logic [FLOW_W-1:0] flow;
    logic [SEQ_W-1:0] seq;
  } entry_header_t;

  typedef logic [NUM_ENTRIES-1:0][ENTRY_W-1:0] queue_entries_t;

  // Receive state
  // Header bits above the rank are reserved and ignored
  /* verilator lint_off UNUSEDSIGNAL */
  ina_header_t                         rx_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                rx_handshake;
  logic                                rx_idle;
  logic                                rx_header_beat;
  logic                                rx_end;
  logic                                rx_good;
  logic                                rx_commit;
  logic                                rx_drop;
  logic                                rx_active_d;
  logic            [   BEAT_CNT_W-1:0] rx_beat_q;
  logic            [   BEAT_CNT_W-1:0] rx_beat_d;
  logic            [      ENTRY_W-1:0] rx_entry_q;
  logic            [       FLOW_W-1:0] rx_flow_q;
  logic            [        SEQ_W-1:0] rx_seq_q;
  logic            [       RANK_W-1:0] rx_rank_q;
  logic                                rx_range_ok_q;
  logic                                rx_payload_write;
  logic            [PAYLOAD_IDX_W-1:0] rx_payload_index;
  logic            [  BANK_ADDR_W-1:0] rx_bank_addr;

  // Buffer entries
  entry_state_e                        entry_state_q      [NUM_ENTRIES];
  entry_state_e                        entry_state_d      [NUM_ENTRIES];
  entry_header_t                       entry_header_q     [NUM_ENTRIES];
  ina_verdict_t                        entry_verdict_q    [NUM_ENTRIES];
  logic            [  NUM_ENTRIES-1:0] entry_verdict_hit;
  logic            [  NUM_ENTRIES-1:0] entry_release_hit;
  logic            [      ENTRY_W-1:0] alloc_entry;
  logic                                any_free_d;

  // Head queue, position 0 is the head, and only positions 0 and 1 are read here
  /* verilator lint_off UNUSEDSIGNAL */
  logic            [  NUM_ENTRIES-1:0] queue_valid_q;
  queue_entries_t                      queue_entry_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                queue_push;
  logic                                queue_pop;
  logic            [      ENTRY_W-1:0] head_entry;
  logic                                head_load;
  entry_header_t                       head_header_d;
  entry_header_t                       head_header_q;
  ina_verdict_t                        head_verdict_d;
  // The head copy keeps the whole verdict, but its entry number and applied
  // flag are never read
  /* verilator lint_off UNUSEDSIGNAL */
  ina_verdict_t                        head_verdict_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Commit request and drop outputs
  logic                                commit_req_valid_q;
  ina_commit_req_t                     commit_req_q;
  logic                                drop_valid_q;
  ina_drop_e                           drop_reason_q;

  // Payload banks
  logic            [       BEAT_W-1:0] even_rd_data;
  logic            [       BEAT_W-1:0] odd_rd_data;

  // Beat tracking
  assign rx_header      = ina_header_t'(s_axis_tdata);
  assign rx_handshake   = s_axis_tvalid && s_axis_tready;
  assign rx_idle        = (rx_beat_q == '0);
  assign rx_header_beat = rx_handshake && rx_idle;
  assign rx_end         = rx_handshake && s_axis_tlast;

  always_comb begin
    rx_beat_d = rx_beat_q;
    if (rx_end) begin
      rx_beat_d = '0;
    end else if (rx_beat_q != BEAT_OVERLONG) begin
      rx_beat_d = rx_beat_q + BEAT_CNT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_beat_q <= '0;
    end else if (rx_handshake) begin
      rx_beat_q <= rx_beat_d;
    end
  end

  // Header capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_entry_q    <= '0;
      rx_flow_q     <= '0;
      rx_seq_q      <= '0;
      rx_rank_q     <= '0;
      rx_range_ok_q <= 1'b0;
    end else if (rx_header_beat) begin
      rx_entry_q <= alloc_entry;
      rx_flow_q <= rx_header.flow[FLOW_W-1:0];
      rx_seq_q <= rx_header.seq;
      rx_rank_q <= rx_header.rank[RANK_W-1:0];
      rx_range_ok_q <= (rx_header.flow < PORT_FLOW_W'(NUM_FLOWS))
          && (rx_header.rank < PORT_RANK_W'(MAX_WORKERS));
    end
  end

  // Frame check at tlast
  assign rx_good          = (rx_beat_q == BEAT_TLAST) && rx_range_ok_q && !s_axis_tuser;
  assign rx_commit        = rx_end && rx_good;
  assign rx_drop          = rx_end && !rx_good;

  // Payload write, beats beyond the eighth payload beat are absorbed
  assign rx_payload_write = rx_handshake && !rx_idle && (rx_beat_q <= BEAT_PAYLOAD_LAST);
  assign rx_payload_index = PAYLOAD_IDX_W'(rx_beat_q - BEAT_CNT_W'(1));
  assign rx_bank_addr     = {rx_entry_q, rx_payload_index[PAYLOAD_IDX_W-1:1]};

  ina_ram_1r1w #(
      .WIDTH(BEAT_W),
      .DEPTH(BANK_DEPTH)
  ) u_even_bank (
      .clk    (clk),
      .wr_en  (rx_payload_write && !rx_payload_index[0]),
      .wr_addr(rx_bank_addr),
      .wr_data(s_axis_tdata),
      .rd_en  (dp_ingress_rd_valid),
      .rd_addr({dp_ingress_rd.entry, dp_ingress_rd.group}),
      .rd_data(even_rd_data)
  );

  ina_ram_1r1w #(
      .WIDTH(BEAT_W),
      .DEPTH(BANK_DEPTH)
  ) u_odd_bank (
      .clk    (clk),
      .wr_en  (rx_payload_write && rx_payload_index[0]),
      .wr_addr(rx_bank_addr),
      .wr_data(s_axis_tdata),
      .rd_en  (dp_ingress_rd_valid),
      .rd_addr({dp_ingress_rd.entry, dp_ingress_rd.group}),
      .rd_data(odd_rd_data)
  );

  assign ingress_dp_rd_data = {odd_rd_data, even_rd_data};

  // Lowest free entry for the next frame
  always_comb begin
    alloc_entry = '0;
    for (int entry = NUM_ENTRIES - 1; entry >= 0; entry--) begin
      if (entry_state_q[entry] == ENTRY_FREE) begin
        alloc_entry = ENTRY_W'(entry);
      end
    end
  end

  // Entry life cycle
  always_comb begin
    for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
      entry_verdict_hit[entry] = commit_ingress_verdict_valid
          && (commit_ingress_verdict.entry == ENTRY_W'(entry));
      entry_release_hit[entry] = dp_ingress_rd_valid && dp_ingress_rd.last
          && (dp_ingress_rd.entry == ENTRY_W'(entry));
    end
  end

  always_comb begin
    for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
      entry_state_d[entry] = entry_state_q[entry];
      case (entry_state_q[entry])
        ENTRY_FREE: begin
          if (rx_header_beat && !s_axis_tlast && (alloc_entry == ENTRY_W'(entry))) begin
            entry_state_d[entry] = ENTRY_FILL;
          end
        end
        ENTRY_FILL: begin
          if (rx_end && (rx_entry_q == ENTRY_W'(entry))) begin
            entry_state_d[entry] = rx_good ? ENTRY_COMMIT : ENTRY_FREE;
          end
        end
        ENTRY_COMMIT: begin
          if (entry_verdict_hit[entry]) begin
            entry_state_d[entry] = commit_ingress_verdict.applied ? ENTRY_QUEUED : ENTRY_FREE;
          end
        end
        ENTRY_QUEUED: begin
          if (queue_pop && (head_entry == ENTRY_W'(entry))) begin
            entry_state_d[entry] = ENTRY_READ;
          end
        end
        ENTRY_READ: begin
          if (entry_release_hit[entry]) begin
            entry_state_d[entry] = ENTRY_FREE;
          end
        end
        default: begin
          entry_state_d[entry] = ENTRY_FREE;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
        entry_state_q[entry] <= ENTRY_FREE;
      end
    end else begin
      for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
        if (entry_state_d[entry] != entry_state_q[entry]) begin
          entry_state_q[entry] <= entry_state_d[entry];
        end
      end
    end
  end

  // Entry fields
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
        entry_header_q[entry] <= '0;
      end
    end else begin
      for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
        if (rx_commit && (rx_entry_q == ENTRY_W'(entry))) begin
          entry_header_q[entry].flow <= rx_flow_q;
          entry_header_q[entry].seq  <= rx_seq_q;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
        entry_verdict_q[entry] <= '0;
      end
    end else begin
      for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
        if (queue_push && entry_verdict_hit[entry]) begin
          entry_verdict_q[entry] <= commit_ingress_verdict;
        end
      end
    end
  end

  // Head queue in verdict order
  assign queue_push = commit_ingress_verdict_valid && commit_ingress_verdict.applied;
  assign queue_pop  = sched_ingress_pop && queue_valid_q[0];
  assign head_entry = queue_entry_q[0];

  // Entry numbers reach the head port, so they are reset to keep it known
  ina_shift_queue #(
      .DEPTH     (NUM_ENTRIES),
      .WIDTH     (ENTRY_W),
      .DATA_RESET(1'b1)
  ) u_head_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (queue_push),
      .push_data  (commit_ingress_verdict.entry),
      .pop        (queue_pop),
      .entry_valid(queue_valid_q),
      .entry_data (queue_entry_q)
  );

  // Head fields
  // We keep a copy of the head entry's fields in flops, loaded on the push or
  // pop that changes the head, so that the scheduler does not see them through
  // the entry mux. The valid bits are a thermometer code, so the new head is
  // the pushed entry exactly when position 1 is empty.
  assign head_load = (queue_pop && queue_valid_q[1])
      || (queue_push && !queue_valid_q[1] && (queue_pop || !queue_valid_q[0]));

  always_comb begin
    if (queue_valid_q[1]) begin
      head_header_d  = entry_header_q[queue_entry_q[1]];
      head_verdict_d = entry_verdict_q[queue_entry_q[1]];
    end else begin
      head_header_d  = entry_header_q[commit_ingress_verdict.entry];
      head_verdict_d = commit_ingress_verdict;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_header_q  <= '0;
      head_verdict_q <= '0;
    end else if (head_load) begin
      head_header_q  <= head_header_d;
      head_verdict_q <= head_verdict_d;
    end
  end

  // Scheduler view
  always_comb begin
    ingress_sched_head.valid     = queue_valid_q[0];
    ingress_sched_head.entry     = head_entry;
    ingress_sched_head.stamp     = head_verdict_q.stamp;
    ingress_sched_head.slot      = head_verdict_q.slot;
    ingress_sched_head.count     = head_verdict_q.count;
    ingress_sched_head.complete  = head_verdict_q.complete;
    ingress_sched_head.flow      = head_header_q.flow;
    ingress_sched_head.seq       = head_header_q.seq;
    ingress_sched_head.group_tag = head_verdict_q.group_tag;
    ingress_sched_head.mask      = head_verdict_q.mask;
  end

  always_comb begin
    for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
      ingress_sched_entries[entry].waiting = (entry_state_q[entry] == ENTRY_QUEUED);
      ingress_sched_entries[entry].stamp   = entry_verdict_q[entry].stamp;
      ingress_sched_entries[entry].slot    = entry_verdict_q[entry].slot;
      ingress_sched_entries[entry].flow    = entry_header_q[entry].flow;
    end
  end

  // Commit request and drop report, one cycle after tlast
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_req_valid_q <= 1'b0;
      drop_valid_q       <= 1'b0;
    end else begin
      commit_req_valid_q <= rx_commit;
      drop_valid_q       <= rx_drop;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_req_q <= '0;
    end else if (rx_commit) begin
      commit_req_q.entry <= rx_entry_q;
      commit_req_q.flow  <= rx_flow_q;
      commit_req_q.seq   <= rx_seq_q;
      commit_req_q.rank  <= rx_rank_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_reason_q <= DROP_NONE;
    end else if (rx_drop) begin
      drop_reason_q <= s_axis_tuser ? DROP_BAD : DROP_MALFORMED;
    end
  end

  assign ingress_commit_req_valid = commit_req_valid_q;
  assign ingress_commit_req       = commit_req_q;
  assign ingress_ctrl_drop_valid  = drop_valid_q;
  assign ingress_ctrl_drop        = drop_reason_q;

  // Ready while a frame is in progress, and between frames while an entry is free
  always_comb begin
    any_free_d = 1'b0;
    for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
      if (entry_state_d[entry] == ENTRY_FREE) begin
        any_free_d = 1'b1;
      end
    end
  end

  assign rx_active_d = rx_handshake ? (rx_beat_d != '0) : !rx_idle;

  // Ready comes straight from a flop that resets low, which keeps the reset
  // tree off the port. It rises on the first clock edge after the release.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axis_tready <= 1'b0;
    end else begin
      s_axis_tready <= rx_active_d || any_free_d;
    end
  end

endmodule
