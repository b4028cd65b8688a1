// Receive state pipeline of the host transport.
// Each cycle S1 takes at most one operation (QP command, data packet, placed
// report or our own completion retry) and reads its QP's state, S2 classifies
// and decides, and S3 writes the state back. S3 forwards its state to the two
// reads it overtakes. Completions leave from S2 on the credit of that cycle,
// and accepted packets queue for placement.
module ina_rdma_responder
  import ina_rdma_pkg::*;
  import ina_rdma_resp_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    // QP commands and settings
    input  ina_rdma_qp_cmd_t                     ctrl_pipes_cmd,
    input  logic                                 ctrl_resp_cmd_valid,
    output logic                                 resp_ctrl_cmd_ready,
    output logic                [   NUM_QPS-1:0] resp_ctrl_quiet,
    input  ina_rdma_settings_t                   ctrl_units_settings,
    input  logic                                 timers_resp_tick,
    // Data packets from rx
    input  logic                                 rx_resp_pkt_valid,
    input  ina_rdma_rx_pkt_t                     rx_resp_pkt,
    output logic                                 resp_rx_pkt_ready,
    output logic                                 resp_rx_free_valid,
    output logic                [RX_ENTRY_W-1:0] resp_rx_free_entry,
    // Placement
    output logic                                 resp_place_req_valid,
    output ina_rdma_place_req_t                  resp_place_req,
    input  logic                                 place_resp_req_ready,
    input  logic                                 place_resp_placed_valid,
    input  ina_rdma_placed_t                     place_resp_placed,
    output logic                                 resp_place_placed_ready,
    // Completions
    input  logic                                 ctrl_resp_credit_ok,
    output logic                                 resp_ctrl_cqe_valid,
    output ina_rdma_cqe_t                        resp_ctrl_cqe,
    // ACKs
    output logic                [   NUM_QPS-1:0] resp_tx_ack_owed,
    input  logic                [      QP_W-1:0] tx_resp_ack_qp,
    output ina_rdma_ack_state_t                  resp_tx_ack_state,
    input  logic                                 tx_resp_ack_sent_valid,
    input  logic                [      QP_W-1:0] tx_resp_ack_sent_qp,
    // Errors and counter events
    output logic                                 resp_ctrl_error_valid,
    output logic                [      QP_W-1:0] resp_ctrl_error_qp,
    output ina_rdma_events_t                     resp_ctrl_events
);

  localparam int unsigned REGION_W = 2 * ADDR_W;
  localparam int unsigned REGION_DEPTH = 128;
  localparam int unsigned REGION_ADDR_W = $clog2(REGION_DEPTH);
  localparam int unsigned PLACE_W = $bits(ina_rdma_place_req_t);
  localparam int unsigned WAIT_W = 2;
  localparam logic [WAIT_W-1:0] COMPLETION_WAIT = '1;

  typedef struct packed {
    logic [ADDR_W-1:0] limit;
    logic [ADDR_W-1:0] base;
  } region_t;

  logic                                              run_q;

  // S1
  logic                                              take_cmd;
  logic                                              take_data;
  logic                                              take_placed;
  logic                                              take_completion;
  logic                                              completion_due;
  logic                                              completion_urgent;
  logic                [    WAIT_W-1:0]              completion_wait_q;
  logic                                              s1_valid;
  resp_op_t                                          s1_op;
  logic                                              s1_header_invalid;
  logic                [      ADDR_W:0]              s1_end_addr;
  logic                                              pick_valid_q;
  logic                [      QP_W-1:0]              pick_qp_q;
  logic                [      QP_W-1:0]              pick_last_q;
  logic                [   NUM_QPS-1:0]              held_qps;
  logic                [   NUM_QPS-1:0]              held_after;
  logic                [      QP_W-1:0]              held_after_qp;
  logic                [      QP_W-1:0]              held_first_qp;
  region_t                                           region_write;
  logic                [  REGION_W-1:0]              region_read_data;

  // S2
  logic                                              s2_valid_q;
  resp_op_t                                          s2_op_q;
  logic                                              s2_header_invalid_q;
  logic                [      ADDR_W:0]              s2_end_addr_q;
  resp_state_t                                       s2_state;
  logic                                              s2_forward;
  logic                                              s2_capture;
  logic                [     MSN_W-1:0]              s2_msn_done;
  region_t                                           s2_region;
  logic                                              s2_region_ok;
  resp_state_t                                       s2_state_next;
  resp_outcome_t                                     s2_outcome;
  logic                                              s2_place;
  logic                                              s2_completion;
  logic                [     SLOTS-1:0]              s2_passed_last;
  ina_rdma_place_req_t                               s2_place_req;

  // S3
  logic                                              s3_valid_q;
  resp_op_t                                          s3_op_q;
  resp_state_t                                       s3_state_q;
  resp_outcome_t                                     s3_outcome_q;
  logic                [     SLOTS-1:0]              s3_passed_last_q;

  // Placement queue, only the head is read
  logic                                              place_pop;
  logic                [RX_ENTRIES-1:0]              place_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                [RX_ENTRIES-1:0][PLACE_W-1:0] place_data_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Out of reset one cycle after rst_n, so no port takes a transfer in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // Fixed priority, command first. Data goes ahead of placed reports,
  // because a burst of reports must not hold the rx buffer, and data comes at
  // most every other cycle, so reports always get through. A completion retry
  // that has waited COMPLETION_WAIT cycles with credit goes ahead of both, so
  // back-to-back traffic cannot starve a held completion.
  // The urgent retry does not look at the credit again, to keep the credit off
  // the read of the state. Without credit in S2 it does nothing.
  assign completion_due = pick_valid_q && ctrl_resp_credit_ok;
  assign completion_urgent = pick_valid_q && (completion_wait_q == COMPLETION_WAIT);
  assign take_cmd = run_q && ctrl_resp_cmd_valid;
  assign take_completion   = run_q && !ctrl_resp_cmd_valid
      && (completion_urgent || (completion_due && !rx_resp_pkt_valid && !place_resp_placed_valid));
  assign take_data = run_q && !ctrl_resp_cmd_valid && !completion_urgent && rx_resp_pkt_valid;
  assign take_placed       = run_q && !ctrl_resp_cmd_valid && !completion_urgent
      && !rx_resp_pkt_valid && place_resp_placed_valid;
  assign s1_valid = take_cmd || take_data || take_placed || take_completion;

  assign resp_ctrl_cmd_ready = run_q;
  assign resp_rx_pkt_ready = run_q && !ctrl_resp_cmd_valid && !completion_urgent;
  assign resp_place_placed_ready = run_q && !ctrl_resp_cmd_valid && !completion_urgent
      && !rx_resp_pkt_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      completion_wait_q <= '0;
    end else if (take_completion || !completion_due) begin
      completion_wait_q <= '0;
    end else if (completion_wait_q != COMPLETION_WAIT) begin
      completion_wait_q <= completion_wait_q + WAIT_W'(1);
    end
  end

  always_comb begin
    s1_op             = '0;
    s1_op.pkt         = rx_resp_pkt;
    s1_op.kind        = RESP_DATA;
    s1_op.recv_psn    = ctrl_pipes_cmd.qp_config.recv_psn;
    s1_op.log2_window = ctrl_pipes_cmd.qp_config.log2_window;
    s1_op.remote_qpn  = ctrl_pipes_cmd.qp_config.remote_qpn;
    if (ctrl_resp_cmd_valid) begin
      s1_op.kind   = (ctrl_pipes_cmd.op == QP_CMD_SETUP) ? RESP_SETUP : RESP_RESET;
      s1_op.pkt.qp = ctrl_pipes_cmd.qp;
    end else if (completion_urgent || (!rx_resp_pkt_valid && !place_resp_placed_valid)) begin
      s1_op.kind   = RESP_COMPLETION;
      s1_op.pkt.qp = pick_qp_q;
    end else if (!rx_resp_pkt_valid) begin
      s1_op.kind        = RESP_PLACED;
      s1_op.pkt.qp      = place_resp_placed.qp;
      s1_op.pkt.psn     = place_resp_placed.psn;
      s1_op.write_error = place_resp_placed.write_error;
    end
  end

  ina_rdma_resp_check u_check (
      .pkt           (rx_resp_pkt),
      .header_invalid(s1_header_invalid),
      .end_addr      (s1_end_addr)
  );

  // Completion retries, round robin over the held QPs, picked a cycle ahead
  always_comb begin
    held_after_qp = '0;
    held_first_qp = '0;
    for (int qp = NUM_QPS - 1; qp >= 0; qp--) begin
      held_after[qp] = held_qps[qp] && (QP_W'(qp) > pick_last_q);
      if (held_after[qp]) begin
        held_after_qp = QP_W'(qp);
      end
      if (held_qps[qp]) begin
        held_first_qp = QP_W'(qp);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_qp_q    <= '0;
    end else begin
      pick_valid_q <= |held_qps;
      pick_qp_q    <= (|held_after) ? held_after_qp : held_first_qp;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_last_q <= '0;
    end else if (take_completion) begin
      pick_last_q <= pick_qp_q;
    end
  end

  // Receive region, written by the setup as it is taken. Operations taken
  // later read it after the write and earlier ones have read it already, so it
  // needs no forward.
  assign region_write = '{
          limit: ctrl_pipes_cmd.qp_config.region_limit,
          base: ctrl_pipes_cmd.qp_config.region_base
      };

  ina_ram_1r1w #(
      .WIDTH(REGION_W),
      .DEPTH(REGION_DEPTH)
  ) u_region (
      .clk    (clk),
      .wr_en  (take_cmd && (ctrl_pipes_cmd.op == QP_CMD_SETUP)),
      .wr_addr(REGION_ADDR_W'(ctrl_pipes_cmd.qp)),
      .wr_data(region_write),
      .rd_en  (take_data),
      .rd_addr(REGION_ADDR_W'(rx_resp_pkt.qp)),
      .rd_data(region_read_data)
  );

  // S2 registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_op_q             <= s1_op;
      s2_header_invalid_q <= s1_header_invalid;
      s2_end_addr_q       <= s1_end_addr;
    end
  end

  ina_rdma_resp_table u_table (
      .clk              (clk),
      .rst_n            (rst_n),
      .read_valid       (s1_valid),
      .read_qp          (s1_op.pkt.qp),
      .decide_valid     (s2_valid_q),
      .decide_qp        (s2_op_q.pkt.qp),
      .decide_state     (s2_state),
      .decide_msn       (s2_msn_done),
      .decide_forward   (s2_forward),
      .decide_capture   (s2_capture),
      .write_valid      (s3_valid_q),
      .write_qp         (s3_op_q.pkt.qp),
      .write_state      (s3_state_q),
      .write_setup      (s3_op_q.kind == RESP_SETUP),
      .write_passed_last(s3_passed_last_q),
      .held_qps         (held_qps),
      .quiet            (resp_ctrl_quiet),
      .ack_read         (tx_resp_ack_sent_valid),
      .ack_qp           (tx_resp_ack_qp),
      .ack_state        (resp_tx_ack_state)
  );

  // Region check, decision, completion and placement request
  assign s2_region = region_t'(region_read_data);
  assign s2_region_ok = ({1'b0, s2_op_q.pkt.remote_addr} >= {1'b0, s2_region.base})
      && (s2_end_addr_q <= {1'b0, s2_region.limit});

  ina_rdma_resp_decide u_decide (
      .op            (s2_op_q),
      .state         (s2_state),
      .header_invalid(s2_header_invalid_q),
      .region_ok     (s2_region_ok),
      .credit_ok     (ctrl_resp_credit_ok),
      .state_next    (s2_state_next),
      .outcome       (s2_outcome),
      .place         (s2_place),
      .completion    (s2_completion),
      .passed_last   (s2_passed_last)
  );

  ina_rdma_resp_records u_records (
      .clk            (clk),
      .read_valid     (s1_valid),
      .read_qp        (s1_op.pkt.qp),
      .decide_qp      (s2_op_q.pkt.qp),
      .decide_record  (s2_state.track.first_record),
      .decide_msn_done(s2_msn_done),
      .cqe            (resp_ctrl_cqe),
      .write_valid    (s3_valid_q && s3_outcome_q.record_write),
      .write_qp       (s3_op_q.pkt.qp),
      .write_record   (s3_op_q.pkt.msn[RECORD_W-1:0]),
      .write_immediate(s3_op_q.pkt.immediate),
      .write_length   (s3_op_q.pkt.msg_length)
  );

  assign resp_ctrl_cqe_valid = s2_valid_q && s2_completion;

  always_comb begin
    s2_place_req.entry       = s2_op_q.pkt.entry;
    s2_place_req.qp          = s2_op_q.pkt.qp;
    s2_place_req.psn         = s2_op_q.pkt.psn;
    s2_place_req.remote_addr = s2_op_q.pkt.remote_addr;
    s2_place_req.beats       = PKT_BEATS_W'(s2_op_q.pkt.pay_length[PAY_LEN_W-1:BEAT_SHIFT]);
  end

  // Placement requests. Every queued request holds an rx entry, so the queue
  // can never overflow.
  assign place_pop = place_resp_req_ready && place_valid_q[0];

  ina_shift_queue #(
      .DEPTH(RX_ENTRIES),
      .WIDTH(PLACE_W)
  ) u_place_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (s2_valid_q && s2_place),
      .push_data  (s2_place_req),
      .pop        (place_pop),
      .entry_valid(place_valid_q),
      .entry_data (place_data_q)
  );

  assign resp_place_req_valid = place_valid_q[0];
  assign resp_place_req       = ina_rdma_place_req_t'(place_data_q[0]);

  // S3 registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q   <= 1'b0;
      s3_outcome_q <= '0;
    end else begin
      s3_valid_q   <= s2_valid_q;
      s3_outcome_q <= s2_valid_q ? s2_outcome : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      s3_op_q          <= s2_op_q;
      s3_state_q       <= s2_state_next;
      s3_passed_last_q <= s2_passed_last;
    end
  end

  // ACK flags and the outcome at the ports
  ina_rdma_resp_ack u_ack (
      .clk         (clk),
      .rst_n       (rst_n),
      .settings    (ctrl_units_settings),
      .tick        (timers_resp_tick),
      .write_valid (s3_valid_q),
      .write_qp    (s3_op_q.pkt.qp),
      .write_due   (s3_outcome_q.due),
      .write_placed(s3_outcome_q.placed_count),
      .write_clear (s3_outcome_q.clear_ack),
      .sent_valid  (tx_resp_ack_sent_valid),
      .sent_qp     (tx_resp_ack_sent_qp),
      .owed        (resp_tx_ack_owed)
  );

  assign resp_rx_free_valid    = s3_outcome_q.free;
  assign resp_rx_free_entry    = s3_op_q.pkt.entry;
  assign resp_ctrl_error_valid = s3_outcome_q.error;
  assign resp_ctrl_error_qp    = s3_op_q.pkt.qp;
  assign resp_ctrl_events      = s3_outcome_q.events;

endmodule
