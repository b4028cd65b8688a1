// Two transport instances back to back: port models, lossy links and the model

// The drivers, sinks and memory of one instance
class ina_rdma_end_ports;
  int side;
  ina_rdma_axis_source rx;
  ina_rdma_axis_sink tx;
  ina_rdma_apb_master apb;
  ina_rdma_wr_driver work;
  ina_rdma_cqe_sink completions;
  ina_rdma_axi_mem memory;

  // Records already passed to the model
  int unsigned posts_taken;
  int unsigned tx_taken;
  int unsigned rx_taken;
  int unsigned reads_taken;
  int unsigned writes_taken;
  int unsigned cqes_taken;

  // Work requests queued on the driver and not yet taken, per QP
  int unsigned queued[NUM_QPS];

  function new(int side, virtual ina_rdma_axis_if rx_port, virtual ina_rdma_axis_if tx_port,
               virtual ina_rdma_apb_if apb_port, virtual ina_rdma_wr_if work_port,
               virtual ina_rdma_cqe_if cqe_port, virtual ina_rdma_axi_if host_port);
    this.side = side;
    rx = new(rx_port, $sformatf("end %0d rx", side));
    tx = new(tx_port, $sformatf("end %0d tx", side));
    apb = new(apb_port);
    work = new(work_port);
    completions = new(cqe_port);
    memory = new(host_port, $sformatf("end %0d memory", side));
  endfunction

  task start();
    apb.drive_idle();
    fork
      rx.run();
      tx.run();
      work.run();
      completions.run();
      memory.run();
    join_none
  endtask

  // Records of traffic cut off by a reset are never completed, so skip them
  function void skip_records();
    posts_taken = work.accepted.size();
    tx_taken = tx.frames.size();
    rx_taken = rx.sent.size();
    reads_taken = memory.reads.size();
    writes_taken = memory.writes.size();
    cqes_taken = completions.records.size();
    foreach (queued[q]) queued[q] = 0;
  endfunction
endclass

class ina_rdma_axi_memory_view extends ina_rdma_memory_view;
  ina_rdma_axi_mem memory;

  function new(ina_rdma_axi_mem memory);
    this.memory = memory;
  endfunction

  virtual function bit [BEAT_W-1:0] read_beat(longint unsigned addr);
    return memory.read_beat(addr);
  endfunction
endclass

class ina_rdma_env;
  virtual ina_rdma_reset_if reset_port;
  ina_rdma_end_ports ends[RDMA_ENDS];
  ina_rdma_model model;
  ina_rdma_channel links[RDMA_ENDS];
  ina_rdma_traffic traffic;
  ina_rdma_pair_config pairs[$];

  // Links carry each transmit port to the other receive port. A test that
  // drives a receive port itself turns its link off
  bit link_on[RDMA_ENDS] = '{1'b1, 1'b1};

  // Global settings, written to both ends
  int unsigned reorder_threshold = 3;
  int unsigned ack_coalesce = 8;
  int unsigned ack_timeout = 4;
  int unsigned tick_cycles = 256;

  // Transmit port use, counted while measuring is set
  bit measuring;
  longint unsigned measured_cycles;
  longint unsigned tx_beats[RDMA_ENDS];
  longint unsigned tx_data_packets[RDMA_ENDS];
  longint unsigned rx_ready_low[RDMA_ENDS];

  function new(virtual ina_rdma_reset_if reset_port, ina_rdma_end_ports end0,
               ina_rdma_end_ports end1);
    this.reset_port = reset_port;
    ends[0] = end0;
    ends[1] = end1;
    model = new();
    traffic = new();
    foreach (links[e]) links[e] = new($sformatf("link %0d to %0d", e, 1 - e));
  endfunction

  task cycles(int unsigned count);
    repeat (count) @(negedge reset_port.clk);
  endtask

  task start();
    foreach (ends[e]) ends[e].start();
    fork
      monitor();
      carry(0);
      carry(1);
    join_none
  endtask

  // Whole-block reset of both instances, their memories and the links
  task reset_block(int unsigned low_cycles = 6);
    @(negedge reset_port.clk);
    reset_port.rst_n = 1'b0;
    foreach (ends[e]) begin
      ends[e].work.flush();
      ends[e].rx.flush();
    end
    foreach (links[e]) links[e].clear();
    cycles(low_cycles);
    reset_port.rst_n = 1'b1;
    cycles(3);
    model.reset_all();
    pairs.delete();
    foreach (ends[e]) ends[e].skip_records();
  endtask

  // Observed events go to the model once a cycle, causes before effects
  task monitor();
    forever begin
      @(negedge reset_port.clk);
      if (reset_port.rst_n !== 1'b1) continue;
      foreach (ends[e]) take_posts(e);
      foreach (ends[e]) take_reads(e);
      foreach (ends[e]) take_writes(e);
      foreach (ends[e]) take_rx(e);
      foreach (ends[e]) take_tx(e);
      foreach (ends[e]) take_cqes(e);
      if (measuring) measure();
      if (rdma_cycle % 4096 == 0) foreach (ends[e]) trim_records(e);
    end
  endtask

  function void measure();
    measured_cycles++;
    foreach (ends[e]) begin
      if (ends[e].tx.vif.tvalid === 1'b1 && ends[e].tx.vif.tready === 1'b1) tx_beats[e]++;
      if (ends[e].rx.vif.tready !== 1'b1) rx_ready_low[e]++;
    end
  endfunction

  function void start_measure();
    measuring = 1'b1;
    measured_cycles = 0;
    foreach (ends[e]) begin
      tx_beats[e] = 0;
      tx_data_packets[e] = 0;
      rx_ready_low[e] = 0;
    end
  endfunction

  function void take_posts(int e);
    ina_rdma_end_ports p = ends[e];
    while (p.posts_taken < p.work.accepted.size()) begin
      ina_rdma_wr_record record = p.work.accepted[p.posts_taken++];
      if (p.queued[record.wr.qp] != 0) p.queued[record.wr.qp]--;
      void'(model.post(e, record.wr, record.cycle));
    end
  endfunction

  function void take_reads(int e);
    ina_rdma_end_ports p = ends[e];
    while (p.reads_taken < p.memory.reads.size()) begin
      ina_rdma_axi_burst burst = p.memory.reads[p.reads_taken];
      if (burst.data.size() < burst.beats) break;
      p.reads_taken++;
      model.read_burst(e, burst.addr, burst.beats, burst.address_cycle, burst.last_data_cycle);
    end
  endfunction

  function void take_writes(int e);
    ina_rdma_end_ports p = ends[e];
    while (p.writes_taken < p.memory.writes.size()) begin
      ina_rdma_axi_burst burst = p.memory.writes[p.writes_taken];
      if (burst.response_cycle == 0) break;
      p.writes_taken++;
      model.write_burst(e, burst.addr, burst.data, burst.resp != AXI_OKAY, burst.response_cycle);
    end
  endfunction

  // Memory bursts already passed to the model are dropped, so long runs stay small
  function void trim_records(int e);
    ina_rdma_end_ports p = ends[e];
    repeat (p.reads_taken) void'(p.memory.reads.pop_front());
    repeat (p.writes_taken) void'(p.memory.writes.pop_front());
    p.reads_taken  = 0;
    p.writes_taken = 0;
  endfunction

  function ina_rdma_packet packet_of(ina_rdma_frame frame);
    ina_rdma_packet packet = new();
    packet.beats = frame.beats;
    packet.bad = frame.bad;
    packet.first_cycle = frame.first_cycle();
    packet.cycle = frame.last_cycle();
    return packet;
  endfunction

  function void take_rx(int e);
    ina_rdma_end_ports p = ends[e];
    while (p.rx_taken < p.rx.sent.size()) model.rx_packet(e, packet_of(p.rx.sent[p.rx_taken++]));
  endfunction

  function void take_tx(int e);
    ina_rdma_end_ports p = ends[e];
    while (p.tx_taken < p.tx.frames.size()) begin
      ina_rdma_packet packet = packet_of(p.tx.frames[p.tx_taken++]);
      model.tx_packet(e, packet);
      if (!packet.is_ack() && measuring) tx_data_packets[e]++;
      if (link_on[e]) links[e].push(packet, packet.cycle);
    end
  endfunction

  function void take_cqes(int e);
    ina_rdma_end_ports p = ends[e];
    while (p.cqes_taken < p.completions.records.size()) begin
      ina_rdma_cqe_record record = p.completions.records[p.cqes_taken++];
      model.cqe(e, record.cqe, record.cycle);
    end
  endfunction

  // One link: a packet goes to the receive port once its delay is over, and
  // the source never holds more than one waiting, so the delays hold
  task carry(int e);
    ina_rdma_axis_source rx = ends[1-e].rx;
    forever begin
      ina_rdma_packet packet;
      @(negedge reset_port.clk);
      if (reset_port.rst_n !== 1'b1 || !link_on[e] || rx.pending.size() != 0) continue;
      if (links[e].pop(rdma_cycle, packet)) begin
        ina_rdma_frame frame = new();
        frame.beats = packet.beats;
        frame.bad   = packet.bad;
        rx.send(frame);
      end
    end
  endtask

  // Settings and QPs

  task apply_settings();
    foreach (ends[e]) begin
      ends[e].apb.set_settings(reorder_threshold, ack_coalesce, ack_timeout, tick_cycles);
      model.set_settings(e, reorder_threshold, tick_cycles);
    end
  endtask

  task setup_pair(ina_rdma_pair_config pair);
    foreach (ends[e]) begin
      ends[e].apb.setup_ok(pair.qp[e], pair.qp_config[e]);
      model.setup_qp(e, pair.qp[e], pair.qp[1-e], pair.qp_config[e], rdma_cycle);
    end
  endtask

  // A log2 window of 0 draws one per pair
  task add_pairs(int unsigned count, bit near_wrap, int unsigned timeout_ticks,
                 int unsigned log2_window = 0, int unsigned first = 0);
    for (int i = 0; i < int'(count); i++) begin
      int qp_a = (int'(first) + i * 13 + 7) % NUM_QPS;
      int unsigned log2 = log2_window != 0 ? log2_window : 1 + $urandom % 6;
      ina_rdma_pair_config pair = new(
          qp_a,
          ina_rdma_pair_config::peer_of(
              qp_a
          ),
          log2,
          ina_rdma_pair_config::start_psn(
              near_wrap
          ),
          ina_rdma_pair_config::start_psn(
              near_wrap
          ),
          timeout_ticks,
          7
      );
      setup_pair(pair);
      pairs.push_back(pair);
    end
  endtask

  // QP reset at both ends, after which the model forgets the old incarnation
  task reset_pair(ina_rdma_pair_config pair);
    int unsigned status;
    foreach (ends[e]) model.reset_qp(e, pair.qp[e]);
    foreach (ends[e]) ends[e].apb.qp_reset(pair.qp[e], status);
    foreach (ends[e]) model.reset_done(e, pair.qp[e]);
  endtask

  // Traffic

  function int outstanding(int e, int qp);
    return model.outstanding(e, qp) + ends[e].queued[qp];
  endfunction

  function bit post(int e, int pair_index);
    ina_rdma_pair_config pair = pairs[pair_index];
    ina_rdma_wr_t wr;
    if (outstanding(e, pair.qp[e]) >= SQ_DEPTH) return 0;
    wr = traffic.make(e, pair.qp[e], pair.qp[1-e]);
    ends[e].queued[pair.qp[e]]++;
    ends[e].work.post(wr);
    return 1;
  endfunction

  function bit links_empty();
    foreach (links[e]) if (!links[e].empty() || !ends[1-e].rx.idle()) return 0;
    return 1;
  endfunction

  function bit drivers_idle();
    foreach (ends[e]) if (!ends[e].work.idle()) return 0;
    return 1;
  endfunction

  // Random traffic from both ends (or one) until every message is done
  task run_traffic(int unsigned messages_per_qp, longint unsigned cycle_limit, bit both_ways = 1'b1,
                   int pair_low = 0, int pair_high = -1);
    int unsigned left[RDMA_ENDS][$];
    int unsigned remaining = 0;
    longint unsigned start = rdma_cycle;
    if (pair_high < 0) pair_high = pairs.size() - 1;
    for (int e = 0; e < int'(RDMA_ENDS); e++)
      foreach (pairs[i]) begin
        int unsigned count = 0;
        if (i >= pair_low && i <= pair_high && (e == 0 || both_ways)) count = messages_per_qp;
        left[e].push_back(count);
        remaining += count;
      end
    while (remaining != 0 || !model.idle() || !drivers_idle()) begin
      if (rdma_cycle - start > cycle_limit) begin
        ina_rdma_report::fail(
            $sformatf(
            "traffic not done after %0d cycles: %0d messages open", cycle_limit, model.open_messages
            ));
        return;
      end
      // A few tries a cycle, so full send queues do not slow the others
      for (int e = 0; e < int'(RDMA_ENDS) && remaining != 0; e++) begin
        if (ends[e].work.pending.size() > 2) continue;
        for (int attempt = 0; attempt < 8; attempt++) begin
          int i = $urandom % pairs.size();
          if (left[e][i] == 0 || !post(e, i)) continue;
          left[e][i]--;
          remaining--;
          break;
        end
      end
      cycles(1);
    end
  endtask

  // Wait for the links and ports to go quiet
  task settle(int unsigned quiet_cycles = 200, longint unsigned limit = 200000);
    longint unsigned start = rdma_cycle;
    int unsigned quiet = 0;
    while (quiet < quiet_cycles) begin
      cycles(1);
      if (links_empty() && drivers_idle()) quiet++;
      else quiet = 0;
      if (rdma_cycle - start > limit) begin
        ina_rdma_report::fail("links never went quiet");
        return;
      end
    end
  endtask

  // End checks: messages, completions, memory and every counter the model counts
  task check_end(bit compare_memory = 1'b1);
    settle();
    model.final_check();
    if (compare_memory && !traffic.wrapped)
      foreach (ends[e]) begin
        ina_rdma_axi_memory_view view = new(ends[e].memory);
        model.check_memory(e, view);
      end
    check_counters();
    model.report();
    foreach (links[e]) links[e].report();
  endtask

  task check_counters();
    for (int e = 0; e < int'(RDMA_ENDS); e++) begin
      ina_rdma_counter_bounds bounds = model.counter_bounds(e);
      for (int n = 0; n < int'(NUM_COUNTERS); n++) begin
        bit [31:0] value;
        string problem;
        ends[e].apb.read_counter(n, value);
        problem = bounds.mismatch($sformatf("end %0d", e), n, value);
        if (problem != "") ina_rdma_report::fail(problem);
        else ina_rdma_report::pass();
      end
    end
  endtask

  task read_counter(int e, int n, output bit [31:0] value);
    ends[e].apb.read_counter(n, value);
  endtask
endclass
