// Bound checker of the ingress lane
// We follow every frame and entry from the ports alone: frames by their
// handshakes, and entries from commit request to verdict, pop and last read.
// The assertions compare the lane against that shadow.
module ina_ingress_chk
  import ina_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                s_axis_tvalid,
    input logic                                s_axis_tready,
    input logic              [     BEAT_W-1:0] s_axis_tdata,
    input logic                                s_axis_tlast,
    input logic                                s_axis_tuser,
    input logic                                ingress_commit_req_valid,
    input ina_commit_req_t                     ingress_commit_req,
    input logic                                commit_ingress_verdict_valid,
    input ina_verdict_t                        commit_ingress_verdict,
    input ina_head_t                           ingress_sched_head,
    input ina_entry_status_t [NUM_ENTRIES-1:0] ingress_sched_entries,
    input logic                                sched_ingress_pop,
    input logic                                dp_ingress_rd_valid,
    input ina_ingress_rd_t                     dp_ingress_rd,
    input logic                                ingress_ctrl_drop_valid,
    input ina_drop_e                           ingress_ctrl_drop
);

  localparam int unsigned OWNED_W = $clog2(NUM_ENTRIES + 1);
  localparam logic [BEAT_CNT_W-1:0] BEATS_MAX = BEAT_CNT_W'(FRAME_BEATS);

  // Header fields at their bit positions on the lane
  typedef struct packed {
    logic [7:0]       rank;
    logic [SEQ_W-1:0] seq;
    logic [7:0] flow;
  } frame_fields_t;

  localparam int unsigned FIELDS_W = $bits(frame_fields_t);

  // Request fields, then the verdict as the commit gave it
  typedef struct packed {
    logic [FLOW_W-1:0] flow;
    logic [SEQ_W-1:0]        seq;
    ina_verdict_t            verdict;
  } shadow_entry_t;

  default clocking cb @(posedge clk);
  endclocking

  // The checks sample the asynchronous reset to stay quiet while it is asserted
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // Frame tracking
  logic                            handshake;
  logic                            frame_end;
  logic                            in_frame;
  frame_fields_t                   frame_header;
  logic                            frame_good;
  logic          [ BEAT_CNT_W-1:0] beats_q;
  frame_fields_t                   header_q;
  logic                            expect_commit_q;
  logic                            expect_drop_q;
  ina_drop_e                       expect_reason_q;
  frame_fields_t                   expect_header_q;
  logic          [ BEAT_CNT_W-1:0] request_gap_q;
  logic                            settled_q;

  // Entry tracking
  logic          [    ENTRY_W-1:0] await_entry_q   [NUM_ENTRIES];
  logic          [    OWNED_W-1:0] await_count_q;
  logic          [    ENTRY_W-1:0] wait_entry_q    [NUM_ENTRIES];
  logic          [    OWNED_W-1:0] wait_count_q;
  logic          [NUM_ENTRIES-1:0] await_q;
  logic          [NUM_ENTRIES-1:0] waiting_q;
  logic          [NUM_ENTRIES-1:0] popped_q;
  shadow_entry_t                   shadow_q        [NUM_ENTRIES];
  logic          [NUM_ENTRIES-1:0] owned;
  int unsigned                     owned_count;
  shadow_entry_t                   head_expected;

  assign handshake = s_axis_tvalid && s_axis_tready;
  assign frame_end = handshake && s_axis_tlast;
  assign in_frame = (beats_q != '0);
  assign frame_header = in_frame ? header_q : frame_fields_t'(s_axis_tdata[FIELDS_W-1:0]);
  assign frame_good   = (beats_q == BEAT_CNT_W'(FRAME_BEATS - 1)) && !s_axis_tuser
      && (frame_header.flow < 8'(NUM_FLOWS)) && (frame_header.rank < 8'(MAX_WORKERS));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_q         <= '0;
      header_q        <= '0;
      expect_commit_q <= 1'b0;
      expect_drop_q   <= 1'b0;
      expect_reason_q <= DROP_NONE;
      expect_header_q <= '0;
      request_gap_q   <= BEATS_MAX;
      settled_q       <= 1'b0;
    end else begin
      settled_q <= 1'b1;
      if (frame_end) begin
        beats_q <= '0;
      end else if (handshake && (beats_q != BEATS_MAX)) begin
        beats_q <= beats_q + BEAT_CNT_W'(1);
      end
      if (handshake && !in_frame) begin
        header_q <= frame_fields_t'(s_axis_tdata[FIELDS_W-1:0]);
      end
      expect_commit_q <= frame_end && frame_good;
      expect_drop_q   <= frame_end && !frame_good;
      expect_reason_q <= s_axis_tuser ? DROP_BAD : DROP_MALFORMED;
      expect_header_q <= frame_header;
      if (ingress_commit_req_valid) begin
        request_gap_q <= BEAT_CNT_W'(1);
      end else if (request_gap_q != BEATS_MAX) begin
        request_gap_q <= request_gap_q + BEAT_CNT_W'(1);
      end
    end
  end

  // Outstanding requests in commit order, and applied entries in verdict order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      await_count_q <= '0;
      wait_count_q  <= '0;
      await_q       <= '0;
      waiting_q     <= '0;
      popped_q      <= '0;
      for (int index = 0; index < NUM_ENTRIES; index++) begin
        await_entry_q[index] <= '0;
        wait_entry_q[index]  <= '0;
        shadow_q[index]      <= '0;
      end
    end else begin
      automatic logic [OWNED_W-1:0] await_count = await_count_q;
      automatic logic [OWNED_W-1:0] wait_count = wait_count_q;
      automatic logic [ENTRY_W-1:0] await_entry[NUM_ENTRIES] = await_entry_q;
      automatic logic [ENTRY_W-1:0] wait_entry[NUM_ENTRIES] = wait_entry_q;

      if (commit_ingress_verdict_valid && (await_count != '0)) begin
        for (int index = 0; index < NUM_ENTRIES - 1; index++) begin
          await_entry[index] = await_entry[index+1];
        end
        await_count = await_count - OWNED_W'(1);
        await_q[commit_ingress_verdict.entry] <= 1'b0;
      end
      if (ingress_commit_req_valid && (int'(await_count) < NUM_ENTRIES)) begin
        await_entry[await_count[ENTRY_W-1:0]] = ingress_commit_req.entry;
        await_count = await_count + OWNED_W'(1);
        await_q[ingress_commit_req.entry] <= 1'b1;
        shadow_q[ingress_commit_req.entry].flow <= ingress_commit_req.flow;
        shadow_q[ingress_commit_req.entry].seq <= ingress_commit_req.seq;
      end

      if (sched_ingress_pop && (wait_count != '0)) begin
        popped_q[wait_entry[0]]  <= 1'b1;
        waiting_q[wait_entry[0]] <= 1'b0;
        for (int index = 0; index < NUM_ENTRIES - 1; index++) begin
          wait_entry[index] = wait_entry[index+1];
        end
        wait_count = wait_count - OWNED_W'(1);
      end
      if (commit_ingress_verdict_valid && commit_ingress_verdict.applied
          && (int'(wait_count) < NUM_ENTRIES)) begin
        wait_entry[wait_count[ENTRY_W-1:0]] = commit_ingress_verdict.entry;
        wait_count = wait_count + OWNED_W'(1);
        waiting_q[commit_ingress_verdict.entry] <= 1'b1;
        shadow_q[commit_ingress_verdict.entry].verdict <= commit_ingress_verdict;
      end

      if (dp_ingress_rd_valid && dp_ingress_rd.last) begin
        popped_q[dp_ingress_rd.entry] <= 1'b0;
      end

      await_count_q <= await_count;
      wait_count_q  <= wait_count;
      await_entry_q <= await_entry;
      wait_entry_q  <= wait_entry;
    end
  end

  assign owned = await_q | waiting_q | popped_q;
  assign head_expected = shadow_q[wait_entry_q[0]];

  always_comb begin
    owned_count = 0;
    for (int index = 0; index < NUM_ENTRIES; index++) begin
      owned_count += int'(owned[index]);
    end
  end

  // Slave side of the stream
  // This check samples the reset on purpose, because it covers the reset itself
  /* verilator lint_off SYNCASYNCNET */
  a_tready_low_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !s_axis_tready);
  /* verilator lint_on SYNCASYNCNET */

  a_tvalid_known :
  assert property (!$isunknown(s_axis_tvalid) && !$isunknown(s_axis_tready));

  a_beat_known :
  assert property (s_axis_tvalid |-> !$isunknown(s_axis_tlast) && !$isunknown(s_axis_tuser));

  a_tvalid_held :
  assert property (s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid);

  a_beat_stable :
  assert property (s_axis_tvalid && !s_axis_tready |=> $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tlast
  ) && $stable(
      s_axis_tuser
  ));

  // Ready follows the free entries between frames
  a_tready_in_frame :
  assert property (in_frame |-> s_axis_tready);

  a_tready_between_frames :
  assert property (!in_frame && settled_q |->
      s_axis_tready == ((owned_count + int'(ingress_commit_req_valid)) < NUM_ENTRIES));

  // One commit request per good frame, one drop per other frame
  a_request_per_good_frame :
  assert property (ingress_commit_req_valid == expect_commit_q);

  a_request_fields :
  assert property (ingress_commit_req_valid |->
      ingress_commit_req.flow == expect_header_q.flow[FLOW_W-1:0]
      && ingress_commit_req.seq == expect_header_q.seq
      && ingress_commit_req.rank == expect_header_q.rank[RANK_W-1:0]);

  a_request_gap :
  assert property (ingress_commit_req_valid |-> request_gap_q >= BEAT_CNT_W'(FRAME_BEATS));

  a_drop_per_dropped_frame :
  assert property (ingress_ctrl_drop_valid == expect_drop_q);

  a_drop_reason :
  assert property (ingress_ctrl_drop_valid |-> ingress_ctrl_drop == expect_reason_q);

  // Entry hand-over between the lane, the commit, the scheduler and the datapath
  a_request_entry_unowned :
  assert property (ingress_commit_req_valid |-> !owned[ingress_commit_req.entry]);

  a_verdict_awaited :
  assert property (commit_ingress_verdict_valid |->
      await_count_q != '0 && commit_ingress_verdict.entry == await_entry_q[0]);

  a_pop_valid_head :
  assert property (sched_ingress_pop |-> ingress_sched_head.valid);

  a_read_popped :
  assert property (dp_ingress_rd_valid |-> popped_q[dp_ingress_rd.entry]);

  a_read_last_group :
  assert property (dp_ingress_rd_valid && dp_ingress_rd.last |->
      dp_ingress_rd.group == GROUP_IDX_W'(NUM_GROUPS - 1));

  a_entry_conservation :
  assert property (owned_count + int'(ingress_commit_req_valid) + int'(in_frame) <= NUM_ENTRIES);

  a_head_oldest :
  assert property (ingress_sched_head.valid == (wait_count_q != '0)
      && (!ingress_sched_head.valid || ingress_sched_head.entry == wait_entry_q[0]));

  a_head_fields :
  assert property (ingress_sched_head.valid |->
      ingress_sched_head.flow == head_expected.flow
      && ingress_sched_head.seq == head_expected.seq
      && ingress_sched_head.stamp == head_expected.verdict.stamp
      && ingress_sched_head.slot == head_expected.verdict.slot
      && ingress_sched_head.count == head_expected.verdict.count
      && ingress_sched_head.complete == head_expected.verdict.complete
      && ingress_sched_head.group_tag == head_expected.verdict.group_tag
      && ingress_sched_head.mask == head_expected.verdict.mask);

  a_head_held :
  assert property (ingress_sched_head.valid && !sched_ingress_pop |=> $stable(ingress_sched_head));

  for (genvar entry = 0; entry < NUM_ENTRIES; entry++) begin : g_entry
    a_waiting_status :
    assert property (ingress_sched_entries[entry].waiting == waiting_q[entry]);

    a_waiting_fields :
    assert property (ingress_sched_entries[entry].waiting |->
        ingress_sched_entries[entry].stamp == shadow_q[entry].verdict.stamp
        && ingress_sched_entries[entry].slot == shadow_q[entry].verdict.slot
        && ingress_sched_entries[entry].flow == shadow_q[entry].flow);
  end

  // Cases the tests should reach
  c_buffer_full :
  cover property (!in_frame && !s_axis_tready);

  c_overlong_frame :
  cover property (frame_end && (beats_q == BEATS_MAX));

  c_bad_frame :
  cover property (ingress_ctrl_drop_valid && ingress_ctrl_drop == DROP_BAD);

  c_verdict_and_pop :
  cover property (commit_ingress_verdict_valid && sched_ingress_pop);

endmodule

bind ina_ingress ina_ingress_chk u_ingress_chk (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .s_axis_tvalid               (s_axis_tvalid),
    .s_axis_tready               (s_axis_tready),
    .s_axis_tdata                (s_axis_tdata),
    .s_axis_tlast                (s_axis_tlast),
    .s_axis_tuser                (s_axis_tuser),
    .ingress_commit_req_valid    (ingress_commit_req_valid),
    .ingress_commit_req          (ingress_commit_req),
    .commit_ingress_verdict_valid(commit_ingress_verdict_valid),
    .commit_ingress_verdict      (commit_ingress_verdict),
    .ingress_sched_head          (ingress_sched_head),
    .ingress_sched_entries       (ingress_sched_entries),
    .sched_ingress_pop           (sched_ingress_pop),
    .dp_ingress_rd_valid         (dp_ingress_rd_valid),
    .dp_ingress_rd               (dp_ingress_rd),
    .ingress_ctrl_drop_valid     (ingress_ctrl_drop_valid),
    .ingress_ctrl_drop           (ingress_ctrl_drop)
);
