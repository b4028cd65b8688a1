// Tests of the responder's unit testbench, included in tb_responder

localparam bit [ADDR_W-1:0] REGION_BASE = 64'h0000_0010_0000_0000;
localparam bit [ADDR_W-1:0] REGION_LIMIT = 64'h0000_0010_1000_0000;

// Classification table, one row after the other, W = 4 and rcv_nxt 101
task automatic test_classify();
  ina_rdma_rx_pkt_t pkt;
  setup_qp(1, 24'd101, 2, REGION_BASE, REGION_LIMIT);
  wait_cycles(4);

  // Seen but not placed
  place_latency_min = 60;
  place_latency_max = 60;
  pkt = only_packet(1, 24'd101, 0, REGION_BASE, 1);
  send(pkt);
  wait_cycles(10);
  send(pkt);
  wait_cycles(70);
  place_latency_min = 4;
  place_latency_max = 4;

  // d = -1, then a placed duplicate at d = 1
  send(pkt);
  pkt = only_packet(1, 24'd103, 0, REGION_BASE + 64'h400, 2);
  send(pkt);
  wait_cycles(20);
  send(pkt);

  // d = -W, -W - 1, W and W - 1
  send(only_packet(1, 24'd98, 0, REGION_BASE, 1));
  send(only_packet(1, 24'd97, 0, REGION_BASE, 1));
  send(only_packet(1, 24'd106, 0, REGION_BASE, 1));
  send(only_packet(1, 24'd105, 0, REGION_BASE + 64'h800, 1));

  // A QP that was never set up
  send(only_packet(7, 24'd0, 0, REGION_BASE, 1));
  drain();
  check(event_seen[CNT_DROP_DUPLICATE] >= 4, "duplicates seen");
  check(event_seen[CNT_DROP_STALE] == 1, "stale packet seen");
  check(event_seen[CNT_DROP_TOO_NEW] == 1, "too-new packet seen");
  check(event_seen[CNT_DROP_QP_STATE] == 1, "packet for a QP in reset seen");
  check(event_seen[CNT_PLACED] == 3, "three packets placed");
endtask

// Header checks and the receive region, one QP for each case
task automatic test_checks();
  ina_rdma_rx_pkt_t cases[$];
  ina_rdma_rx_pkt_t pkt;
  ina_rdma_placed_t report;
  int q;

  pkt = only_packet(0, 0, 0, REGION_BASE, 1);
  pkt.opcode = OP_WRITE_MIDDLE;
  pkt.offset = 32;
  pkt.pay_length = 1024;
  pkt.msg_length = 4096;
  cases.push_back(pkt);
  pkt.offset = 0;
  cases.push_back(pkt);
  pkt.opcode = OP_WRITE_LAST;
  pkt.pay_length = 1024;
  pkt.msg_length = 1024;
  cases.push_back(pkt);
  pkt.opcode = OP_WRITE_FIRST;
  pkt.offset = 1024;
  pkt.msg_length = 4096;
  cases.push_back(pkt);
  pkt.opcode = OP_WRITE_ONLY;
  pkt.msg_length = 2048;
  cases.push_back(pkt);
  pkt.opcode = OP_WRITE_FIRST;
  pkt.offset = 0;
  pkt.pay_length = 512;
  cases.push_back(pkt);
  pkt.pay_length = 1024;
  pkt.msg_length = 1024;
  cases.push_back(pkt);
  pkt.opcode = OP_WRITE_MIDDLE;
  pkt.offset = 1024;
  pkt.msg_length = 1536;
  cases.push_back(pkt);
  pkt.opcode = OP_WRITE_LAST;
  pkt.pay_length = 512;
  pkt.msg_length = 4096;
  cases.push_back(pkt);
  pkt = only_packet(0, 0, 0, REGION_BASE, 2);
  pkt.msg_length = 96;
  cases.push_back(pkt);
  pkt.msg_length = 0;
  cases.push_back(pkt);
  pkt = only_packet(0, 0, 1, REGION_BASE, 1);
  pkt.msg_length = 16;
  cases.push_back(pkt);
  pkt = only_packet(0, 0, 0, REGION_BASE + 64'd16, 1);
  cases.push_back(pkt);
  pkt = only_packet(0, 0, 1, REGION_BASE, 4);
  pkt.opcode = OP_WRITE_LAST_IMM;
  cases.push_back(pkt);
  pkt.opcode = OP_WRITE_ONLY_IMM;
  pkt.offset = 2048;
  cases.push_back(pkt);
  pkt = only_packet(0, 0, 0, REGION_LIMIT, 1);
  pkt.offset = 32;
  cases.push_back(pkt);

  // Region edges: at the limit, past it, below the base, and a sum that
  // wraps in 64 bits
  cases.push_back(only_packet(0, 0, 0, REGION_LIMIT - 64'd64, 2));
  cases.push_back(only_packet(0, 0, 0, REGION_LIMIT - 64'd32, 2));
  cases.push_back(only_packet(0, 0, 0, REGION_BASE - 64'd32, 1));
  pkt = only_packet(0, 0, 0, 64'hFFFF_FFFF_FFFF_FFE0, 2);
  cases.push_back(pkt);

  for (int i = 0; i < cases.size(); i++) begin
    if (i == cases.size() - 1) setup_qp(i + 2, 0, 3, REGION_BASE, 64'hFFFF_FFFF_FFFF_FFFF);
    else setup_qp(i + 2, 0, 3, REGION_BASE, REGION_LIMIT);
  end
  wait_cycles(30);
  foreach (cases[i]) begin
    pkt = cases[i];
    pkt.qp = QP_W'(i + 2);
    send(pkt);
  end
  drain();
  check(event_seen[CNT_RECV_ERROR] == cases.size() - 1, "one receive error for each bad case");
  check(event_seen[CNT_PLACED] == 1, "the packet that ends at the limit is placed");

  // A QP in error answers every packet with its NAK
  q = 2;
  send(only_packet(q, 1, 0, REGION_BASE, 1));
  send(only_packet(q, 0, 0, REGION_BASE, 1));
  drain();
  check(event_seen[CNT_DROP_ERROR_STATE] == 2, "packets for a QP in error");

  // A valid message arriving as 402, 400, 401 completes
  setup_qp(40, 24'd400, 3, REGION_BASE, REGION_LIMIT);
  wait_cycles(4);
  pkt = only_packet(40, 24'd402, 1, REGION_BASE + 64'h800, 4);
  pkt.opcode = OP_WRITE_LAST_IMM;
  pkt.offset = 2048;
  pkt.msg_length = 2048 + 128;
  pkt.ack_req = 1'b1;
  send(pkt);
  pkt.psn = 24'd400;
  pkt.opcode = OP_WRITE_FIRST;
  pkt.offset = 0;
  pkt.pay_length = 1024;
  pkt.remote_addr = REGION_BASE;
  pkt.ack_req = 1'b0;
  send(pkt);
  pkt.psn = 24'd401;
  pkt.opcode = OP_WRITE_MIDDLE;
  pkt.offset = 1024;
  pkt.remote_addr = REGION_BASE + 64'h400;
  send(pkt);
  drain();
  check(cqe_seen == 1, "the reordered message completes");

  // A write error, then reset and setup bring the QP back
  write_error_percent = 100;
  send(only_packet(40, 24'd403, 0, REGION_BASE, 1));
  drain();
  write_error_percent = 0;
  send(only_packet(40, 24'd404, 0, REGION_BASE, 1));
  drain();
  check(ref_model.qps[40].mode == MODE_ERROR, "write error moves the QP to error");
  reset_qp(40);
  wait_quiet(40);
  setup_qp(40, 24'd404, 3, REGION_BASE, REGION_LIMIT);
  wait_cycles(4);
  send(only_packet(40, 24'd404, 1, REGION_BASE, 1));
  drain();
  check(cqe_seen == 2, "the QP runs again after its reset");
endtask

// A message across the PSN wrap, sent as 0, FFFFFE, FFFFFF, 1
task automatic test_wrap();
  qp_stream stream;
  stream = new(5, 24'hFFFFFE, REGION_BASE, 1, 100);
  setup_qp(5, 24'hFFFFFE, 3, REGION_BASE, REGION_LIMIT);
  wait_cycles(4);
  stream.messages.delete();
  begin
    message_t m;
    m.first_psn = 24'hFFFFFE;
    m.packets = 4;
    m.imm = 1;
    m.length = 4 * 1024;
    m.addr = REGION_BASE;
    m.immediate = 32'h1234_5678;
    stream.messages.push_back(m);
    for (int i = 0; i < 4; i++) stream.psn_message[i] = 0;
    stream.total = 4;
    stream.next_addr = REGION_BASE + 64'h2000;
  end
  ack_percent = 100;
  send(stream.packet(24'h000000));
  send(stream.packet(24'hFFFFFE));
  send(stream.packet(24'hFFFFFF));
  send(stream.packet(24'h000001));
  drain();
  check(cqe_seen == 1, "the message across the wrap completes");
  check(ref_model.qps[5].rcv_nxt == 24'd2, "rcv_nxt after the wrap");

  // Random traffic through the wrap on a second QP
  run_random(1, 24'hFFFFF0, 3000, 0);
endtask

// Completion queue full: eight one-packet messages with immediates, then
// credit back
task automatic test_held();
  ina_rdma_rx_pkt_t pkt;
  qp_stream stream;
  credit_forced_low = 1;
  ack_percent = 50;
  stream = new(9, 24'd500, REGION_BASE, 1, 100);
  setup_qp(9, 24'd500, 3, REGION_BASE, REGION_LIMIT);
  wait_cycles(4);
  for (int i = 0; i < 8; i++) send(stream.packet(24'd500 + 24'(i)));
  drain();
  check(ref_model.qps[9].held, "rcv_nxt held at 500");
  send(stream.packet(24'd500));
  drain();
  check(cqe_seen == 0, "no completion without credit");
  credit_forced_low = 0;
  credit_percent = 30;
  drain();
  check(cqe_seen == 8, "eight completions after the release");
  check(ref_model.qps[9].rcv_nxt == 24'd508, "rcv_nxt after the release");
  check(ref_model.qps[9].msn_done == 24'd7, "last completed MSN after the release");
endtask

// Operations on one QP in consecutive cycles
task automatic test_back_to_back();
  qp_stream stream;
  place_latency_min = 1;
  place_latency_max = 2;
  ack_percent = 50;
  stream = new(3, 24'd77, REGION_BASE, 3, 60);
  setup_qp(3, 24'd77, 6, REGION_BASE, REGION_LIMIT);
  wait_cycles(4);
  for (int i = 0; i < 400; i++) begin
    while (stream.msn_of(24'd77 + 24'(i + 1)) > int'(MSN_W'(ref_model.qps[3].msn_done + 1'b1)) + 7)
      @(posedge clk);
    if ((i % 5) == 3) begin
      send(stream.packet(24'd77 + 24'(i + 1)));
      send(stream.packet(24'd77 + 24'(i)));
      i++;
    end else begin
      send(stream.packet(24'd77 + 24'(i)));
    end
    while (rx_queue.size() > 4) @(posedge clk);
  end
  drain();
  check(ops_back_to_back > 100, "operations on one QP in consecutive cycles");
endtask

// Random traffic over several QPs with loss, duplicates, reordering, errors
// and resets
task automatic run_random(int qps, bit [PSN_W-1:0] first_psn, int packets, bit with_errors);
  qp_stream streams[$];
  int next_new[$];
  int state[$];
  int idle[$];
  int sent;
  int q;
  int w;
  int choice;
  int index;
  bit [PSN_W-1:0] psn;
  ina_rdma_rx_pkt_t pkt;

  for (int i = 0; i < qps; i++) begin
    qp_stream stream;
    stream = new(16 + i, first_psn + PSN_W'($urandom % 8), REGION_BASE + (64'(i) << 24), 4, 50);
    streams.push_back(stream);
    setup_qp(16 + i, streams[i].first_psn, 1 + ($urandom % 6), REGION_BASE, REGION_LIMIT);
    next_new.push_back(0);
    state.push_back(0);
    idle.push_back(0);
  end
  wait_cycles(8);
  sent = 0;
  while (sent < packets) begin
    while ((rx_queue.size() >= 2) || (cmd_queue.size() != 0)) @(posedge clk);
    q = $urandom % qps;

    // QPs in error, or picked for a reset, go through reset and setup
    if (state[q] == 0 && ((with_errors && (ref_model.qps[16+q].mode == MODE_ERROR))
        || (with_errors && (($urandom % 2000) == 0)))) begin
      reset_qp(16 + q);
      foreach (rx_queue[i]) if (rx_queue[i].qp == QP_W'(16 + q)) rx_queue.delete(i);
      state[q] = 1;
      idle[q] = 0;
      continue;
    end
    if (state[q] == 1) begin
      if (resp_ctrl_quiet[16+q] && (pending.size() == 0) && (++idle[q] > 20)) begin
        streams[q] = new(16 + q, PSN_W'($urandom), REGION_BASE + (64'(q) << 24), 4, 50);
        setup_qp(16 + q, streams[q].first_psn, 1 + ($urandom % 6), REGION_BASE, REGION_LIMIT);
        next_new[q] = 0;
        state[q] = 0;
        while ((cmd_queue.size() != 0) || (pending.size() != 0)) @(posedge clk);
      end
      @(posedge clk);
      continue;
    end

    w = ref_model.window(16 + q);
    index = streams[q].index_of(ref_model.qps[16+q].rcv_nxt);
    choice = $urandom % 100;
    if (choice < 55) begin
      // Next new packet, if the window and the eight messages allow it, and
      // now and then a loss or a swap with the one after
      psn = streams[q].first_psn + PSN_W'(next_new[q]);
      if ((next_new[q] - index >= w) || (streams[q].msn_of(psn)
          > int'(MSN_W'(ref_model.qps[16+q].msn_done + 1'b1)) + 7)) begin
        @(posedge clk);
        continue;
      end
      next_new[q]++;
      if (($urandom % 100) < 4) continue;
      if ((($urandom % 100) < 10) && (next_new[q] - index < w) && (streams[q].msn_of(psn + 1'b1)
          <= int'(MSN_W'(ref_model.qps[16+q].msn_done + 1'b1)) + 7)) begin
        send(streams[q].packet(psn + 1'b1));
        next_new[q]++;
        sent++;
      end
      pkt = streams[q].packet(psn);
    end else if (choice < 75) begin
      // The lowest missing PSN again, as a retransmission
      pkt = streams[q].packet(ref_model.qps[16+q].rcv_nxt);
      if (ref_model.is_seen(16 + q, pkt.psn)) begin
        pkt = streams[q].packet(ref_model.qps[16+q].rcv_nxt + PSN_W'($urandom % w));
      end
      if (streams[q].index_of(pkt.psn) >= next_new[q]) begin
        @(posedge clk);
        continue;
      end
    end else if (choice < 90) begin
      // A duplicate from around the window
      psn = ref_model.qps[16+q].rcv_nxt - PSN_W'(w + 2) + PSN_W'($urandom % (2 * w + 4));
      if ((streams[q].index_of(psn) < 0) || (streams[q].index_of(psn) >= next_new[q])) begin
        @(posedge clk);
        continue;
      end
      pkt = streams[q].packet(psn);
    end else if (choice < 95) begin
      // Too new, far enough that it stays too new
      pkt = streams[q].packet(ref_model.qps[16+q].rcv_nxt);
      pkt.psn = pkt.psn + PSN_W'(w + 64 + ($urandom % 100000));
    end else begin
      // A bad header or a region violation, now and then
      if (!with_errors || (($urandom % 10) != 0)) continue;
      pkt = streams[q].packet(streams[q].first_psn + PSN_W'(next_new[q]));
      if (($urandom % 2) == 0) pkt.offset = pkt.offset + OFFSET_W'(32);
      else pkt.remote_addr = REGION_LIMIT;
    end
    send(pkt);
    sent++;
    if (($urandom % 100) < 3) wait_cycles($urandom % 20);
  end
endtask

task automatic test_random();
  int random_packets;
  if (!$value$plusargs("packets=%d", random_packets)) random_packets = 20000;
  if (!$value$plusargs("credit=%d", credit_percent)) credit_percent = 70;
  place_ready_percent = 80;
  place_ready_all = 1'b0;
  write_error_percent = 1;
  ack_percent = 30;
  place_latency_min = 2;
  place_latency_max = 40;
  ctrl_units_settings.ack_coalesce = COALESCE_W'(4);
  ctrl_units_settings.ack_timeout = TIMEOUT_W'(3);
  run_random(8, PSN_W'($urandom), random_packets, 1);
  write_error_percent = 0;
endtask

// The egress takes an owed ACK in the cycle that a placement is written. That
// ACK misses the placement, so the owed flag must stay set and the next ACK
// must carry the SACK bit.
task automatic test_owed_race();
  ina_rdma_rx_pkt_t pkt;
  ack_percent = 0;
  setup_qp(2, 24'd0, 3, REGION_BASE, REGION_LIMIT);
  wait_cycles(4);
  place_latency_min = 30;
  place_latency_max = 30;
  pkt = only_packet(2, 24'd2, 0, REGION_BASE, 1);
  pkt.ack_req = 1'b0;
  send(pkt);
  send(only_packet(2, 24'hFFFFF0, 0, REGION_BASE, 1));
  wait_cycles(10);
  force_ack_on_placed = 1;
  wait_cycles(40);
  force_ack_on_placed = 0;
  check(forced_acks == 1, "the egress took the ACK in the cycle of the placement write");
  check(resp_tx_ack_owed[2], "the owed flag stays set");
  forced_ack_next = 1;
  ack_percent = 100;
  drain();
  check(forced_sack_seen, "the next ACK carries the SACK bit of the placement");
endtask

// A reset while a completion is held and placements are outstanding: the
// held completion is dropped, the QP is quiet once the last report is
// absorbed, and a new setup runs
task automatic test_reset_held();
  qp_stream stream;
  credit_forced_low = 1;
  stream = new(11, 24'd900, REGION_BASE, 1, 100);
  setup_qp(11, 24'd900, 3, REGION_BASE, REGION_LIMIT);
  wait_cycles(4);
  send(stream.packet(24'd900));
  send(stream.packet(24'd901));
  drain();
  check(ref_model.qps[11].held, "rcv_nxt held at 900");
  place_latency_min = 40;
  place_latency_max = 40;
  send(stream.packet(24'd902));
  send(stream.packet(24'd903));
  wait_cycles(12);
  check(ref_model.qps[11].outstanding == 2, "two placements outstanding at the reset");
  reset_qp(11);
  wait_cycles(6);
  check(!resp_ctrl_quiet[11], "not quiet while placements are outstanding");
  wait_quiet(11);
  credit_forced_low = 0;
  place_latency_min = 4;
  place_latency_max = 8;
  stream = new(11, 24'd5, REGION_BASE, 2, 50);
  setup_qp(11, 24'd5, 3, REGION_BASE, REGION_LIMIT);
  wait_cycles(4);
  for (int i = 0; i < 6; i++) send(stream.packet(24'd5 + 24'(i)));
  drain();
  check(cqe_seen == ref_model.cqe_count[11], "completions after the new setup");
  check(ref_model.qps[11].rcv_nxt == 24'd11, "rcv_nxt after the new setup");
endtask

// A packet for a QP in reset, then its setup in the next cycle, then a
// packet in the cycle after the setup
task automatic test_setup_after_packet();
  ina_rdma_qp_cmd_t cmd;
  ina_rdma_rx_pkt_t pkt;
  pkt = only_packet(12, 24'd50, 1, REGION_BASE, 1);
  cmd = '0;
  cmd.op = QP_CMD_SETUP;
  cmd.qp = QP_W'(12);
  cmd.qp_config.recv_psn = 24'd50;
  cmd.qp_config.log2_window = LOG2W_W'(2);
  cmd.qp_config.region_base = REGION_BASE;
  cmd.qp_config.region_limit = REGION_LIMIT;
  @(negedge clk);
  rx_queue.push_back(pkt);
  @(negedge clk);
  @(negedge clk);
  cmd_queue.push_back(cmd);
  rx_queue.push_back(pkt);
  drain();
  check(event_seen[CNT_DROP_QP_STATE] == 1, "the packet before the setup is dropped");
  check(cqe_seen == 1, "the packet after the setup completes");
endtask

// Block reset in the middle of random traffic, then a command and a packet
// offered in the first cycle after the reset ends
task automatic test_block_reset();
  ina_rdma_rx_pkt_t pkt;
  credit_percent = 80;
  ctrl_units_settings.ack_coalesce = COALESCE_W'(4);
  ctrl_units_settings.ack_timeout = TIMEOUT_W'(3);
  place_latency_min = 10;
  place_latency_max = 40;
  run_random(4, PSN_W'($urandom), 1500, 1);
  check(ref_model.qps[16].outstanding + ref_model.qps[17].outstanding
        + ref_model.qps[18].outstanding + ref_model.qps[19].outstanding != 0,
        "placements outstanding at the reset");
  fork
    block_reset(3);
    begin
      wait (!rst_n);
      setup_qp(30, 24'd7, 3, REGION_BASE, REGION_LIMIT);
      pkt = only_packet(30, 24'd7, 1, REGION_BASE, 2);
      send(pkt);
    end
  join
  drain();
  check(cqe_seen != 0, "traffic after the reset completes");
  run_random(4, PSN_W'($urandom), 1500, 1);
endtask

task automatic run_test(string name);
  case (name)
    "classify": test_classify();
    "checks": test_checks();
    "wrap": test_wrap();
    "held": test_held();
    "back_to_back": test_back_to_back();
    "random": test_random();
    "owed_race": test_owed_race();
    "reset_held": test_reset_held();
    "setup_after_packet": test_setup_after_packet();
    "block_reset": test_block_reset();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
