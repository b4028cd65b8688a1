// Back-to-back tests of the transport, selected by name

class ina_rdma_tests;
  ina_rdma_env env;

  function new(ina_rdma_env env);
    this.env = env;
  endfunction

  task cycles(int unsigned count);
    env.cycles(count);
  endtask

  task run(string name);
    ina_rdma_model_tests model_tests = new();
    if (model_tests.run(name)) return;
    env.apply_settings();
    case (name)
      "smoke": smoke();
      "traffic": traffic();
      "chaos": chaos();
      "loss": loss();
      "reorder": reorder();
      "tail_loss": tail_loss();
      "tx_rate": tx_rate();
      "rx_rate_large": rx_rate(MTU_BYTES, 0);
      "rx_rate_small": rx_rate(BEAT_BYTES, 2);
      "small_messages": small_messages();
      "latency": latency();
      "reset_traffic": reset_traffic();
      "qp_reset": qp_reset();
      "cqe_hold": cqe_hold();
      default: ina_rdma_report::fail({"unknown test ", name});
    endcase
  endtask

  // Memory timing of both ends: latency, and backpressure in a share of cycles
  function void memory_timing(int unsigned read_latency, int unsigned write_latency,
                              int unsigned ready_percent);
    foreach (env.ends[e]) begin
      ina_rdma_axi_mem memory = env.ends[e].memory;
      memory.set_exact(read_latency);
      memory.write_latency = write_latency;
      if (ready_percent < 100) begin
        memory.arready.random_ready(ready_percent);
        memory.awready.random_ready(ready_percent);
        memory.wready.random_ready(ready_percent);
        memory.response_gap_percent = 100 - ready_percent;
      end
    end
  endfunction

  function void set_faults(real drop, real duplicate, real reorder, real bad);
    foreach (env.links[e]) env.links[e].set_faults(drop, duplicate, reorder, bad);
  endfunction

  // Two QP pairs, a few messages each way on a clean link
  task smoke();
    memory_timing(20, 20, 100);
    env.add_pairs(2, 0, 16);
    env.run_traffic(10, 200000);
    env.check_end();
  endtask

  // Eight QP pairs, sizes from one beat to 8 KiB, slow memories with backpressure
  task traffic();
    memory_timing(60, 40, 70);
    env.traffic.max_bytes = 8192;
    env.add_pairs(8, 1, 32);
    env.run_traffic(30, 2000000);
    env.check_end();
  endtask

  // Drops, duplicates, reordering, bad frames and jitter on both links
  task chaos();
    memory_timing(30, 30, 80);
    env.tick_cycles = 64;
    env.apply_settings();
    set_faults(3.0, 2.0, 5.0, 1.0);
    env.links[0].delay_max = 60;
    env.add_pairs(6, 1, 16);
    env.run_traffic(30, 3000000);
    env.check_end();
  endtask

  // Delivery rate of a batch of messages in bytes a cycle, between the send
  // completions of its first and last tenth, so the start and the tail of
  // the run do not count
  task timed_batch(int unsigned messages_per_qp, int pair_low, int pair_high, output real rate,
                   output real whole_rate);
    longint unsigned start = rdma_cycle;
    int unsigned first = env.model.messages.size();
    longint unsigned done[$];
    longint unsigned bytes = 0;
    int unsigned low;
    int unsigned high;
    env.run_traffic(messages_per_qp, 4000000, 1'b0, pair_low, pair_high);
    for (int i = first; i < env.model.messages.size(); i++) begin
      done.push_back(env.model.messages[i].send_cqe_cycle);
      bytes += env.model.messages[i].wr.length;
    end
    whole_rate = real'(bytes) / real'(rdma_cycle - start);
    done.sort();
    low  = done.size() / 10;
    high = done.size() - 1 - done.size() / 10;
    rate = real'(bytes) * real'(high - low) / real'(done.size()) / real'(done[high] - done[low]);
  endtask

  // Selective retransmission at 1% loss each way, against the same traffic on
  // a clean link
  task loss();
    real clean_whole;
    real lossy_whole;
    longint unsigned retransmitted;
    longint unsigned lost;
    real clean_rate;
    real lossy_rate;
    memory_timing(40, 40, 100);
    env.tick_cycles = 64;
    env.apply_settings();
    env.traffic.fixed_bytes = 8192;
    env.add_pairs(4, 0, 64, 6, 0);
    env.add_pairs(4, 0, 64, 6, 40);

    timed_batch(40, 0, 3, clean_rate, clean_whole);
    env.settle();
    retransmitted = env.model.count_min[0][CNT_RETRANSMIT];
    lost = env.links[0].lost_data();

    set_faults(1.0, 0.0, 0.0, 0.0);
    timed_batch(40, 4, 7, lossy_rate, lossy_whole);
    env.settle();
    retransmitted = env.model.count_min[0][CNT_RETRANSMIT] - retransmitted;
    lost = env.links[0].lost_data() - lost;

    ina_rdma_targets::measure(
        "selective retransmission", real'(retransmitted) <= 1.2 * real'(lost) && lost != 0,
        $sformatf("%0d data packets sent again for %0d lost, limit 1.2x", retransmitted, lost));
    ina_rdma_targets::measure("throughput under 1% loss", lossy_rate >= 0.85 * clean_rate,
                              $sformatf(
                              {
                                "%0.1f bytes a cycle against %0.1f clean, %0.1f%%, limit 85%%",
                                " (whole runs with start and tail: %0.1f and %0.1f)"
                              },
                              lossy_rate,
                              clean_rate,
                              100.0 * lossy_rate / clean_rate,
                              lossy_whole,
                              clean_whole
                              ));
    env.check_end();
  endtask

  // Reordering below the threshold never causes a retransmission
  task reorder();
    memory_timing(20, 20, 100);
    env.links[0].set_faults(0.0, 0.0, 20.0, 0.0);
    env.links[0].reorder_depth = env.reorder_threshold - 1;
    env.links[1].set_faults(0.0, 0.0, 20.0, 0.0);
    env.links[1].reorder_depth = env.reorder_threshold - 1;
    env.add_pairs(4, 0, 64, 6);
    env.run_traffic(30, 2000000);
    env.check_end();
    ina_rdma_targets::measure("reordering below the threshold",
                              env.model.count_min[0][CNT_RETRANSMIT] == 0 &&
                              env.model.count_min[1][CNT_RETRANSMIT] == 0,
                              $sformatf(
                              "%0d and %0d packets reordered, %0d and %0d sent again",
                              env.links[0].reordered,
                              env.links[1].reordered,
                              env.model.count_min[0][CNT_RETRANSMIT],
                              env.model.count_min[1][CNT_RETRANSMIT]
                              ));
  endtask

  // Posts one message from end 0 and waits for it to finish
  task one_message(int pair_index, int unsigned bytes, output ina_rdma_message m);
    int unsigned count_before = env.model.messages.size();
    env.traffic.fixed_bytes = bytes;
    void'(env.post(0, pair_index));
    while (env.model.messages.size() == count_before) cycles(1);
    m = env.model.messages[count_before];
    while (!env.model.idle()) cycles(1);
  endtask

  // A lost last data packet, then a lost last ACK: each repaired by one expiry
  task tail_loss();
    ina_rdma_message m;
    bit [31:0] timeouts_before;
    bit [31:0] timeouts_after;
    bit [PSN_W-1:0] last_psn;
    memory_timing(20, 20, 100);
    env.tick_cycles = 64;
    env.apply_settings();
    env.add_pairs(1, 0, 16, 4);
    one_message(0, 2048, m);

    // Lost last packet of a three-packet message
    env.read_counter(0, CNT_TIMEOUT, timeouts_before);
    last_psn = PSN_W'(env.model.send[0][env.pairs[0].qp[0]].seg_psn + 2);
    env.links[0].drop_data_once(env.pairs[0].qp[1], last_psn);
    one_message(0, 3 * MTU_BYTES, m);
    env.settle(100);
    env.read_counter(0, CNT_TIMEOUT, timeouts_after);
    ina_rdma_targets::measure("tail loss, last packet", timeouts_after - timeouts_before == 1,
                              $sformatf("%0d expiries", timeouts_after - timeouts_before));

    // Lost last ACK of a one-packet message
    timeouts_before = timeouts_after;
    env.links[1].drop_next_acks = 1;
    one_message(0, 512, m);
    env.settle(100);
    env.read_counter(0, CNT_TIMEOUT, timeouts_after);
    ina_rdma_targets::measure("tail loss, last ACK", timeouts_after - timeouts_before == 1,
                              $sformatf("%0d expiries", timeouts_after - timeouts_before));
    env.check_end();
  endtask

  // 64 KiB messages on one QP and then on eight, reads answered after 200 cycles
  task tx_rate();
    int unsigned qp_counts[2] = '{1, 8};
    memory_timing(200, 20, 100);
    env.ends[1].memory.store_writes = 1'b0;
    env.traffic.fixed_bytes = 64 * 1024;
    env.traffic.ring_bytes = 1024 * 1024;
    env.add_pairs(8, 0, 64, 6);
    foreach (qp_counts[i]) begin
      int unsigned messages = qp_counts[i] == 1 ? 12 : 3;
      real busy;
      fork
        env.run_traffic(messages, 2000000, 1'b0, 0, qp_counts[i] - 1);
        measure_tx_busy(0, busy);
      join
      ina_rdma_targets::measure($sformatf("tx throughput, %0d QP", qp_counts[i]), busy >= 0.95,
                                $sformatf("tx port busy %0.1f%% of cycles, limit 95%%", 100.0 * busy
                                ));
      env.settle();
    end
    env.check_end(1'b0);
  endtask

  // Share of cycles with a beat on one transmit port, from its first data
  // beat to its last of the run
  task measure_tx_busy(int e, output real busy);
    longint unsigned first_cycle;
    longint unsigned last_cycle;
    longint unsigned beats = 0;
    int unsigned start = env.ends[e].tx.frames.size();
    while (env.ends[e].tx.frames.size() == start) cycles(1);
    cycles(1);
    while (!env.model.idle() || !env.drivers_idle()) cycles(1);
    first_cycle = env.ends[e].tx.frames[start].first_cycle();
    last_cycle  = first_cycle;
    for (int i = start; i < env.ends[e].tx.frames.size(); i++) begin
      ina_rdma_frame frame = env.ends[e].tx.frames[i];
      if (frame.beats.size() == 1 && frame.beats[0][3:0] == OP_ACK) continue;
      beats += frame.size();
      last_cycle = frame.last_cycle();
    end
    busy = real'(beats) / real'(last_cycle - first_cycle + 1);
    ina_rdma_report::note(
        $sformatf("tx port: %0d data beats in %0d cycles", beats, last_cycle - first_cycle + 1));
  endtask

  // A packet generator into end 1's receive port, host writes answered after
  // 200 cycles, and no tready deassertion over 20,000 packets
  task rx_rate(int unsigned packet_bytes, int unsigned frame_gap);
    int unsigned packets = 20000;
    int unsigned sent = 0;
    int unsigned qps = 8;
    ina_rdma_axis_source source = env.ends[1].rx;
    longint unsigned low_before;
    longint unsigned first_cycle;
    longint unsigned last_cycle;
    void'($value$plusargs("packets=%d", packets));
    memory_timing(20, 200, 100);
    env.ends[1].memory.store_writes = 1'b0;
    env.link_on[0] = 1'b0;
    env.link_on[1] = 1'b0;
    env.model.scripted[0] = 1'b1;
    env.traffic.fixed_bytes = packet_bytes == MTU_BYTES ? 8 * MTU_BYTES : BEAT_BYTES;
    env.traffic.ring_bytes = 256 * 1024;
    env.add_pairs(qps, 0, 64, 6);
    source.frame_gap = frame_gap;
    low_before = source.ready_low_cycles;
    first_cycle = rdma_cycle;

    // Messages are segmented by the model and sent in order, round robin over QPs
    while (sent < packets) begin
      for (int i = 0; i < int'(qps) && sent < packets; i++) begin
        ina_rdma_pair_config pair = env.pairs[i];
        ina_rdma_wr_t wr = env.traffic.make(0, pair.qp[0], pair.qp[1]);
        ina_rdma_message m = env.model.post(0, wr, rdma_cycle);
        for (int k = 0; k < int'(m.packets); k++) begin
          ina_rdma_frame frame = new();
          ina_rdma_data_hdr_t h = m.header(k);
          frame.beats.push_back(BEAT_W'(h));
          for (int b = 0; b < int'(h.pay_length / BEAT_BYTES); b++)
          frame.beats.push_back(m.source_beat(k * MTU_BEATS + b));
          while (source.pending.size() > 1) cycles(1);
          source.send(frame);
          sent++;
        end
      end
    end
    while (!source.idle()) cycles(1);
    last_cycle = rdma_cycle;
    while (!env.model.idle()) cycles(1);
    ina_rdma_targets::measure($sformatf("rx, %0d-byte packets", packet_bytes),
                              source.ready_low_cycles == low_before, $sformatf(
                              "%0d packets in %0d cycles, %0d cycles with tready low, limit 0",
                              sent,
                              last_cycle - first_cycle,
                              source.ready_low_cycles - low_before
                              ));
    env.check_end(1'b0);
  endtask

  // 32-byte messages on 64 QPs: one packet every four cycles at least
  task small_messages();
    int unsigned packets;
    longint unsigned start;
    longint unsigned span;
    memory_timing(20, 20, 100);
    env.traffic.fixed_bytes = BEAT_BYTES;
    env.traffic.ring_bytes  = 64 * 1024;
    env.add_pairs(64, 0, 64, 6);
    fork
      env.run_traffic(40, 2000000, 1'b0);
      begin
        int unsigned first = env.ends[0].tx.frames.size();
        while (env.ends[0].tx.frames.size() == first) cycles(1);
        start = rdma_cycle;
        while (!env.model.idle() || !env.drivers_idle()) cycles(1);
        packets = 0;
        for (int i = first; i < env.ends[0].tx.frames.size(); i++)
        if (env.ends[0].tx.frames[i].beats[0][3:0] != OP_ACK) packets++;
        start = env.ends[0].tx.frames[first].first_cycle();
      end
    join
    span = env.ends[0].tx.frames[env.ends[0].tx.frames.size()-1].last_cycle() - start + 1;
    ina_rdma_targets::measure(
        "small messages", real'(packets) / span >= 0.25, $sformatf(
        "%0d packets in %0d cycles, one every %0.2f, limit 4", packets, span, real'(span) / packets
        ));
    env.check_end();
  endtask

  // The three latencies, one message at a time on a quiet block
  task latency();
    ina_rdma_message m;
    memory_timing(30, 30, 100);
    env.ack_coalesce = 1;
    env.apply_settings();
    env.add_pairs(4, 0, 64, 6);
    for (int i = 0; i < 40; i++) begin
      one_message(i % 4, BEAT_BYTES * (1 + $urandom % 96), m);
      cycles(50);
    end
    env.check_end();
    ina_rdma_targets::measure(
        "latency, post to first header", env.model.post_to_header.maximum() <= 24, $sformatf(
        "max %0d cycles beyond the memory's, limit 24", env.model.post_to_header.maximum()));
    ina_rdma_targets::measure("latency, write response to receive completion",
                              env.model.placed_to_completion.maximum() <= 24, $sformatf(
                              "max %0d cycles, limit 24", env.model.placed_to_completion.maximum()
                              ));
    ina_rdma_targets::measure("latency, ACK to send completion",
                              env.model.ack_to_completion.maximum() <= 24, $sformatf(
                              "max %0d cycles, limit 24", env.model.ack_to_completion.maximum()));
  endtask

  // Reset of both instances in mid-traffic, an access in the first cycle out
  // of reset, then traffic again
  task reset_traffic();
    bit [31:0] id;
    bit error;
    ina_rdma_wr_t wr = '0;
    memory_timing(30, 30, 90);
    env.add_pairs(4, 0, 16);
    fork
      begin
        fork
          env.run_traffic(30, 2000000);
          cycles(3000 + $urandom % 2000);
        join_any
        disable fork;
      end
    join
    env.reset_block();

    // Edge 3 after the release: a register read and a refused post
    fork
      env.ends[0].apb.read(REG_ID, id, error);
      begin
        wr.qp = 5;
        wr.wr_id = 32'hAB;
        wr.length = BEAT_BYTES;
        env.ends[1].work.post(wr);
      end
    join
    ina_rdma_report::check(id == 32'h5244_4D41 && !error, $sformatf(
                           "ID read in the first cycle out of reset gave %h", id));
    while (!env.drivers_idle()) cycles(1);
    while (!env.model.idle()) cycles(1);

    env.apply_settings();
    env.add_pairs(4, 1, 16);
    env.run_traffic(20, 2000000);
    env.check_end();
  endtask

  // One QP pair reset and set up again while three others carry on
  task qp_reset();
    ina_rdma_pair_config old;
    ina_rdma_pair_config fresh;
    memory_timing(30, 30, 90);
    env.tick_cycles = 64;
    env.apply_settings();
    env.add_pairs(4, 0, 16);
    fork
      env.run_traffic(40, 3000000, 1'b1, 1, 3);
      begin
        fork
          begin
            fork
              env.run_traffic(40, 3000000, 1'b1, 0, 0);
              cycles(4000);
            join_any
            disable fork;
          end
        join
        old = env.pairs[0];
        while (env.ends[0].queued[old.qp[0]] != 0 || env.ends[1].queued[old.qp[1]] != 0) cycles(1);
        env.reset_pair(old);
        fresh = new(
            old.qp[0],
            old.qp[1],
            4,
            old.qp_config[0].send_psn + 24'h80_0000,
            old.qp_config[1].send_psn + 24'h80_0000,
            16,
            7
        );
        env.setup_pair(fresh);
        env.pairs[0] = fresh;
        env.run_traffic(20, 3000000, 1'b1, 0, 0);
      end
    join
    env.check_end();
  endtask

  // End 1's host holds its completions for more expiries than the retry
  // limit: end 0 only probes, every probe gets a held ACK and nothing fails
  task cqe_hold();
    longint unsigned resent;
    longint unsigned probes;
    longint unsigned held;
    longint unsigned errors;
    longint unsigned limit;
    memory_timing(20, 20, 100);
    env.tick_cycles = 16;
    env.apply_settings();
    env.traffic.fixed_bytes = BEAT_BYTES;
    env.traffic.immediate_percent = 100;
    env.add_pairs(1, 0, 64, 3);
    env.ends[1].completions.hold = 1'b1;
    fork
      env.run_traffic(40, 400000, 1'b0);
      begin
        cycles(12000);
        env.ends[1].completions.hold = 1'b0;
      end
    join
    env.check_end();

    resent = env.model.count_min[0][CNT_RETRANSMIT];
    probes = env.model.probes[0];
    held   = env.model.probes_held[0];
    errors = env.model.count_min[0][CNT_SEND_ERROR];
    limit  = env.pairs[0].qp_config[0].retry_limit;
    ina_rdma_report::check(
        resent == probes, $sformatf(
        "%0d packets sent again during the hold, %0d of them probes", resent, probes));
    ina_rdma_report::check(probes > limit, $sformatf(
                           "%0d probes during the hold, retry limit %0d", probes, limit));
    ina_rdma_report::check(held == probes, $sformatf(
                           "%0d of %0d probes answered with a held ACK", held, probes));
    ina_rdma_report::check(errors == 0, $sformatf(
                           "end 0 entered the send error state %0d times", errors));
  endtask
endclass
