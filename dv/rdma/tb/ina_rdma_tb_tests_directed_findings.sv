// Directed tests against a scripted peer: resets, registers, the design review cases and the protocol models

class ina_rdma_directed_findings extends ina_rdma_directed_tests;
  localparam int unsigned RESET_QP = 40;

  function new(ina_rdma_peer_env env);
    super.new(env);
  endfunction

  virtual task run(string name);
    case (name)
      "rdma_reset_first_cycle": reset_first_cycle();
      "rdma_qp_reset_first_cycle": qp_reset_first_cycle();
      "rdma_reset_alone": reset_alone();
      "rdma_reset_traffic": reset_traffic();
      "rdma_registers": registers();
      "rdma_t1_refused_post_full_cq": t1_refused_post_full_cq();
      "rdma_t2_held_ack_receiver": t2_held_ack_receiver();
      "rdma_t2_held_ack_sender": t2_held_ack_sender();
      "rdma_t3_late_read_after_ack": t3_late_read_after_ack();
      "rdma_t4_nak_attribution": t4_nak_attribution();
      "rdma_t5_ack_expiry_race": t5_ack_expiry_race();
      "rdma_t6_small_messages": t6_small_messages();
      "rdma_t7_duplicate_unplaced": t7_duplicate_unplaced();
      "rdma_t8_retransmit_each_wr": t8_retransmit_each_wr();
      "rdma_t9_setup_after_packet": t9_setup_after_packet();
      "rdma_t11_ack_queue_full": t11_ack_queue_full();
      "rdma_t13_small_retransmit_burst": t13_small_retransmit_burst();
      default: super.run(name);
    endcase
  endtask

  // Refusals that fill the completion queue while its output is held
  task fill_completion_queue(int unsigned count, bit [31:0] first_id);
    for (int i = 0; i < count; i++)
      env.wr.post(make_wr(RESET_QP, 0, first_id + i, local_addr(0), peer_addr(0), 32, 0));
    env.wait_posts(2000, "refused posts");
    env.cycles(20);
  endtask

  // Transfers offered on every input port from inside reset are taken on edge 4
  task reset_first_cycle();
    ina_rdma_peer_data header;
    bit [31:0] value;
    bit error;
    int unsigned accepted_before = env.wr.accepted.size();
    int unsigned sent_before = env.rx.sent.size();
    configure();

    env.assert_reset();
    env.tx.ready.always_ready();
    env.cqe.ready.always_ready();
    env.mem.set_exact(4);
    header = ina_rdma_peer::only(0, 24'h0, 24'h0, region_base(0), 32);
    peer.queue_data(header);
    env.wr.post(make_wr(0, 0, 32'h5EED, local_addr(0), peer_addr(0), 32, 0));
    env.cycles(6);
    env.release_reset();

    // The setup phase is sampled on edge 3 and the access phase on edge 4
    env.cycles(2);
    env.apb.access(1'b0, REG_ID, 0, 0, value, error);
    ina_rdma_report::check(value == 32'h5244_4D41 && !error, $sformatf(
                           "ID read right after reset returned %08h, pslverr %0d", value, error));

    env.cycles(10);
    if (env.rx.sent.size() == sent_before + 1) begin
      ina_rdma_frame frame = env.rx.sent[sent_before];
      ina_rdma_report::check(frame.first_cycle() == env.release_cycle + 3, $sformatf(
                             "first receive beat taken %0d cycles after edge 1, expected 3",
                             frame.first_cycle() - env.release_cycle));
    end else ina_rdma_report::fail("receive frame offered in reset was not taken");
    if (env.wr.accepted.size() == accepted_before + 1)
      ina_rdma_report::check(env.wr.accepted[accepted_before].cycle == env.release_cycle + 3,
                             $sformatf("work request taken %0d cycles after edge 1, expected 3",
                                       env.wr.accepted[accepted_before].cycle - env.release_cycle
                                       ));
    else ina_rdma_report::fail("work request offered in reset was not taken");

    env.expect_send_cqe(0, STATUS_REFUSED_STATE, 32'h5EED, ACK_LIMIT, "post right after reset");
    peer.expect_quiet(QUIET, "data for a QP in reset");
    env.expect_counter(CNT_DROP_QP_STATE, 1, "packet right after reset");
    env.expect_counter(CNT_REFUSED_POST, 1, "post right after reset");
  endtask

  // A packet and a post in the cycles after a QP reset ends, then after its setup
  task qp_reset_first_cycle();
    int unsigned qp = 20;
    bit [63:0] base = region_base(qp);
    bit error;
    configure();
    setup(qp, 24'h100, 24'h200);
    env.apb.write_reg(REG_INT_STATUS, 32'h7);
    env.apb.write_reg(REG_INT_ENABLE, 32'h1);
    send_placed(ina_rdma_peer::only(qp, 24'h200, 24'h0, base, 32), "before the reset");
    expect_ack(qp, SYNDROME_ACK, 24'h201, 24'h0, 0, "before the reset");
    env.snapshot_counters();

    env.apb.issue_command(qp, 1'b1, error);
    wait_irq("QP reset done");
    peer.queue_data(ina_rdma_peer::only(qp, 24'h201, 24'h1, base + 'h100, 32));
    env.wr.post(make_wr(qp, 0, 32'h2001, local_addr(qp), peer_addr(qp), 32, 0));
    env.expect_send_cqe(qp, STATUS_REFUSED_STATE, 32'h2001, ACK_LIMIT, "post as the reset ends");
    peer.expect_quiet(QUIET, "packet as the reset ends");
    env.apb.write_reg(REG_INT_STATUS, 32'h1);

    env.apb.stage_config(qp_config(qp, 24'h300, 24'h400, 3));
    env.apb.issue_command(qp, 1'b0, error);
    wait_irq("QP setup done");
    peer.queue_data(ina_rdma_peer::only(qp, 24'h400, 24'h0, base + 'h200, 32));
    env.wr.post(make_wr(qp, 0, 32'h2002, local_addr(qp), peer_addr(qp), 32, 0));
    collect_until_both(qp);
    env.apb.write_reg(REG_INT_STATUS, 32'h1);
    env.apb.write_reg(REG_INT_ENABLE, 32'h0);
    peer.send_ack(ina_rdma_peer::ack(SYNDROME_ACK, qp, 24'h301, 24'h0));
    env.expect_send_cqe(qp, STATUS_OK, 32'h2002, ACK_LIMIT, "post as the setup ends");
    env.expect_counter_changes('{CNT_DROP_QP_STATE, CNT_REFUSED_POST, CNT_PLACED, CNT_ACK_SENT,
                                 CNT_DATA_SENT}, '{1, 1, 1, 1, 1}, "first-cycle counters");
  endtask

  task wait_irq(string what);
    longint unsigned start = rdma_cycle;
    while (env.apb.vif.irq !== 1'b1) begin
      if (rdma_cycle - start > 20000) begin
        ina_rdma_report::fail($sformatf("%s: irq never rose", what));
        return;
      end
      @(posedge env.apb.vif.clk);
    end
    @(negedge env.apb.vif.clk);
  endtask

  // The ACK of the receive side and the data packet of the send side, in either order
  task collect_until_both(int unsigned qp);
    ina_rdma_frame frames[$];
    bit ack_seen;
    bit data_seen;
    collect(2, SEND_LIMIT, frames);
    foreach (frames[i]) begin
      if (ina_rdma_peer::is_ack(frames[i])) begin
        ina_rdma_peer_ack ack = new();
        ina_rdma_peer_ack expected = ina_rdma_peer::ack(SYNDROME_ACK, QPN_BASE + qp, 24'h401, 24'h0);
        ack.from_beat(frames[i].beats[0]);
        ina_rdma_report::check(ack.to_beat() == expected.to_beat(), $sformatf(
                               "ACK after the setup: %s", ack.describe()));
        ack_seen = 1;
      end else begin
        ina_rdma_peer_data header = new();
        header.from_beat(frames[i].beats[0]);
        ina_rdma_report::check(header.psn == 24'h300 && header.dest_qpn == QPN_BASE + qp,
                               $sformatf("packet after the setup: %s", header.describe()));
        data_seen = 1;
      end
    end
    ina_rdma_report::check(ack_seen && data_seen, "an ACK and a data packet after the setup");
  endtask

  // Reset of an idle block returns every register to its reset value
  task reset_alone();
    int unsigned qp = 3;
    configure(5, 2, 9, 100);
    setup(qp, 24'h10, 24'h20);
    env.apb.write_reg(REG_INT_ENABLE, 32'h7);
    peer.send_data(ina_rdma_peer::only(qp, 24'h20, 24'h0, region_base(qp), 32), -1, 1);
    env.cycles(20);

    env.reset_block(8);
    check_reset_values("after a reset of an idle block");

    configure();
    setup(qp, 24'h30, 24'h40);
    send_placed(ina_rdma_peer::only(qp, 24'h40, 24'h0, region_base(qp), 32), "after the reset");
    expect_ack(qp, SYNDROME_ACK, 24'h41, 24'h0, 0, "after the reset");
  endtask

  task check_reset_values(string what);
    env.apb.expect_reg(REG_ID, 32'h5244_4D41, what);
    env.apb.expect_reg(REG_VERSION, 32'h0001_0000, what);
    env.apb.expect_reg(REG_PARAMS, 32'h1008_4040, what);
    env.apb.expect_reg(REG_REORDER_THRESHOLD, 3, what);
    env.apb.expect_reg(REG_ACK_COALESCE, 8, what);
    env.apb.expect_reg(REG_ACK_TIMEOUT, 4, what);
    env.apb.expect_reg(REG_TICK_CYCLES, 256, what);
    env.apb.expect_reg(REG_INT_STATUS, 0, what);
    env.apb.expect_reg(REG_QP_READY_LO, 0, what);
    env.apb.expect_reg(REG_QP_READY_HI, 0, what);
    env.apb.expect_reg(REG_SEND_ERROR_LO, 0, what);
    env.apb.expect_reg(REG_SEND_ERROR_HI, 0, what);
    env.apb.expect_reg(REG_RECV_ERROR_LO, 0, what);
    env.apb.expect_reg(REG_RECV_ERROR_HI, 0, what);
    for (int n = 0; n < ina_rdma_pkg::NUM_COUNTERS; n++)
      env.apb.expect_reg(REG_CNT_BASE + 12'(4 * n), 0, $sformatf("%s, counter %0d", what, n));
    ina_rdma_report::check(env.apb.vif.irq === 1'b0, {what, ": irq low"});
  endtask

  // Reset with packets and host memory transactions in flight both ways
  task reset_traffic();
    int unsigned sender = 0;
    int unsigned receiver = 1;
    ina_rdma_pkg::ina_rdma_wr_t wr;
    longint unsigned start;
    int unsigned reads_at_reset;
    int unsigned writes_at_reset;
    int unsigned frames_at_reset;
    configure();
    setup(sender, 24'h100, 24'h0, 5);
    setup(receiver, 24'h0, 24'h200, 5);
    env.mem.read_latency = 30;
    env.mem.write_latency = 60;
    env.mem.wready.random_ready(70);
    wr = make_wr(sender, 0, 32'h77, local_addr(sender), peer_addr(sender), 16384, 0);
    env.wr.post(wr);
    for (int i = 0; i < 12; i++)
      peer.queue_data(ina_rdma_peer::only(receiver, 24'h200 + i, 24'(i), region_base(receiver) + 'h400 * i,
                                1024));

    // Wait until a data packet is halfway out and a frame halfway in
    start = rdma_cycle;
    while (!(env.tx.current != null && env.rx.busy && env.mem.outstanding_writes != 0)) begin
      if (rdma_cycle - start > 5000) begin
        ina_rdma_report::fail("traffic never reached the point of the reset");
        break;
      end
      env.cycles(1);
    end
    env.assert_reset();
    reads_at_reset = env.mem.reads.size();
    writes_at_reset = env.mem.writes.size();
    env.rx.flush();
    env.wr.flush();
    env.cycles(10);
    frames_at_reset = env.tx.frames.size();
    env.release_reset();
    env.cycles(3);
    env.mem.wready.always_ready();
    ina_rdma_report::check(env.tx.frames_abandoned != 0, "a transmit packet was cut by the reset");
    check_reset_values("after a reset in mid-traffic");
    env.cycles(QUIET);
    ina_rdma_report::check(env.tx.frames.size() == frames_at_reset &&
                               env.mem.reads.size() == reads_at_reset &&
                               env.mem.writes.size() == writes_at_reset, $sformatf(
                           "activity after the reset: %0d frames, %0d reads, %0d writes",
                           env.tx.frames.size() - frames_at_reset,
                           env.mem.reads.size() - reads_at_reset,
                           env.mem.writes.size() - writes_at_reset));
    peer.tx_taken = env.tx.frames.size();
    env.cqe_taken = env.cqe.records.size();

    // Both QPs come back with new PSNs
    configure();
    setup(sender, 24'h500, 24'h0);
    setup(receiver, 24'h0, 24'h600);
    wr = make_wr(sender, 1, 32'h78, local_addr(sender) + 'h8000, peer_addr(sender), 1056, 32'h99);
    env.wr.post(wr);
    expect_wr_packets(wr, sender, 24'h500, 24'h0, "after the reset");
    peer.send_ack(ina_rdma_peer::ack(SYNDROME_ACK, sender, 24'h502, 24'h0));
    env.expect_send_cqe(sender, STATUS_OK, 32'h78, ACK_LIMIT, "after the reset");
    send_placed(ina_rdma_peer::only(receiver, 24'h600, 24'h0, region_base(receiver) + 'h8000, 64),
                "after the reset");
    expect_ack(receiver, SYNDROME_ACK, 24'h601, 24'h0, 0, "after the reset");
  endtask

  // Reset values, read and write fields, W1C, counter clear and unmapped offsets
  task registers();
    bit [11:0] rw_address[$] = '{
        REG_CFG_REMOTE_QPN,
        REG_CFG_SEND_PSN,
        REG_CFG_RECV_PSN,
        REG_CFG_LOG2_WINDOW,
        REG_CFG_REGION_BASE_LO,
        REG_CFG_REGION_BASE_HI,
        REG_CFG_REGION_LIMIT_LO,
        REG_CFG_REGION_LIMIT_HI,
        REG_CFG_TIMEOUT,
        REG_CFG_RETRY_LIMIT,
        REG_REORDER_THRESHOLD,
        REG_ACK_COALESCE,
        REG_ACK_TIMEOUT,
        REG_TICK_CYCLES,
        REG_INT_ENABLE
    };
    bit [31:0] rw_mask[$] = '{
        32'h00FF_FFFF,
        32'h00FF_FFFF,
        32'h00FF_FFFF,
        32'h0000_0007,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'h0000_FFFF,
        32'h0000_0007,
        32'h0000_003F,
        32'h0000_003F,
        32'h0000_FFFF,
        32'h0000_FFFF,
        32'h0000_0007
    };
    bit [11:0] unmapped[$] = '{
        12'h00C,
        12'h038,
        12'h03C,
        12'h048,
        12'h04C,
        12'h068,
        12'h06C,
        12'h08C,
        12'h0FC,
        12'h150,
        12'h1FC,
        12'hFFC
    };
    bit [31:0] patterns[3] = '{32'hFFFF_FFFF, 32'hA5A5_5A5A, 32'h5A5A_A5A5};
    bit [31:0] value;
    bit error;
    int unsigned status;

    check_reset_values("reset values");
    env.apb.expect_reg(REG_CMD_STATUS, 0, "CMD_STATUS before any command");

    // Fields of the read-write registers; bits outside them read as zero
    foreach (patterns[p]) begin
      foreach (rw_address[i]) env.apb.write_reg(rw_address[i], patterns[p]);
      foreach (rw_address[i])
        env.apb.expect_reg(rw_address[i], patterns[p] & rw_mask[i], "read-write field");
    end
    configure(3, 8, 4, 256);
    env.apb.write_reg(REG_INT_ENABLE, 0);

    // Unmapped offsets read zero and ignore writes, without pslverr
    foreach (unmapped[i]) begin
      env.apb.write(unmapped[i], 32'hFFFF_FFFF, error);
      ina_rdma_report::check(!error, $sformatf("write to unmapped %03h raised pslverr",
                                               unmapped[i]));
      env.apb.read(unmapped[i], value, error);
      ina_rdma_report::check(!error && value == 0, $sformatf(
                             "unmapped %03h read %08h, pslverr %0d", unmapped[i], value, error));
    end
    check_reset_values("after writes to unmapped offsets");

    // INT_STATUS is write-one-to-clear and drives irq through INT_ENABLE
    setup(2, 24'h0, 24'h0);
    expect_bit(REG_INT_STATUS, INT_CMD_DONE, 1, "command done");
    ina_rdma_report::check(env.apb.vif.irq === 1'b0, "irq low while disabled");
    env.apb.write_reg(REG_INT_ENABLE, 32'h1);
    env.cycles(2);
    ina_rdma_report::check(env.apb.vif.irq === 1'b1, "irq high once enabled");
    env.apb.write_reg(REG_INT_STATUS, 32'h0);
    expect_bit(REG_INT_STATUS, INT_CMD_DONE, 1, "writing zero keeps the bit");
    env.apb.write_reg(REG_INT_STATUS, 32'h1);
    env.apb.expect_reg(REG_INT_STATUS, 0, "writing one clears the bit");
    env.cycles(2);
    ina_rdma_report::check(env.apb.vif.irq === 1'b0, "irq low once cleared");
    env.apb.write_reg(REG_INT_ENABLE, 32'h0);
    expect_bit(REG_QP_READY_LO, 2, 1, "QP_READY after setup");
    env.apb.write_reg(REG_CMD, {23'd0, 1'b1, 2'd0, 6'd34});
    env.apb.wait_command(34, 1'b1, status);
    expect_bit(REG_QP_READY_HI, 2, 0, "reset of a QP in reset");
    env.apb.expect_reg(REG_CMD_STATUS, {13'd0, 3'd0, 2'd0, 6'd34, 3'd0, 1'b1, 4'd0},
                       "CMD_STATUS after a reset of QP 34");

    // Byte strobes, and CMD taking the bytes left out as zero
    env.apb.write_reg(REG_CFG_REGION_BASE_LO, 32'h1122_3344);
    env.apb.write(REG_CFG_REGION_BASE_LO, 32'hAABB_CCDD, error, 4'b0101);
    ina_rdma_report::check(!error, "write with some strobes raised pslverr");
    env.apb.expect_reg(REG_CFG_REGION_BASE_LO, 32'h11BB_33DD, "write of bytes 0 and 2");
    env.apb.stage_config(qp_config(35, 24'h0, 24'h0, 3));
    env.apb.write(REG_CMD, {23'd0, 1'b1, 2'd0, 6'd35}, error, 4'b0001);
    ina_rdma_report::check(!error, "CMD write of byte 0 raised pslverr");
    env.apb.wait_command(35, 1'b0, status);
    ina_rdma_report::check(status == CMD_STATUS_OK, "CMD without its op byte is a setup");
    expect_bit(REG_QP_READY_HI, 3, 1, "QP 35 set up through byte 0 alone");

    // Counter clear by bit
    for (int i = 0; i < 3; i++)
      peer.send_data(ina_rdma_peer::only(2, 24'h0, 24'h0, region_base(2), 32), -1, 1);
    for (int i = 0; i < 2; i++) peer.send_data(ina_rdma_peer::only(64, 24'h0, 24'h0, region_base(2), 32));
    env.cycles(10);
    env.expect_counter(CNT_DROP_BAD, 3, "bad frames");
    env.expect_counter(CNT_DROP_UNKNOWN_QP, 2, "unknown QP frames");
    env.apb.write_reg(REG_CNT_CLEAR, 32'h1);
    env.expect_counter(CNT_DROP_BAD, 0, "cleared counter");
    env.expect_counter(CNT_DROP_UNKNOWN_QP, 2, "counter not cleared");
    env.apb.write_reg(REG_CNT_CLEAR, 32'h4);
    env.expect_counter(CNT_DROP_UNKNOWN_QP, 0, "second cleared counter");
  endtask

  // T1: refused posts while the completion queue is full
  task t1_refused_post_full_cq();
    int unsigned qp = 0;
    ina_rdma_pkg::ina_rdma_wr_t requests[$];
    int unsigned accepted;
    int unsigned seen_refused_state = 0;
    int unsigned seen_refused_full = 0;
    bit [31:0] state_ids[$];
    longint unsigned release_at;
    configure();
    setup(qp, 24'h100, 24'h0);
    for (int i = 0; i < 8; i++) begin
      requests.push_back(make_wr(qp, 0, 32'h100 + i, local_addr(qp) + 'h40 * i,
                                 peer_addr(qp) + 'h40 * i, 32, 0));
      env.wr.post(requests[i]);
    end
    for (int i = 0; i < 8; i++)
      expect_wr_packet(requests[i], qp, 24'h100 + i, 24'(i), 0, $sformatf("request %0d", i));

    // Sixteen refusals take every credit
    env.cqe.hold = 1;
    fill_completion_queue(16, 32'h200);
    accepted = env.wr.accepted.size();
    env.wr.post(make_wr(qp, 0, 32'h109, local_addr(qp), peer_addr(qp), 32, 0));
    env.wr.post(make_wr(RESET_QP, 0, 32'h210, local_addr(qp), peer_addr(qp), 32, 0));
    env.cycles(300);
    ina_rdma_report::check(env.wr.accepted.size() == accepted, $sformatf(
                           "%0d posts taken with no completion credit",
                           env.wr.accepted.size() - accepted));
    release_at = rdma_cycle;
    env.cqe.hold = 0;
    env.wait_posts(2000, "posts after the release_at");
    foreach (env.wr.accepted[i])
      if (i >= accepted)
        ina_rdma_report::check(env.wr.accepted[i].cycle > release_at, "post taken after the release_at");

    // Every refusal once; the order between them is free
    for (int i = 0; i < 18; i++) begin
      ina_rdma_peer_cqe seen;
      env.next_cqe(ACK_LIMIT, seen, "refusal");
      if (seen == null) break;
      if (seen.status == STATUS_REFUSED_FULL && seen.qp == qp && seen.wr_id == 32'h109)
        seen_refused_full++;
      else if (seen.status == STATUS_REFUSED_STATE && seen.qp == RESET_QP) begin
        seen_refused_state++;
        state_ids.push_back(seen.wr_id);
      end else ina_rdma_report::fail($sformatf("unexpected %s", seen.describe()));
    end
    state_ids.sort();
    ina_rdma_report::check(seen_refused_full == 1 && seen_refused_state == 17, $sformatf(
                           "%0d full and %0d state refusals, expected 1 and 17",
                           seen_refused_full, seen_refused_state));
    foreach (state_ids[i])
      ina_rdma_report::check(state_ids[i] == 32'h200 + i, $sformatf(
                             "refusal %0d has wr_id %h", i, state_ids[i]));

    peer.send_ack(ina_rdma_peer::ack(SYNDROME_ACK, qp, 24'h108, 24'h7));
    for (int i = 0; i < 8; i++)
      env.expect_send_cqe(qp, STATUS_OK, 32'h100 + i, ACK_LIMIT, $sformatf("request %0d", i));
    env.expect_no_cqe(QUIET, "after every completion");
  endtask

  // T2: the receiver's completion output is held, so its ACKs are held ACKs
  task t2_held_ack_receiver();
    int unsigned qp = 1;
    bit [63:0] base = region_base(qp);
    ina_rdma_peer_ack ack;
    longint unsigned start;
    int unsigned received = 0;
    configure();
    setup(qp, 24'h0, 24'd500);
    env.cqe.hold = 1;
    fill_completion_queue(16, 32'h300);
    env.snapshot_counters();

    for (int i = 0; i < 8; i++) begin
      send_placed(ina_rdma_peer::only(qp, 24'd500 + i, 24'(i), base + 'h100 * i, 32, 1, 32'h500 + i),
                  $sformatf("PSN %0d", 500 + i));
      expect_ack(qp, SYNDROME_HELD, 24'd500, MSN_NONE, (64'h1 << i) - 1, $sformatf(
                 "held ACK after PSN %0d", 500 + i));
    end
    send_answered(ina_rdma_peer::only(qp, 24'd500, 24'h0, base, 32, 1, 32'h500), "resend of PSN 500");
    expect_ack(qp, SYNDROME_HELD, 24'd500, MSN_NONE, 64'h7F, "held ACK after the resend");
    env.expect_counter_changes('{CNT_PLACED, CNT_ACK_SENT, CNT_DROP_DUPLICATE}, '{8, 9, 1},
                               "held counters");

    // Release: the refusals, and eight receive completions in MSN order
    env.cqe.hold = 0;
    for (int i = 0; i < 24; i++) begin
      ina_rdma_peer_cqe seen;
      env.next_cqe(ACK_LIMIT, seen, "after the release_at");
      if (seen == null) break;
      if (seen.kind) begin
        ina_rdma_report::check(seen.qp == qp && seen.status == STATUS_OK &&
                                   seen.msn == 24'(received) && seen.immediate == 32'h500 +
                                   received && seen.length == 32, $sformatf(
                               "receive completion %0d: %s", received, seen.describe()));
        received++;
      end else begin
        ina_rdma_report::check(seen.status == STATUS_REFUSED_STATE, $sformatf(
                               "unexpected %s", seen.describe()));
      end
    end

    // ACKs move on until the cumulative PSN passes all eight
    start = rdma_cycle;
    do begin
      peer.next_ack(ACK_LIMIT, ack, "ACK after the release_at");
      if (ack == null) break;
      ina_rdma_report::check(ack.dest_qpn == QPN_BASE + qp && ack.cum_psn >= 24'd500 &&
                                 ack.cum_psn <= 24'd508 && ack.syndrome <= SYNDROME_HELD,
                             $sformatf("ACK after the release_at: %s", ack.describe()));
    end while (ack.cum_psn != 24'd508 && rdma_cycle - start < 4000);
    if (ack != null)
      ina_rdma_report::check(ack.syndrome == SYNDROME_ACK && ack.msn == 24'd7 && ack.sack == 0,
                             $sformatf("last ACK after the release_at: %s", ack.describe()));
  endtask

  // T2: held ACKs keep the sender from retransmitting or giving up
  task t2_held_ack_sender();
    int unsigned qp = 2;
    int unsigned timeout = 8;
    ina_rdma_pkg::ina_rdma_wr_t wr;
    longint unsigned answered;
    configure();
    setup(qp, 24'h2000, 24'h0, 3, timeout, 1);
    env.snapshot_counters();
    wr = make_wr(qp, 1, 32'h2222, local_addr(qp), peer_addr(qp), 2048, 32'h22);
    env.wr.post(wr);
    expect_wr_packets(wr, qp, 24'h2000, 24'h0, "two packets");

    // A held ACK every 80 cycles, below the 112 cycles of seven ticks
    for (int i = 0; i < 16; i++) begin
      peer.send_ack(ina_rdma_peer::ack(SYNDROME_HELD, qp, 24'h2000, MSN_NONE, 64'h1));
      answered = rdma_cycle;
      if (i != 15) env.cycles(80);
    end
    peer.expect_quiet(0, "no retransmission under held ACKs");
    env.expect_no_cqe(0, "no completion under held ACKs");

    // Held ACKs only in answer to probes: each expiry probes snd_una, well
    // past the retry limit of 1
    for (int round = 0; round < 4; round++) begin
      expect_wr_packet(wr, qp, 24'h2000, 24'h0, 0, $sformatf("probe %0d", round));
      ina_rdma_report::check(peer.tx.frames[peer.tx_taken-1].first_cycle() - answered >=
                                 (timeout - 1) * TICK, $sformatf(
                             "probe %0d only %0d cycles after the held ACK", round,
                             peer.tx.frames[peer.tx_taken-1].first_cycle() - answered));
      peer.send_ack(ina_rdma_peer::ack(SYNDROME_HELD, qp, 24'h2000, MSN_NONE, 64'h1));
      answered = rdma_cycle;
    end
    peer.send_ack(ina_rdma_peer::ack(SYNDROME_ACK, qp, 24'h2002, 24'h0));
    env.expect_send_cqe(qp, STATUS_OK, 32'h2222, ACK_LIMIT, "after the held ACKs");
    peer.expect_quiet(QUIET, "nothing after the ACK");
    env.expect_counter_changes('{CNT_DATA_SENT, CNT_RETRANSMIT, CNT_TIMEOUT}, '{6, 4, 4},
                               "held ACK counters");
  endtask

  // T3: no read of a request's memory after its completion, and a late read
  // that fails is dropped without failing the QP
  task t3_late_read_after_ack();
    int unsigned qp = 3;
    int unsigned filler = 4;
    ina_rdma_pkg::ina_rdma_wr_t first;
    ina_rdma_pkg::ina_rdma_wr_t fill;
    ina_rdma_pkg::ina_rdma_wr_t second;
    ina_rdma_frame frames[$];
    ina_rdma_peer_cqe seen;
    longint unsigned sack_cycle;
    int unsigned reads_seen;
    int late_read;
    bit [63:0] low;
    configure();
    setup(qp, 24'd40, 24'h0);
    setup(filler, 24'h4000, 24'h0, 6);
    env.snapshot_counters();

    // PSNs 40 to 44 leave, then the transmit buffer fills behind a stalled port
    first = make_wr(qp, 0, 32'h31, local_addr(qp), peer_addr(qp), 5120, 0);
    env.wr.post(first);
    expect_wr_packets(first, qp, 24'd40, 24'h0, "PSNs 40 to 44");
    env.tx.ready.random_ready(0);
    fill = make_wr(filler, 0, 32'h41, local_addr(filler), peer_addr(filler), 24576, 0);
    env.wr.post(fill);
    do begin
      reads_seen = env.mem.reads.size();
      env.cycles(200);
    end while (env.mem.reads.size() != reads_seen);
    env.mem.add_error(local_addr(qp), local_addr(qp) + 1024, 1'b0);

    // 41 to 44 SACKed marks 40 lost, then the ACK acknowledges it
    sack_cycle = rdma_cycle;
    peer.send_ack(ina_rdma_peer::ack(SYNDROME_ACK, qp, 24'd40, MSN_NONE, 64'hF));
    env.cycles(100);
    peer.send_ack(ina_rdma_peer::ack(SYNDROME_ACK, qp, 24'd45, 24'h0));
    env.expect_send_cqe(qp, STATUS_OK, 32'h31, ACK_LIMIT, "request of PSN 40");
    foreach (env.mem.reads[i])
      if (env.mem.reads[i].address_cycle > sack_cycle && env.mem.reads[i].addr >= local_addr(qp)
          && env.mem.reads[i].addr < local_addr(qp) + 5120)
        ina_rdma_report::fail($sformatf("read of %h with the transmit buffer full",
                                        env.mem.reads[i].addr));

    // The filler drains, and nothing of QP 3 leaves
    env.tx.ready.always_ready();
    collect(24, 4000, frames);
    foreach (frames[i]) begin
      ina_rdma_peer_data header = new();
      header.from_beat(frames[i].beats[0]);
      ina_rdma_report::check(!ina_rdma_peer::is_ack(frames[i]) && header.dest_qpn == QPN_BASE + filler,
                             $sformatf("unexpected packet after the ACK: %s", header.describe()));
    end
    ina_rdma_report::check(frames.size() == 24, $sformatf("%0d filler packets, expected 24",
                                                          frames.size()));
    peer.send_ack(ina_rdma_peer::ack(SYNDROME_ACK, filler, 24'h4018, 24'h0));
    env.expect_send_cqe(filler, STATUS_OK, 32'h41, ACK_LIMIT, "filler request");
    env.mem.clear_errors();

    // Second round: the retransmission read is slow and fails after the ACK
    second = make_wr(qp, 0, 32'h32, local_addr(qp) + 'h2000, peer_addr(qp) + 'h2000, 5120, 0);
    env.wr.post(second);
    expect_wr_packets(second, qp, 24'd45, 24'h1, "PSNs 45 to 49");
    env.mem.read_latency = 300;
    low = local_addr(qp) + 'h2000;
    env.mem.add_error(low, low + 1024, 1'b0);
    reads_seen = env.mem.reads.size();
    peer.send_ack(ina_rdma_peer::ack(SYNDROME_ACK, qp, 24'd45, 24'h0, 64'hF));
    late_read = -1;
    for (int wait_cycles = 0; wait_cycles < 200 && late_read < 0; wait_cycles++) begin
      env.cycles(1);
      for (int i = reads_seen; i < env.mem.reads.size(); i++)
        if (env.mem.reads[i].addr == low) late_read = i;
    end
    if (late_read < 0) begin
      ina_rdma_report::fail("PSN 45 marked lost but never read again");
      return;
    end
    peer.send_ack(ina_rdma_peer::ack(SYNDROME_ACK, qp, 24'd50, 24'h1));
    env.next_cqe(1000, seen, "request of PSN 45");
    if (seen != null) begin
      ina_rdma_report::check(seen.status == STATUS_OK && seen.wr_id == 32'h32, $sformatf(
                             "request of PSN 45: %s", seen.describe()));
      ina_rdma_report::check(env.mem.reads[late_read].response_cycle != 0 &&
                                 seen.cycle > env.mem.reads[late_read].response_cycle, $sformatf(
                             "completion at %0d ahead of its late read's return at %0d",
                             seen.cycle, env.mem.reads[late_read].response_cycle));
    end
    peer.expect_quiet(QUIET, "failed late read sends nothing");
    env.mem.clear_errors();
    env.mem.read_latency = 4;
    // The re-send is counted when it is chosen, although its read fails
    env.expect_counter_changes('{CNT_DATA_SENT, CNT_DROP_FETCH_LATE, CNT_RETRANSMIT},
                               '{5 + 24 + 5, 1, 1}, "late read counters");
  endtask

  // T4: a NAK completes the request that holds its PSN with the error
  task t4_nak_attribution();
    bit [3:0] syndromes[2] = '{SYNDROME_NAK_INVALID, SYNDROME_NAK_ACCESS};
    bit [3:0] statuses[2] = '{STATUS_REMOTE_INVALID, STATUS_REMOTE_ACCESS};
    configure();
    for (int round = 0; round < 2; round++) begin
      int unsigned qp = 5 + round;
      ina_rdma_pkg::ina_rdma_wr_t requests[$];
      env.snapshot_counters();
      setup(qp, 24'd20, 24'h0);
      for (int i = 0; i < 3; i++) begin
        requests.push_back(make_wr(qp, 0, 32'h40 + i, local_addr(qp) + 'h40 * i,
                                   peer_addr(qp) + 'h40 * i, 32, 0));
        env.wr.post(requests[i]);
      end
      for (int i = 0; i < 3; i++)
        expect_wr_packet(requests[i], qp, 24'd20 + i, 24'(i), 0, $sformatf("request %0d", i));

      // The first round acknowledges PSN 20 in the NAK, the second does not
      peer.send_ack(ina_rdma_peer::ack(syndromes[round], qp, round == 0 ? 24'd21 : 24'd20,
                             round == 0 ? 24'h0 : MSN_NONE, 0, 24'd21));
      env.expect_send_cqe(qp, round == 0 ? STATUS_OK : STATUS_FLUSHED, 32'h40, ACK_LIMIT,
                          "request of PSN 20");
      env.expect_send_cqe(qp, statuses[round], 32'h41, ACK_LIMIT, "request of PSN 21");
      env.expect_send_cqe(qp, STATUS_FLUSHED, 32'h42, ACK_LIMIT, "request of PSN 22");
      expect_bit(REG_SEND_ERROR_LO, qp, 1, "send error");
      peer.expect_quiet(QUIET, "nothing sent after the NAK");
      env.expect_counter_changes('{CNT_SEND_ERROR, CNT_DATA_SENT}, '{1, 3}, "NAK counters");
    end
  endtask

  // T5: a full ACK near the expiry; an expiry never acts on the new window
  task t5_ack_expiry_race();
    int unsigned qp = 7;
    int unsigned timeout = 8;
    int offsets[$] = '{-96, -80, -64, -24, -12, -8, -4, -2, -1, 0, 1, 2, 4, 8, 16};
    bit [23:0] psn = 24'h700;
    configure();
    setup(qp, psn, 24'h0, 3, timeout, 7);
    foreach (offsets[k]) begin
      ina_rdma_pkg::ina_rdma_wr_t requests[$];
      ina_rdma_frame frames[$];
      longint unsigned first_header;
      longint target;
      longint unsigned ack_cycle;
      bit [31:0] timeouts_after_ack;
      bit [31:0] timeouts_later;
      bit [31:0] timeouts_before;
      int unsigned resent = 0;
      string what = $sformatf("ACK at %0d cycles from the nominal expiry", offsets[k]);

      env.apb.read_counter(CNT_TIMEOUT, timeouts_before);
      for (int i = 0; i < 3; i++) begin
        requests.push_back(make_wr(qp, 0, 32'h7000 + 16 * k + i, local_addr(qp) + 'h40 * i,
                                   peer_addr(qp), 32, 0));
        env.wr.post(requests[i]);
      end
      for (int i = 0; i < 3; i++)
        expect_wr_packet(requests[i], qp, psn + i, 24'(3 * k + i), 0, what);
      first_header = peer.tx.frames[peer.tx_taken-3].first_cycle();
      target = longint'(first_header) + longint'(timeout * TICK) + longint'(offsets[k]);
      while (longint'(rdma_cycle) < target) env.cycles(1);
      peer.send_ack(ina_rdma_peer::ack(SYNDROME_ACK, qp, psn + 3, 24'(3 * k + 2)));
      ack_cycle = rdma_cycle;
      env.cycles(30);
      env.apb.read_counter(CNT_TIMEOUT, timeouts_after_ack);
      collect(100, 3 * timeout * TICK, frames);
      env.apb.read_counter(CNT_TIMEOUT, timeouts_later);

      // Retransmissions come only from an expiry taken before the ACK
      foreach (frames[i]) begin
        ina_rdma_peer_data header = new();
        header.from_beat(frames[i].beats[0]);
        resent++;
        ina_rdma_report::check(!ina_rdma_peer::is_ack(frames[i]) && header.dest_qpn == QPN_BASE + qp &&
                                   frames[i].first_cycle() <= ack_cycle + 48 + 4 + 8, $sformatf(
                               "%s: packet %0d cycles after the ACK: %s", what,
                               frames[i].first_cycle() - ack_cycle, header.describe()));
      end
      ina_rdma_report::check(timeouts_later == timeouts_after_ack, $sformatf(
                             "%s: an expiry took effect with an empty window", what));
      ina_rdma_report::check(timeouts_after_ack - timeouts_before <= 1 && resent <= 3 &&
                                 (resent == 0 || timeouts_after_ack != timeouts_before),
                             $sformatf("%s: %0d expiries and %0d packets sent again", what,
                                       timeouts_after_ack - timeouts_before, resent));
      if (offsets[k] <= -80)
        ina_rdma_report::check(resent == 0 && timeouts_after_ack == timeouts_before, $sformatf(
                               "%s: the ACK well ahead of the expiry did not cancel it", what));
      for (int i = 0; i < 3; i++)
        env.expect_send_cqe(qp, STATUS_OK, 32'h7000 + 16 * k + i, ACK_LIMIT, what);
      psn = psn + 3;
    end
  endtask

  // T6: 32-byte messages on 64 QPs, one packet every four cycles or better
  task t6_small_messages();
    int unsigned messages = 1024;
    int unsigned data_frames = 0;
    int unsigned completions = 0;
    int unsigned next_wr_id[64];
    int unsigned posted[64];
    int unsigned next_message = 0;
    bit [23:0] next_psn[64];
    longint unsigned headers[$];
    longint unsigned start;
    real cycles_per_packet;
    configure();
    for (int qp = 0; qp < 64; qp++) setup(qp, 24'h1000 * qp, 24'h0);
    env.mem.set_exact(200);
    peer.qpn_base = QPN_BASE;
    peer.auto_ack = 1;
    // Post in QP order while each QP holds fewer than eight, and count data
    // headers and completions as they come
    start = rdma_cycle;
    while ((data_frames < messages || completions < messages) && rdma_cycle - start < 40000) begin
      while (next_message < messages && env.wr.pending.size() < 4 &&
             posted[next_message%64] - next_wr_id[next_message%64] < 8) begin
        int unsigned qp = next_message % 64;
        env.wr.post(make_wr(qp, 0, 32'h6000_0000 + next_message,
                            local_addr(qp) + 64'(32 * (next_message / 64)), peer_addr(qp), 32, 0));
        posted[qp]++;
        next_message++;
      end
      while (peer.tx_waiting() != 0) begin
        ina_rdma_frame frame = peer.tx.frames[peer.tx_taken];
        peer.tx_taken++;
        if (!ina_rdma_peer::is_ack(frame)) begin
          ina_rdma_peer_data header = new();
          int unsigned qp;
          header.from_beat(frame.beats[0]);
          qp = header.dest_qpn - QPN_BASE;
          if (qp >= 64 || header.psn != 24'h1000 * qp + next_psn[qp] || header.pay_length != 32
              || header.opcode != PEER_ONLY)
            ina_rdma_report::fail($sformatf("unexpected %s", header.describe()));
          else next_psn[qp]++;
          headers.push_back(frame.first_cycle());
          data_frames++;
        end
      end
      while (env.cqe.records.size() > env.cqe_taken) begin
        ina_rdma_peer_cqe seen;
        env.next_cqe(0, seen, "small message");
        if (seen.status != STATUS_OK || seen.kind || seen.wr_id != 32'h6000_0000 + seen.qp + 64 *
            next_wr_id[seen.qp])
          ina_rdma_report::fail($sformatf("unexpected %s", seen.describe()));
        next_wr_id[seen.qp]++;
        completions++;
      end
      env.cycles(1);
    end
    peer.auto_ack = 0;
    ina_rdma_report::check(data_frames == messages && completions == messages, $sformatf(
                           "%0d packets and %0d completions, expected %0d", data_frames,
                           completions, messages));

    // Rate after the first round trip of host memory
    if (headers.size() > 128) begin
      cycles_per_packet = real'(headers[headers.size()-1] - headers[64]) /
          real'(headers.size() - 65);
      ina_rdma_report::note($sformatf("small messages: %0.2f cycles per packet",
                                      cycles_per_packet));
      ina_rdma_report::check(cycles_per_packet <= 4.0, $sformatf(
                             "small messages took %0.2f cycles per packet, target 4",
                             cycles_per_packet));
    end
    env.mem.read_latency = 4;
    env.mem.write_latency = 4;
  endtask

  // T7: a duplicate of a packet seen but not placed gets no ACK until the placement
  task t7_duplicate_unplaced();
    int unsigned qp = 8;
    bit [63:0] base = region_base(qp);
    int unsigned mark;
    configure();
    setup(qp, 24'h0, 24'h700);
    env.snapshot_counters();
    env.mem.write_latency = 500;
    mark = env.write_mark();
    peer.send_data(ina_rdma_peer::only(qp, 24'h700, 24'h0, base, 64));
    for (int i = 0; i < 3; i++) begin
      env.cycles(30);
      peer.send_data(ina_rdma_peer::only(qp, 24'h700, 24'h0, base, 64));
    end
    peer.expect_quiet(300, "duplicates of an unplaced packet");
    env.wait_placed(mark, base, 64, 2000);
    env.expect_placed(mark, base, 64, "placed once");
    expect_ack(qp, SYNDROME_ACK, 24'h701, 24'h0, 0, "ACK after the placement");
    peer.expect_quiet(QUIET, "one ACK only");
    env.mem.write_latency = 4;
    env.expect_counter_changes('{CNT_PLACED, CNT_ACK_SENT, CNT_DROP_DUPLICATE}, '{1, 1, 3},
                               "unplaced duplicate counters");
  endtask

  // T8: a lost packet in each of eight outstanding requests
  task t8_retransmit_each_wr();
    int unsigned qp = 9;
    ina_rdma_pkg::ina_rdma_wr_t requests[$];
    configure(1);
    setup(qp, 24'h900, 24'h0, 4);
    env.snapshot_counters();
    for (int i = 0; i < 8; i++) begin
      requests.push_back(make_wr(qp, i % 2, 32'h90 + i, local_addr(qp) + 'h800 * i,
                                 peer_addr(qp) + 'h800 * i, 1056, 32'h900 + i));
      env.wr.post(requests[i]);
    end
    for (int i = 0; i < 8; i++)
      expect_wr_packets(requests[i], qp, 24'h900 + 2 * i, 24'(i), $sformatf("request %0d", i));

    // Odd PSNs SACKed: with a threshold of one, every even PSN is lost
    peer.send_ack(ina_rdma_peer::ack(SYNDROME_ACK, qp, 24'h900, MSN_NONE, 64'h5555));
    for (int i = 0; i < 8; i++)
      expect_wr_packet(requests[i], qp, 24'h900 + 2 * i, 24'(i), 0, $sformatf(
                       "retransmission in request %0d", i));
    peer.expect_quiet(QUIET, "eight retransmissions only");
    peer.send_ack(ina_rdma_peer::ack(SYNDROME_ACK, qp, 24'h910, 24'h7));
    for (int i = 0; i < 8; i++)
      env.expect_send_cqe(qp, STATUS_OK, 32'h90 + i, ACK_LIMIT, $sformatf("request %0d", i));
    env.expect_counter_changes('{CNT_DATA_SENT, CNT_RETRANSMIT}, '{24, 8},
                               "retransmission counters");
  endtask

  // T9: setup issued around the cycle after a packet for the same QP
  task t9_setup_after_packet();
    int unsigned qp = 10;
    bit [63:0] base = region_base(qp);
    bit [23:0] recv_psn = 24'h900;
    int earliest = 1000;
    int latest = -1000;
    configure();
    for (int offset = 0; offset < 10; offset++) begin
      bit error;
      int unsigned status;
      bit [31:0] placed_before;
      bit [31:0] placed_after;
      bit [31:0] dropped_before;
      bit [31:0] dropped_after;
      bit early_placed;
      longint unsigned command_cycle;
      int distance;
      string what = $sformatf("setup %0d cycles after the packet was queued", offset);
      ina_rdma_pkg::ina_rdma_wr_t wr;

      env.apb.read_counter(CNT_PLACED, placed_before);
      env.apb.read_counter(CNT_DROP_QP_STATE, dropped_before);
      env.apb.stage_config(qp_config(qp, 24'h100, recv_psn, 3));
      peer.queue_data(ina_rdma_peer::only(qp, recv_psn + 1, 24'h1, base + 'h100, 32));
      peer.queue_ack(ina_rdma_peer::ack(SYNDROME_ACK, qp, 24'h100));
      env.cycles(offset);
      env.apb.issue_command(qp, 1'b0, error);
      command_cycle = env.apb.access_cycle;
      env.apb.wait_command(qp, 1'b0, status);
      ina_rdma_report::check(status == CMD_STATUS_OK, $sformatf("%s: setup status %0d", what,
                                                                status));
      env.wait_rx_idle(1000, what);
      distance = int'(command_cycle) - int'(env.rx.sent[env.rx.sent.size()-2].last_cycle());
      if (distance < earliest) earliest = distance;
      if (distance > latest) latest = distance;
      env.cycles(100);
      env.apb.read_counter(CNT_PLACED, placed_after);
      env.apb.read_counter(CNT_DROP_QP_STATE, dropped_after);
      early_placed = placed_after != placed_before;
      ina_rdma_report::check((placed_after - placed_before) + (dropped_after - dropped_before) ==
                                 1, $sformatf("%s: the early packet was neither placed nor dropped",
                                              what));
      expect_bit(REG_QP_READY_LO, qp, 1, what);
      if (early_placed) expect_ack(qp, SYNDROME_ACK, recv_psn, MSN_NONE, 1, what);
      else peer.expect_quiet(0, what);

      // The QP then works from the state that the setup gave it
      send_placed(ina_rdma_peer::only(qp, recv_psn, 24'h0, base, 32), what);
      expect_ack(qp, SYNDROME_ACK, recv_psn + (early_placed ? 2 : 1), early_placed ? 24'h1 : 24'h0,
                 0, what);
      wr = make_wr(qp, 0, 32'h9000 + offset, local_addr(qp), peer_addr(qp), 32, 0);
      env.wr.post(wr);
      expect_wr_packet(wr, qp, 24'h100, 24'h0, 0, what);
      peer.send_ack(ina_rdma_peer::ack(SYNDROME_ACK, qp, 24'h101, 24'h0));
      env.expect_send_cqe(qp, STATUS_OK, 32'h9000 + offset, ACK_LIMIT, what);
      env.apb.reset_ok(qp);
      recv_psn = recv_psn + 24'h10;
    end

    // The sweep must put the command on both sides of the packet's tlast
    ina_rdma_report::note($sformatf("setup command %0d to %0d cycles after the packet's tlast",
                                    earliest, latest));
    ina_rdma_report::check(earliest <= 0 && latest >= 2, $sformatf(
                           "sweep covered only %0d to %0d cycles around tlast", earliest, latest));
  endtask

  // T11: a burst of ACKs behind slow placements loses none
  task t11_ack_queue_full();
    int unsigned count = 32;
    int unsigned receiver = 0;
    ina_rdma_frame frames[$];
    bit seen[];
    longint unsigned first_response;
    configure();
    for (int qp = 0; qp < count; qp++) setup(qp, 24'h100 * qp, 24'hB00);
    for (int qp = 0; qp < count; qp++)
      env.wr.post(make_wr(qp, 0, 32'hB000 + qp, local_addr(qp), peer_addr(qp), 32, 0));
    collect(count, 4000, frames);
    ina_rdma_report::check(frames.size() == count, $sformatf("%0d packets, expected %0d",
                                                             frames.size(), count));

    // Four packets whose write responses come late, then every ACK back to back
    env.mem.write_latency = 800;
    for (int i = 0; i < 4; i++)
      peer.queue_data(ina_rdma_peer::only(receiver, 24'hB00 + i, 24'(i), region_base(receiver) + 'h400 * i,
                                1024));
    for (int qp = 0; qp < count; qp++) peer.queue_ack(ina_rdma_peer::ack(SYNDROME_ACK, qp, 24'h100 * qp + 1));
    seen = new[count];
    for (int i = 0; i < count; i++) begin
      ina_rdma_peer_cqe completion;
      env.next_cqe(2000, completion, "ACK burst");
      if (completion == null) break;
      if (completion.status != STATUS_OK || completion.kind || completion.qp >= count ||
          completion.wr_id != 32'hB000 + completion.qp || seen[completion.qp])
        ina_rdma_report::fail($sformatf("unexpected %s", completion.describe()));
      else seen[completion.qp] = 1;
      first_response = 0;
      foreach (env.mem.writes[w])
        if (env.mem.writes[w].response_cycle != 0 && first_response == 0)
          first_response = env.mem.writes[w].response_cycle;
      ina_rdma_report::check(first_response == 0 || completion.cycle < first_response,
                             "send completion waited for a placement");
    end
    ina_rdma_report::note($sformatf("receive port: tready low %0d cycles",
                                    env.rx.ready_low_cycles));
    env.wait_writes_done(4000, "late placements");
    env.mem.write_latency = 4;
  endtask

  // T13: a back-to-back burst of 32-byte retransmissions loses nothing
  task t13_small_retransmit_burst();
    int unsigned qp = 11;
    bit [63:0] base = region_base(qp);
    bit [23:0] first = 24'h1300;
    int unsigned mark;
    int unsigned frames_before;
    longint unsigned low_before;
    ina_rdma_peer_ack ack;
    longint unsigned start;
    configure();
    setup(qp, 24'h0, first, 6);
    env.mem.set_exact(200);
    env.snapshot_counters();
    mark = env.write_mark();
    frames_before = env.tx.frames.size();

    // Odd PSNs at one packet every four cycles, then the even ones back to back
    env.rx.frame_gap = 2;
    low_before = env.rx.ready_low_cycles;
    for (int i = 1; i < 64; i += 2)
      peer.queue_data(ina_rdma_peer::only(qp, first + i, 24'(i), base + 'h20 * i, 32));
    env.wait_rx_idle(2000, "odd PSNs");
    ina_rdma_report::check(env.rx.ready_low_cycles == low_before, $sformatf(
                           "tready low %0d cycles at one packet every four cycles",
                           env.rx.ready_low_cycles - low_before));
    env.rx.frame_gap = 0;
    for (int i = 0; i < 64; i += 2)
      peer.queue_data(ina_rdma_peer::only(qp, first + i, 24'(i), base + 'h20 * i, 32));
    env.wait_rx_idle(4000, "even PSNs");
    ina_rdma_report::note($sformatf("burst: tready low %0d cycles",
                                    env.rx.ready_low_cycles - low_before));
    env.wait_placed(mark, base, 64 * 32, 4000);
    for (int i = 0; i < 64; i++)
      env.expect_placed(mark, base + 'h20 * i, 32, $sformatf("PSN %0h", first + i));

    start = rdma_cycle;
    do begin
      peer.next_ack(ACK_LIMIT, ack, "ACKs of the burst");
      if (ack == null) break;
    end while (ack.cum_psn != first + 64 && rdma_cycle - start < 4000);
    if (ack != null)
      ina_rdma_report::check(ack.syndrome == SYNDROME_ACK && ack.sack == 0 && ack.msn == 24'd63,
                             $sformatf("last ACK of the burst: %s", ack.describe()));
    env.mem.read_latency = 4;
    env.mem.write_latency = 4;
    env.expect_counter_changes('{CNT_PLACED, CNT_ACK_SENT}, '{64, env.tx.frames.size() -
                                                               frames_before}, "burst counters");
  endtask
endclass

// Counterexamples of the protocol models

class ina_rdma_directed_models extends ina_rdma_directed_findings;
  function new(ina_rdma_peer_env env);
    super.new(env);
  endfunction

  virtual task run(string name);
    case (name)
      "rdma_model_1_hold_probe": model_hold_probe(0);
      "rdma_model_2_hold_after_sack": model_hold_probe(1);
      "rdma_model_3_credit_race": model_credit_race();
      "rdma_model_4_flush_waits_read": model_flush_waits_read();
      "rdma_model_5_back_to_back_sends": model_back_to_back_sends();
      "rdma_model_6_op_after_nak": model_op_after_nak();
      "rdma_model_7_owed_ack_race": model_owed_ack_race();
      "rdma_model_8_reset_held_completion": model_reset_held_completion();
      default: super.run(name);
    endcase
  endtask

  // Three messages across the wrap (PSNs FFFFFF and 0, then 1, then 2). The
  // peer holds on PSN 2, directly or after a SACK of it, and each expiry
  // must probe PSN 2 instead of failing the QP.
  task model_hold_probe(bit sack_first);
    int unsigned qp = sack_first ? 25 : 24;
    int unsigned timeout = 16;
    int unsigned rounds = 3;
    ina_rdma_pkg::ina_rdma_wr_t requests[3];
    longint unsigned answered;
    configure();
    setup(qp, 24'hFF_FFFF, 24'h0, 2, timeout, 1);
    env.snapshot_counters();
    requests[0] = make_wr(qp, 1, 32'h240, local_addr(qp), peer_addr(qp), 1056, 32'hAA);
    requests[1] = make_wr(qp, 0, 32'h241, local_addr(qp) + 'h1000, peer_addr(qp) + 'h1000, 32, 0);
    requests[2] = make_wr(qp, 1, 32'h242, local_addr(qp) + 'h2000, peer_addr(qp) + 'h2000, 32,
                          32'hCC);
    foreach (requests[i]) env.wr.post(requests[i]);
    expect_wr_packets(requests[0], qp, 24'hFF_FFFF, 24'h0, "message 0");
    expect_wr_packets(requests[1], qp, 24'h00_0001, 24'h1, "message 1");
    expect_wr_packets(requests[2], qp, 24'h00_0002, 24'h2, "message 2");

    if (sack_first) begin
      peer.send_ack(ina_rdma_peer::ack(SYNDROME_ACK, qp, 24'h1, 24'h0, 64'h1));
      env.expect_send_cqe(qp, STATUS_OK, 32'h240, ACK_LIMIT, "message 0");
    end
    peer.send_ack(ina_rdma_peer::ack(SYNDROME_HELD, qp, 24'h2, 24'h1));
    answered = rdma_cycle;
    if (!sack_first) env.expect_send_cqe(qp, STATUS_OK, 32'h240, ACK_LIMIT, "message 0");
    env.expect_send_cqe(qp, STATUS_OK, 32'h241, ACK_LIMIT, "message 1");

    // One probe of PSN 2 per expiry, each answered with a held ACK
    for (int round = 0; round < rounds; round++) begin
      expect_wr_packet(requests[2], qp, 24'h2, 24'h2, 0, $sformatf("probe %0d", round));
      ina_rdma_report::check(peer.tx.frames[peer.tx_taken-1].first_cycle() - answered >=
                                 (timeout - 1) * TICK, $sformatf(
                             "probe %0d only %0d cycles after the held ACK", round,
                             peer.tx.frames[peer.tx_taken-1].first_cycle() - answered));
      peer.send_ack(ina_rdma_peer::ack(SYNDROME_HELD, qp, 24'h2, 24'h1));
      answered = rdma_cycle;
    end
    peer.send_ack(ina_rdma_peer::ack(SYNDROME_ACK, qp, 24'h3, 24'h2));
    env.expect_send_cqe(qp, STATUS_OK, 32'h242, ACK_LIMIT, "message 2");
    peer.expect_quiet(QUIET, "nothing after the last ACK");
    env.expect_counter_changes('{CNT_DATA_SENT, CNT_RETRANSMIT, CNT_TIMEOUT}, '{4 + rounds,
                                                                              rounds, rounds},
                               "probe counters");
  endtask

  // One credit comes free while a refused post and a held receive completion
  // both wait for it: each completion leaves once
  task model_credit_race();
    int unsigned qp = 26;
    bit [63:0] base = region_base(qp);
    configure();
    setup(qp, 24'h0, 24'h100);
    for (int round = 0; round < 4; round++) begin
      bit [23:0] psn = 24'h100 + round;
      int unsigned accepted;
      int unsigned refusals = 0;
      int unsigned received = 0;
      longint unsigned pulse;
      ina_rdma_peer_ack ack;
      string what = $sformatf("round %0d", round);

      env.cqe.hold = 1;
      fill_completion_queue(16, 32'h3000 + 32 * round);
      send_placed(ina_rdma_peer::only(qp, psn, 24'(round), base + 'h100 * round, 32, 1,
                                      32'h7700 + round), what);
      expect_ack(qp, SYNDROME_HELD, psn, round == 0 ? MSN_NONE : 24'(round - 1), 0, what);
      accepted = env.wr.accepted.size();
      env.wr.post(make_wr(RESET_QP, 0, 32'h3000 + 32 * round + 16, local_addr(0), peer_addr(0),
                          32, 0));
      env.cycles(round);

      // A single cycle of ready frees one credit
      env.cqe.ready.random_ready(0);
      env.cqe.ready.scripted('{1'b1}, 0);
      env.cqe.hold = 0;
      pulse = rdma_cycle;
      env.cycles(60);
      env.cqe.ready.always_ready();
      env.wait_posts(ACK_LIMIT, what);
      if (env.wr.accepted.size() > accepted)
        ina_rdma_report::check(env.wr.accepted[accepted].cycle > pulse, $sformatf(
                               "%s: post taken before a credit was free", what));

      for (int i = 0; i < 18; i++) begin
        ina_rdma_peer_cqe seen;
        env.next_cqe(ACK_LIMIT, seen, what);
        if (seen == null) break;
        if (seen.kind && seen.qp == qp && seen.msn == 24'(round) &&
            seen.immediate == 32'h7700 + round && seen.status == STATUS_OK)
          received++;
        else if (!seen.kind && seen.qp == RESET_QP && seen.status == STATUS_REFUSED_STATE &&
                 seen.wr_id >= 32'h3000 + 32 * round && seen.wr_id <= 32'h3000 + 32 * round + 16)
          refusals++;
        else ina_rdma_report::fail($sformatf("%s: unexpected %s", what, seen.describe()));
      end
      ina_rdma_report::check(refusals == 17 && received == 1, $sformatf(
                             "%s: %0d refusals and %0d receive completions, expected 17 and 1",
                             what, refusals, received));
      env.expect_no_cqe(QUIET, what);

      // The held rcv_nxt moves on
      peer.next_ack(ACK_LIMIT, ack, what);
      if (ack != null) begin
        ina_rdma_peer_ack expected = ina_rdma_peer::ack(SYNDROME_ACK, QPN_BASE + qp, psn + 1,
                                                        24'(round));
        ina_rdma_report::check(ack.to_beat() == expected.to_beat(), $sformatf(
                               "%s: ACK after the release %s", what, ack.describe()));
      end
    end
  endtask

  // A flush waits for the payload reads of the requests that it completes
  task model_flush_waits_read();
    int unsigned qp = 27;
    ina_rdma_pkg::ina_rdma_wr_t wr;
    ina_rdma_peer_cqe seen;
    longint unsigned last_return = 0;
    configure();
    setup(qp, 24'h400, 24'h0, 3, 4, 1);
    env.snapshot_counters();
    env.mem.read_latency = 1500;
    wr = make_wr(qp, 0, 32'h270, local_addr(qp), peer_addr(qp), 32, 0);
    env.wr.post(wr);
    env.next_cqe(6000, seen, "request with a slow read");
    if (seen != null)
      ina_rdma_report::check(seen.status == STATUS_RETRY_EXCEEDED && seen.wr_id == 32'h270,
                             $sformatf("request with a slow read: %s", seen.describe()));
    foreach (env.mem.reads[i]) begin
      if (env.mem.reads[i].addr == local_addr(qp)) begin
        ina_rdma_report::check(env.mem.reads[i].response_cycle != 0 && seen != null &&
                                   env.mem.reads[i].response_cycle < seen.cycle, $sformatf(
                               "read issued at %0d returned at %0d, completion at %0d",
                               env.mem.reads[i].address_cycle, env.mem.reads[i].response_cycle,
                               seen != null ? seen.cycle : 0));
        last_return = env.mem.reads[i].response_cycle;
      end
    end
    ina_rdma_report::check(last_return != 0, "no read of the request's payload");

    // Packets whose read was issued may still leave, identical to the first
    env.mem.read_latency = 4;
    env.cycles(QUIET);
    while (peer.tx_waiting() != 0) expect_wr_packet(wr, qp, 24'h400, 24'h0, 0, "late packet");
    expect_bit(REG_SEND_ERROR_LO, qp, 1, "send error");
  endtask

  // Sends on one QP in consecutive cycles keep their PSNs apart
  task model_back_to_back_sends();
    int unsigned qp = 28;
    ina_rdma_pkg::ina_rdma_wr_t requests[$];
    configure();
    setup(qp, 24'h500, 24'h0);
    env.snapshot_counters();
    for (int i = 0; i < 8; i++) begin
      requests.push_back(make_wr(qp, i % 2, 32'h280 + i, local_addr(qp) + 'h20 * i,
                                 peer_addr(qp) + 'h20 * i, 32, 32'h2800 + i));
      env.wr.post(requests[i]);
    end
    for (int i = 0; i < 8; i++)
      expect_wr_packet(requests[i], qp, 24'h500 + i, 24'(i), 0, $sformatf("request %0d", i));
    peer.send_ack(ina_rdma_peer::ack(SYNDROME_ACK, qp, 24'h508, 24'h7));
    for (int i = 0; i < 8; i++)
      env.expect_send_cqe(qp, STATUS_OK, 32'h280 + i, ACK_LIMIT, $sformatf("request %0d", i));
    requests[0] = make_wr(qp, 0, 32'h288, local_addr(qp) + 'h1000, peer_addr(qp) + 'h1000, 4096,
                          0);
    env.wr.post(requests[0]);
    expect_wr_packets(requests[0], qp, 24'h508, 24'h8, "four packets");
    peer.send_ack(ina_rdma_peer::ack(SYNDROME_ACK, qp, 24'h50C, 24'h8));
    env.expect_send_cqe(qp, STATUS_OK, 32'h288, ACK_LIMIT, "four packets");
    env.expect_counter_changes('{CNT_DATA_SENT}, '{12}, "back-to-back counters");
  endtask

  // A post and a setup for a QP in the cycles after a NAK for it
  task model_op_after_nak();
    int unsigned qp = 29;
    configure();
    for (int offset = 0; offset < 8; offset++) begin
      bit [23:0] psn = 24'h600 + 24'(16 * offset);
      ina_rdma_pkg::ina_rdma_wr_t first;
      ina_rdma_pkg::ina_rdma_wr_t second;
      int unsigned status;
      bit error;
      bit first_seen;
      bit second_seen;
      string what = $sformatf("post %0d cycles after the NAK was queued", offset);

      setup(qp, psn, 24'h0);
      first = make_wr(qp, 0, 32'h2900 + 2 * offset, local_addr(qp), peer_addr(qp), 32, 0);
      second = make_wr(qp, 0, 32'h2901 + 2 * offset, local_addr(qp) + 'h100,
                       peer_addr(qp) + 'h100, 32, 0);
      env.wr.post(first);
      expect_wr_packet(first, qp, psn, 24'h0, 0, what);
      env.apb.stage_config(qp_config(qp, 24'h0, 24'h0, 3));
      peer.queue_ack(ina_rdma_peer::ack(SYNDROME_NAK_INVALID, qp, psn, MSN_NONE, 0, psn));
      env.cycles(offset);
      env.wr.post(second);
      env.apb.issue_command(qp, 1'b0, error);
      env.apb.wait_command(qp, 1'b0, status);
      ina_rdma_report::check(status == CMD_STATUS_ERR_STATE, $sformatf(
                             "%s: setup of a QP not in reset ended with status %0d", what, status
                             ));

      // The NAKed request fails; the second is refused, or flushed behind it
      for (int i = 0; i < 2; i++) begin
        ina_rdma_peer_cqe seen;
        env.next_cqe(ACK_LIMIT, seen, what);
        if (seen == null) break;
        if (seen.wr_id == first.wr_id && seen.status == STATUS_REMOTE_INVALID && !first_seen)
          first_seen = 1;
        else if (seen.wr_id == second.wr_id && !second_seen &&
                 (seen.status == STATUS_REFUSED_STATE ||
                  (seen.status == STATUS_FLUSHED && first_seen)))
          second_seen = 1;
        else ina_rdma_report::fail($sformatf("%s: unexpected %s", what, seen.describe()));
      end
      ina_rdma_report::check(first_seen && second_seen, $sformatf(
                             "%s: completions missing", what));
      env.cycles(QUIET);
      while (peer.tx_waiting() != 0)
        expect_wr_packet(second, qp, psn + 1, 24'h1, 0, {what, ", packet chosen before the NAK"});
      expect_bit(REG_SEND_ERROR_LO, qp, 1, what);
      env.apb.reset_ok(qp);
    end
  endtask

  // The last ACK after a run of out-of-order placements carries every SACK bit
  task model_owed_ack_race();
    int unsigned qp = 30;
    bit [63:0] base = region_base(qp);
    bit [23:0] first = 24'h700;
    configure();
    setup(qp, 24'h0, first, 6);
    env.tx.ready.random_ready(50);
    for (int round = 0; round < 10; round++) begin
      bit [23:0] low = first + 24'(8 * round);
      ina_rdma_peer_ack last;
      string what = $sformatf("round %0d", round);
      env.mem.write_latency = 1 + round % 5;
      for (int i = 1; i < 7; i++)
        peer.queue_data(ina_rdma_peer::only(qp, low + i, 24'(8 * round + i),
                                            base + 'h20 * (8 * round + i), 32));
      last_ack_after_quiet(last, what);
      if (last != null)
        ina_rdma_report::check(last.cum_psn == low && last.sack == 64'h3F && last.msn ==
                                   (round == 0 ? MSN_NONE : 24'(8 * round - 1)), $sformatf(
                               "%s: last ACK before the gap fills: %s", what, last.describe()));
      peer.queue_data(ina_rdma_peer::only(qp, low, 24'(8 * round), base + 'h20 * (8 * round),
                                          32));
      peer.queue_data(ina_rdma_peer::only(qp, low + 7, 24'(8 * round + 7),
                                          base + 'h20 * (8 * round + 7), 32));
      last_ack_after_quiet(last, what);
      if (last != null)
        ina_rdma_report::check(last.cum_psn == low + 8 && last.sack == 0 && last.msn ==
                                   24'(8 * round + 7), $sformatf(
                               "%s: last ACK after the gap fills: %s", what, last.describe()));
    end
    env.tx.ready.always_ready();
    env.mem.write_latency = 4;
  endtask

  // ACKs until none comes for 200 cycles, keeping the last
  task last_ack_after_quiet(output ina_rdma_peer_ack last, input string what);
    longint unsigned start = rdma_cycle;
    longint unsigned quiet_from = rdma_cycle;
    last = null;
    while (rdma_cycle - quiet_from < 200 && rdma_cycle - start < 5000) begin
      if (peer.tx_waiting() != 0) begin
        ina_rdma_peer_ack ack;
        peer.next_ack(0, ack, what);
        if (ack != null) last = ack;
        quiet_from = rdma_cycle;
      end else env.cycles(1);
    end
    if (last == null) ina_rdma_report::fail($sformatf("%s: no ACK", what));
  endtask

  // A QP reset while its receive completion waits for credit drops that completion
  task model_reset_held_completion();
    int unsigned qp = 31;
    bit [63:0] base = region_base(qp);
    int unsigned refusals = 0;
    configure();
    setup(qp, 24'h0, 24'h800);
    env.cqe.hold = 1;
    fill_completion_queue(16, 32'h3100);
    send_placed(ina_rdma_peer::only(qp, 24'h800, 24'h0, base, 32, 1, 32'h3131), "held message");
    expect_ack(qp, SYNDROME_HELD, 24'h800, MSN_NONE, 0, "held message");

    // Done with the completion output still held
    env.apb.reset_ok(qp);
    ina_rdma_report::check(env.cqe.records.size() == env.cqe_taken,
                           "completion left while the output was held");
    env.cqe.hold = 0;
    for (int i = 0; i < 16; i++) begin
      ina_rdma_peer_cqe seen;
      env.next_cqe(ACK_LIMIT, seen, "after the release");
      if (seen == null) break;
      if (!seen.kind && seen.status == STATUS_REFUSED_STATE && seen.qp == RESET_QP) refusals++;
      else ina_rdma_report::fail($sformatf("unexpected %s", seen.describe()));
    end
    ina_rdma_report::check(refusals == 16, $sformatf("%0d refusals, expected 16", refusals));
    env.expect_no_cqe(QUIET, "completion of the reset QP");
    peer.expect_quiet(0, "no ACK of the reset QP");

    setup(qp, 24'h0, 24'h900);
    send_placed(ina_rdma_peer::only(qp, 24'h900, 24'h0, base + 'h100, 32, 1, 32'h3232),
                "after the new setup");
    expect_ack(qp, SYNDROME_ACK, 24'h901, 24'h0, 0, "after the new setup");
    env.expect_cqe(1'b1, qp, STATUS_OK, 0, ACK_LIMIT, "after the new setup", 24'h0, 32'h3232, 32);
  endtask
endclass
