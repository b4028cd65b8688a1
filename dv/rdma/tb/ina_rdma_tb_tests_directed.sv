// Directed tests against a scripted peer: receiving, sending and errors

class ina_rdma_directed_tests;
  ina_rdma_peer_env env;
  ina_rdma_peer peer;

  // QP q of the block is QP QPN_BASE + q at the peer
  localparam bit [23:0] QPN_BASE = 24'hA0_0000;
  localparam bit [63:0] RECV_BASE = 64'h1000_0000;
  localparam bit [63:0] SEND_BASE = 64'h4000_0000;
  localparam bit [63:0] PEER_BASE = 64'h8000_0000;
  localparam bit [63:0] REGION_SIZE = 64'h10_0000;
  localparam int unsigned TICK = 16;
  localparam int unsigned ACK_LIMIT = 400;
  localparam int unsigned SEND_LIMIT = 400;
  localparam int unsigned QUIET = 150;

  function new(ina_rdma_peer_env env);
    this.env  = env;
    this.peer = env.peer;
  endfunction

  virtual task run(string name);
    case (name)
      "rdma_recv_basic": recv_basic();
      "rdma_send_basic": send_basic();
      "rdma_recv_psn_wrap": recv_psn_wrap();
      "rdma_send_psn_wrap": send_psn_wrap();
      "rdma_sack_holes": sack_holes();
      "rdma_recv_classify": recv_classify();
      "rdma_region_violation": region_violation();
      "rdma_t12_inconsistent_headers": inconsistent_headers();
      "rdma_malformed_frames": malformed_frames();
      "rdma_read_error": read_error();
      "rdma_write_error": write_error();
      "rdma_retry_exhausted": retry_exhausted();
      "rdma_qp_mid_traffic": qp_mid_traffic();
      "rdma_cq_backpressure": cq_backpressure();
      "rdma_sq_overflow": sq_overflow();
      "rdma_ack_coalesce": ack_coalesce();
      "rdma_tx_alternation": tx_alternation();
      default: ina_rdma_report::fail($sformatf("unknown test %s", name));
    endcase
  endtask

  // Addresses of QP q
  function bit [63:0] region_base(int unsigned qp);
    return RECV_BASE + REGION_SIZE * qp;
  endfunction

  function bit [63:0] local_addr(int unsigned qp);
    return SEND_BASE + REGION_SIZE * qp;
  endfunction

  function bit [63:0] peer_addr(int unsigned qp);
    return PEER_BASE + REGION_SIZE * qp;
  endfunction

  // Settings every test starts from: no coalescing, no ACK timer, 16-cycle ticks
  task configure(int unsigned reorder_threshold = 3, int unsigned ack_coalesce = 0,
                 int unsigned ack_timeout = 0, int unsigned tick_cycles = TICK);
    env.apb.set_settings(reorder_threshold, ack_coalesce, ack_timeout, tick_cycles);
    env.mem.read_latency = 4;
    env.mem.write_latency = 4;
  endtask

  function ina_rdma_pkg::ina_rdma_qp_config_t qp_config(int unsigned qp, bit [23:0] send_psn,
                                                         bit [23:0] recv_psn,
                                                         int unsigned log2_window,
                                                         int unsigned timeout = 16'hFFFF,
                                                         int unsigned retry_limit = 7);
    ina_rdma_pkg::ina_rdma_qp_config_t settings;
    settings.remote_qpn = QPN_BASE + 24'(qp);
    settings.send_psn = send_psn;
    settings.recv_psn = recv_psn;
    settings.log2_window = 3'(log2_window);
    settings.region_base = region_base(qp);
    settings.region_limit = region_base(qp) + REGION_SIZE;
    settings.timeout = 16'(timeout);
    settings.retry_limit = 3'(retry_limit);
    return settings;
  endfunction

  task setup(int unsigned qp, bit [23:0] send_psn, bit [23:0] recv_psn,
             int unsigned log2_window = 3, int unsigned timeout = 16'hFFFF,
             int unsigned retry_limit = 7);
    env.apb.setup_ok(qp, qp_config(qp, send_psn, recv_psn, log2_window, timeout, retry_limit));
  endtask

  // ACK that the block must send for QP q
  task expect_ack(int unsigned qp, bit [3:0] syndrome, bit [23:0] cum_psn, bit [23:0] msn,
                  bit [63:0] sack, string what, bit [23:0] nak_psn = 0);
    peer.expect_ack(syndrome, QPN_BASE + 24'(qp), cum_psn, msn, sack, nak_psn, ACK_LIMIT, what);
  endtask

  // A data packet whose arrival must leave nothing but its counter
  task send_dropped(ina_rdma_peer_data header, string what, int beats = -1, bit bad = 0);
    int unsigned mark = env.write_mark();
    peer.send_data(header, beats, bad);
    peer.expect_quiet(QUIET, what);
    env.expect_no_writes(mark, what);
  endtask

  // A dropped data packet that the block answers, checked by the caller
  task send_answered(ina_rdma_peer_data header, string what, int beats = -1, bit bad = 0);
    int unsigned mark = env.write_mark();
    peer.send_data(header, beats, bad);
    env.cycles(QUIET);
    env.expect_no_writes(mark, what);
  endtask

  // Sends data and waits for its placement to finish
  task send_placed(ina_rdma_peer_data header, string what);
    int unsigned mark = env.write_mark();
    peer.send_data(header);
    env.wait_placed(mark, header.remote_addr, header.pay_length, 2000);
    env.expect_placed(mark, header.remote_addr, header.pay_length, what);
  endtask

  // Expected packets of a work request, checked in order on the transmit port
  task expect_wr_packets(ina_rdma_pkg::ina_rdma_wr_t wr, int unsigned qp, bit [23:0] first_psn,
                         bit [23:0] msn, string what);
    ina_rdma_peer_data packets[$];
    bit [229:0] bits = wr;
    bit [63:0] source = bits[102:39];
    segment_wr(wr, QPN_BASE + 24'(qp), first_psn, msn, packets);
    foreach (packets[k]) begin
      ina_rdma_frame frame;
      peer.expect_data(packets[k], source + 64'(1024 * k), env.mem, SEND_LIMIT,
                       $sformatf("%s packet %0d", what, k), frame);
    end
  endtask

  // One packet of a work request, for a retransmission
  task expect_wr_packet(ina_rdma_pkg::ina_rdma_wr_t wr, int unsigned qp, bit [23:0] first_psn,
                        bit [23:0] msn, int unsigned index, string what);
    ina_rdma_peer_data packets[$];
    ina_rdma_frame frame;
    bit [229:0] bits = wr;
    bit [63:0] source = bits[102:39];
    segment_wr(wr, QPN_BASE + 24'(qp), first_psn, msn, packets);
    peer.expect_data(packets[index], source + 64'(1024 * index), env.mem, SEND_LIMIT, what, frame);
  endtask

  task expect_bit(bit [11:0] address, int unsigned index, bit expected, string what);
    bit [31:0] value;
    env.apb.read_reg(address, value);
    ina_rdma_report::check(value[index] == expected, $sformatf(
                           "%s: bit %0d of register %03h is %0d, expected %0d", what, index,
                           address, value[index], expected));
  endtask

  // Receive path, one message of each kind
  task recv_basic();
    int unsigned qp = 0;
    bit [63:0] base = region_base(qp);
    configure();
    setup(qp, 24'h0, 24'h100);
    env.snapshot_counters();

    send_placed(ina_rdma_peer::only(qp, 24'h100, 24'h0, base, 64, 1, 32'hCAFE_F00D), "only_imm");
    expect_ack(qp, SYNDROME_ACK, 24'h101, 24'h0, 0, "ACK of the first message");
    env.expect_cqe(1'b1, qp, STATUS_OK, 0, ACK_LIMIT, "receive completion", 24'h0, 32'hCAFE_F00D,
                   64);

    // Three packets without an immediate complete silently
    send_placed(ina_rdma_peer::data(PEER_FIRST, qp, 24'h101, 24'h1, base + 'h1000, 0, 1024, 2112),
                "first");
    send_placed(ina_rdma_peer::data(PEER_MIDDLE, qp, 24'h102, 24'h1, base + 'h1400, 1024, 1024,
                                    2112), "middle");
    peer.expect_quiet(QUIET, "no ACK before the last packet");
    send_placed(ina_rdma_peer::data(PEER_LAST, qp, 24'h103, 24'h1, base + 'h1800, 2048, 64, 2112,
                                    1), "last");
    expect_ack(qp, SYNDROME_ACK, 24'h104, 24'h1, 0, "ACK of the second message");
    env.expect_no_cqe(QUIET, "message without an immediate");
    env.expect_counter_changes('{CNT_PLACED, CNT_ACK_SENT}, '{4, 2}, "receive counters");
  endtask

  // Send path: segmentation, headers, payload and completion
  task send_basic();
    int unsigned qp = 0;
    ina_rdma_pkg::ina_rdma_wr_t first;
    ina_rdma_pkg::ina_rdma_wr_t second;
    configure();
    setup(qp, 24'h200, 24'h0);
    env.snapshot_counters();
    first = make_wr(qp, 1, 32'h11, local_addr(qp), peer_addr(qp), 2080, 32'h1234_5678);
    second = make_wr(qp, 0, 32'h12, local_addr(qp) + 'h2000, peer_addr(qp) + 'h2000, 32, 0);
    env.wr.post(first);
    env.wr.post(second);
    expect_wr_packets(first, qp, 24'h200, 24'h0, "write with immediate");
    expect_wr_packets(second, qp, 24'h203, 24'h1, "write");
    env.expect_no_cqe(QUIET, "completion before the ACK");
    peer.send_ack(ina_rdma_peer::ack(SYNDROME_ACK, qp, 24'h203));
    env.expect_send_cqe(qp, STATUS_OK, 32'h11, ACK_LIMIT, "first work request");
    env.expect_no_cqe(QUIET, "second work request before its ACK");
    peer.send_ack(ina_rdma_peer::ack(SYNDROME_ACK, qp, 24'h204, 24'h1));
    env.expect_send_cqe(qp, STATUS_OK, 32'h12, ACK_LIMIT, "second work request");
    env.expect_counter_changes('{CNT_DATA_SENT}, '{4}, "send counters");
  endtask

  // A four-packet message across the PSN wrap, received out of order
  task recv_psn_wrap();
    int unsigned qp = 1;
    bit [63:0] base = region_base(qp);
    configure();
    setup(qp, 24'h0, 24'hFF_FFFE);
    env.snapshot_counters();

    send_placed(ina_rdma_peer::data(PEER_MIDDLE, qp, 24'h00_0000, 24'h0, base + 2048, 2048, 1024,
                                    4096), "PSN 0 ahead of the wrap");
    expect_ack(qp, SYNDROME_ACK, 24'hFF_FFFE, MSN_NONE, 64'b10, "SACK across the wrap");
    send_placed(ina_rdma_peer::data(PEER_FIRST, qp, 24'hFF_FFFE, 24'h0, base, 0, 1024, 4096),
                "PSN FFFFFE");
    peer.expect_quiet(QUIET, "in-order packet without ack_req");
    send_placed(ina_rdma_peer::data(PEER_MIDDLE, qp, 24'hFF_FFFF, 24'h0, base + 1024, 1024, 1024,
                                    4096), "PSN FFFFFF");
    peer.expect_quiet(QUIET, "in-order packet without ack_req");
    send_placed(ina_rdma_peer::data(PEER_LAST_IMM, qp, 24'h00_0001, 24'h0, base + 3072, 3072, 1024,
                                    4096, 1, 32'h0000_0F0F), "PSN 1");
    expect_ack(qp, SYNDROME_ACK, 24'h00_0002, 24'h0, 0, "cumulative ACK past the wrap");
    env.expect_cqe(1'b1, qp, STATUS_OK, 0, ACK_LIMIT, "completion of the wrapped message", 24'h0,
                   32'h0000_0F0F, 4096);
    env.expect_counter_changes('{CNT_PLACED, CNT_ACK_SENT}, '{4, 2}, "wrap counters");
  endtask

  // A four-packet message sent across the wrap, with a SACK that marks the
  // first packet lost
  task send_psn_wrap();
    int unsigned qp = 1;
    ina_rdma_pkg::ina_rdma_wr_t wr;
    configure();
    setup(qp, 24'hFF_FFFE, 24'h0);
    env.snapshot_counters();
    wr = make_wr(qp, 0, 32'h21, local_addr(qp), peer_addr(qp), 4096, 0);
    env.wr.post(wr);
    expect_wr_packets(wr, qp, 24'hFF_FFFE, 24'h0, "wrapped message");

    // PSNs 0 and 1 acknowledged: FFFFFE is three below, FFFFFF only two
    peer.send_ack(ina_rdma_peer::ack(SYNDROME_ACK, qp, 24'hFF_FFFE, MSN_NONE, 64'b110));
    expect_wr_packet(wr, qp, 24'hFF_FFFE, 24'h0, 0, "retransmission of FFFFFE");
    peer.expect_quiet(QUIET, "FFFFFF is not lost yet");
    env.expect_no_cqe(0, "before the cumulative ACK");
    peer.send_ack(ina_rdma_peer::ack(SYNDROME_ACK, qp, 24'h00_0002, 24'h0));
    env.expect_send_cqe(qp, STATUS_OK, 32'h21, ACK_LIMIT, "wrapped message");
    env.expect_counter_changes('{CNT_DATA_SENT, CNT_RETRANSMIT}, '{5, 1}, "wrap counters");
  endtask

  // SACK holes, then ACKs that must be dropped
  task sack_holes();
    int unsigned qp = 2;
    ina_rdma_pkg::ina_rdma_wr_t long_request;
    ina_rdma_pkg::ina_rdma_wr_t short_request;
    configure();
    setup(qp, 24'h1000, 24'h0);
    env.snapshot_counters();
    long_request = make_wr(qp, 0, 32'h31, local_addr(qp), peer_addr(qp), 8192, 0);
    short_request = make_wr(qp, 0, 32'h32, local_addr(qp) + 'h4000, peer_addr(qp) + 'h4000, 32, 0);
    env.wr.post(long_request);
    env.wr.post(short_request);
    expect_wr_packets(long_request, qp, 24'h1000, 24'h0, "eight packets");
    peer.expect_quiet(QUIET, "window of eight is full");

    // 1002, 1003 and 1005 SACKed: 1000 and 1001 lie three or more below 1005
    peer.send_ack(ina_rdma_peer::ack(SYNDROME_ACK, qp, 24'h1000, MSN_NONE, 64'h16));
    expect_wr_packet(long_request, qp, 24'h1000, 24'h0, 0, "retransmission of 1000");
    expect_wr_packet(long_request, qp, 24'h1000, 24'h0, 1, "retransmission of 1001");
    peer.expect_quiet(QUIET, "1004 is within the reorder threshold");

    // Below snd_una, SACK bit at snd_nxt, and beyond snd_nxt
    peer.send_ack(ina_rdma_peer::ack(SYNDROME_ACK, qp, 24'h0FFF, MSN_NONE));
    peer.send_ack(ina_rdma_peer::ack(SYNDROME_ACK, qp, 24'h1000, MSN_NONE, 64'h80));
    peer.send_ack(ina_rdma_peer::ack(SYNDROME_ACK, qp, 24'h1009, 24'h0));
    peer.expect_quiet(QUIET, "invalid ACKs");
    env.expect_no_cqe(0, "invalid ACKs");

    // snd_una moves to 1004 and the window opens for the second message
    peer.send_ack(ina_rdma_peer::ack(SYNDROME_ACK, qp, 24'h1004, MSN_NONE, 64'h1));
    expect_wr_packets(short_request, qp, 24'h1008, 24'h1, "second message");
    peer.send_ack(ina_rdma_peer::ack(SYNDROME_ACK, qp, 24'h1009, 24'h1));
    env.expect_send_cqe(qp, STATUS_OK, 32'h31, ACK_LIMIT, "first message");
    env.expect_send_cqe(qp, STATUS_OK, 32'h32, ACK_LIMIT, "second message");
    env.expect_counter_changes('{CNT_DATA_SENT, CNT_RETRANSMIT, CNT_DROP_ACK_INVALID}, '{11, 2, 3},
                               "SACK counters");
  endtask

  // Every row of the classification table at W = 4, rcv_nxt 101 after the first packet
  task recv_classify();
    int unsigned qp = 3;
    bit [63:0] base = region_base(qp);
    int unsigned mark;
    configure();
    setup(qp, 24'h0, 24'd100, 2);
    env.snapshot_counters();

    send_placed(ina_rdma_peer::only(qp, 24'd100, 24'h0, base, 32), "d = 0");
    expect_ack(qp, SYNDROME_ACK, 24'd101, 24'h0, 0, "first packet");

    // Seen but not placed: held in flight by a slow write response
    env.mem.write_latency = 600;
    mark = env.write_mark();
    peer.send_data(ina_rdma_peer::data(PEER_ONLY, qp, 24'd102, 24'h2, base + 'h200, 0, 32, 32));
    env.cycles(20);
    peer.send_data(ina_rdma_peer::data(PEER_ONLY, qp, 24'd102, 24'h2, base + 'h200, 0, 32, 32));
    peer.expect_quiet(300, "duplicate of an unplaced packet");
    env.wait_placed(mark, base + 'h200, 32, 2000);
    env.expect_placed(mark, base + 'h200, 32, "d = 1 placed once");
    expect_ack(qp, SYNDROME_ACK, 24'd101, 24'h0, 64'h1, "placement of d = 1");
    env.mem.write_latency = 4;

    // Duplicates of placed and acknowledged packets, window edges
    send_answered(ina_rdma_peer::only(qp, 24'd102, 24'h2, base + 'h200, 32), "placed duplicate",
                 -1);
    expect_ack(qp, SYNDROME_ACK, 24'd101, 24'h0, 64'h1, "placed duplicate");
    send_answered(ina_rdma_peer::only(qp, 24'd100, 24'h0, base, 32), "d = -1");
    expect_ack(qp, SYNDROME_ACK, 24'd101, 24'h0, 64'h1, "d = -1");
    send_answered(ina_rdma_peer::only(qp, 24'd97, 24'h0, base, 32), "d = -W");
    expect_ack(qp, SYNDROME_ACK, 24'd101, 24'h0, 64'h1, "d = -W");
    send_answered(ina_rdma_peer::only(qp, 24'd96, 24'h0, base, 32), "d = -W - 1");
    expect_ack(qp, SYNDROME_ACK, 24'd101, 24'h0, 64'h1, "stale");
    send_answered(ina_rdma_peer::only(qp, 24'd105, 24'h5, base + 'h500, 32), "d = W");
    expect_ack(qp, SYNDROME_ACK, 24'd101, 24'h0, 64'h1, "too new");

    // d = W - 1 is still accepted
    send_placed(ina_rdma_peer::only(qp, 24'd104, 24'h4, base + 'h400, 32), "d = W - 1");
    expect_ack(qp, SYNDROME_ACK, 24'd101, 24'h0, 64'h5, "d = W - 1");

    // QP that was never set up
    send_dropped(ina_rdma_peer::only(9, 24'd100, 24'h0, region_base(9), 32), "QP not ready");

    env.expect_counter_changes('{CNT_PLACED, CNT_ACK_SENT, CNT_DROP_DUPLICATE, CNT_DROP_STALE,
                                 CNT_DROP_TOO_NEW, CNT_DROP_QP_STATE}, '{3, 8, 4, 1, 1, 1},
                               "classification counters");
  endtask

  // Region checks, including the end of the address space
  task region_violation();
    int unsigned qp = 4;
    bit [63:0] base = region_base(qp);
    bit [63:0] limit = base + REGION_SIZE;
    ina_rdma_pkg::ina_rdma_qp_config_t settings;
    configure();
    env.apb.write_reg(REG_INT_ENABLE, 32'h7);
    setup(qp, 24'h0, 24'h0);
    env.apb.write_reg(REG_INT_STATUS, 32'h7);
    env.snapshot_counters();

    // Last 64 bytes of the region
    send_placed(ina_rdma_peer::only(qp, 24'h0, 24'h0, limit - 64, 64), "ends at the limit");
    expect_ack(qp, SYNDROME_ACK, 24'h1, 24'h0, 0, "ends at the limit");

    // One beat past the limit
    send_answered(ina_rdma_peer::only(qp, 24'h1, 24'h1, limit - 32, 64), "past the limit");
    expect_ack(qp, SYNDROME_NAK_ACCESS, 24'h1, 24'h0, 0, "NAK past the limit", 24'h1);
    expect_bit(REG_RECV_ERROR_LO, qp, 1, "receive error");
    expect_bit(REG_INT_STATUS, INT_RECV_ERROR, 1, "interrupt");
    env.cycles(2);
    ina_rdma_report::check(env.apb.vif.irq === 1'b1, "irq high with the receive error enabled");

    // In error, every packet gets the same NAK
    send_answered(ina_rdma_peer::only(qp, 24'h1, 24'h1, base, 64), "in error");
    expect_ack(qp, SYNDROME_NAK_ACCESS, 24'h1, 24'h0, 0, "NAK repeated", 24'h1);
    env.apb.write_reg(REG_INT_STATUS, 32'h6);
    env.cycles(2);
    ina_rdma_report::check(env.apb.vif.irq === 1'b0, "irq low once cleared");

    // Below the base, after a reset of the QP
    env.apb.reset_ok(qp);
    expect_bit(REG_RECV_ERROR_LO, qp, 0, "receive error cleared by reset");
    setup(qp, 24'h0, 24'h50);
    send_answered(ina_rdma_peer::only(qp, 24'h50, 24'h0, base - 32, 32), "below the base");
    expect_ack(qp, SYNDROME_NAK_ACCESS, 24'h50, MSN_NONE, 0, "NAK below the base", 24'h50);

    // The sum wraps in 64 bits but not in 65
    env.apb.reset_ok(qp);
    settings = qp_config(qp, 24'h0, 24'h60, 3);
    settings.region_base = 64'hFFFF_FFFF_FFFF_0000;
    settings.region_limit = 64'hFFFF_FFFF_FFFF_FFFF;
    env.apb.setup_ok(qp, settings);
    send_answered(ina_rdma_peer::only(qp, 24'h60, 24'h0, 64'hFFFF_FFFF_FFFF_FFE0, 64),
                 "past the end of the address space");
    expect_ack(qp, SYNDROME_NAK_ACCESS, 24'h60, MSN_NONE, 0, "NAK at the address wrap", 24'h60);

    env.expect_counter_changes('{CNT_PLACED, CNT_ACK_SENT, CNT_NAK_SENT, CNT_RECV_ERROR,
                                 CNT_DROP_ERROR_STATE}, '{1, 1, 4, 3, 1}, "region counters");
    env.apb.write_reg(REG_INT_ENABLE, 32'h0);
  endtask

  // Every kind of inconsistent header gets a NAK for an invalid request and no write
  task inconsistent_headers();
    ina_rdma_peer_data cases[$];
    string names[$];
    int unsigned first_qp = 10;
    bit [23:0] psn = 24'h300;
    configure();

    cases.push_back(ina_rdma_peer::data(PEER_MIDDLE, 0, psn, 0, 0, 512, 1024, 4096));
    names.push_back("offset not a multiple of 1024");
    cases.push_back(ina_rdma_peer::data(PEER_MIDDLE, 0, psn, 0, 0, 0, 1024, 4096));
    names.push_back("MIDDLE at offset 0");
    cases.push_back(ina_rdma_peer::data(PEER_LAST, 0, psn, 0, 0, 0, 1024, 1024, 1));
    names.push_back("LAST at offset 0");
    cases.push_back(ina_rdma_peer::data(PEER_LAST_IMM, 0, psn, 0, 0, 0, 1024, 1024, 1, 32'h77));
    names.push_back("LAST_IMM at offset 0");
    cases.push_back(ina_rdma_peer::data(PEER_FIRST, 0, psn, 0, 0, 1024, 1024, 4096));
    names.push_back("FIRST at offset 1024");
    cases.push_back(ina_rdma_peer::data(PEER_ONLY, 0, psn, 0, 0, 1024, 64, 1088, 1));
    names.push_back("ONLY at offset 1024");
    cases.push_back(ina_rdma_peer::data(PEER_FIRST, 0, psn, 0, 0, 0, 512, 4096));
    names.push_back("FIRST of 512 bytes");
    cases.push_back(ina_rdma_peer::data(PEER_MIDDLE, 0, psn, 0, 0, 1024, 512, 4096));
    names.push_back("MIDDLE of 512 bytes");
    cases.push_back(ina_rdma_peer::data(PEER_FIRST, 0, psn, 0, 0, 0, 1024, 1024));
    names.push_back("FIRST ending at the message length");
    cases.push_back(ina_rdma_peer::data(PEER_MIDDLE, 0, psn, 0, 0, 1024, 1024, 2048));
    names.push_back("MIDDLE ending at the message length");
    cases.push_back(ina_rdma_peer::data(PEER_LAST, 0, psn, 0, 0, 1024, 64, 2048, 1));
    names.push_back("LAST short of the message length");
    cases.push_back(ina_rdma_peer::data(PEER_ONLY, 0, psn, 0, 0, 0, 64, 96, 1));
    names.push_back("ONLY short of the message length");
    cases.push_back(ina_rdma_peer::data(PEER_ONLY, 0, psn, 0, 0, 0, 32, 0, 1));
    names.push_back("message length zero");
    cases.push_back(ina_rdma_peer::data(PEER_FIRST, 0, psn, 0, 0, 0, 1024, 2064));
    names.push_back("message length not a multiple of 32");
    cases.push_back(ina_rdma_peer::data(PEER_ONLY, 0, psn, 0, 16, 0, 64, 64, 1));
    names.push_back("remote address not a multiple of 32");
    cases.push_back(ina_rdma_peer::data(PEER_MIDDLE, 0, psn, 0, 64'h10, 0, 1024, 4096));
    names.push_back("invalid and outside the region");

    foreach (cases[i]) setup(first_qp + i, 24'h0, psn);
    env.snapshot_counters();
    foreach (cases[i]) begin
      int unsigned qp = first_qp + i;
      ina_rdma_peer_data header = cases[i];
      header.dest_qpn = qp;
      // The last case keeps its address outside every region
      if (i != cases.size() - 1) header.remote_addr = region_base(qp) + header.remote_addr;
      send_answered(header, names[i]);
      expect_ack(qp, SYNDROME_NAK_INVALID, psn, MSN_NONE, 0, names[i], psn);
      expect_bit(REG_RECV_ERROR_LO, qp, 1, names[i]);
    end
    env.expect_counter_changes('{CNT_NAK_SENT, CNT_RECV_ERROR}, '{cases.size(), cases.size()},
                               "inconsistent header counters");

    // A valid message whose packets arrive as 402, 400, 401
    begin
      int unsigned qp = 30;
      bit [63:0] base = region_base(qp);
      setup(qp, 24'h0, 24'h400);
      send_placed(ina_rdma_peer::data(PEER_LAST_IMM, qp, 24'h402, 24'h0, base + 2048, 2048, 64, 2112, 1,
                            32'h4242), "402 first");
      expect_ack(qp, SYNDROME_ACK, 24'h400, MSN_NONE, 64'b10, "402 placed out of order");
      send_placed(ina_rdma_peer::data(PEER_FIRST, qp, 24'h400, 24'h0, base, 0, 1024, 2112), "400");
      send_placed(ina_rdma_peer::data(PEER_MIDDLE, qp, 24'h401, 24'h0, base + 1024, 1024, 1024, 2112),
                  "401");
      env.expect_cqe(1'b1, qp, STATUS_OK, 0, ACK_LIMIT, "reordered message", 24'h0, 32'h4242,
                     2112);
      send_answered(ina_rdma_peer::only(qp, 24'h400, 24'h0, base, 32), "duplicate to see rcv_nxt");
      expect_ack(qp, SYNDROME_ACK, 24'h403, 24'h0, 0, "reordered message acknowledged");
    end
  endtask

  // Frames dropped at tlast, with the first reason that applies
  task malformed_frames();
    int unsigned qp = 5;
    bit [63:0] base = region_base(qp);
    bit [23:0] psn = 24'h500;
    ina_rdma_peer_data header;
    ina_rdma_frame frame;
    configure();
    setup(qp, 24'h0, psn);
    env.snapshot_counters();

    // Opcodes that are none of the seven
    for (int i = 0; i < 4; i++) begin
      bit [3:0] opcodes[4] = '{4'h6, 4'h7, 4'h9, 4'hF};
      header = ina_rdma_peer::only(qp, psn, 0, base, 32);
      header.opcode = opcodes[i];
      send_dropped(header, $sformatf("opcode %0h", opcodes[i]));
    end

    // Lengths and beat counts
    header = ina_rdma_peer::only(qp, psn, 0, base, 32);
    header.pay_length = 0;
    send_dropped(header, "payload length zero", 1);
    send_dropped(ina_rdma_peer::data(PEER_ONLY, qp, psn, 0, base, 0, 1056, 1056, 1), "payload over 1024");
    send_dropped(ina_rdma_peer::data(PEER_ONLY, qp, psn, 0, base, 0, 48, 48, 1), "payload of 48 bytes", 2);
    send_dropped(ina_rdma_peer::only(qp, psn, 0, base, 64), "one beat short", 1);
    send_dropped(ina_rdma_peer::only(qp, psn, 0, base, 64), "one beat long", 3);
    send_dropped(ina_rdma_peer::data(PEER_ONLY, qp, psn, 0, base, 0, 1024, 1024, 1), "40-beat frame", 39);
    send_dropped(ina_rdma_peer::only(qp, psn, 0, base, 32), "header alone", 0);
    frame = peer.ack_frame(ina_rdma_peer::ack(SYNDROME_ACK, qp, 24'h0), 2);
    peer.rx.send_wait(frame);
    peer.expect_quiet(QUIET, "ACK of two beats");

    // Bad frames
    send_dropped(ina_rdma_peer::only(qp, psn, 0, base, 32), "bad frame", -1, 1);
    send_dropped(ina_rdma_peer::only(qp, psn, 0, base, 64), "bad and malformed", 1, 1);
    frame = peer.ack_frame(ina_rdma_peer::ack(SYNDROME_ACK, qp, 24'h0), 1, 1);
    peer.rx.send_wait(frame);

    // QP numbers of 64 and more
    send_dropped(ina_rdma_peer::only(64, psn, 0, base, 32), "QP 64");
    send_dropped(ina_rdma_peer::only(24'hFF_FFFF, psn, 0, base, 32), "QP FFFFFF");
    send_dropped(ina_rdma_peer::only(64, psn, 0, base, 64), "unknown QP and malformed", 1);
    peer.send_ack(ina_rdma_peer::ack(SYNDROME_ACK, 64, 24'h0));
    peer.expect_quiet(QUIET, "ACK for QP 64");

    // Syndromes above 3
    peer.send_ack(ina_rdma_peer::ack(4'd4, qp, 24'h0));
    peer.send_ack(ina_rdma_peer::ack(4'd15, 64, 24'h0));
    peer.expect_quiet(QUIET, "ACKs with an unknown syndrome");

    env.expect_counter_changes('{CNT_DROP_MALFORMED, CNT_DROP_BAD, CNT_DROP_UNKNOWN_QP},
                               '{15, 3, 3}, "malformed counters");
    env.expect_no_cqe(0, "malformed frames");

    // Nothing of the above touched the QP
    send_placed(ina_rdma_peer::only(qp, psn, 0, base, 32), "good packet after the drops");
    expect_ack(qp, SYNDROME_ACK, psn + 1, 24'h0, 0, "good packet after the drops");
  endtask

  // A failed payload read: the request that holds it gets the error, the rest are flushed
  task read_error();
    int unsigned qp = 6;
    ina_rdma_pkg::ina_rdma_wr_t first;
    ina_rdma_pkg::ina_rdma_wr_t second;
    int unsigned sent = 0;
    configure();
    setup(qp, 24'h600, 24'h0, 1);
    env.apb.write_reg(REG_INT_STATUS, 32'h7);
    env.snapshot_counters();
    first = make_wr(qp, 0, 32'h61, local_addr(qp), peer_addr(qp), 2048, 0);
    second = make_wr(qp, 0, 32'h62, local_addr(qp) + 'h1000, peer_addr(qp) + 'h1000, 32, 0);
    env.mem.add_error(local_addr(qp) + 1024, local_addr(qp) + 2048, 1'b0);
    env.wr.post(first);
    env.wr.post(second);
    env.expect_send_cqe(qp, STATUS_READ_ERROR, 32'h61, SEND_LIMIT, "request with the failed read");
    env.expect_send_cqe(qp, STATUS_FLUSHED, 32'h62, SEND_LIMIT, "request behind it");

    // The first packet may leave before the error takes effect, the failed one never
    env.cycles(QUIET);
    while (peer.tx_waiting() != 0) begin
      ina_rdma_peer_data header;
      ina_rdma_frame frame;
      peer.next_data(0, header, frame, "packets of the failing QP");
      if (header == null) break;
      sent++;
      ina_rdma_report::check(header.psn == 24'h600 && frame.size() == 33, $sformatf(
                             "only PSN 600 may leave, saw %s", header.describe()));
    end
    expect_bit(REG_SEND_ERROR_LO, qp, 1, "send error");
    expect_bit(REG_INT_STATUS, INT_SEND_ERROR, 1, "interrupt");
    peer.send_ack(ina_rdma_peer::ack(SYNDROME_ACK, qp, 24'h601));
    peer.expect_quiet(QUIET, "QP in send error");
    env.expect_no_cqe(0, "ACK for a QP in send error");

    // A QP whose send side is in error is not ready
    env.wr.post(make_wr(qp, 0, 32'h63, local_addr(qp), peer_addr(qp), 32, 0));
    env.expect_send_cqe(qp, STATUS_REFUSED_STATE, 32'h63, ACK_LIMIT, "post to a QP in send error");
    env.expect_counter_changes('{CNT_DATA_SENT, CNT_SEND_ERROR, CNT_DROP_ACK_STATE,
                                 CNT_REFUSED_POST}, '{sent, 1, 1, 1}, "read error counters");
    env.mem.clear_errors();
  endtask

  // A failed write response gets a NAK for a remote access error
  task write_error();
    int unsigned qp = 7;
    bit [63:0] base = region_base(qp);
    configure();
    setup(qp, 24'h0, 24'h700);
    env.snapshot_counters();
    env.mem.add_error(base + 'h1000, base + 'h1400, 1'b1);
    send_placed(ina_rdma_peer::only(qp, 24'h700, 24'h0, base, 64), "good packet");
    expect_ack(qp, SYNDROME_ACK, 24'h701, 24'h0, 0, "good packet");
    peer.send_data(ina_rdma_peer::only(qp, 24'h701, 24'h1, base + 'h1000, 1024));
    expect_ack(qp, SYNDROME_NAK_ACCESS, 24'h701, 24'h0, 0, "write error", 24'h701);
    expect_bit(REG_RECV_ERROR_LO, qp, 1, "receive error");
    send_answered(ina_rdma_peer::only(qp, 24'h702, 24'h2, base + 'h2000, 32), "in error");
    expect_ack(qp, SYNDROME_NAK_ACCESS, 24'h701, 24'h0, 0, "NAK repeated", 24'h701);
    env.expect_counter_changes('{CNT_PLACED, CNT_ACK_SENT, CNT_NAK_SENT, CNT_RECV_ERROR,
                                 CNT_DROP_ERROR_STATE}, '{1, 1, 2, 1, 1}, "write error counters");
    env.mem.clear_errors();

    // A reset and a new setup bring the QP back
    env.apb.reset_ok(qp);
    expect_bit(REG_RECV_ERROR_LO, qp, 0, "receive error cleared by reset");
    setup(qp, 24'h0, 24'h710);
    send_placed(ina_rdma_peer::only(qp, 24'h710, 24'h0, base + 'h3000, 64), "after the reset");
    expect_ack(qp, SYNDROME_ACK, 24'h711, 24'h0, 0, "after the reset");
  endtask

  // Retry limit 2: two expiries resend, the third fails the QP
  task retry_exhausted();
    int unsigned qp = 8;
    int unsigned timeout = 4;
    ina_rdma_pkg::ina_rdma_wr_t first;
    ina_rdma_pkg::ina_rdma_wr_t second;
    longint unsigned round_start[3];
    configure();
    setup(qp, 24'h800, 24'h0, 3, timeout, 2);
    env.snapshot_counters();
    first = make_wr(qp, 0, 32'h81, local_addr(qp), peer_addr(qp), 32, 0);
    second = make_wr(qp, 0, 32'h82, local_addr(qp) + 'h100, peer_addr(qp) + 'h100, 32, 0);
    env.wr.post(first);
    env.wr.post(second);
    for (int round = 0; round < 3; round++) begin
      ina_rdma_frame frame;
      expect_wr_packet(first, qp, 24'h800, 24'h0, 0, $sformatf("round %0d, PSN 800", round));
      round_start[round] = peer.tx.frames[peer.tx_taken-1].first_cycle();
      expect_wr_packet(second, qp, 24'h801, 24'h1, 0, $sformatf("round %0d, PSN 801", round));
    end

    // An expiry falls between timeout - 1 and timeout + 1 ticks after the last
    for (int round = 1; round < 3; round++) begin
      longint unsigned gap = round_start[round] - round_start[round-1];
      ina_rdma_report::check(gap >= (timeout - 1) * TICK && gap <= (timeout + 1) * TICK + 48,
                             $sformatf("round %0d came %0d cycles after the one before", round,
                                       gap));
    end
    env.expect_send_cqe(qp, STATUS_RETRY_EXCEEDED, 32'h81, (timeout + 2) * TICK + 100,
                        "oldest request");
    env.expect_send_cqe(qp, STATUS_FLUSHED, 32'h82, ACK_LIMIT, "request behind it");
    peer.expect_quiet(8 * timeout * TICK, "nothing sent in send error");
    env.expect_counter_changes('{CNT_DATA_SENT, CNT_RETRANSMIT, CNT_TIMEOUT, CNT_SEND_ERROR},
                               '{6, 4, 3, 1}, "retry counters");
  endtask

  // Frames of the transmit port sorted by kind and QP while a test runs
  task collect(input int unsigned count_limit, input longint unsigned cycles,
               ref ina_rdma_frame frames[$]);
    longint unsigned start = rdma_cycle;
    while (rdma_cycle - start < cycles) begin
      while (peer.tx_waiting() != 0) begin
        frames.push_back(peer.tx.frames[peer.tx_taken]);
        peer.tx_taken++;
      end
      if (frames.size() >= count_limit) break;
      env.cycles(1);
    end
  endtask

  // Setup and reset of QPs while others carry traffic
  task qp_mid_traffic();
    int unsigned receiver = 12;
    int unsigned sender = 13;
    int unsigned fresh = 14;
    bit [63:0] base = region_base(receiver);
    ina_rdma_pkg::ina_rdma_wr_t requests[$];
    ina_rdma_frame frames[$];
    int unsigned status;
    bit error;
    bit [31:0] value;
    longint unsigned reset_done;
    configure();
    setup(receiver, 24'h0, 24'h900);
    setup(sender, 24'hA00, 24'h0);
    env.snapshot_counters();

    // Four one-packet requests on the sender, eight packets to the receiver
    env.mem.write_latency = 120;
    for (int i = 0; i < 4; i++) begin
      requests.push_back(make_wr(sender, 0, 32'hD0 + i, local_addr(sender) + 'h400 * i,
                                 peer_addr(sender) + 'h400 * i, 1024, 0));
      env.wr.post(requests[i]);
    end
    for (int i = 0; i < 8; i++)
      peer.queue_data(ina_rdma_peer::only(receiver, 24'h900 + i, 24'(i), base + 'h400 * i, 1024));

    // Setup of another QP, then a reset of the receiver under its own writes
    setup(fresh, 24'hC00, 24'hC00);
    env.apb.qp_setup(sender, qp_config(sender, 24'h0, 24'h0, 3), status);
    ina_rdma_report::check(status == CMD_STATUS_ERR_STATE, $sformatf(
                           "setup of a ready QP ended with status %0d", status));
    env.apb.qp_setup(15, qp_config(15, 24'h0, 24'h0, 0), status);
    ina_rdma_report::check(status == CMD_STATUS_ERR_WINDOW, $sformatf(
                           "setup with window 1 ended with status %0d", status));
    env.apb.qp_setup(15, qp_config(15, 24'h0, 24'h0, 7), status);
    ina_rdma_report::check(status == CMD_STATUS_ERR_WINDOW, $sformatf(
                           "setup with window 128 ended with status %0d", status));
    env.wait_rx_idle(4000, "packets to the receiver");
    env.apb.issue_command(receiver, 1'b1, error);
    ina_rdma_report::check(!error, "reset command taken");
    env.apb.read_reg(REG_CMD_STATUS, value);
    if (value[0]) begin
      env.apb.issue_command(fresh, 1'b1, error);
      ina_rdma_report::check(error, "command while busy raises pslverr");
    end
    env.apb.wait_command(receiver, 1'b1, status);
    reset_done = rdma_cycle;
    ina_rdma_report::check(status == CMD_STATUS_OK, "reset of the receiver");
    ina_rdma_report::check(env.mem.outstanding_writes == 0, $sformatf(
                           "%0d writes open when the reset was done", env.mem.outstanding_writes));
    expect_bit(REG_QP_READY_LO, receiver, 0, "receiver reset");
    expect_bit(REG_QP_READY_LO, sender, 1, "sender still ready");
    expect_bit(REG_QP_READY_LO, fresh, 1, "fresh QP ready");
    expect_bit(REG_QP_READY_LO, 15, 0, "refused setups");
    foreach (env.mem.writes[i])
      if (env.mem.writes[i].address_cycle > reset_done && env.mem.writes[i].addr >= base &&
          env.mem.writes[i].addr < base + REGION_SIZE)
        ina_rdma_report::fail($sformatf("write to the reset receiver at %h after its reset",
                                        env.mem.writes[i].addr));

    // Sender packets all leave; receiver ACKs only before its reset was done
    env.mem.write_latency = 4;
    collect(100, 2000, frames);
    begin
      int unsigned data_seen = 0;
      foreach (frames[i]) begin
        if (ina_rdma_peer::is_ack(frames[i])) begin
          ina_rdma_peer_ack ack = new();
          ack.from_beat(frames[i].beats[0]);
          ina_rdma_report::check(ack.dest_qpn == QPN_BASE + receiver && ack.syndrome ==
                                     SYNDROME_ACK, $sformatf("unexpected %s", ack.describe()));
          ina_rdma_report::check(frames[i].first_cycle() <= reset_done, $sformatf(
                                 "ACK for the receiver after its reset: %s", ack.describe()));
        end else begin
          ina_rdma_peer_data header = new();
          header.from_beat(frames[i].beats[0]);
          ina_rdma_report::check(header.dest_qpn == QPN_BASE + sender && header.psn ==
                                     24'hA00 + data_seen, $sformatf("unexpected %s",
                                                                     header.describe()));
          data_seen++;
        end
      end
      ina_rdma_report::check(data_seen == 4, $sformatf("%0d sender packets, expected 4",
                                                       data_seen));
    end
    peer.send_ack(ina_rdma_peer::ack(SYNDROME_ACK, sender, 24'hA04, 24'h3));
    for (int i = 0; i < 4; i++)
      env.expect_send_cqe(sender, STATUS_OK, 32'hD0 + i, ACK_LIMIT, "sender request");

    // The reset QP drops data and ACKs, then comes back with new PSNs
    send_dropped(ina_rdma_peer::only(receiver, 24'h908, 24'h8, base, 32), "data for a QP in reset");
    peer.send_ack(ina_rdma_peer::ack(SYNDROME_ACK, receiver, 24'h0));
    peer.expect_quiet(QUIET, "ACK for a QP in reset");
    setup(receiver, 24'h0, 24'h950);
    send_placed(ina_rdma_peer::only(receiver, 24'h950, 24'h0, base + 'h8000, 64), "after the new setup");
    expect_ack(receiver, SYNDROME_ACK, 24'h951, 24'h0, 0, "after the new setup");

    // Reset of a sender with requests outstanding discards them silently
    requests.delete();
    for (int i = 0; i < 2; i++) begin
      requests.push_back(make_wr(sender, 0, 32'hE0 + i, local_addr(sender), peer_addr(sender),
                                 64, 0));
      env.wr.post(requests[i]);
    end
    expect_wr_packet(requests[0], sender, 24'hA04, 24'h4, 0, "outstanding request 0");
    expect_wr_packet(requests[1], sender, 24'hA05, 24'h5, 0, "outstanding request 1");
    env.apb.reset_ok(sender);
    env.expect_no_cqe(QUIET, "requests of a reset QP");
    env.wr.post(make_wr(sender, 0, 32'hE9, local_addr(sender), peer_addr(sender), 64, 0));
    env.expect_send_cqe(sender, STATUS_REFUSED_STATE, 32'hE9, ACK_LIMIT, "post to a reset QP");
    peer.expect_quiet(QUIET, "nothing sent for a reset QP");
  endtask

  // Completions with random backpressure, in order per QP and kind
  task cq_backpressure();
    int unsigned receiver = 16;
    int unsigned senders[2] = '{17, 19};
    bit [63:0] base = region_base(receiver);
    int unsigned recv_seen = 0;
    int unsigned send_seen[2] = '{0, 0};
    longint unsigned start;
    configure();
    setup(receiver, 24'h0, 24'hE00, 6);
    foreach (senders[s]) setup(senders[s], 24'hF00, 24'h0, 6);
    env.cqe.ready.random_ready(15);
    peer.qpn_base = QPN_BASE;
    peer.auto_ack = 1;

    // Six requests on each sender, so neither send queue overflows
    for (int i = 0; i < 12; i++) begin
      int unsigned qp = senders[i%2];
      env.wr.post(make_wr(qp, i % 3 == 0, 32'hF0 + i, local_addr(qp) + 'h40 * i,
                          peer_addr(qp) + 'h40 * i, 64, 32'h100 + i));
      peer.queue_data(ina_rdma_peer::only(receiver, 24'hE00 + i, 24'(i), base + 'h40 * i, 64, 1,
                                          32'h200 + i));
    end
    start = rdma_cycle;
    while (recv_seen + send_seen[0] + send_seen[1] < 24 && rdma_cycle - start < 20000) begin
      ina_rdma_peer_cqe seen;
      env.next_cqe(20000, seen, "completion under backpressure");
      if (seen == null) break;
      if (seen.kind) begin
        ina_rdma_report::check(seen.qp == receiver && seen.status == STATUS_OK && seen.msn ==
                                   recv_seen && seen.immediate == 32'h200 + recv_seen &&
                                   seen.length == 64, $sformatf("receive completion %0d: %s",
                                                                 recv_seen, seen.describe()));
        recv_seen++;
      end else begin
        int unsigned side = seen.qp == senders[1];
        ina_rdma_report::check(seen.qp == senders[side] && seen.status == STATUS_OK &&
                                   seen.wr_id == 32'hF0 + 2 * send_seen[side] + side, $sformatf(
                               "send completion %0d of QP %0d: %s", send_seen[side],
                               senders[side], seen.describe()));
        send_seen[side]++;
      end
    end
    ina_rdma_report::check(recv_seen == 12 && send_seen[0] == 6 && send_seen[1] == 6, $sformatf(
                           "%0d receive and %0d + %0d send completions, expected 12, 6 and 6",
                           recv_seen, send_seen[0], send_seen[1]));
    peer.auto_ack = 0;
    env.cqe.ready.always_ready();
    env.expect_no_cqe(QUIET, "after every completion");
  endtask

  // The ninth post is refused, then refusals of invalid requests
  task sq_overflow();
    int unsigned qp = 18;
    ina_rdma_pkg::ina_rdma_wr_t requests[$];
    configure();
    setup(qp, 24'hB00, 24'h0);
    env.snapshot_counters();
    for (int i = 0; i < 8; i++) begin
      requests.push_back(make_wr(qp, 0, 32'hB0 + i, local_addr(qp) + 'h100 * i,
                                 peer_addr(qp) + 'h100 * i, 32, 0));
      env.wr.post(requests[i]);
    end
    for (int i = 0; i < 8; i++)
      expect_wr_packet(requests[i], qp, 24'hB00 + i, 24'(i), 0, $sformatf("request %0d", i));
    env.wr.post(make_wr(qp, 0, 32'hB9, local_addr(qp), peer_addr(qp), 32, 0));
    env.expect_send_cqe(qp, STATUS_REFUSED_FULL, 32'hB9, ACK_LIMIT, "ninth post");
    peer.expect_quiet(QUIET, "nothing sent for the refused post");

    peer.send_ack(ina_rdma_peer::ack(SYNDROME_ACK, qp, 24'hB08, 24'h7));
    for (int i = 0; i < 8; i++)
      env.expect_send_cqe(qp, STATUS_OK, 32'hB0 + i, ACK_LIMIT, $sformatf("request %0d", i));

    // Invalid lengths and addresses
    env.wr.post(make_wr(qp, 0, 32'hC1, local_addr(qp), peer_addr(qp), 0, 0));
    env.wr.post(make_wr(qp, 0, 32'hC2, local_addr(qp), peer_addr(qp), 48, 0));
    env.wr.post(make_wr(qp, 0, 32'hC3, local_addr(qp) + 16, peer_addr(qp), 64, 0));
    env.wr.post(make_wr(qp, 1, 32'hC4, local_addr(qp), peer_addr(qp) + 16, 64, 0));
    for (int i = 0; i < 4; i++)
      env.expect_send_cqe(qp, STATUS_REFUSED_INVALID, 32'hC1 + i, ACK_LIMIT, "invalid request");
    env.wr.post(make_wr(62, 0, 32'hC5, local_addr(qp), peer_addr(qp), 64, 0));
    env.expect_send_cqe(62, STATUS_REFUSED_STATE, 32'hC5, ACK_LIMIT, "post to a QP in reset");

    // The queue takes requests again, numbered on from MSN 8
    requests[0] = make_wr(qp, 0, 32'hCA, local_addr(qp) + 'h1000, peer_addr(qp) + 'h1000, 64, 0);
    env.wr.post(requests[0]);
    expect_wr_packet(requests[0], qp, 24'hB08, 24'h8, 0, "post after the refusals");
    peer.send_ack(ina_rdma_peer::ack(SYNDROME_ACK, qp, 24'hB09, 24'h8));
    env.expect_send_cqe(qp, STATUS_OK, 32'hCA, ACK_LIMIT, "post after the refusals");
    env.expect_counter_changes('{CNT_DATA_SENT, CNT_REFUSED_POST}, '{9, 6}, "overflow counters");
  endtask

  // ACKs after a count of placed packets and from the coalescing timer
  task ack_coalesce();
    int unsigned qp = 21;
    bit [63:0] base = region_base(qp);
    bit [23:0] psn = 24'h2100;
    configure(3, 4);
    setup(qp, 24'h0, psn, 4);
    env.snapshot_counters();

    // Eight packets of one message: the fourth placement and the last packet's ack_req
    for (int k = 0; k < 8; k++) begin
      bit [3:0] opcode = k == 0 ? PEER_FIRST : k == 7 ? PEER_LAST : PEER_MIDDLE;
      send_placed(ina_rdma_peer::data(opcode, qp, psn + k, 24'h0, base + 1024 * k, 1024 * k,
                                      1024, 8192, k == 7), $sformatf("packet %0d", k));
      if (k == 3) expect_ack(qp, SYNDROME_ACK, psn + 4, MSN_NONE, 0, "fourth placement");
      else if (k == 7) expect_ack(qp, SYNDROME_ACK, psn + 8, 24'h0, 0, "last packet");
      else peer.expect_quiet(QUIET, $sformatf("packet %0d without an ACK", k));
    end

    // Timer of four ticks: one ACK for a placed packet, then none while idle
    env.apb.write_reg(REG_ACK_COALESCE, 0);
    env.apb.write_reg(REG_ACK_TIMEOUT, 4);
    send_placed(ina_rdma_peer::data(PEER_FIRST, qp, psn + 8, 24'h1, base + 'h4000, 0, 1024, 2048),
                "packet for the timer");
    peer.expect_ack(SYNDROME_ACK, QPN_BASE + qp, psn + 9, 24'h0, 0, 0, 5 * TICK + 48,
                    "coalescing timer");
    peer.expect_quiet(12 * TICK, "timer with nothing placed");
    env.expect_counter_changes('{CNT_PLACED, CNT_ACK_SENT}, '{9, 3}, "coalescing counters");
  endtask

  // ACKs and data packets that wait together are taken alternately. Up to
  // three ACK beats can be taken into the egress's output stage before the
  // first data packet is whole, and they leave first.
  task tx_alternation();
    int unsigned sender = 22;
    ina_rdma_pkg::ina_rdma_wr_t wr;
    ina_rdma_frame frames[$];
    int unsigned acks = 0;
    int unsigned reads_seen;
    int first_data = -1;
    bit later_other;
    string order = "";
    configure();
    setup(sender, 24'h2200, 24'h0);
    for (int qp = 23; qp < 27; qp++) setup(qp, 24'h0, 24'h2300);

    // Hold the port until four packets are fetched and four ACKs are owed
    env.tx.ready.random_ready(0);
    wr = make_wr(sender, 0, 32'h2222, local_addr(sender), peer_addr(sender), 4096, 0);
    env.wr.post(wr);
    for (int qp = 23; qp < 27; qp++)
      send_placed(ina_rdma_peer::only(qp, 24'h2300, 24'h0, region_base(qp), 32), "owed ACK");
    do begin
      reads_seen = env.mem.reads.size();
      env.cycles(100);
    end while (env.mem.reads.size() != reads_seen || env.mem.outstanding_reads != 0);
    env.tx.ready.always_ready();
    collect(8, 2000, frames);
    ina_rdma_report::check(frames.size() == 8, $sformatf("%0d frames, expected 8",
                                                         frames.size()));
    foreach (frames[i]) begin
      if (ina_rdma_peer::is_ack(frames[i])) acks++;
      else if (first_data < 0) first_data = i;
      order = {order, ina_rdma_peer::is_ack(frames[i]) ? "A" : "D"};
    end
    ina_rdma_report::check(first_data >= 0 && first_data <= 3, $sformatf(
                           "first data packet is frame %0d, expected at most 3", first_data));

    // From the first data packet on, two frames of one kind follow each other
    // only once the other kind has run out
    for (int i = first_data + 1; i > 0 && i < frames.size(); i++) begin
      if (ina_rdma_peer::is_ack(frames[i]) == ina_rdma_peer::is_ack(frames[i-1])) begin
        later_other = 0;
        for (int j = i + 1; j < frames.size(); j++)
          if (ina_rdma_peer::is_ack(frames[j]) != ina_rdma_peer::is_ack(frames[i]))
            later_other = 1;
        ina_rdma_report::check(!later_other, $sformatf(
                               "frames %0d and %0d are of one kind while both kinds wait",
                               i - 1, i));
      end
    end
    ina_rdma_report::check(acks == 4, $sformatf("%0d ACKs, expected 4", acks));
    ina_rdma_report::note($sformatf("transmit order %s (A for ACK, D for data)", order));
    peer.send_ack(ina_rdma_peer::ack(SYNDROME_ACK, sender, 24'h2204, 24'h0));
    env.expect_send_cqe(sender, STATUS_OK, 32'h2222, ACK_LIMIT, "held packets");
  endtask
endclass
