// Message traffic, and the model's own check with two behavioural ends

class ina_rdma_traffic;
  int unsigned max_bytes = 8192;
  int unsigned small_percent = 30;
  int unsigned medium_percent = 40;
  int unsigned immediate_percent = 50;
  int unsigned fixed_bytes;
  longint unsigned source_next[RDMA_ENDS];
  longint unsigned destination_next[RDMA_ENDS][NUM_QPS];
  bit [WR_ID_W-1:0] next_wr_id = 1;
  // Nonzero: sources and destinations restart at their base after this many
  // bytes, which is safe once the older messages there have completed
  longint unsigned ring_bytes;
  bit wrapped;

  // Each end's memory holds the receive regions of its QPs and, above them, the sources
  static function longint unsigned region_base(int side, int qp);
    return ((64'(side) + 1) << 44) | (64'(qp) << 36);
  endfunction

  static function longint unsigned region_limit(int side, int qp);
    return region_base(side, qp) + (64'h1 << 36);
  endfunction

  static function longint unsigned source_base(int side);
    return ((64'(side) + 1) << 44) | (64'h1 << 43);
  endfunction

  function new();
    for (int e = 0; e < int'(RDMA_ENDS); e++) begin
      source_next[e] = source_base(e);
      for (int q = 0; q < int'(NUM_QPS); q++) destination_next[e][q] = region_base(e, q);
    end
  endfunction

  function int unsigned largest();
    return fixed_bytes > max_bytes ? fixed_bytes : max_bytes;
  endfunction

  function int unsigned pick_length();
    int unsigned roll = $urandom % 100;
    if (fixed_bytes != 0) return fixed_bytes;
    if (roll < small_percent) return BEAT_BYTES * (1 + $urandom % 4);
    if (roll < small_percent + medium_percent) return BEAT_BYTES * (1 + $urandom % (2 * MTU_BEATS));
    return BEAT_BYTES * (1 + $urandom % (max_bytes / BEAT_BYTES));
  endfunction

  // Fresh source and destination ranges, so every write names its message
  function ina_rdma_wr_t make(int side, int qp, int peer_qp);
    ina_rdma_wr_t wr = '0;
    wr.qp = qp;
    wr.kind = $urandom % 100 < immediate_percent ? WR_WRITE_IMM : WR_WRITE;
    wr.wr_id = next_wr_id++;
    wr.length = pick_length();
    if (ring_bytes != 0 && source_next[side] + largest() + 256 > source_base(
            side
        ) + ring_bytes) begin
      source_next[side] = source_base(side);
      wrapped = 1'b1;
    end
    if (ring_bytes != 0 && destination_next[1-side][peer_qp] + largest() + 2048 > region_base(
            1 - side, peer_qp
        ) + ring_bytes) begin
      destination_next[1-side][peer_qp] = region_base(1 - side, peer_qp);
      wrapped = 1'b1;
    end
    wr.local_addr = source_next[side] + BEAT_BYTES * ($urandom % 8);
    source_next[side] = wr.local_addr + wr.length;
    wr.remote_addr = destination_next[1-side][peer_qp] + BEAT_BYTES * ($urandom % 64);
    destination_next[1-side][peer_qp] = wr.remote_addr + wr.length;
    wr.immediate = $urandom;
    return wr;
  endfunction
endclass

// Matching configurations of both ends of one QP pair
class ina_rdma_pair_config;
  int qp[RDMA_ENDS];
  ina_rdma_qp_config_t qp_config[RDMA_ENDS];

  function new(int qp_a, int qp_b, int unsigned log2_window, bit [PSN_W-1:0] psn_ab,
               bit [PSN_W-1:0] psn_ba, int unsigned timeout, int unsigned retry_limit);
    qp[0] = qp_a;
    qp[1] = qp_b;
    for (int e = 0; e < int'(RDMA_ENDS); e++) begin
      qp_config[e] = '0;
      qp_config[e].remote_qpn = qp[1-e];
      qp_config[e].send_psn = e == 0 ? psn_ab : psn_ba;
      qp_config[e].recv_psn = e == 0 ? psn_ba : psn_ab;
      qp_config[e].log2_window = log2_window;
      qp_config[e].region_base = ina_rdma_traffic::region_base(e, qp[e]);
      qp_config[e].region_limit = ina_rdma_traffic::region_limit(e, qp[e]);
      qp_config[e].timeout = timeout;
      qp_config[e].retry_limit = retry_limit;
    end
  endfunction

  // End 1's QP for end 0's QP q, a bijection over the 64 QPs
  static function int peer_of(int q);
    return (q * 5 + 3) % NUM_QPS;
  endfunction

  static function bit [PSN_W-1:0] start_psn(bit near_wrap);
    if (near_wrap) return PSN_W'(24'hFFFFFF - $urandom % 48);
    return PSN_W'($urandom);
  endfunction
endclass

class ina_rdma_end_memory extends ina_rdma_memory_view;
  ina_rdma_model_end owner;

  function new(ina_rdma_model_end owner);
    this.owner = owner;
  endfunction

  virtual function bit [BEAT_W-1:0] read_beat(longint unsigned addr);
    if (!owner.memory.exists(addr)) return '0;
    return owner.memory[addr];
  endfunction
endclass

// Two behavioural ends back to back through the lossy channel, judged by the model
class ina_rdma_model_bench;
  ina_rdma_model model;
  ina_rdma_channel links[RDMA_ENDS];
  ina_rdma_model_end ends[RDMA_ENDS];
  ina_rdma_traffic traffic;
  ina_rdma_pair_config pairs[$];
  int unsigned left_to_post[RDMA_ENDS][$];
  longint unsigned cycle;

  function new();
    model   = new();
    traffic = new();
    for (int e = 0; e < int'(RDMA_ENDS); e++) begin
      links[e] = new($sformatf("link %0d to %0d", e, 1 - e));
      ends[e]  = new(e, model, links[e]);
      model.set_settings(e, ends[e].reorder_threshold, ends[e].tick_cycles);
    end
  endfunction

  // A log2 window of 0 draws one per pair
  function void add_pairs(int unsigned count, bit near_wrap, int unsigned timeout_ticks,
                          int unsigned log2_window = 0);
    for (int i = 0; i < int'(count); i++) begin
      int qp_a = (i * 13 + 7) % NUM_QPS;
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
      pairs.push_back(pair);
      for (int e = 0; e < int'(RDMA_ENDS); e++) begin
        model.setup_qp(e, pair.qp[e], pair.qp[1-e], pair.qp_config[e], cycle);
        ends[e].setup_qp(pair.qp[e], pair.qp_config[e]);
      end
    end
  endfunction

  function void set_faults(real drop, real duplicate, real reorder, real bad);
    foreach (links[e]) links[e].set_faults(drop, duplicate, reorder, bad);
  endfunction

  function bit posting_done();
    foreach (left_to_post[e, i]) if (left_to_post[e][i] != 0) return 0;
    return 1;
  endfunction

  function bit quiet();
    if (!posting_done() || !model.idle()) return 0;
    foreach (ends[e]) if (!ends[e].idle() || !links[e].empty()) return 0;
    return 1;
  endfunction

  // At most one post per end and cycle, to a QP with room in its send queue
  function void post_some();
    for (int e = 0; e < int'(RDMA_ENDS); e++) begin
      int i = $urandom % pairs.size();
      int qp = pairs[i].qp[e];
      ina_rdma_wr_t wr;
      if (left_to_post[e][i] == 0 || model.outstanding(e, qp) >= SQ_DEPTH) continue;
      wr = traffic.make(e, qp, pairs[i].qp[1-e]);
      void'(model.post(e, wr, cycle));
      ends[e].post(wr, cycle);
      left_to_post[e][i]--;
    end
  endfunction

  // A nonzero reset_cycle resets the first pair at both ends then, and sets
  // it up again with PSNs half the space away once the reset is done
  function bit run(int unsigned messages_per_qp, longint unsigned cycle_limit,
                   longint unsigned reset_cycle = 0);
    for (int e = 0; e < int'(RDMA_ENDS); e++) begin
      left_to_post[e].delete();
      foreach (pairs[i]) left_to_post[e].push_back(messages_per_qp);
    end
    while (cycle < cycle_limit) begin
      if (reset_cycle != 0 && cycle == reset_cycle) reset_first_pair();
      if (reset_cycle != 0 && cycle == reset_cycle + 400) setup_first_pair(messages_per_qp);
      post_some();
      foreach (ends[e]) ends[e].step(cycle);
      for (int e = 0; e < int'(RDMA_ENDS); e++) begin
        ina_rdma_packet p;
        while (links[e].pop(
            cycle, p
        )) begin
          p.first_cycle = cycle;
          p.cycle = cycle;
          model.rx_packet(1 - e, p);
          ends[1-e].receive(p, cycle);
        end
      end
      cycle++;
      if (quiet()) return 1;
    end
    return 0;
  endfunction

  function void reset_first_pair();
    for (int e = 0; e < int'(RDMA_ENDS); e++) begin
      model.reset_qp(e, pairs[0].qp[e]);
      ends[e].reset_qp(pairs[0].qp[e]);
      left_to_post[e][0] = 0;
    end
  endfunction

  function void setup_first_pair(int unsigned messages);
    ina_rdma_pair_config old = pairs[0];
    ina_rdma_pair_config fresh = new(
        old.qp[0],
        old.qp[1],
        3,
        old.qp_config[0].send_psn + 24'h80_0000,
        old.qp_config[1].send_psn + 24'h80_0000,
        old.qp_config[0].timeout,
        7
    );
    pairs[0] = fresh;
    for (int e = 0; e < int'(RDMA_ENDS); e++) begin
      model.reset_done(e, fresh.qp[e]);
      model.setup_qp(e, fresh.qp[e], fresh.qp[1-e], fresh.qp_config[e], cycle);
      ends[e].setup_qp(fresh.qp[e], fresh.qp_config[e]);
      left_to_post[e][0] = messages;
    end
  endfunction

  // Data, completions and every counter of both ends against the model
  function void finish();
    model.final_check();
    for (int e = 0; e < int'(RDMA_ENDS); e++) begin
      ina_rdma_end_memory memory = new(ends[e]);
      ina_rdma_counter_bounds bounds = model.counter_bounds(e);
      model.check_memory(e, memory);
      for (int n = 0; n < int'(NUM_COUNTERS); n++) begin
        string problem = bounds.mismatch($sformatf("end %0d", e), n, ends[e].counters[n]);
        if (problem != "") model.fail(problem);
        else ina_rdma_report::pass();
      end
    end
  endfunction

  function void report();
    model.report();
    foreach (links[e]) links[e].report();
  endfunction
endclass

class ina_rdma_model_tests;
  function bit run(string name);
    case (name)
      "model_clean": clean();
      "model_loss": loss();
      "model_faults": faults();
      "model_qp_reset": qp_reset();
      default: return 0;
    endcase
    return 1;
  endfunction

  function void clean();
    ina_rdma_model_bench bench = new();
    bench.add_pairs(8, 0, 16);
    ina_rdma_report::check(bench.run(40, 2_000_000), "model ends did not finish");
    bench.finish();
    bench.report();
    ina_rdma_report::check(
        bench.model.count_min[0][CNT_RETRANSMIT] == 0 &&
                           bench.model.count_min[1][CNT_RETRANSMIT] == 0,
        "retransmission on a clean link");
  endfunction

  // Every message exactly once with the right data through drops, duplicates,
  // reordering and bad frames, with PSNs starting just below the wrap
  function void loss();
    ina_rdma_model_bench bench = new();
    int unsigned drop = 3;
    void'($value$plusargs("drop=%d", drop));
    bench.add_pairs(8, 1, 16);
    bench.set_faults(real'(drop), 2.0, 5.0, 1.0);
    bench.links[0].delay_max = 40;
    ina_rdma_report::check(bench.run(60, 4_000_000), "model ends did not finish under loss");
    bench.finish();
    bench.report();
  endfunction

  // One pair reset in mid-traffic and set up again, under loss
  function void qp_reset();
    ina_rdma_model_bench bench = new();
    bench.add_pairs(4, 0, 16);
    bench.set_faults(2.0, 1.0, 3.0, 0.0);
    ina_rdma_report::check(bench.run(40, 4_000_000, 3000), "model ends did not finish");
    bench.finish();
    bench.report();
  endfunction

  // Faults put into one behavioural end, each of which the model must find
  function void faults();
    string names[4] = '{"window", "double write", "early completion", "stale SACK"};
    for (int f = 0; f < 4; f++) begin
      ina_rdma_model_bench bench = new();
      bench.add_pairs(4, 0, 16, 2);
      bench.traffic.fixed_bytes = 4096;
      bench.set_faults(2.0, 0.0, 2.0, 0.0);
      bench.model.expect_faults = 1'b1;
      case (f)
        0: bench.ends[0].fault_window = 1'b1;
        1: bench.ends[1].fault_double_write = 1'b1;
        2: bench.ends[0].fault_early_completion = 1'b1;
        default: bench.ends[1].fault_stale_sack = 1'b1;
      endcase
      void'(bench.run(20, 100_000));
      bench.finish();
      ina_rdma_report::check(bench.model.faults_found != 0, $sformatf(
                             "model missed the %s fault", names[f]));
      $display("fault %s: %0d model checks failed", names[f], bench.model.faults_found);
    end
  endfunction
endclass
