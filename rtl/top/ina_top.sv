// Reduction engine top level
//
// Two contribution lanes feed their packet buffers, and every good packet is
// committed in tlast order against the flow and slot tables. Applied
// contributions wait at the lane heads until the scheduler issues them as
// passes through the accumulator store and the reduction datapath, and a
// completing pass folds its slot into a result for the egress.
module ina_top
  import ina_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    // Contribution lane 0
    input  logic                     s0_axis_tvalid,
    output logic                     s0_axis_tready,
    input  logic [       BEAT_W-1:0] s0_axis_tdata,
    input  logic                     s0_axis_tlast,
    input  logic                     s0_axis_tuser,
    // Contribution lane 1
    input  logic                     s1_axis_tvalid,
    output logic                     s1_axis_tready,
    input  logic [       BEAT_W-1:0] s1_axis_tdata,
    input  logic                     s1_axis_tlast,
    input  logic                     s1_axis_tuser,
    // Results
    output logic                     m_axis_tvalid,
    input  logic                     m_axis_tready,
    output logic [       BEAT_W-1:0] m_axis_tdata,
    output logic                     m_axis_tlast,
    output logic [       DEST_W-1:0] m_axis_tdest,
    output logic [EGRESS_USER_W-1:0] m_axis_tuser,
    // Control port
    input  logic                     psel,
    input  logic                     penable,
    input  logic                     pwrite,
    input  logic [   APB_ADDR_W-1:0] paddr,
    input  logic [   APB_DATA_W-1:0] pwdata,
    input  logic [   APB_STRB_W-1:0] pstrb,
    input  logic [   APB_PROT_W-1:0] pprot,
    output logic                     pready,
    output logic [   APB_DATA_W-1:0] prdata,
    output logic                     pslverr,
    output logic                     irq
);

  logic                                               rst_sync_n;

  // Lane ports as arrays
  logic              [NUM_LANES-1:0]                  lane_axis_tvalid;
  logic              [NUM_LANES-1:0]                  lane_axis_tready;
  logic              [NUM_LANES-1:0][     BEAT_W-1:0] lane_axis_tdata;
  logic              [NUM_LANES-1:0]                  lane_axis_tlast;
  logic              [NUM_LANES-1:0]                  lane_axis_tuser;

  // Ingress and commit
  logic              [NUM_LANES-1:0]                  ingress_commit_req_valid;
  ina_commit_req_t   [NUM_LANES-1:0]                  ingress_commit_req;
  logic              [NUM_LANES-1:0]                  commit_ingress_verdict_valid;
  ina_verdict_t      [NUM_LANES-1:0]                  commit_ingress_verdict;
  ina_head_t         [NUM_LANES-1:0]                  ingress_sched_head;
  ina_entry_status_t [NUM_LANES-1:0][NUM_ENTRIES-1:0] ingress_sched_entries;
  logic              [NUM_LANES-1:0]                  sched_ingress_pop;
  logic              [NUM_LANES-1:0]                  ingress_ctrl_drop_valid;
  ina_drop_e         [NUM_LANES-1:0]                  ingress_ctrl_drop;

  // Payload reads
  logic              [NUM_LANES-1:0]                  dp_ingress_rd_valid;
  ina_ingress_rd_t   [NUM_LANES-1:0]                  dp_ingress_rd;
  logic              [NUM_LANES-1:0][    GROUP_W-1:0] ingress_dp_rd_data;

  // Passes and results
  logic                                               sched_dp_pass_valid;
  ina_pass_t                                          sched_dp_pass;
  logic                                               dp_egress_result_valid;
  ina_result_wr_t                                     dp_egress_result;
  logic                                               sched_egress_result_valid;
  ina_send_desc_t                                     sched_egress_result;
  ina_slot_query_t   [  NUM_LANES:0]                  sched_egress_query;
  ina_slot_answer_t  [  NUM_LANES:0]                  egress_sched_answer;

  // Teardown and re-sends
  logic                                               commit_sched_abort_valid;
  ina_abort_req_t                                     commit_sched_abort;
  logic                                               sched_commit_abort_ready;
  logic                                               commit_egress_resend_valid;
  ina_send_desc_t                                     commit_egress_resend;
  logic                                               egress_commit_resend_ready;
  logic              [   FLOW_W-1:0]                  commit_egress_flow_query;
  logic                                               egress_commit_flow_busy;

  // Control
  logic                                               ctrl_commit_op_valid;
  ina_op_req_t                                        ctrl_commit_op;
  logic                                               commit_ctrl_op_ready;
  logic                                               commit_ctrl_op_resp_valid;
  ina_op_resp_t                                       commit_ctrl_op_resp;
  logic                                               commit_ctrl_teardown_done_valid;
  logic              [   FLOW_W-1:0]                  commit_ctrl_teardown_done_flow;
  ina_flow_state_e   [NUM_FLOWS-1:0]                  commit_ctrl_flow_state;
  logic                                               commit_ctrl_drop_valid;
  ina_drop_e                                          commit_ctrl_drop;
  ina_send_event_t                                    egress_ctrl_event;

  ina_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  assign lane_axis_tvalid = {s1_axis_tvalid, s0_axis_tvalid};
  assign lane_axis_tdata  = {s1_axis_tdata, s0_axis_tdata};
  assign lane_axis_tlast  = {s1_axis_tlast, s0_axis_tlast};
  assign lane_axis_tuser  = {s1_axis_tuser, s0_axis_tuser};
  assign s0_axis_tready   = lane_axis_tready[0];
  assign s1_axis_tready   = lane_axis_tready[1];

  // Contribution lanes
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    ina_ingress u_ingress (
        .clk                         (clk),
        .rst_n                       (rst_sync_n),
        .s_axis_tvalid               (lane_axis_tvalid[lane]),
        .s_axis_tready               (lane_axis_tready[lane]),
        .s_axis_tdata                (lane_axis_tdata[lane]),
        .s_axis_tlast                (lane_axis_tlast[lane]),
        .s_axis_tuser                (lane_axis_tuser[lane]),
        .ingress_commit_req_valid    (ingress_commit_req_valid[lane]),
        .ingress_commit_req          (ingress_commit_req[lane]),
        .commit_ingress_verdict_valid(commit_ingress_verdict_valid[lane]),
        .commit_ingress_verdict      (commit_ingress_verdict[lane]),
        .ingress_sched_head          (ingress_sched_head[lane]),
        .ingress_sched_entries       (ingress_sched_entries[lane]),
        .sched_ingress_pop           (sched_ingress_pop[lane]),
        .dp_ingress_rd_valid         (dp_ingress_rd_valid[lane]),
        .dp_ingress_rd               (dp_ingress_rd[lane]),
        .ingress_dp_rd_data          (ingress_dp_rd_data[lane]),
        .ingress_ctrl_drop_valid     (ingress_ctrl_drop_valid[lane]),
        .ingress_ctrl_drop           (ingress_ctrl_drop[lane])
    );
  end

  // Flow table, slot table, commit pipeline and teardown
  ina_commit u_commit (
      .clk                            (clk),
      .rst_n                          (rst_sync_n),
      .ingress_commit_req_valid       (ingress_commit_req_valid),
      .ingress_commit_req             (ingress_commit_req),
      .commit_ingress_verdict_valid   (commit_ingress_verdict_valid),
      .commit_ingress_verdict         (commit_ingress_verdict),
      .ingress_commit_entries         (ingress_sched_entries),
      .commit_egress_resend_valid     (commit_egress_resend_valid),
      .commit_egress_resend           (commit_egress_resend),
      .egress_commit_resend_ready     (egress_commit_resend_ready),
      .commit_sched_abort_valid       (commit_sched_abort_valid),
      .commit_sched_abort             (commit_sched_abort),
      .sched_commit_abort_ready       (sched_commit_abort_ready),
      .commit_egress_flow_query       (commit_egress_flow_query),
      .egress_commit_flow_busy        (egress_commit_flow_busy),
      .ctrl_commit_op_valid           (ctrl_commit_op_valid),
      .ctrl_commit_op                 (ctrl_commit_op),
      .commit_ctrl_op_ready           (commit_ctrl_op_ready),
      .commit_ctrl_op_resp_valid      (commit_ctrl_op_resp_valid),
      .commit_ctrl_op_resp            (commit_ctrl_op_resp),
      .commit_ctrl_teardown_done_valid(commit_ctrl_teardown_done_valid),
      .commit_ctrl_teardown_done_flow (commit_ctrl_teardown_done_flow),
      .commit_ctrl_flow_state         (commit_ctrl_flow_state),
      .commit_ctrl_drop_valid         (commit_ctrl_drop_valid),
      .commit_ctrl_drop               (commit_ctrl_drop)
  );

  // Pass scheduler
  ina_sched u_sched (
      .clk                      (clk),
      .rst_n                    (rst_sync_n),
      .ingress_sched_head       (ingress_sched_head),
      .ingress_sched_entries    (ingress_sched_entries),
      .sched_ingress_pop        (sched_ingress_pop),
      .commit_sched_abort_valid (commit_sched_abort_valid),
      .commit_sched_abort       (commit_sched_abort),
      .sched_commit_abort_ready (sched_commit_abort_ready),
      .sched_dp_pass_valid      (sched_dp_pass_valid),
      .sched_dp_pass            (sched_dp_pass),
      .sched_egress_result_valid(sched_egress_result_valid),
      .sched_egress_result      (sched_egress_result),
      .sched_egress_query       (sched_egress_query),
      .egress_sched_answer      (egress_sched_answer)
  );

  // Accumulator store and reduction datapath
  ina_datapath u_datapath (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .sched_dp_pass_valid   (sched_dp_pass_valid),
      .sched_dp_pass         (sched_dp_pass),
      .dp_ingress_rd_valid   (dp_ingress_rd_valid),
      .dp_ingress_rd         (dp_ingress_rd),
      .ingress_dp_rd_data    (ingress_dp_rd_data),
      .dp_egress_result_valid(dp_egress_result_valid),
      .dp_egress_result      (dp_egress_result)
  );

  // Result store and egress
  ina_egress u_egress (
      .clk                       (clk),
      .rst_n                     (rst_sync_n),
      .sched_egress_result_valid (sched_egress_result_valid),
      .sched_egress_result       (sched_egress_result),
      .sched_egress_query        (sched_egress_query),
      .egress_sched_answer       (egress_sched_answer),
      .commit_egress_resend_valid(commit_egress_resend_valid),
      .commit_egress_resend      (commit_egress_resend),
      .egress_commit_resend_ready(egress_commit_resend_ready),
      .commit_egress_flow_query  (commit_egress_flow_query),
      .egress_commit_flow_busy   (egress_commit_flow_busy),
      .dp_egress_result_valid    (dp_egress_result_valid),
      .dp_egress_result          (dp_egress_result),
      .m_axis_tvalid             (m_axis_tvalid),
      .m_axis_tready             (m_axis_tready),
      .m_axis_tdata              (m_axis_tdata),
      .m_axis_tlast              (m_axis_tlast),
      .m_axis_tdest              (m_axis_tdest),
      .m_axis_tuser              (m_axis_tuser),
      .egress_ctrl_event         (egress_ctrl_event)
  );

  // Registers, counters and interrupt
  ina_ctrl u_ctrl (
      .clk                            (clk),
      .rst_n                          (rst_sync_n),
      .psel                           (psel),
      .penable                        (penable),
      .pwrite                         (pwrite),
      .paddr                          (paddr),
      .pwdata                         (pwdata),
      .pstrb                          (pstrb),
      .pprot                          (pprot),
      .pready                         (pready),
      .prdata                         (prdata),
      .pslverr                        (pslverr),
      .irq                            (irq),
      .ctrl_commit_op_valid           (ctrl_commit_op_valid),
      .ctrl_commit_op                 (ctrl_commit_op),
      .commit_ctrl_op_ready           (commit_ctrl_op_ready),
      .commit_ctrl_op_resp_valid      (commit_ctrl_op_resp_valid),
      .commit_ctrl_op_resp            (commit_ctrl_op_resp),
      .commit_ctrl_teardown_done_valid(commit_ctrl_teardown_done_valid),
      .commit_ctrl_teardown_done_flow (commit_ctrl_teardown_done_flow),
      .commit_ctrl_flow_state         (commit_ctrl_flow_state),
      .ingress_ctrl_drop_valid        (ingress_ctrl_drop_valid),
      .ingress_ctrl_drop              (ingress_ctrl_drop),
      .commit_ctrl_drop_valid         (commit_ctrl_drop_valid),
      .commit_ctrl_drop               (commit_ctrl_drop),
      .egress_ctrl_event              (egress_ctrl_event)
  );

endmodule
