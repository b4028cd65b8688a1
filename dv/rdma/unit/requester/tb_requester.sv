// Unit testbench of the requester against its own reference of the send rules
module tb_requester;
  import ina_rdma_pkg::*;
  import ina_req_tb_pkg::*;

  localparam int unsigned CQ_SLOTS = 16;
  localparam int unsigned WATCHDOG_CYCLES = 20000;
  localparam int unsigned QUIET_SETTLE = 4;
  localparam int unsigned PRINT_LIMIT = 20;
  localparam int unsigned IDLE_CYCLES = 12;

  // A packet whose read is outstanding in the transmit path model
  typedef struct {
    int qp;
    bit [PSN_W-1:0] psn;
    ref_wr owner;
    bit fail;
    longint unsigned due;
  } tx_read_t;

  typedef struct {
    int qp;
    bit [PSN_W-1:0] psn;
    bit fail;
    longint unsigned due;
  } tx_packet_t;

  typedef enum int {
    OP_NONE,
    OP_CMD,
    OP_POST,
    OP_ACK,
    OP_EXPIRY,
    OP_SEND,
    OP_FETCH
  } op_kind_e;

  typedef struct {
    op_kind_e kind;
    ina_rdma_qp_cmd_t cmd;
    ina_rdma_wr_t wr;
    ina_rdma_ack_t ack;
    ina_rdma_expiry_t expiry;
    ina_rdma_fetch_error_t fetch;
    int qp;
  } op_t;

  typedef struct {
    int qp;
    bit run;
    int unsigned epoch;
  } timer_expect_t;

  // Clock, reset and ports
  logic                                clk = 1'b0;
  logic                                rst_n = 1'b0;
  longint unsigned                     cycle = 0;

  ina_rdma_qp_cmd_t                    ctrl_pipes_cmd;
  logic                                ctrl_req_cmd_valid;
  logic                                req_ctrl_cmd_ready;
  logic                  [NUM_QPS-1:0] req_ctrl_quiet;
  ina_rdma_settings_t                  ctrl_units_settings;
  logic                                s_wr_valid;
  logic                                s_wr_ready;
  ina_rdma_wr_t                        s_wr_data;
  logic                                rx_req_ack_valid;
  ina_rdma_ack_t                       rx_req_ack;
  logic                                req_rx_ack_ready;
  logic                                req_timers_cmd_valid;
  ina_rdma_timer_cmd_t                 req_timers_cmd;
  logic                                timers_req_expiry_valid;
  ina_rdma_expiry_t                    timers_req_expiry;
  logic                                req_timers_expiry_ready;
  logic                  [NUM_QPS-1:0] req_tx_pending;
  logic                                tx_req_send_valid;
  logic                  [   QP_W-1:0] tx_req_send_qp;
  logic                                req_tx_send_ready;
  logic                                req_tx_send_done_valid;
  ina_rdma_send_done_t                 req_tx_send_done;
  ina_rdma_tx_pkt_t                    req_tx_pkt;
  logic                                tx_req_read_done_valid;
  logic                  [   QP_W-1:0] tx_req_read_done_qp;
  logic                                tx_req_fetch_error_valid;
  ina_rdma_fetch_error_t               tx_req_fetch_error;
  logic                                tx_req_pkt_done_valid;
  logic                  [   QP_W-1:0] tx_req_pkt_done_qp;
  logic                                ctrl_req_credit_ok;
  logic                                req_ctrl_credit_reserve;
  logic                                req_ctrl_credit_release;
  logic                                req_ctrl_cqe_valid;
  ina_rdma_cqe_t                       req_ctrl_cqe;
  logic                                req_ctrl_error_valid;
  logic                  [   QP_W-1:0] req_ctrl_error_qp;
  ina_rdma_events_t                    req_ctrl_events;

  always #2 clk = ~clk;

  ina_rdma_requester u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ctrl_pipes_cmd          (ctrl_pipes_cmd),
      .ctrl_req_cmd_valid      (ctrl_req_cmd_valid),
      .req_ctrl_cmd_ready      (req_ctrl_cmd_ready),
      .req_ctrl_quiet          (req_ctrl_quiet),
      .ctrl_units_settings     (ctrl_units_settings),
      .s_wr_valid              (s_wr_valid),
      .s_wr_ready              (s_wr_ready),
      .s_wr_data               (s_wr_data),
      .rx_req_ack_valid        (rx_req_ack_valid),
      .rx_req_ack              (rx_req_ack),
      .req_rx_ack_ready        (req_rx_ack_ready),
      .req_timers_cmd_valid    (req_timers_cmd_valid),
      .req_timers_cmd          (req_timers_cmd),
      .timers_req_expiry_valid (timers_req_expiry_valid),
      .timers_req_expiry       (timers_req_expiry),
      .req_timers_expiry_ready (req_timers_expiry_ready),
      .req_tx_pending          (req_tx_pending),
      .tx_req_send_valid       (tx_req_send_valid),
      .tx_req_send_qp          (tx_req_send_qp),
      .req_tx_send_ready       (req_tx_send_ready),
      .req_tx_send_done_valid  (req_tx_send_done_valid),
      .req_tx_send_done        (req_tx_send_done),
      .req_tx_pkt              (req_tx_pkt),
      .tx_req_read_done_valid  (tx_req_read_done_valid),
      .tx_req_read_done_qp     (tx_req_read_done_qp),
      .tx_req_fetch_error_valid(tx_req_fetch_error_valid),
      .tx_req_fetch_error      (tx_req_fetch_error),
      .tx_req_pkt_done_valid   (tx_req_pkt_done_valid),
      .tx_req_pkt_done_qp      (tx_req_pkt_done_qp),
      .ctrl_req_credit_ok      (ctrl_req_credit_ok),
      .req_ctrl_credit_reserve (req_ctrl_credit_reserve),
      .req_ctrl_credit_release (req_ctrl_credit_release),
      .req_ctrl_cqe_valid      (req_ctrl_cqe_valid),
      .req_ctrl_cqe            (req_ctrl_cqe),
      .req_ctrl_error_valid    (req_ctrl_error_valid),
      .req_ctrl_error_qp       (req_ctrl_error_qp),
      .req_ctrl_events         (req_ctrl_events)
  );

  // Reference and testbench state
  ina_req_tb_ref                     reference;
  op_t                               decide_op;
  ina_rdma_fetch_error_t             decide_fetch_errors      [           $];
  ref_send                           expected_sends           [           $];
  timer_expect_t                     expected_timers          [           $];
  int                                expected_errors          [           $];
  ina_rdma_cqe_t                     expected_refusals        [           $];
  int unsigned                       design_events            [NUM_COUNTERS];
  int unsigned                       failures = 0;
  longint unsigned                   last_progress = 0;

  // Driver queues
  ina_rdma_qp_cmd_t                  cmd_queue                [           $];
  ina_rdma_wr_t                      wr_queue                 [           $];
  ina_rdma_ack_t                     ack_queue                [           $];
  ina_rdma_expiry_t                  expiry_queue             [           $];

  // Transmit path model
  tx_read_t                          reads                    [           $];
  tx_packet_t                        packets                  [           $];
  int                                fail_qp                  [           $];
  bit                    [PSN_W-1:0] fail_psn                 [           $];
  bit                                reads_held = 0;
  int unsigned                       read_latency_min = 2;
  int unsigned                       read_latency_max = 12;
  int unsigned                       offer_percent = 100;
  int                                send_ops_open = 0;
  int unsigned                       tx_outstanding           [     NUM_QPS];
  int unsigned                       quiet_age                [     NUM_QPS];
  int unsigned                       last_outstanding         [     NUM_QPS];
  bit                                offer_valid = 0;
  // Offers made whatever the pending flags say, as a stale offer would be
  int                                forced_offers = 0;
  int                                forced_offer_qp = 0;
  int                                offer_qp = NUM_QPS - 1;

  // Completion queue model
  int unsigned                       cq_count = 0;
  int unsigned                       cq_reserved = 0;
  int unsigned                       cq_limit = CQ_SLOTS;
  int unsigned                       host_ready_percent = 100;
  int unsigned                       credit_drop_percent = 0;
  bit                                host_hold = 0;

  // Rate and latency measurement
  bit                                measure = 0;
  int unsigned                       design_sent = 0;
  int unsigned                       rate_packets = 0;
  int unsigned                       rate_cycles = 0;
  int unsigned                       worst_post_latency = 0;
  int unsigned                       worst_ack_latency = 0;
  longint unsigned                   post_cycle               [     NUM_QPS];
  bit                                post_seen                [     NUM_QPS];
  longint unsigned                   ack_cycle                [     NUM_QPS];

  // Timer model, used when auto_timer is set
  bit                                auto_timer = 0;
  int unsigned                       timeout_cycles = 400;
  bit                                timer_running            [     NUM_QPS];
  int unsigned                       timer_epoch              [     NUM_QPS];
  longint unsigned                   timer_deadline           [     NUM_QPS];

  // Peer model, used when auto_ack is set
  bit                                auto_ack = 0;
  int unsigned                       drop_percent = 0;
  int unsigned                       ack_percent = 30;
  int unsigned                       held_percent = 0;
  int unsigned                       junk_ack_percent = 0;
  longint                            peer_next                [     NUM_QPS];
  bit                                peer_got                 [     NUM_QPS] [longint];
  bit                                peer_new                 [     NUM_QPS];
  int unsigned                       peer_window              [     NUM_QPS];
  bit                    [PSN_W-1:0] peer_base                [     NUM_QPS];

  // Failures are counted and the first ones printed, the verdict comes at the end
  function automatic void fail(string message);
    failures++;
    if (failures <= PRINT_LIMIT) $display("[%0d] ERROR: %s", cycle, message);
  endfunction

  function automatic int unsigned urange(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  // Reference calls for one decided operation
  function automatic void expect_timer(int qp, ref_timer_e action);
    timer_expect_t t;
    int unsigned   epoch;
    if (action == REF_TIMER_NONE) return;
    epoch = reference.note_timer(qp, action);
    t.qp = qp;
    t.run = (action == REF_TIMER_RUN);
    t.epoch = epoch;
    expected_timers.push_back(t);
  endfunction

  function automatic void apply_op(op_t op);
    ref_timer_e action;
    bit error_entry = 0;
    ina_rdma_cqe_status_e status;
    ina_rdma_cqe_t refusal;
    ref_send s;
    case (op.kind)
      OP_CMD: begin
        if (op.cmd.op == QP_CMD_SETUP) action = reference.setup(int'(op.cmd.qp), op.cmd.qp_config);
        else action = reference.reset(int'(op.cmd.qp));
        expect_timer(int'(op.cmd.qp), action);
      end
      OP_POST: begin
        status = reference.post(op.wr);
        if (status != CQE_OK) begin
          refusal = '0;
          refusal.kind = CQE_SEND;
          refusal.qp = op.wr.qp;
          refusal.status = status;
          refusal.wr_id = op.wr.wr_id;
          expected_refusals.push_back(refusal);
        end
      end
      OP_ACK: begin
        action = reference.ack(op.ack, error_entry);
        expect_timer(int'(op.ack.qp), action);
      end
      OP_EXPIRY: begin
        action = reference.expiry(op.expiry, error_entry);
        expect_timer(int'(op.expiry.qp), action);
      end
      OP_FETCH: begin
        apply_fetch_error(op.fetch);
      end
      OP_SEND: begin
        s = reference.send(op.qp, action);
        expected_sends.push_back(s);
        expect_timer(op.qp, action);
        if (s.sent) tx_outstanding[op.qp]++;
      end
      default: ;
    endcase
    if (error_entry) expected_errors.push_back(op.qp);
  endfunction

  function automatic void apply_fetch_error(ina_rdma_fetch_error_t f);
    ref_timer_e action;
    bit error_entry;
    action = reference.fetch_error(f, error_entry);
    expect_timer(int'(f.qp), action);
    if (error_entry) expected_errors.push_back(int'(f.qp));
  endfunction

  // Outputs of the design in this cycle
  function automatic void check_completion(ina_rdma_cqe_t c);
    if (c.status inside {CQE_REFUSED_STATE, CQE_REFUSED_FULL, CQE_REFUSED_INVALID}) begin
      foreach (expected_refusals[i]) begin
        if (expected_refusals[i] == c) begin
          expected_refusals.delete(i);
          return;
        end
      end
      fail($sformatf("refusal not expected: QP %0d wr_id %0h %s", c.qp, c.wr_id, c.status.name()));
      return;
    end
    reference.completion(c);
  endfunction

  function automatic string describe(ina_rdma_tx_pkt_t p);
    return $sformatf(
        "QP %0d PSN %06h MSN %0d opcode %0d ack_req %0b offset %0d length %0d of %0d",
        p.qp,
        p.psn,
        p.msn,
        p.opcode,
        p.ack_req,
        p.offset,
        p.pay_length,
        p.msg_length
    );
  endfunction

  function automatic void check_send_done();
    ref_send s;
    tx_read_t r;
    longint unsigned due;
    if (expected_sends.size() == 0) begin
      fail("send outcome with no send operation open");
      return;
    end
    s = expected_sends.pop_front();
    send_ops_open--;
    if (req_tx_send_done.sent != s.sent) begin
      fail($sformatf("send outcome sent %0b, expected %0b", req_tx_send_done.sent, s.sent));
      return;
    end
    if (!s.sent) return;
    design_sent++;
    if (measure && s.pkt.offset == 0 && post_seen[s.pkt.qp]) begin
      post_seen[s.pkt.qp] = 0;
      if (int'(cycle - post_cycle[s.pkt.qp]) > int'(worst_post_latency))
        worst_post_latency = int'(cycle - post_cycle[s.pkt.qp]);
    end
    if (req_tx_pkt != s.pkt)
      fail($sformatf("packet %s, expected %s", describe(req_tx_pkt), describe(s.pkt)));
    if (req_tx_send_done.beats != req_tx_pkt.beats)
      fail("send outcome beats differ from the packet's");
    r.qp = int'(req_tx_pkt.qp);
    r.psn = req_tx_pkt.psn;
    r.owner = s.owner;
    r.fail = 0;
    foreach (fail_qp[i]) begin
      if (fail_qp[i] == r.qp && fail_psn[i] == r.psn) begin
        r.fail = 1;
        fail_qp.delete(i);
        fail_psn.delete(i);
        break;
      end
    end
    due = cycle + urange(read_latency_min, read_latency_max);
    if (reads.size() != 0 && reads[$].due >= due) due = reads[$].due + 1;
    r.due = due;
    reads.push_back(r);
  endfunction

  function automatic void check_timer_cmd();
    timer_expect_t t;
    if (expected_timers.size() == 0) begin
      fail($sformatf("timer command not expected: %p", req_timers_cmd));
      return;
    end
    t = expected_timers.pop_front();
    if (int'(req_timers_cmd.qp) != t.qp || req_timers_cmd.run != t.run ||
        (t.run && int'(req_timers_cmd.epoch) != t.epoch))
      fail($sformatf(
           "timer command %p, expected QP %0d run %0b epoch %0d",
           req_timers_cmd,
           t.qp,
           t.run,
           t.epoch
           ));
    if (req_timers_cmd.run) begin
      timer_running[t.qp] = 1;
      timer_epoch[t.qp] = int'(req_timers_cmd.epoch);
      timer_deadline[t.qp] = cycle + timeout_cycles;
    end else begin
      timer_running[t.qp] = 0;
    end
  endfunction

  // Peer: marks packets received and builds ACKs from what it holds
  function automatic void peer_receive(int qp, bit [PSN_W-1:0] psn);
    bit [PSN_W-1:0] distance;
    longint x;
    if ($urandom_range(99) < drop_percent) return;
    distance = psn - PSN_W'(longint'(peer_base[qp]) + peer_next[qp]);
    x = peer_next[qp] + longint'($signed(distance));
    if (x >= peer_next[qp]) peer_got[qp][x] = 1;
    peer_new[qp] = 1;
  endfunction

  function automatic ina_rdma_ack_t peer_ack(int qp);
    ina_rdma_ack_t a = '0;
    bit held = 0;
    while (peer_got[qp].exists(
        peer_next[qp]
    )) begin
      if ($urandom_range(99) < held_percent) begin
        held = 1;
        break;
      end
      peer_got[qp].delete(peer_next[qp]);
      peer_next[qp]++;
    end
    a.qp = QP_W'(qp);
    a.syndrome = held ? SYN_HELD : SYN_ACK;
    a.cum_psn = PSN_W'(longint'(peer_base[qp]) + peer_next[qp]);
    for (int i = 0; i < int'(peer_window[qp]) - 1; i++)
    if (peer_got[qp].exists(peer_next[qp] + 1 + i)) a.sack[i] = 1'b1;
    if ($urandom_range(99) < junk_ack_percent) begin
      a.cum_psn = a.cum_psn + PSN_W'($urandom_range(200)) - PSN_W'(100);
      a.sack = {$urandom, $urandom};
    end
    return a;
  endfunction

  // Sampling on the rising edge: decisions, then outputs, then this cycle's
  // handshakes, which the design decides in the next cycle
  always @(posedge clk) begin
    op_t op;
    int  handshakes;
    cycle++;
    if (!rst_n) begin
      decide_op.kind = OP_NONE;
    end else begin
      apply_op(decide_op);

      // Completions
      // Credits: a post reserves one as it issues and gives it back when it is
      // decided, and a refused post pushes on it
      if (req_ctrl_credit_reserve) begin
        if (!ctrl_req_credit_ok) fail("credit reserved without the credit flag");
        if (req_ctrl_cqe_valid && !req_ctrl_credit_release) fail("two credit takes in one cycle");
        cq_reserved++;
      end
      if (req_ctrl_credit_release) begin
        if (cq_reserved == 0) fail("credit released with none reserved");
        else cq_reserved--;
      end
      if (req_ctrl_cqe_valid) begin
        if (!ctrl_req_credit_ok && !req_ctrl_credit_release)
          fail("completion pushed without credit");
        if (cq_count + cq_reserved >= cq_limit) fail("completion queue overflow");
        cq_count++;
        if (measure && req_ctrl_cqe.status == CQE_OK &&
            int'(cycle - ack_cycle[req_ctrl_cqe.qp]) > int'(worst_ack_latency))
          worst_ack_latency = int'(cycle - ack_cycle[req_ctrl_cqe.qp]);
        check_completion(req_ctrl_cqe);
        last_progress = cycle;
      end
      if (req_tx_send_done_valid) check_send_done();
      if (req_timers_cmd_valid) check_timer_cmd();
      if (req_ctrl_error_valid) begin
        if (expected_errors.size() == 0 || expected_errors[0] != int'(req_ctrl_error_qp))
          fail($sformatf("error entry of QP %0d not expected", req_ctrl_error_qp));
        else void'(expected_errors.pop_front());
      end
      for (int n = 0; n < NUM_COUNTERS; n++) if (req_ctrl_events[n]) design_events[n]++;

      // Reads and packets returning
      if (tx_req_read_done_valid) begin
        automatic tx_read_t   r = reads.pop_front();
        automatic tx_packet_t p;
        if (r.owner != null) r.owner.reads_out--;
        if (tx_req_fetch_error_valid) begin
          automatic ina_rdma_fetch_error_t f;
          f.qp  = QP_W'(r.qp);
          f.psn = r.psn;
          decide_fetch_errors.push_back(f);
        end
        p.qp   = r.qp;
        p.psn  = r.psn;
        p.fail = tx_req_fetch_error_valid;
        p.due  = cycle + urange(1, 6);
        if (packets.size() != 0 && packets[$].due >= p.due) p.due = packets[$].due + 1;
        packets.push_back(p);
      end
      if (tx_req_pkt_done_valid) begin
        automatic tx_packet_t p = packets.pop_front();
        tx_outstanding[p.qp]--;
        if (auto_ack && !p.fail) peer_receive(p.qp, p.psn);
      end

      // Quiet flags, given time to follow each change of the counts
      for (int qp = 0; qp < NUM_QPS; qp++) begin
        if (tx_outstanding[qp] != last_outstanding[qp]) begin
          quiet_age[qp] = 0;
          last_outstanding[qp] = tx_outstanding[qp];
        end
        if ((tx_outstanding[qp] == 0) != req_ctrl_quiet[qp]) begin
          quiet_age[qp]++;
          if (quiet_age[qp] > QUIET_SETTLE)
            fail($sformatf(
                 "QP %0d quiet %0b with %0d packets outstanding",
                 qp,
                 req_ctrl_quiet[qp],
                 tx_outstanding[qp]
                 ));
        end else begin
          quiet_age[qp] = 0;
        end
      end

      // Handshakes of this cycle
      handshakes = 0;
      op.kind = OP_NONE;
      if (ctrl_req_cmd_valid && req_ctrl_cmd_ready) begin
        handshakes++;
        op.kind = OP_CMD;
        op.cmd  = ctrl_pipes_cmd;
        op.qp   = int'(ctrl_pipes_cmd.qp);
        void'(cmd_queue.pop_front());
      end
      if (s_wr_valid && s_wr_ready) begin
        handshakes++;
        op.kind = OP_POST;
        op.wr   = s_wr_data;
        op.qp   = int'(s_wr_data.qp);
        void'(wr_queue.pop_front());
        if (!ctrl_req_credit_ok) fail("post taken without credit");
        if (!post_seen[op.qp] && reference.qps[op.qp].nxt_x == reference.qps[op.qp].una_x) begin
          post_seen[op.qp]  = 1;
          post_cycle[op.qp] = cycle;
        end
      end
      if (rx_req_ack_valid && req_rx_ack_ready) begin
        handshakes++;
        op.kind = OP_ACK;
        op.ack = rx_req_ack;
        op.qp = int'(rx_req_ack.qp);
        ack_cycle[op.qp] = cycle;
        void'(ack_queue.pop_front());
      end
      if (timers_req_expiry_valid && req_timers_expiry_ready) begin
        handshakes++;
        op.kind = OP_EXPIRY;
        op.expiry = timers_req_expiry;
        op.qp = int'(timers_req_expiry.qp);
        void'(expiry_queue.pop_front());
      end
      // Fetch errors wait in the design's own queue, so the reference takes
      // each one in the cycle that the design picks it
      if (u_dut.pick[1]) begin
        handshakes++;
        op.kind = OP_FETCH;
        if (decide_fetch_errors.size() == 0) fail("fetch error picked with none outstanding");
        else op.fetch = decide_fetch_errors.pop_front();
        op.qp = int'(op.fetch.qp);
      end
      if (tx_req_send_valid && req_tx_send_ready) begin
        handshakes++;
        op.kind = OP_SEND;
        op.qp = int'(tx_req_send_qp);
        offer_valid = 0;
        send_ops_open++;
      end
      if (handshakes > 1) fail($sformatf("%0d operations taken in one cycle", handshakes));
      if (handshakes != 0) last_progress = cycle;
      decide_op = op;
    end
  end

  // Drivers change their outputs on the falling edge
  always @(negedge clk) begin
    if (!rst_n) begin
      ctrl_req_cmd_valid <= 1'b0;
      s_wr_valid <= 1'b0;
      rx_req_ack_valid <= 1'b0;
      timers_req_expiry_valid <= 1'b0;
      tx_req_send_valid <= 1'b0;
      tx_req_read_done_valid <= 1'b0;
      tx_req_fetch_error_valid <= 1'b0;
      tx_req_pkt_done_valid <= 1'b0;
      ctrl_req_credit_ok <= 1'b0;
      cq_count = 0;
      cq_reserved = 0;
    end else begin
      // Host side of the completion queue
      if (cq_count != 0 && !host_hold && $urandom_range(99) < host_ready_percent) cq_count--;
      ctrl_req_credit_ok <= (cq_count + cq_reserved < cq_limit) && ($urandom_range(
          99
      ) >= credit_drop_percent);

      ctrl_req_cmd_valid <= cmd_queue.size() != 0;
      if (cmd_queue.size() != 0) ctrl_pipes_cmd <= cmd_queue[0];
      s_wr_valid <= wr_queue.size() != 0;
      if (wr_queue.size() != 0) s_wr_data <= wr_queue[0];
      rx_req_ack_valid <= ack_queue.size() != 0;
      if (ack_queue.size() != 0) rx_req_ack <= ack_queue[0];

      // Timer model
      if (auto_timer && expiry_queue.size() == 0) begin
        for (int qp = 0; qp < NUM_QPS; qp++) begin
          if (timer_running[qp] && cycle >= timer_deadline[qp]) begin
            automatic ina_rdma_expiry_t e;
            e.qp = QP_W'(qp);
            e.epoch = EPOCH_W'(timer_epoch[qp]);
            timer_running[qp] = 0;
            expiry_queue.push_back(e);
            break;
          end
        end
      end
      timers_req_expiry_valid <= expiry_queue.size() != 0;
      if (expiry_queue.size() != 0) timers_req_expiry <= expiry_queue[0];

      // Scheduler: round robin over pending flags, offer held until taken
      if (!offer_valid && forced_offers != 0) begin
        offer_valid = 1;
        offer_qp = forced_offer_qp;
        forced_offers--;
      end else if (!offer_valid && $urandom_range(99) < offer_percent) begin
        for (int step = 1; step <= NUM_QPS; step++) begin
          automatic int qp = (offer_qp + step) % NUM_QPS;
          if (req_tx_pending[qp]) begin
            offer_valid = 1;
            offer_qp = qp;
            break;
          end
        end
      end
      tx_req_send_valid <= offer_valid;
      tx_req_send_qp <= QP_W'(offer_qp);

      // Reads return in order, one a cycle
      tx_req_read_done_valid <= 1'b0;
      tx_req_fetch_error_valid <= 1'b0;
      if (!reads_held && reads.size() != 0 && reads[0].due <= cycle) begin
        tx_req_read_done_valid <= 1'b1;
        tx_req_read_done_qp <= QP_W'(reads[0].qp);
        tx_req_fetch_error_valid <= reads[0].fail;
        tx_req_fetch_error.qp <= QP_W'(reads[0].qp);
        tx_req_fetch_error.psn <= reads[0].psn;
      end
      tx_req_pkt_done_valid <= 1'b0;
      if (packets.size() != 0 && packets[0].due <= cycle) begin
        tx_req_pkt_done_valid <= 1'b1;
        tx_req_pkt_done_qp <= QP_W'(packets[0].qp);
      end

      // Peer ACKs
      if (auto_ack && ack_queue.size() < 2) begin
        for (int qp = 0; qp < NUM_QPS; qp++) begin
          if (peer_new[qp] && $urandom_range(99) < ack_percent) begin
            peer_new[qp] = 0;
            ack_queue.push_back(peer_ack(qp));
            break;
          end
        end
      end
    end
  end

  function automatic int queued_posts(int qp);
    int n = 0;
    foreach (wr_queue[i]) if (int'(wr_queue[i].qp) == qp) n++;
    return n;
  endfunction

  // Test helpers
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Idle once nothing has moved for a while, which covers flags still on
  // their way through the pipeline
  task automatic wait_idle(int limit = 4000);
    int n = 0;
    int quiet = 0;
    while (quiet < IDLE_CYCLES && n < limit) begin
      @(posedge clk);
      n++;
      if (cmd_queue.size() != 0 || wr_queue.size() != 0 || ack_queue.size() != 0 ||
          expiry_queue.size() != 0 || send_ops_open != 0 || reads.size() != 0 ||
          packets.size() != 0 || req_tx_pending != '0 || offer_valid || req_ctrl_cqe_valid)
        quiet = 0;
      else quiet++;
    end
    if (n >= limit) fail("test did not go idle");
  endtask

  function automatic ina_rdma_qp_config_t make_config(
      int unsigned log2_window, bit [PSN_W-1:0] send_psn, int unsigned retry_limit = 3);
    ina_rdma_qp_config_t c = '0;
    c.remote_qpn = QPN_W'($urandom);
    c.send_psn = send_psn;
    c.recv_psn = PSN_W'($urandom);
    c.log2_window = LOG2W_W'(log2_window);
    c.timeout = 16'd100;
    c.retry_limit = RETRY_W'(retry_limit);
    return c;
  endfunction

  task automatic setup_qp(int qp, ina_rdma_qp_config_t c);
    ina_rdma_qp_cmd_t cmd = '0;
    cmd.op = QP_CMD_SETUP;
    cmd.qp = QP_W'(qp);
    cmd.qp_config = c;
    cmd_queue.push_back(cmd);
    peer_next[qp] = 0;
    peer_got[qp].delete();
    peer_new[qp] = 0;
    peer_window[qp] = 1 << c.log2_window;
    peer_base[qp] = c.send_psn;
    timer_running[qp] = 0;
    while (cmd_queue.size() != 0) @(posedge clk);
  endtask

  // Setup of a QP that may still be set up from an earlier test
  task automatic fresh_qp(int qp, ina_rdma_qp_config_t c);
    if (reference.qps[qp].ready) reset_qp(qp);
    setup_qp(qp, c);
  endtask

  task automatic reset_qp(int qp);
    ina_rdma_qp_cmd_t cmd = '0;
    int n = 0;
    cmd.op = QP_CMD_RESET;
    cmd.qp = QP_W'(qp);
    cmd_queue.push_back(cmd);
    while (cmd_queue.size() != 0) @(posedge clk);
    wait_cycles(5);
    while (!req_ctrl_quiet[qp] && n < 4000) begin
      @(posedge clk);
      n++;
    end
    if (n >= 4000) fail($sformatf("QP %0d never quiet after its reset", qp));
    timer_running[qp] = 0;
  endtask

  function automatic ina_rdma_wr_t make_wr(int qp, int unsigned length, bit immediate = 0);
    ina_rdma_wr_t w;
    w.qp = QP_W'(qp);
    w.kind = immediate ? WR_WRITE_IMM : WR_WRITE;
    w.wr_id = $urandom;
    w.local_addr = {$urandom, $urandom} & ~64'h1F;
    w.remote_addr = {$urandom, $urandom} & ~64'h1F;
    w.length = MSG_LEN_W'(length);
    w.immediate = $urandom;
    return w;
  endfunction

  task automatic post(int qp, int unsigned length, bit immediate = 0);
    wr_queue.push_back(make_wr(qp, length, immediate));
  endtask

  task automatic send_ack(int qp, longint cum_x, bit [63:0] sack,
                          ina_rdma_syndrome_e syndrome = SYN_ACK, longint nak_x = 0);
    ina_rdma_ack_t a = '0;
    a.qp = QP_W'(qp);
    a.syndrome = syndrome;
    a.cum_psn = reference.qps[qp].wire_psn(cum_x);
    a.sack = sack;
    a.nak_psn = reference.qps[qp].wire_psn(nak_x);
    ack_queue.push_back(a);
    while (ack_queue.size() != 0) @(posedge clk);
    wait_cycles(2);
  endtask

  task automatic expire(int qp, int epoch_back = 0);
    ina_rdma_expiry_t e;
    e.qp = QP_W'(qp);
    e.epoch = EPOCH_W'(int'(reference.qps[qp].last_epoch) - epoch_back);
    expiry_queue.push_back(e);
    while (expiry_queue.size() != 0) @(posedge clk);
    wait_cycles(2);
  endtask

  function automatic int unsigned retransmits();
    return design_events[CNT_RETRANSMIT];
  endfunction

  function automatic void expect_event(ina_rdma_counter_e counter, int unsigned start_count,
                                       int unsigned added, string what);
    if (design_events[counter] - start_count != added)
      fail($sformatf(
           "%s: %s rose by %0d, expected %0d",
           what,
           counter.name(),
           design_events[counter] - start_count,
           added
           ));
  endfunction

  // Operations taken while measuring, by kind, read from the pick for the
  // rate report only
  int unsigned picks[8];
  int unsigned sends_empty = 0;
  always @(posedge clk) begin
    if (rst_n && measure) begin
      for (int kind = 0; kind < 7; kind++) if (u_dut.pick[kind]) picks[kind]++;
      if (req_tx_send_done_valid && !req_tx_send_done.sent) sends_empty++;
    end
  end

  // Directed tests
  `include "tb_requester_tests.svh"

  // Block reset: every model starts over with the design
  task automatic block_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    reference = new();
    reference.threshold = ctrl_units_settings.reorder_threshold;
    expected_sends.delete();
    expected_timers.delete();
    expected_errors.delete();
    expected_refusals.delete();
    decide_fetch_errors.delete();
    cmd_queue.delete();
    ack_queue.delete();
    expiry_queue.delete();
    reads.delete();
    packets.delete();
    fail_qp.delete();
    fail_psn.delete();
    send_ops_open = 0;
    offer_valid   = 0;
    foreach (tx_outstanding[qp]) begin
      tx_outstanding[qp] = 0;
      last_outstanding[qp] = 0;
      quiet_age[qp] = 0;
      timer_running[qp] = 0;
      timer_epoch[qp] = 0;
      peer_new[qp] = 0;
      post_seen[qp] = 0;
    end
    foreach (design_events[n]) design_events[n] = 0;
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Final checks
  task automatic final_checks();
    wait_idle();
    host_hold = 0;
    wait_cycles(200);
    foreach (reference.qps[qp]) begin
      if (reference.owes_completion(qp))
        fail($sformatf("QP %0d owes a completion that never came", qp));
    end
    if (expected_refusals.size() != 0)
      fail($sformatf("%0d refusals never came", expected_refusals.size()));
    if (expected_sends.size() != 0) fail("send outcomes missing");
    if (expected_timers.size() != 0)
      fail($sformatf(
           "%0d timer commands missing, first QP %0d", expected_timers.size(), expected_timers[0].qp
           ));
    if (expected_errors.size() != 0) fail("error entries missing");
    foreach (design_events[n]) begin
      if (n inside {CNT_DROP_ACK_INVALID, CNT_DROP_ACK_STATE, CNT_DROP_FETCH_LATE,
                    CNT_RETRANSMIT, CNT_TIMEOUT, CNT_SEND_ERROR, CNT_REFUSED_POST}) begin
        if (design_events[n] != reference.events[n])
          fail($sformatf(
               "counter %s: %0d events, expected %0d",
               ina_rdma_counter_e'(n),
               design_events[n],
               reference.events[n]
               ));
      end else if (design_events[n] != 0) begin
        fail($sformatf("counter %0d driven by the requester", n));
      end
    end
  endtask

  // Trace of the handshakes, with +trace
  bit trace = 0;
  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (ctrl_req_cmd_valid && req_ctrl_cmd_ready)
        $display("[%0d] cmd %p", cycle, ctrl_pipes_cmd.op);
      if (s_wr_valid && s_wr_ready)
        $display("[%0d] post qp %0d len %0d", cycle, s_wr_data.qp, s_wr_data.length);
      if (rx_req_ack_valid && req_rx_ack_ready)
        $display(
            "[%0d] ack qp %0d syndrome %0d cum %06h sack %h",
            cycle,
            rx_req_ack.qp,
            rx_req_ack.syndrome,
            rx_req_ack.cum_psn,
            rx_req_ack.sack
        );
      if (timers_req_expiry_valid && req_timers_expiry_ready)
        $display(
            "[%0d] expiry qp %0d epoch %0d", cycle, timers_req_expiry.qp, timers_req_expiry.epoch
        );
      if (tx_req_send_valid && req_tx_send_ready)
        $display("[%0d] send qp %0d", cycle, tx_req_send_qp);
      if (req_tx_send_done_valid && req_tx_send_done.sent)
        $display("[%0d] done %s", cycle, describe(req_tx_pkt));
      if (req_ctrl_cqe_valid)
        $display(
            "[%0d] cqe qp %0d %s wr_id %h",
            cycle,
            req_ctrl_cqe.qp,
            req_ctrl_cqe.status.name(),
            req_ctrl_cqe.wr_id
        );
      if (req_timers_cmd_valid)
        $display(
            "[%0d] timer qp %0d run %0b epoch %0d",
            cycle,
            req_timers_cmd.qp,
            req_timers_cmd.run,
            req_timers_cmd.epoch
        );
      if (tx_req_read_done_valid) $display("[%0d] read done qp %0d", cycle, tx_req_read_done_qp);
      if (tx_req_pkt_done_valid) $display("[%0d] pkt done qp %0d", cycle, tx_req_pkt_done_qp);
      if (u_dut.valid_s2 && u_dut.op_s2.qp == 37 && cycle > 6670 && cycle < 6700)
        $display(
            "[%0d] S2 kind %0d fwd %0b una %h nxt %h flight %0d st %h",
            cycle,
            u_dut.op_s2.kind,
            u_dut.forward_s2,
            u_dut.state_s2.snd_una,
            u_dut.state_s2.snd_nxt,
            u_dut.state_s2.in_flight,
            u_dut.state_s2.psn_state
        );
      if (cycle < 20)
        $display(
            "[%0d] pend %h offer %b s2 %b s3 %b mode %0d tail %0d seg %0d inflight %0d log2w %0d",
            cycle,
            req_tx_pending,
            tx_req_send_valid,
            u_dut.valid_s2,
            u_dut.valid_s3,
            u_dut.state_s3.mode,
            u_dut.state_s3.tail,
            u_dut.state_s3.seg,
            u_dut.state_s3.in_flight,
            u_dut.state_s3.log2_window
        );
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (rst_n && cycle - last_progress > WATCHDOG_CYCLES) begin
      fail("watchdog: no handshake or completion");
      $finish;
    end
  end

  initial begin
    string test;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test)) test = "all";
    trace = $test$plusargs("trace");
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    reference = new();
    ctrl_units_settings = '0;
    ctrl_units_settings.reorder_threshold = THRESHOLD_W'(3);
    ctrl_units_settings.tick_cycles = 16'd1;
    foreach (tx_outstanding[i]) begin
      tx_outstanding[i] = 0;
      quiet_age[i] = 0;
      last_outstanding[i] = 0;
      post_seen[i] = 0;
      timer_running[i] = 0;
      timer_epoch[i] = 0;
      peer_new[i] = 0;
      peer_next[i] = 0;
    end
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    run_tests(test);
    final_checks();
    $display(
        "tb_requester: events retransmit %0d timeout %0d send error %0d refused %0d ack invalid %0d ack state %0d fetch late %0d",
        design_events[CNT_RETRANSMIT], design_events[CNT_TIMEOUT], design_events[CNT_SEND_ERROR],
        design_events[CNT_REFUSED_POST], design_events[CNT_DROP_ACK_INVALID],
        design_events[CNT_DROP_ACK_STATE], design_events[CNT_DROP_FETCH_LATE]);
    if (failures == 0 && reference.errors.size() == 0)
      $display(
          "tb_requester: %s passed, %0d completions checked, %0d cycles",
          test,
          reference.checks,
          cycle
      );
    else $error("tb_requester: %s FAILED, %0d errors", test, failures + reference.errors.size());
    $display("%0d passed, %0d failed", reference.checks, failures + reference.errors.size());
    $finish;
  end

endmodule
