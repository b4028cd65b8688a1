// Unit testbench of the responder
module tb_responder;
  import ina_rdma_pkg::*;
  import ina_rdma_resp_tb_pkg::*;

  // Operation timing of the responder: taken, decided one cycle later, written
  // one cycle after that
  localparam int DECIDE_DELAY = 1;
  localparam int WRITE_DELAY = 1;
  localparam int PLACE_LATENCY_LIMIT = 10;
  localparam int CQE_LATENCY_LIMIT = 8;
  localparam int COUNT_MAX = (1 << COALESCE_W) - 1;

  typedef enum int {
    OP_CMD,
    OP_PLACED,
    OP_DATA
  } op_kind_e;

  typedef struct {
    op_kind_e         kind;
    longint unsigned  decide;
    ina_rdma_qp_cmd_t cmd;
    ina_rdma_placed_t report;
    ina_rdma_rx_pkt_t pkt;
  } op_t;

  typedef struct {
    longint unsigned     cycle;
    ina_rdma_ack_state_t ack;
    bit                  quiet;
  } view_t;

  typedef struct {
    ina_rdma_placed_t report;
    longint unsigned  due;
  } report_t;

  typedef struct {
    bit [RX_ENTRY_W-1:0] entry;
    longint unsigned     due;
  } entry_free_t;

  // Clock and reset
  logic                                 clk;
  logic                                 rst_n;
  longint unsigned                      cycle;

  // Responder ports
  ina_rdma_qp_cmd_t                     ctrl_pipes_cmd;
  logic                                 ctrl_resp_cmd_valid;
  logic                                 resp_ctrl_cmd_ready;
  logic                [NUM_QPS-1:0]    resp_ctrl_quiet;
  ina_rdma_settings_t                   ctrl_units_settings;
  logic                                 timers_resp_tick;
  logic                                 rx_resp_pkt_valid;
  ina_rdma_rx_pkt_t                     rx_resp_pkt;
  logic                                 resp_rx_pkt_ready;
  logic                                 resp_rx_free_valid;
  logic                [RX_ENTRY_W-1:0] resp_rx_free_entry;
  logic                                 resp_place_req_valid;
  ina_rdma_place_req_t                  resp_place_req;
  logic                                 place_resp_req_ready;
  logic                                 place_resp_placed_valid;
  ina_rdma_placed_t                     place_resp_placed;
  logic                                 resp_place_placed_ready;
  logic                                 ctrl_resp_credit_ok;
  logic                                 resp_ctrl_cqe_valid;
  ina_rdma_cqe_t                        resp_ctrl_cqe;
  logic                [NUM_QPS-1:0]    resp_tx_ack_owed;
  logic                [   QP_W-1:0]    tx_resp_ack_qp;
  ina_rdma_ack_state_t                  resp_tx_ack_state;
  logic                                 tx_resp_ack_sent_valid;
  logic                [   QP_W-1:0]    tx_resp_ack_sent_qp;
  logic                                 resp_ctrl_error_valid;
  logic                [   QP_W-1:0]    resp_ctrl_error_qp;
  ina_rdma_events_t                     resp_ctrl_events;

  ina_rdma_responder u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctrl_pipes_cmd         (ctrl_pipes_cmd),
      .ctrl_resp_cmd_valid    (ctrl_resp_cmd_valid),
      .resp_ctrl_cmd_ready    (resp_ctrl_cmd_ready),
      .resp_ctrl_quiet        (resp_ctrl_quiet),
      .ctrl_units_settings    (ctrl_units_settings),
      .timers_resp_tick       (timers_resp_tick),
      .rx_resp_pkt_valid      (rx_resp_pkt_valid),
      .rx_resp_pkt            (rx_resp_pkt),
      .resp_rx_pkt_ready      (resp_rx_pkt_ready),
      .resp_rx_free_valid     (resp_rx_free_valid),
      .resp_rx_free_entry     (resp_rx_free_entry),
      .resp_place_req_valid   (resp_place_req_valid),
      .resp_place_req         (resp_place_req),
      .place_resp_req_ready   (place_resp_req_ready),
      .place_resp_placed_valid(place_resp_placed_valid),
      .place_resp_placed      (place_resp_placed),
      .resp_place_placed_ready(resp_place_placed_ready),
      .ctrl_resp_credit_ok    (ctrl_resp_credit_ok),
      .resp_ctrl_cqe_valid    (resp_ctrl_cqe_valid),
      .resp_ctrl_cqe          (resp_ctrl_cqe),
      .resp_tx_ack_owed       (resp_tx_ack_owed),
      .tx_resp_ack_qp         (tx_resp_ack_qp),
      .resp_tx_ack_state      (resp_tx_ack_state),
      .tx_resp_ack_sent_valid (tx_resp_ack_sent_valid),
      .tx_resp_ack_sent_qp    (tx_resp_ack_sent_qp),
      .resp_ctrl_error_valid  (resp_ctrl_error_valid),
      .resp_ctrl_error_qp     (resp_ctrl_error_qp),
      .resp_ctrl_events       (resp_ctrl_events)
  );

  // Knobs, set by each test
  int unsigned credit_percent = 100;
  int unsigned place_ready_percent = 100;
  int unsigned ack_percent = 20;
  int unsigned tick_period = 16;
  int unsigned place_latency_min = 6;
  int unsigned place_latency_max = 12;
  int unsigned write_error_percent = 0;
  int unsigned rx_gap_percent = 0;
  bit          credit_forced_low = 0;
  bit          verbose = 0;
  bit          force_ack_on_placed = 0;

  // Reference and scoreboard state
  resp_ref              ref_model;
  ina_rdma_qp_cmd_t     cmd_queue           [$];
  ina_rdma_rx_pkt_t     rx_queue            [$];
  op_t                  pending             [$];
  report_t              report_queue        [$];
  entry_free_t          free_queue          [$];
  ina_rdma_place_req_t  place_expected      [$];
  longint unsigned      place_taken         [$];
  view_t                views               [NUM_QPS][$];
  bit                   entry_busy          [RX_ENTRIES];
  outcome_t             decided_outcome;
  bit                   decided_valid;
  int                   decided_qp;
  outcome_t             written_outcome;
  bit                   written_valid;
  int                   written_qp;
  bit                   owed_model          [NUM_QPS];
  int unsigned          count_model         [NUM_QPS];
  bit                   since_model         [NUM_QPS];
  int unsigned          tick_count_model;
  bit                   ack_check_due;
  ina_rdma_ack_state_t  ack_expected;
  longint unsigned      last_report_due;
  longint unsigned      last_placed_take    [NUM_QPS];
  bit                   place_ready_all;
  bit                   rx_taken;
  longint unsigned      reset_cycle;
  bit                   report_taken;

  // Results
  int unsigned          errors;
  int unsigned          checks;
  int unsigned          event_seen          [NUM_COUNTERS];
  int unsigned          cqe_seen;
  int unsigned          held_seen;
  int unsigned          completion_ops;
  int unsigned          place_latency_max_seen;
  int unsigned          cqe_latency_max_seen;
  int unsigned          ops_back_to_back;
  int unsigned          ops_two_apart;
  int                   qp_two_back;
  longint unsigned      force_ack_cycle;
  int                   force_ack_qp;
  int unsigned          forced_acks;
  bit                   forced_ack_next;
  bit                   forced_sack_seen;
  int                   last_decided_qp;
  longint unsigned      last_decided_cycle;

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) fail(what);
  endfunction

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Drivers change inputs on the falling edge
  always @(negedge clk) begin
    ctrl_resp_credit_ok <= !credit_forced_low && (($urandom % 100) < credit_percent);
    place_resp_req_ready <= place_ready_all || (($urandom % 100) < place_ready_percent);
    timers_resp_tick <= (tick_period != 0) && ((cycle % tick_period) == 0);
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      ctrl_resp_cmd_valid <= 1'b0;
    end else begin
      ctrl_resp_cmd_valid <= (cmd_queue.size() != 0);
      if (cmd_queue.size() != 0) ctrl_pipes_cmd <= cmd_queue[0];
    end
  end

  always @(negedge clk) begin
    int free_entry;
    bit idle;
    idle = !rx_resp_pkt_valid || rx_taken;
    rx_taken = 1'b0;
    if (idle) rx_resp_pkt_valid <= 1'b0;
    if (!rst_n) begin
      rx_resp_pkt_valid <= 1'b0;
    end else if (idle && (rx_queue.size() != 0) && (($urandom % 100) >= rx_gap_percent)) begin
      free_entry = -1;
      for (int e = RX_ENTRIES - 1; e >= 0; e--) if (!entry_busy[e]) free_entry = e;
      if (free_entry >= 0) begin
        ina_rdma_rx_pkt_t pkt;
        pkt = rx_queue.pop_front();
        pkt.entry = RX_ENTRY_W'(free_entry);
        entry_busy[free_entry] = 1'b1;
        rx_resp_pkt <= pkt;
        rx_resp_pkt_valid <= 1'b1;
      end
    end
  end

  always @(negedge clk) begin
    bit idle;
    idle = !place_resp_placed_valid || report_taken;
    report_taken = 1'b0;
    if (idle) place_resp_placed_valid <= 1'b0;
    if (!rst_n) begin
      place_resp_placed_valid <= 1'b0;
    end else if (idle && (report_queue.size() != 0)
                 && (report_queue[0].due <= cycle)) begin
      place_resp_placed <= report_queue[0].report;
      place_resp_placed_valid <= 1'b1;
    end
  end

  // The egress takes an owed ACK now and then
  always @(negedge clk) begin
    int picks[$];
    tx_resp_ack_sent_valid <= 1'b0;
    if (rst_n && (force_ack_cycle == cycle) && resp_tx_ack_owed[force_ack_qp]) begin
      tx_resp_ack_qp <= QP_W'(force_ack_qp);
      tx_resp_ack_sent_valid <= 1'b1;
      forced_acks++;
    end else if (rst_n && (($urandom % 100) < ack_percent)) begin
      picks = {};
      for (int q = 0; q < NUM_QPS; q++) if (resp_tx_ack_owed[q]) picks.push_back(q);
      if (picks.size() != 0) begin
        tx_resp_ack_qp <= QP_W'(picks[$urandom % picks.size()]);
        tx_resp_ack_sent_valid <= 1'b1;
      end
    end
  end

  assign tx_resp_ack_sent_qp = tx_resp_ack_qp;

  // State of a QP as the ACK path must show it in cycle c: every operation
  // written before c, so decided at c - 2 or earlier
  function automatic view_t view_at(int q, longint unsigned c);
    while ((views[q].size() > 1) && (views[q][1].cycle + DECIDE_DELAY + WRITE_DELAY <= c)) begin
      void'(views[q].pop_front());
    end
    return views[q][0];
  endfunction

  function automatic void record_view(int q);
    view_t v;
    v.cycle = cycle;
    v.ack = ref_model.ack_state(q);
    v.quiet = ref_model.quiet(q);
    views[q].push_back(v);
  endfunction

  // Scoreboard, on the values of the cycle that ends at this edge
  always @(posedge clk) begin
    if (!rst_n) begin
      pending.delete();
      decided_valid <= 1'b0;
      written_valid <= 1'b0;
      ack_check_due <= 1'b0;
    end else begin
      scoreboard_cycle();
    end
  end

  task automatic scoreboard_cycle();
    int takes;
    outcome_t o;
    bit has_op;
    op_t op;
    int q;
    bit [NUM_QPS-1:0] owed_next;
    bit fire;

    // Outputs of the operation decided in the cycle before
    if (decided_valid) begin
      check(resp_ctrl_events == decided_outcome.events,
            $sformatf("events %h, expected %h (qp %0d)", resp_ctrl_events, decided_outcome.events,
                      decided_qp));
      check(resp_rx_free_valid == decided_outcome.free, "rx free");
      if (decided_outcome.free) check(resp_rx_free_entry == decided_outcome.free_entry, "rx free entry");
      check(resp_ctrl_error_valid == decided_outcome.error, "error valid");
      if (decided_outcome.error) check(resp_ctrl_error_qp == QP_W'(decided_qp), "error qp");
      for (int c = 0; c < NUM_COUNTERS; c++) if (decided_outcome.events[c]) event_seen[c]++;
    end else begin
      check(resp_ctrl_events == '0, "events without an operation");
      check(!resp_rx_free_valid, "rx free without an operation");
      check(!resp_ctrl_error_valid, "error without an operation");
    end

    // ACK state of the egress's take in the cycle before
    if (ack_check_due) begin
      check(resp_tx_ack_state == ack_expected,
            $sformatf("ACK state %p, expected %p", resp_tx_ack_state, ack_expected));
      if (forced_ack_next && (cycle > force_ack_cycle + 1)) begin
        forced_sack_seen = resp_tx_ack_state.sack[1];
        forced_ack_next = 1'b0;
      end
    end
    ack_check_due <= 1'b0;
    if (tx_resp_ack_sent_valid) begin
      view_t v;
      v = view_at(tx_resp_ack_sent_qp, cycle);
      ack_expected <= v.ack;
      ack_check_due <= 1'b1;
    end

    // Quiet and owed flags
    begin
      bit [NUM_QPS-1:0] quiet_expected;
      bit [NUM_QPS-1:0] owed_expected;
      for (int qp = 0; qp < NUM_QPS; qp++) begin
        view_t v;
        v = view_at(qp, cycle);
        quiet_expected[qp] = v.quiet;
        owed_expected[qp] = owed_model[qp];
      end
      check(resp_ctrl_quiet == quiet_expected, "quiet flags");
      if (resp_ctrl_quiet != quiet_expected) $display("quiet %h, expected %h", resp_ctrl_quiet,
                                                      quiet_expected);
      check(resp_tx_ack_owed == owed_expected, "owed flags");
      if (resp_tx_ack_owed != owed_expected) $display("owed %h, expected %h", resp_tx_ack_owed,
                                                      owed_expected);
    end

    // Placement requests, in order
    if (resp_place_req_valid && place_resp_req_ready) begin
      if (place_expected.size() == 0) begin
        fail("placement request not expected");
      end else begin
        ina_rdma_place_req_t expected;
        longint unsigned taken;
        report_t r;
        entry_free_t f;
        int unsigned latency;
        expected = place_expected.pop_front();
        taken = place_taken.pop_front();
        check(resp_place_req == expected,
              $sformatf("placement request %p, expected %p", resp_place_req, expected));
        latency = int'(cycle - taken);
        if (latency > place_latency_max_seen) place_latency_max_seen = latency;
        if (place_ready_all) check(latency <= PLACE_LATENCY_LIMIT, "placement request latency");
        f.entry = resp_place_req.entry;
        f.due = cycle + 4;
        free_queue.push_back(f);
        r.report.qp = resp_place_req.qp;
        r.report.psn = resp_place_req.psn;
        r.report.write_error = ($urandom % 100) < write_error_percent;
        r.due = cycle + place_latency_min
            + ((place_latency_max > place_latency_min)
               ? ($urandom % (place_latency_max - place_latency_min + 1)) : 0);
        if (r.due < last_report_due) r.due = last_report_due;
        last_report_due = r.due;
        report_queue.push_back(r);
      end
    end

    // Entries come back
    if (resp_rx_free_valid) begin
      check(entry_busy[resp_rx_free_entry], "free of an idle rx entry");
      entry_busy[resp_rx_free_entry] = 1'b0;
    end
    while ((free_queue.size() != 0) && (free_queue[0].due <= cycle)) begin
      entry_busy[free_queue[0].entry] = 1'b0;
      void'(free_queue.pop_front());
    end

    // Operations taken in this cycle
    takes = 0;
    if (ctrl_resp_cmd_valid && resp_ctrl_cmd_ready) begin
      op.kind = OP_CMD;
      op.cmd = ctrl_pipes_cmd;
      op.decide = cycle + DECIDE_DELAY;
      pending.push_back(op);
      void'(cmd_queue.pop_front());
      takes++;
    end
    if (place_resp_placed_valid && resp_place_placed_ready) begin
      op.kind = OP_PLACED;
      op.report = place_resp_placed;
      op.decide = cycle + DECIDE_DELAY;
      pending.push_back(op);
      void'(report_queue.pop_front());
      report_taken = 1'b1;
      last_placed_take[place_resp_placed.qp] = cycle;
      if (force_ack_on_placed) begin
        force_ack_cycle = cycle + DECIDE_DELAY + WRITE_DELAY;
        force_ack_qp = place_resp_placed.qp;
      end
      takes++;
    end
    if (rx_resp_pkt_valid && resp_rx_pkt_ready) begin
      op.kind = OP_DATA;
      op.pkt = rx_resp_pkt;
      op.decide = cycle + DECIDE_DELAY;
      pending.push_back(op);
      rx_taken = 1'b1;
      takes++;
    end
    check(takes <= 1, "more than one operation taken in a cycle");
    if (ctrl_resp_cmd_valid && (cycle > reset_cycle + 1)) begin
      check(resp_ctrl_cmd_ready, "command not taken at once");
    end

    // The operation decided in this cycle
    o = '{default: 0};
    has_op = (pending.size() != 0) && (pending[0].decide == cycle);
    q = -1;
    if (has_op) begin
      op = pending.pop_front();
      case (op.kind)
        OP_CMD: begin
          q = op.cmd.qp;
          if (op.cmd.op == QP_CMD_SETUP) ref_model.setup(op.cmd, o);
          else ref_model.reset(q, o);
        end
        OP_PLACED: begin
          q = op.report.qp;
          check(ref_model.placed(op.report, ctrl_resp_credit_ok, o),
                $sformatf("placed report for QP %0d PSN %h not outstanding", q, op.report.psn));
        end
        default: begin
          q = op.pkt.qp;
          ref_model.data(op.pkt, o);
          if (o.place) begin
            place_expected.push_back(o.place_req);
            place_taken.push_back(cycle - DECIDE_DELAY);
          end
        end
      endcase
      if ((q == last_decided_qp) && (last_decided_cycle + 1 == cycle)) ops_back_to_back++;
      if ((q == qp_two_back) && (last_decided_cycle + 1 == cycle)) ops_two_apart++;
      qp_two_back = (last_decided_cycle + 1 == cycle) ? last_decided_qp : -1;
      last_decided_qp = q;
      last_decided_cycle = cycle;
    end else if (resp_ctrl_cqe_valid) begin
      q = resp_ctrl_cqe.qp;
      check(ref_model.qps[q].held, $sformatf("completion for QP %0d that is not held", q));
      ref_model.completion(q, o);
      completion_ops++;
    end

    if (o.error && verbose) begin
      $display("cycle %0d: QP %0d enters the error state: psn %h opcode %0d offset %0d pay %0d msg %0d addr %h",
               cycle, q, op.pkt.psn, op.pkt.opcode, op.pkt.offset, op.pkt.pay_length,
               op.pkt.msg_length, op.pkt.remote_addr);
    end

    // Completions leave in the deciding cycle
    check(resp_ctrl_cqe_valid == o.cqe_valid, $sformatf("completion valid %0b, expected %0b",
                                                         resp_ctrl_cqe_valid, o.cqe_valid));
    if (resp_ctrl_cqe_valid && o.cqe_valid) begin
      check(resp_ctrl_cqe == o.cqe,
            $sformatf("completion QP %0d MSN %h immediate %h length %0d, expected QP %0d MSN %h immediate %h length %0d",
                      resp_ctrl_cqe.qp, resp_ctrl_cqe.msn, resp_ctrl_cqe.immediate,
                      resp_ctrl_cqe.length, o.cqe.qp, o.cqe.msn, o.cqe.immediate, o.cqe.length));
      if ((q >= 0) && (cycle - last_placed_take[q] > cqe_latency_max_seen)
          && (last_placed_take[q] != 0)) begin
        cqe_latency_max_seen = int'(cycle - last_placed_take[q]);
      end
      cqe_seen++;
    end
    if (resp_ctrl_cqe_valid) check(ctrl_resp_credit_ok, "completion without credit");
    if ((q >= 0) && ref_model.qps[q].held) held_seen++;
    if (q >= 0) record_view(q);

    decided_valid <= has_op || o.cqe_valid;
    decided_outcome <= o;
    decided_qp <= q;

    // Owed flags, coalescing counts and the timer at this edge
    fire = timers_resp_tick && (ctrl_units_settings.ack_timeout != 0)
        && (tick_count_model + 1 >= ctrl_units_settings.ack_timeout);
    for (int qp = 0; qp < NUM_QPS; qp++) begin
      bit sent;
      bit inc;
      bit due;
      bit hit;
      int unsigned base;
      sent = tx_resp_ack_sent_valid && (tx_resp_ack_sent_qp == QP_W'(qp));
      inc = written_valid && (written_qp == qp) && written_outcome.placed_count;
      due = written_valid && (written_qp == qp) && written_outcome.due;
      if (written_valid && (written_qp == qp) && written_outcome.clear_ack) begin
        owed_model[qp] = 1'b0;
        count_model[qp] = 0;
        since_model[qp] = 1'b0;
      end else begin
        base = sent ? 0 : count_model[qp];
        if (inc && (base < COUNT_MAX)) base++;
        hit = inc && (ctrl_units_settings.ack_coalesce != 0)
            && (base >= ctrl_units_settings.ack_coalesce);
        owed_model[qp] = (owed_model[qp] && !sent) || due || hit || (fire && since_model[qp]);
        since_model[qp] = (since_model[qp] && !sent) || inc;
        count_model[qp] = base;
      end
    end
    if (timers_resp_tick) begin
      if ((ctrl_units_settings.ack_timeout == 0) || fire) tick_count_model = 0;
      else tick_count_model++;
    end
    written_valid <= has_op || o.cqe_valid;
    written_outcome <= o;
    written_qp <= q;
  endtask

  // Test helpers
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic setup_qp(int q, bit [PSN_W-1:0] recv_psn, int log2w, bit [ADDR_W-1:0] base,
                          bit [ADDR_W-1:0] limit);
    ina_rdma_qp_cmd_t cmd;
    cmd = '0;
    cmd.op = QP_CMD_SETUP;
    cmd.qp = QP_W'(q);
    cmd.qp_config.recv_psn = recv_psn;
    cmd.qp_config.send_psn = PSN_W'($urandom);
    cmd.qp_config.log2_window = LOG2W_W'(log2w);
    cmd.qp_config.remote_qpn = QPN_W'($urandom);
    cmd.qp_config.region_base = base;
    cmd.qp_config.region_limit = limit;
    cmd_queue.push_back(cmd);
  endtask

  task automatic reset_qp(int q);
    ina_rdma_qp_cmd_t cmd;
    cmd = '0;
    cmd.op = QP_CMD_RESET;
    cmd.qp = QP_W'(q);
    cmd_queue.push_back(cmd);
  endtask

  task automatic send(ina_rdma_rx_pkt_t pkt);
    rx_queue.push_back(pkt);
  endtask

  // Waits until nothing is queued or in flight and every held QP has moved on
  task automatic drain(int limit = 4000);
    int waited;
    bit busy;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      busy = (cmd_queue.size() != 0) || (rx_queue.size() != 0) || (pending.size() != 0)
          || (report_queue.size() != 0) || (place_expected.size() != 0) || rx_resp_pkt_valid
          || place_resp_placed_valid || ctrl_resp_cmd_valid || (|resp_tx_ack_owed);
      for (int q = 0; q < NUM_QPS; q++) busy |= ref_model.qps[q].held && !credit_forced_low;
    end while (busy && (waited < limit));
    if (busy) fail("drain timed out");
    wait_cycles(4);
  endtask

  // Block reset in mid-traffic. Everything in flight is abandoned, and the
  // reference starts again with every QP in reset.
  task automatic block_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    rx_queue.delete();
    cmd_queue.delete();
    report_queue.delete();
    free_queue.delete();
    place_expected.delete();
    place_taken.delete();
    foreach (entry_busy[e]) entry_busy[e] = 1'b0;
    ref_model = new();
    foreach (views[q]) begin
      view_t v;
      v.cycle = 0;
      v.ack = '0;
      v.quiet = 1'b1;
      views[q].delete();
      views[q].push_back(v);
      owed_model[q] = 1'b0;
      count_model[q] = 0;
      since_model[q] = 1'b0;
    end
    tick_count_model = 0;
    last_report_due = 0;
    force_ack_cycle = 0;
    rx_taken = 1'b0;
    report_taken = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    reset_cycle = cycle;
  endtask

  task automatic wait_quiet(int q);
    int waited;
    waited = 0;
    while (!(resp_ctrl_quiet[q] && (pending.size() == 0)) && (waited < 4000)) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 4000) fail($sformatf("QP %0d never quiet", q));
  endtask

  function automatic ina_rdma_rx_pkt_t only_packet(int q, bit [PSN_W-1:0] psn, bit imm,
                                                   bit [ADDR_W-1:0] addr, int beats);
    ina_rdma_rx_pkt_t pkt;
    pkt = '0;
    pkt.qp = QP_W'(q);
    pkt.psn = psn;
    pkt.opcode = imm ? OP_WRITE_ONLY_IMM : OP_WRITE_ONLY;
    pkt.ack_req = 1'b1;
    pkt.remote_addr = addr;
    pkt.pay_length = PAY_LEN_W'(beats * BEAT_BYTES);
    pkt.msg_length = MSG_LEN_W'(beats * BEAT_BYTES);
    pkt.immediate = $urandom;
    return pkt;
  endfunction

  `include "tb_responder_tests.svh"

  // Run
  initial begin
    string name;
    int unsigned seed;
    if (!$value$plusargs("test=%s", name)) name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    ref_model = new();
    cycle = 0;
    errors = 0;
    checks = 0;
    last_decided_qp = -1;
    qp_two_back = -1;
    force_ack_cycle = 0;
    force_ack_qp = 0;
    last_decided_cycle = 0;
    last_report_due = 0;
    place_ready_all = 1'b1;
    tick_count_model = 0;
    foreach (entry_busy[e]) entry_busy[e] = 1'b0;
    foreach (owed_model[q]) begin
      view_t v;
      v.cycle = 0;
      v.ack = '0;
      v.quiet = 1'b1;
      views[q].push_back(v);
      owed_model[q] = 1'b0;
      count_model[q] = 0;
      since_model[q] = 1'b0;
      last_placed_take[q] = 0;
    end
    ctrl_units_settings = '0;
    ctrl_units_settings.ack_coalesce = COALESCE_W'(8);
    ctrl_units_settings.ack_timeout = TIMEOUT_W'(4);
    ctrl_units_settings.tick_cycles = TICK_W'(16);
    ctrl_units_settings.reorder_threshold = THRESHOLD_W'(3);
    tx_resp_ack_qp = '0;
    ctrl_pipes_cmd = '0;
    rx_resp_pkt = '0;
    place_resp_placed = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    reset_cycle = cycle;
    run_test(name);
    drain();
    check(ref_model.msn_mismatches == 0, "the reference counted MSNs that the headers do not carry");
    $display("placement request latency %0d cycles at most, completion %0d cycles after its report",
             place_latency_max_seen, cqe_latency_max_seen);
    $display("completions %0d (%0d by completion operations), held decisions %0d, back-to-back %0d, two apart %0d",
             cqe_seen, completion_ops, held_seen, ops_back_to_back, ops_two_apart);
    $display("events: qp state %0d, duplicate %0d, too new %0d, stale %0d, error state %0d, placed %0d, receive error %0d",
             event_seen[CNT_DROP_QP_STATE], event_seen[CNT_DROP_DUPLICATE],
             event_seen[CNT_DROP_TOO_NEW], event_seen[CNT_DROP_STALE],
             event_seen[CNT_DROP_ERROR_STATE], event_seen[CNT_PLACED], event_seen[CNT_RECV_ERROR]);
    if (errors == 0) $display("%0d passed, 0 failed", checks);
    else $display("%0d passed, %0d failed", checks - errors, errors);
    $finish;
  end

endmodule
