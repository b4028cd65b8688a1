// Requester: the send state pipeline of every QP
//
// One operation a cycle (QP command, fetch error, ACK, expiry, completion,
// post or send) is picked and reads its QP's state in stage 1, is decided in
// stage 2, where its completion takes the credit of that cycle, and writes
// the state back in stage 3. Stage 3's new state is forwarded to both earlier
// stages, so operations of one QP follow each other without a stall. Send
// operations go on to read their work request and build the packet.
module ina_rdma_requester
  import ina_rdma_pkg::*;
  import ina_rdma_req_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    // QP commands and settings
    input  ina_rdma_qp_cmd_t                    ctrl_pipes_cmd,
    input  logic                                ctrl_req_cmd_valid,
    output logic                                req_ctrl_cmd_ready,
    output logic                  [NUM_QPS-1:0] req_ctrl_quiet,
    // Only the reorder threshold is ours
    /* verilator lint_off UNUSEDSIGNAL */
    input  ina_rdma_settings_t                  ctrl_units_settings,
    /* verilator lint_on UNUSEDSIGNAL */
    // Work requests
    input  logic                                s_wr_valid,
    output logic                                s_wr_ready,
    input  ina_rdma_wr_t                        s_wr_data,
    // ACKs
    input  logic                                rx_req_ack_valid,
    input  ina_rdma_ack_t                       rx_req_ack,
    output logic                                req_rx_ack_ready,
    // Timers
    output logic                                req_timers_cmd_valid,
    output ina_rdma_timer_cmd_t                 req_timers_cmd,
    input  logic                                timers_req_expiry_valid,
    input  ina_rdma_expiry_t                    timers_req_expiry,
    output logic                                req_timers_expiry_ready,
    // Sends
    output logic                  [NUM_QPS-1:0] req_tx_pending,
    input  logic                                tx_req_send_valid,
    input  logic                  [   QP_W-1:0] tx_req_send_qp,
    output logic                                req_tx_send_ready,
    output logic                                req_tx_send_done_valid,
    output ina_rdma_send_done_t                 req_tx_send_done,
    output ina_rdma_tx_pkt_t                    req_tx_pkt,
    // Reads and packets of the transmit path
    input  logic                                tx_req_read_done_valid,
    input  logic                  [   QP_W-1:0] tx_req_read_done_qp,
    input  logic                                tx_req_fetch_error_valid,
    input  ina_rdma_fetch_error_t               tx_req_fetch_error,
    input  logic                                tx_req_pkt_done_valid,
    input  logic                  [   QP_W-1:0] tx_req_pkt_done_qp,
    // Completions and errors
    input  logic                                ctrl_req_credit_ok,
    output logic                                req_ctrl_credit_reserve,
    output logic                                req_ctrl_credit_release,
    output logic                                req_ctrl_cqe_valid,
    output ina_rdma_cqe_t                       req_ctrl_cqe,
    output logic                                req_ctrl_error_valid,
    output logic                  [   QP_W-1:0] req_ctrl_error_qp,
    output ina_rdma_events_t                    req_ctrl_events
);
  localparam int unsigned SQ_ADDR_W = QP_W + SQ_IDX_W;
  localparam int unsigned STATE_W = $bits(req_qp_t);
  localparam int unsigned SELECT_COPIES = 48;
  localparam int unsigned SELECT_SPAN = (STATE_W + SELECT_COPIES - 1) / SELECT_COPIES;
  localparam int unsigned WR_ID_ADDR_W = QP_W + SQ_IDX_W - 1;

  // Work request as the send-queue RAM holds it
  typedef struct packed {
    logic [IMM_W-1:0]     immediate;
    logic [MSG_LEN_W-1:0] length;
    ina_rdma_wr_kind_e    kind;
    logic [ADDR_W-1:0]    remote_addr;
    logic [ADDR_W-1:0]    local_addr;
  } sq_entry_t;

  // Stage 1
  logic                  [      NUM_OPS-1:0]             pick;
  logic                                                  post_hold;
  logic                                                  pick_valid;
  req_op_e                                               pick_kind;
  logic                                                  other_valid;
  req_op_e                                               other_kind;
  logic                  [         QP_W-1:0]             qp_other_s1;
  req_qp_t                                               state_other_s1;
  req_qp_t                                               state_post_s1;
  ina_rdma_fetch_error_t                                 fetch_head;
  logic                  [         QP_W-1:0]             completion_qp;
  logic                                                  fetch_full;
  logic                  [         QP_W-1:0]             qp_s1;
  req_op_t                                               op_s1;
  req_qp_t                                               state_s1;
  req_ack_t                                              ack_s1;
  logic                  [      NUM_QPS-1:0]             cq_due;
  logic                  [      NUM_QPS-1:0][READ_W-1:0] reads_returned;
  logic                  [      NUM_QPS-1:0][READ_W-1:0] reads_issued;
  logic                  [     SQ_IDX_W-2:0]             even_pair_s1;
  logic                  [ WR_ID_ADDR_W-1:0]             wr_id_rd_addr_even;
  logic                  [ WR_ID_ADDR_W-1:0]             wr_id_rd_addr_odd;
  // The wr_id takes the low half of each 64-bit RAM word
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  [  WR_ID_RAM_W-1:0]             wr_id_rd_even;
  logic                  [  WR_ID_RAM_W-1:0]             wr_id_rd_odd;
  /* verilator lint_on UNUSEDSIGNAL */

  // Stage 2
  logic                                                  valid_s2;
  req_op_t                                               op_s2;
  req_qp_t                                               state_read_s2;
  req_qp_t                                               state_s2;
  logic                                                  forward_s2;
  req_op_e                                               kind_window_s2;
  req_op_e                                               kind_complete_s2;
  req_op_t                                               op_window_s2;
  logic                  [SELECT_COPIES-1:0]             forward_copies_s2;
  logic                  [      STATE_W-1:0]             state_read_bits_s2;
  logic                  [      STATE_W-1:0]             state_write_bits_s3;
  logic                  [      STATE_W-1:0]             state_bits_s2;
  logic                  [       READ_W-1:0]             reads_returned_s2;
  req_qp_t                                               state_window_s2;
  logic                  [     FLIGHT_W-1:0]             in_flight_after_s2;
  req_mode_e                                             mode_after_s2;
  req_qp_t                                               state_next_s2;
  req_decision_t                                         decision_s2;
  logic                  [      WR_ID_W-1:0]             head_wr_id_s2;
  logic                                                  credit_free_s2;
  logic                                                  cqe_valid_s2;
  ina_rdma_cqe_t                                         cqe_s2;
  ina_rdma_cqe_t                                         refusal_s2;
  logic                                                  wr_id_wr_even;
  logic                                                  wr_id_wr_odd;
  logic                  [ WR_ID_ADDR_W-1:0]             wr_id_wr_addr;
  logic                  [  WR_ID_RAM_W-1:0]             wr_id_wr_data;
  logic                  [    SQ_ADDR_W-1:0]             sq_wr_addr;
  sq_entry_t                                             sq_wr_entry;

  // Stage 3
  logic                                                  valid_s3;
  logic                  [         QP_W-1:0]             qp_s3;
  req_op_e                                               kind_s3;
  req_qp_t                                               state_s3;
  req_qp_t                                               state_write_s3;
  // The refusal fields are used in stage 2 only
  /* verilator lint_off UNUSEDSIGNAL */
  req_decision_t                                         decision_s3;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  [       READ_W-1:0]             reads_sampled_s3;
  logic                  [   WINDOW_MAX-1:0]             lost_s3;
  logic                  [     FLIGHT_W-1:0]             window_size_s3;
  logic                                                  pending_s3;
  logic                                                  sq_rd_en;
  logic                  [    SQ_ADDR_W-1:0]             sq_rd_addr;
  logic                  [     SQ_RAM_W-1:0]             sq_rd_data;

  // Pick
  // A post reserves its completion credit as it issues, and waits while
  // stage 2 holds an operation that may push a completion on this cycle's
  // credit. The hold is a flop set by the pick of such an operation.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_hold <= 1'b0;
    end else begin
      post_hold <= pick[REQ_ACK] || pick[REQ_EXPIRY] || pick[REQ_FETCH] || pick[REQ_COMPLETION];
    end
  end

  ina_rdma_req_select u_select (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ctrl_req_cmd_valid      (ctrl_req_cmd_valid),
      .tx_req_fetch_error_valid(tx_req_fetch_error_valid),
      .tx_req_fetch_error      (tx_req_fetch_error),
      .rx_req_ack_valid        (rx_req_ack_valid),
      .timers_req_expiry_valid (timers_req_expiry_valid),
      .s_wr_valid              (s_wr_valid),
      .tx_req_send_valid       (tx_req_send_valid),
      .ctrl_req_credit_ok      (ctrl_req_credit_ok),
      .post_hold               (post_hold),

      .cq_due       (cq_due),
      .pick         (pick),
      .pick_valid   (pick_valid),
      .pick_kind    (pick_kind),
      .other_valid  (other_valid),
      .other_kind   (other_kind),
      .fetch_head   (fetch_head),
      .completion_qp(completion_qp),
      .fetch_full   (fetch_full)
  );

  assign req_ctrl_cmd_ready      = pick[REQ_CMD];
  assign req_rx_ack_ready        = pick[REQ_ACK];
  assign req_timers_expiry_ready = pick[REQ_EXPIRY];
  assign s_wr_ready              = pick[REQ_POST];
  assign req_tx_send_ready       = pick[REQ_SEND];

  // QP of the pick. Every kind but the post is known early, from the pick
  // that leaves the post out.
  always_comb begin
    case (other_kind)
      REQ_CMD:        qp_other_s1 = ctrl_pipes_cmd.qp;
      REQ_FETCH:      qp_other_s1 = fetch_head.qp;
      REQ_ACK:        qp_other_s1 = rx_req_ack.qp;
      REQ_EXPIRY:     qp_other_s1 = timers_req_expiry.qp;
      REQ_COMPLETION: qp_other_s1 = completion_qp;
      default:        qp_other_s1 = tx_req_send_qp;
    endcase
  end

  assign qp_s1 = pick[REQ_POST] ? s_wr_data.qp : qp_other_s1;

  // ACK in window positions
  ina_rdma_req_ack u_ack (
      .rx_req_ack       (rx_req_ack),
      .reorder_threshold(ctrl_units_settings.reorder_threshold),
      .ack_prepared     (ack_s1)
  );

  always_comb begin
    op_s1       = '0;
    op_s1.kind  = pick_kind;
    op_s1.qp    = qp_s1;
    op_s1.cmd   = ctrl_pipes_cmd;
    op_s1.wr    = s_wr_data;
    op_s1.ack   = ack_s1;
    op_s1.epoch = timers_req_expiry.epoch;
    op_s1.fetch = near_psn(fetch_head.psn);
  end

  // State read
  ina_rdma_req_table u_table (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_qp        (qp_other_s1),
      .rd_state     (state_other_s1),
      .rd_post_qp   (s_wr_data.qp),
      .rd_post_state(state_post_s1),
      .wr_valid     (valid_s3),
      .wr_qp        (qp_s3),
      .wr_state     (state_write_s3),
      .reads_issued (reads_issued)
  );

  assign state_s1 = pick[REQ_POST] ? state_post_s1 : state_other_s1;

  // wr_id of the ring head and the slot after it. Stage 2 may find the head
  // one further on, when stage 3 completes one of the same QP. A post pushes
  // no completion of the head, so the read follows the other pick.
  assign even_pair_s1 = state_other_s1.head[SQ_IDX_W-1:1] + (SQ_IDX_W - 1)'(state_other_s1.head[0]);
  assign wr_id_rd_addr_even = {qp_other_s1, even_pair_s1};
  assign wr_id_rd_addr_odd = {qp_other_s1, state_other_s1.head[SQ_IDX_W-1:1]};

  ina_ram_1r1w #(
      .WIDTH(WR_ID_RAM_W),
      .DEPTH(WR_ID_RAM_DEPTH)
  ) u_wr_id_even (
      .clk    (clk),
      .wr_en  (wr_id_wr_even),
      .wr_addr(wr_id_wr_addr),
      .wr_data(wr_id_wr_data),
      .rd_en  (other_valid),
      .rd_addr(wr_id_rd_addr_even),
      .rd_data(wr_id_rd_even)
  );

  ina_ram_1r1w #(
      .WIDTH(WR_ID_RAM_W),
      .DEPTH(WR_ID_RAM_DEPTH)
  ) u_wr_id_odd (
      .clk    (clk),
      .wr_en  (wr_id_wr_odd),
      .wr_addr(wr_id_wr_addr),
      .wr_data(wr_id_wr_data),
      .rd_en  (other_valid),
      .rd_addr(wr_id_rd_addr_odd),
      .rd_data(wr_id_rd_odd)
  );

  // Stage 2 registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= pick_valid;
    end
  end

  // Loaded in every cycle, because the pick is late and stage 2 looks at
  // them only while valid_s2 is set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_s2         <= '0;
      state_read_s2 <= '0;
    end else begin
      op_s2         <= op_s1;
      state_read_s2 <= state_s1;
    end
  end

  // The forward select is decided a cycle early, from the operation now in
  // stage 2, to keep the compare off the wide state multiplexer. Each copy
  // drives one span of it, and the block keeps synthesis from joining them.
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_copies_s2 <= '0;
    end else begin
      forward_copies_s2 <= {SELECT_COPIES{valid_s2 && (op_s2.qp == qp_s1)}};
    end
  end

  assign forward_s2 = forward_copies_s2[0];

  // Copies of the kind for the window and the completion logic, which read it
  // at many places
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_window_s2   <= REQ_CMD;
      kind_complete_s2 <= REQ_CMD;
    end else begin
      kind_window_s2   <= op_s1.kind;
      kind_complete_s2 <= op_s1.kind;
    end
  end

  always_comb begin
    op_window_s2      = op_s2;
    op_window_s2.kind = kind_window_s2;
  end

  // Forward from stage 3
  assign state_read_bits_s2  = state_read_s2;
  assign state_write_bits_s3 = state_write_s3;

  always_comb begin
    for (int unsigned bit_index = 0; bit_index < STATE_W; bit_index++) begin
      state_bits_s2[bit_index] = forward_copies_s2[bit_index/SELECT_SPAN]
          ? state_write_bits_s3[bit_index] : state_read_bits_s2[bit_index];
    end
  end

  assign state_s2 = req_qp_t'(state_bits_s2);

  ina_rdma_req_window u_window (
      .op             (op_window_s2),
      .state          (state_s2),
      .state_next     (state_window_s2),
      .in_flight_after(in_flight_after_s2),
      .mode_after     (mode_after_s2),
      .error_entry    (decision_s2.error_entry),
      .timer          (decision_s2.timer),
      .refuse         (decision_s2.refuse),
      .refuse_status  (decision_s2.refuse_status),
      .post_accept    (decision_s2.post_accept),
      .send           (decision_s2.send),
      .retransmit     (decision_s2.retransmit_pos),
      .events         (decision_s2.events)
  );

  // wr_id of the head, from the bank of its parity or from a post in stage 3
  always_comb begin
    head_wr_id_s2 = state_s2.head[0] ? wr_id_rd_odd[WR_ID_W-1:0] : wr_id_rd_even[WR_ID_W-1:0];
    if (forward_s2 && decision_s3.post_accept
        && (decision_s3.post_slot == state_s2.head[SQ_IDX_W-1:0])) begin
      head_wr_id_s2 = decision_s3.post_wr_id;
    end
  end

  // Returned reads are counted beside the pipeline and read here live
  assign reads_returned_s2 = reads_returned[op_s2.qp];

  // Credit order: the reserve of a post that issues in this cycle goes first,
  // then the completion of stage 2. A post gives its reserve back when it is
  // decided, and a refused post pushes on it in that same cycle.
  assign req_ctrl_credit_reserve = pick[REQ_POST];
  assign req_ctrl_credit_release = valid_s2 && (op_s2.kind == REQ_POST);
  assign credit_free_s2 = ctrl_req_credit_ok && !pick[REQ_POST];

  ina_rdma_req_complete u_complete (
      .kind           (kind_complete_s2),
      .qp             (op_s2.qp),
      .state_before   (state_s2),
      .state          (state_window_s2),
      .in_flight_after(in_flight_after_s2),
      .mode_after     (mode_after_s2),
      .reads_returned (reads_returned_s2),
      .head_wr_id     (head_wr_id_s2),
      .credit_free    (credit_free_s2 && valid_s2),
      .state_next     (state_next_s2),
      .cqe_valid      (cqe_valid_s2),
      .cqe            (cqe_s2),
      .cq_due_set     (decision_s2.cq_due_set),
      .wait_reads_set (decision_s2.wait_reads_set)
  );

  assign decision_s2.cq_due_clear = (op_s2.kind == REQ_CMD);
  assign decision_s2.post_slot    = state_s2.tail[SQ_IDX_W-1:0];
  assign decision_s2.post_wr_id   = op_s2.wr.wr_id;

  // Refusals
  always_comb begin
    refusal_s2        = '0;
    refusal_s2.kind   = CQE_SEND;
    refusal_s2.qp     = op_s2.qp;
    refusal_s2.status = decision_s2.refuse_status;
    refusal_s2.wr_id  = op_s2.wr.wr_id;
  end

  // Completion output
  assign req_ctrl_cqe_valid      = valid_s2 && (decision_s2.refuse || cqe_valid_s2);
  assign req_ctrl_cqe            = decision_s2.refuse ? refusal_s2 : cqe_s2;

  // Send-queue writes of a post
  assign sq_wr_addr              = {op_s2.qp, state_s2.tail[SQ_IDX_W-1:0]};
  assign sq_wr_entry.immediate   = op_s2.wr.immediate;
  assign sq_wr_entry.length      = op_s2.wr.length;
  assign sq_wr_entry.kind        = op_s2.wr.kind;
  assign sq_wr_entry.remote_addr = op_s2.wr.remote_addr;
  assign sq_wr_entry.local_addr  = op_s2.wr.local_addr;

  assign wr_id_wr_even           = valid_s2 && decision_s2.post_accept && !state_s2.tail[0];
  assign wr_id_wr_odd            = valid_s2 && decision_s2.post_accept && state_s2.tail[0];
  assign wr_id_wr_addr           = {op_s2.qp, state_s2.tail[SQ_IDX_W-1:1]};
  assign wr_id_wr_data           = WR_ID_RAM_W'(op_s2.wr.wr_id);

  ina_ram_1r1w #(
      .WIDTH(SQ_RAM_W),
      .DEPTH(NUM_QPS * SQ_DEPTH)
  ) u_send_queue (
      .clk    (clk),
      .wr_en  (valid_s2 && decision_s2.post_accept),
      .wr_addr(sq_wr_addr),
      .wr_data(sq_wr_entry),
      .rd_en  (sq_rd_en),
      .rd_addr(sq_rd_addr),
      .rd_data(sq_rd_data)
  );

  // Stage 3 registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qp_s3            <= '0;
      kind_s3          <= REQ_CMD;
      state_s3         <= '0;
      decision_s3      <= '0;
      reads_sampled_s3 <= '0;
    end else if (valid_s2) begin
      qp_s3            <= op_s2.qp;
      kind_s3          <= op_s2.kind;
      state_s3         <= state_next_s2;
      decision_s3      <= decision_s2;
      reads_sampled_s3 <= reads_returned_s2;
    end
  end

  // A send's own table changes are made here rather than in stage 2, where
  // they would hang off the end of the send choice: the retransmitted PSN's
  // state, and the read mark and open bit of its work request
  always_comb begin
    state_write_s3 = state_s3;
    for (int unsigned pos = 0; pos < WINDOW_MAX; pos++) begin
      if (decision_s3.retransmit_pos[pos]) begin
        state_write_s3.psn_state[pos] = PSN_RETRANSMITTED;
      end
    end
    if (decision_s3.send.sent) begin
      state_write_s3.wr_read_open[decision_s3.send.wr] = 1'b1;
      state_write_s3.wr_read_mark[decision_s3.send.wr] = state_s3.reads_issued;
    end
  end

  // Pending flag for the scheduler, from the state being written
  always_comb begin
    for (int unsigned pos = 0; pos < WINDOW_MAX; pos++) begin
      logic [POS_W-1:0] offset;
      offset = POS_W'(pos) - state_s3.snd_una[POS_W-1:0];
      lost_s3[pos] = ({1'b0, offset} < state_s3.in_flight)
          && (state_write_s3.psn_state[pos] == PSN_LOST);
    end
  end

  assign window_size_s3 = FLIGHT_W'(1) << state_s3.log2_window;
  assign pending_s3 = (state_s3.mode == MODE_READY) && ((|lost_s3) || state_s3.probe_due
      || ((state_s3.in_flight < window_size_s3) && (state_s3.seg != state_s3.tail)));

  // Flags beside the pipeline
  ina_rdma_req_flags u_flags (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .wr_valid              (valid_s3),
      .wr_qp                 (qp_s3),
      .wr_pending            (pending_s3),
      .wr_cq_due_set         (decision_s3.cq_due_set),
      .wr_cq_due_clear       (decision_s3.cq_due_clear),
      .wr_wait_reads_set     (decision_s3.wait_reads_set),
      .wr_reads_sampled      (reads_sampled_s3),
      .wr_packet_sent        (decision_s3.send.sent),
      .reads_issued          (reads_issued),
      .pick_send             (pick[REQ_SEND]),
      .pick_qp               (qp_other_s1),
      .send_in_decide        (valid_s2 && (op_s2.kind == REQ_SEND)),
      .decide_qp             (op_s2.qp),
      .pick_completion       (pick[REQ_COMPLETION]),
      .completion_qp         (completion_qp),
      .tx_req_read_done_valid(tx_req_read_done_valid),
      .tx_req_read_done_qp   (tx_req_read_done_qp),
      .tx_req_pkt_done_valid (tx_req_pkt_done_valid),
      .tx_req_pkt_done_qp    (tx_req_pkt_done_qp),
      .req_tx_pending        (req_tx_pending),
      .cq_due                (cq_due),
      .reads_returned        (reads_returned),
      .req_ctrl_quiet        (req_ctrl_quiet)
  );

  // Timer commands, errors and counter events
  assign req_timers_cmd_valid = valid_s3 && (decision_s3.timer != TIMER_KEEP);
  assign req_timers_cmd.qp    = qp_s3;
  assign req_timers_cmd.run   = (decision_s3.timer == TIMER_START);
  assign req_timers_cmd.epoch = state_s3.epoch;
  assign req_ctrl_error_valid = valid_s3 && decision_s3.error_entry;
  assign req_ctrl_error_qp    = qp_s3;
  assign req_ctrl_events      = valid_s3 ? decision_s3.events : '0;

  // Packet descriptor
  ina_rdma_req_send u_send (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .send_valid_s3         (valid_s3 && (kind_s3 == REQ_SEND)),
      .send_qp_s3            (qp_s3),
      .send_s3               (decision_s3.send),
      .state_s3              (state_s3),
      .sq_rd_en              (sq_rd_en),
      .sq_rd_addr            (sq_rd_addr),
      .sq_rd_data            (sq_rd_data),
      .req_tx_send_done_valid(req_tx_send_done_valid),
      .req_tx_send_done      (req_tx_send_done),
      .req_tx_pkt            (req_tx_pkt)
  );

endmodule
