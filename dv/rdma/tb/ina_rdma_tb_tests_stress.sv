// Back-to-back tests that push the block's internal queues past their depth

class ina_rdma_stress_tests extends ina_rdma_tests;
  function new(ina_rdma_env env);
    super.new(env);
  endfunction

  task run(string name);
    case (name)
      "small_messages_slow": begin
        env.apply_settings();
        small_messages_slow();
      end
      "place_slow_writes": begin
        env.apply_settings();
        place_slow_writes();
      end
      default: super.run(name);
    endcase
  endtask

  // 32-byte messages on 64 QPs with host reads answered after 1,200 cycles,
  // so that far more packets wait for their payload than the transmit path
  // has descriptors. Every packet must still leave intact.
  task small_messages_slow();
    memory_timing(1200, 20, 100);
    env.traffic.fixed_bytes = BEAT_BYTES;
    env.add_pairs(64, 0, 64, 6);
    env.run_traffic(40, 2000000, 1'b0);
    ina_rdma_report::note(
        $sformatf(
        "end 0 held up to %0d payload reads outstanding", env.ends[0].memory.max_outstanding_reads
        ));
    env.check_end();
  endtask

  // 32-byte messages from a packet generator into end 1's receive port, sent
  // as a peer with eight messages outstanding per QP would send them. Every
  // 300th write burst is answered after 3,000 cycles, so responses return in
  // runs of up to 64, and setups and resets of a spare QP take responder
  // cycles from the placed reports. More packets then wait for their reports
  // than placement has records. Every message must be placed once and acknowledged.
  task place_slow_writes();
    int unsigned packets = 6000;
    int unsigned qps = 60;
    int unsigned sent = 0;
    int unsigned commands = 0;
    int spare = -1;
    int spare_peer = -1;
    bit done = 1'b0;
    bit stopped = 1'b0;
    ina_rdma_axis_source source = env.ends[1].rx;
    ina_rdma_axi_mem memory = env.ends[1].memory;
    bit [PSN_W-1:0] next_psn[NUM_QPS];
    bit [PSN_W-1:0] acked_psn[NUM_QPS];
    int unsigned frames_read = 0;
    bit used[NUM_QPS];
    int local_of[int];
    void'($value$plusargs("packets=%d", packets));
    memory_timing(20, 100, 100);
    memory.slow_every = 300;
    memory.slow_write_latency = 3000;
    env.link_on[0] = 1'b0;
    env.link_on[1] = 1'b0;
    env.model.scripted[0] = 1'b1;
    env.traffic.fixed_bytes = BEAT_BYTES;
    env.traffic.immediate_percent = 50;
    env.add_pairs(qps, 0, 64, 6);
    foreach (env.pairs[i]) begin
      int qp = env.pairs[i].qp[1];
      used[qp] = 1'b1;
      next_psn[qp] = env.pairs[i].qp_config[1].recv_psn;
      acked_psn[qp] = next_psn[qp];
      local_of[env.pairs[i].qp[0]] = qp;
    end
    foreach (used[qp]) if (!used[qp] && spare < 0) spare = qp;
    for (int qp = 0; qp < int'(NUM_QPS) && spare_peer < 0; qp++)
      if (!local_of.exists(qp)) spare_peer = qp;

    // Setups and resets of a spare QP at end 1, as fast as the control port
    // takes them, from one staged configuration
    fork
      begin
        ina_rdma_pair_config spare_pair = new(spare_peer, spare, 6, 0, 0, 64, 7);
        env.ends[1].apb.stage_config(spare_pair.qp_config[1]);
        while (!done) begin
          int unsigned status;
          bit error;
          env.model.setup_qp(1, spare, spare_peer, spare_pair.qp_config[1], rdma_cycle);
          env.ends[1].apb.issue_command(spare, 1'b0, error);
          env.ends[1].apb.wait_command(spare, 1'b0, status);
          ina_rdma_report::check(
              !error && status == CMD_STATUS_OK, $sformatf(
              "setup of spare QP %0d: pslverr %0d status %0d", spare, error, status));
          env.model.reset_qp(1, spare);
          env.ends[1].apb.reset_ok(spare);
          env.model.reset_done(1, spare);
          commands += 2;
        end
        stopped = 1'b1;
      end
    join_none

    // One packet per message, round robin over the QPs that have room
    while (sent < packets) begin
      bit progress = 1'b0;
      for (int i = 0; i < int'(qps) && sent < packets; i++) begin
        ina_rdma_pair_config pair = env.pairs[i];
        int qp = pair.qp[1];
        ina_rdma_wr_t wr;
        ina_rdma_message m;
        ina_rdma_frame frame;
        ina_rdma_data_hdr_t h;
        frames_read = take_acks(1, frames_read, local_of, acked_psn);
        if (PSN_W'(next_psn[qp] - acked_psn[qp]) >= SQ_DEPTH) continue;
        wr = env.traffic.make(0, pair.qp[0], qp);
        m = env.model.post(0, wr, rdma_cycle);
        frame = new();
        h = m.header(0);
        frame.beats.push_back(BEAT_W'(h));
        frame.beats.push_back(m.source_beat(0));
        next_psn[qp] = h.psn + 1;
        while (source.pending.size() > 1) cycles(1);
        source.send(frame);
        sent++;
        progress = 1'b1;
      end
      if (!progress) cycles(1);
    end
    while (!source.idle()) cycles(1);
    while (!env.model.idle()) cycles(1);
    done = 1'b1;
    memory.slow_every = 0;
    wait (stopped);

    // The last ACK of every QP covers all of its packets
    env.settle(2000);
    check_final_acks(1, next_psn, qps);
    ina_rdma_report::note($sformatf(
                          "end 1 held up to %0d write bursts outstanding, %0d QP commands",
                          memory.max_outstanding_writes,
                          commands
                          ));
    env.check_end();
  endtask

  // Newest cum_psn by QP of the ACKs that end e has sent from frame first on,
  // with local_of giving the QP of each dest_qpn
  function int unsigned take_acks(int e, int unsigned first, ref int local_of[int],
                                  ref bit [PSN_W-1:0] acked_psn[NUM_QPS]);
    for (int i = first; i < env.ends[e].tx.frames.size(); i++) begin
      ina_rdma_frame frame = env.ends[e].tx.frames[i];
      ina_rdma_ack_hdr_t a = ina_rdma_ack_hdr_t'(frame.beats[0]);
      int qp;
      if (frame.beats[0][3:0] != OP_ACK || !local_of.exists(int'(a.dest_qpn))) continue;
      qp = local_of[int'(a.dest_qpn)];
      if (psn_distance(acked_psn[qp], a.cum_psn) > 0) acked_psn[qp] = a.cum_psn;
    end
    return env.ends[e].tx.frames.size();
  endfunction

  // The last ACK that end e sent for each QP of the pair list covers every
  // PSN up to next_psn
  function void check_final_acks(int e, bit [PSN_W-1:0] next_psn[NUM_QPS], int unsigned qps);
    bit [PSN_W-1:0] last_cum[NUM_QPS];
    bit seen[NUM_QPS];
    int local_of[int];
    for (int i = 0; i < int'(qps); i++) local_of[env.pairs[i].qp[1-e]] = env.pairs[i].qp[e];
    foreach (env.ends[e].tx.frames[i]) begin
      ina_rdma_frame frame = env.ends[e].tx.frames[i];
      ina_rdma_ack_hdr_t a = ina_rdma_ack_hdr_t'(frame.beats[0]);
      if (frame.beats[0][3:0] != OP_ACK || !local_of.exists(int'(a.dest_qpn))) continue;
      last_cum[local_of[int'(a.dest_qpn)]] = a.cum_psn;
      seen[local_of[int'(a.dest_qpn)]] = 1'b1;
    end
    for (int i = 0; i < int'(qps); i++) begin
      int qp = env.pairs[i].qp[e];
      ina_rdma_report::check(seen[qp] && last_cum[qp] == next_psn[qp], $sformatf(
                             "end %0d QP %0d: last ACK has cum_psn %06h, expected %06h",
                             e,
                             qp,
                             last_cum[qp],
                             next_psn[qp]
                             ));
    end
  endfunction
endclass
