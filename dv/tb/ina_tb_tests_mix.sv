// Tests in which loss, wrap, backpressure, teardown, register traffic and reset meet

// Commits that show which features met, and the late packets of torn-down jobs
class ina_mix_probe extends ina_commit_listener;
  ina_model model;
  ina_frame lane0_frame;
  outcome_e lane0_outcome;
  longint unsigned last_end[int];
  longint unsigned commits_of[int];

  longint unsigned same_slot_pairs;
  longint unsigned same_slot_applied;
  longint unsigned bad_would_complete;
  longint unsigned malformed_would_complete;
  longint unsigned wrapped_applied;
  longint unsigned retransmits;

  // Keyed by {flow, seq, rank}: old-job packets after the flow was set up
  // again, and while it drained
  int unsigned late_keys[bit [39:0]];
  longint unsigned late_sent;
  longint unsigned late_seen;
  int unsigned drain_keys[bit [39:0]];
  longint unsigned drain_sent;
  longint unsigned drain_seen;

  function new(ina_model model);
    this.model = model;
  endfunction

  function bit [39:0] key(ina_frame frame);
    return {frame.flow, frame.seq, frame.rank};
  endfunction

  virtual function void frame_committed(ina_frame frame, outcome_e outcome);
    bit applied = outcome == OUTCOME_NEW || outcome == OUTCOME_COMPLETE;
    bit [39:0] entry = key(frame);

    if (frame.flow < FLOWS) begin
      last_end[int'(frame.flow)] = frame.end_cycle;
      commits_of[int'(frame.flow)] = commits_of.exists(int'(frame.flow)) ?
          commits_of[int'(frame.flow)] + 1 : 1;
    end
    if (outcome == OUTCOME_RETRANSMIT) retransmits++;
    if (outcome == OUTCOME_BAD && would_complete(frame)) bad_would_complete++;
    if (outcome == OUTCOME_MALFORMED && would_complete(frame)) malformed_would_complete++;
    if (applied && wrapped(frame)) wrapped_applied++;
    if (late_keys.exists(entry)) late_commit(frame, outcome, entry);
    else if (drain_keys.exists(entry)) drain_commit(frame, outcome, entry);

    // Lane 0 commits first, so a pair is complete when lane 1 ends in the same cycle
    if (frame.lane == 0) begin
      lane0_frame   = frame;
      lane0_outcome = outcome;
    end else if (lane0_frame != null && lane0_frame.end_cycle == frame.end_cycle && same_slot(
            lane0_frame, frame
        )) begin
      same_slot_pairs++;
      if (applied && (lane0_outcome == OUTCOME_NEW || lane0_outcome == OUTCOME_COMPLETE))
        same_slot_applied++;
    end
  endfunction

  // The model state is left untouched by a dropped frame, so it still shows
  // the slot that the frame missed
  function bit would_complete(ina_frame frame);
    ina_flow_config settings;
    ina_slot slot;
    rank_mask_t with_rank;
    if (frame.flow >= FLOWS || frame.rank >= RANKS) return 0;
    if (model.flow_state[frame.flow] != FLOW_ACTIVE) return 0;
    settings = model.flow_config[frame.flow];
    if (!settings.mask[frame.rank]) return 0;
    slot = model.slots[settings.base+frame.seq%settings.window()];
    with_rank = slot.bitmap;
    with_rank[frame.rank] = 1'b1;
    return slot.state == SLOT_ACTIVE && slot.tag == frame.seq && !slot.bitmap[frame.rank] &&
        with_rank == settings.mask;
  endfunction

  function bit wrapped(ina_frame frame);
    ina_flow_config settings = model.flow_config[frame.flow];
    return settings != null && frame.seq < settings.start;
  endfunction

  function bit same_slot(ina_frame first, ina_frame second);
    ina_flow_config settings;
    if (first.flow != second.flow || first.flow >= FLOWS) return 0;
    settings = model.flow_config[first.flow];
    if (settings == null) return 0;
    return first.seq % settings.window() == second.seq % settings.window();
  endfunction

  function void late_commit(ina_frame frame, outcome_e outcome, bit [39:0] entry);
    late_seen++;
    late_keys[entry]--;
    if (late_keys[entry] == 0) late_keys.delete(entry);
    ina_report::check(outcome == OUTCOME_STALE || outcome == OUTCOME_OUTSIDE, $sformatf(
                      "late packet of a torn-down job, %s, classified %s instead of stale",
                      frame.describe(),
                      outcome.name()
                      ));
  endfunction

  function void drain_commit(ina_frame frame, outcome_e outcome, bit [39:0] entry);
    drain_seen++;
    drain_keys[entry]--;
    if (drain_keys[entry] == 0) drain_keys.delete(entry);
    ina_report::check(outcome == OUTCOME_INACTIVE, $sformatf(
                      "packet of a draining flow, %s, classified %s instead of inactive",
                      frame.describe(),
                      outcome.name()
                      ));
  endfunction

  function void forget();
    lane0_frame = null;
    last_end.delete();
    commits_of.delete();
    late_keys.delete();
    late_sent = late_seen;
    drain_keys.delete();
    drain_sent = drain_seen;
  endfunction
endclass

// Feeds the loss ledger with a reuse rule that also accepts a re-send
class ina_mix_ledger_tap extends ina_commit_listener;
  ina_mix_tests tests;

  function new(ina_mix_tests owner);
    tests = owner;
  endfunction

  virtual function void frame_committed(ina_frame frame, outcome_e outcome);
    tests.ledger_committed(frame, outcome);
  endfunction
endclass

class ina_mix_tests extends ina_loss_tests;
  // Slots above the flows of a phase, for a setup that a reset cuts short
  localparam int unsigned FREE_SLOTS = 16;
  localparam int unsigned QUIET_CYCLES = 32;
  localparam int unsigned DRAIN_LIMIT = 60000;
  localparam int unsigned PHASE_FLOWS = 6;
  localparam int unsigned PAIR_FLOWS = 4;

  ina_mix_probe probe;
  ina_register_map map;

  // Knobs
  int unsigned budget;
  int unsigned teardowns_planned;
  int unsigned finish_limit;
  int unsigned long_stall_max;
  bit pairs_shape;
  int unsigned pair_gap_min = 80;
  int unsigned pair_gap_span = 200;

  // Background threads
  bit shaping;
  bit shaper_stopped = 1;
  bit injecting;
  bit injector_stopped = 1;
  bit control_running;
  bit control_stopped = 1;
  bit drains_abandoned;

  // Stimulus that happened
  longint unsigned long_stalls;
  longint unsigned stalled_cycles;
  longint unsigned bubble_cycles;
  int unsigned stall_left;
  int unsigned stall_age;
  int unsigned quiet_clears;
  longint unsigned cleared_stall;
  longint unsigned pairs_sent[4];
  int unsigned phase_teardowns;
  int unsigned teardowns_done;
  int unsigned partial_slots;
  int unsigned close_teardowns;
  int unsigned double_teardowns;
  int unsigned refused_while_drain;
  int unsigned resetups_done;
  int unsigned refused_setups;
  longint unsigned counter_reads;
  longint unsigned status_reads;
  longint unsigned irq_checks;
  int unsigned resets_done;

  // Control state as software sees it
  bit [31:0] counter_seen[COUNTERS];
  bit [2:0] int_enable;
  int unsigned last_op;
  int last_flow;
  int unsigned last_status;
  int draining[$];
  bit spare_used;
  int unsigned swaps;
  longint unsigned drain_started[int];
  ina_flow_workers old_jobs[int];

  // Reset
  int unsigned reset_violations;

  // Reuses of a slot whose previous result reached the worker only as a re-send
  longint unsigned reuses_after_resend;

  static task launch(ina_env env, string name);
    ina_mix_tests tests = new(env);
    tests.run_mix(name);
  endtask

  function new(ina_env environment);
    ina_mix_ledger_tap tap;
    super.new(environment);
    tap = new(this);
    foreach (env.monitor.commit_listeners[i])
      if (env.monitor.commit_listeners[i] == ledger.commit_tap)
        env.monitor.commit_listeners[i] = tap;
    probe = new(env.model);
    env.monitor.commit_listeners.push_back(probe);
    map = new();
    if (!$value$plusargs("contributions=%d", budget)) budget = 4000;
    if (!$value$plusargs("teardowns=%d", teardowns_planned)) teardowns_planned = 4;
    if (!$value$plusargs("finish_limit=%d", finish_limit)) finish_limit = 600000;
    if (!$value$plusargs("long_stall=%d", long_stall_max)) long_stall_max = 2500;
  endfunction

  task run_mix(string name);
    env.model.resend_optional = 1;
    generator.drop_percent = 3;
    generator.duplicate_percent = 3;
    generator.bad_percent = 3;
    generator.malformed_percent = 2;
    generator.result_loss_percent = 5;
    generator.retransmit_timeout = 0;
    generator.backoff_timeout = 1500;
    generator.budget = '1;
    case (name)
      "mix_traffic": mix_traffic();
      "mix_reset": mix_reset();
      "mix_pairs": mix_pairs();
      default: ina_report::fail($sformatf("unknown test %s", name));
    endcase
    ledger.final_check();
    report_mix();
  endtask

  // The ledger's commit bookkeeping with the reuse rule of the interface
  // specification. A re-send may leave before the multicast result that it
  // repeats, and a worker that holds it may send seq + W at once.
  function void ledger_committed(ina_frame frame, outcome_e outcome);
    ledger.commits++;
    ledger.outcomes[outcome]++;
    if (outcome == OUTCOME_NEW || outcome == OUTCOME_COMPLETE) note_applied(frame);
    if (outcome == OUTCOME_COMPLETE)
      ledger.completed_at[ledger.slot_key(frame.flow, frame.seq)] = frame.end_cycle;
    ledger.note_pair(frame, outcome);
    ledger.last_frame[frame.lane]   = frame;
    ledger.last_outcome[frame.lane] = outcome;
  endfunction

  function void note_applied(ina_frame frame);
    bit [39:0] entry = ledger.contribution_key(frame.flow, frame.seq, frame.rank);
    ina_flow_config settings = env.model.flow_config[frame.flow];
    seq_t offset;
    seq_t previous;
    bit by_result;
    bit by_resend;
    int unsigned slot;

    if (ledger.applied.exists(entry)) begin
      ina_report::fail($sformatf("%s applied a second time", frame.describe()));
      ledger.applied[entry]++;
      return;
    end
    ledger.applied[entry] = 1;

    offset = frame.seq - settings.start;
    if (offset < seq_t'(settings.window())) return;
    previous  = frame.seq - seq_t'(settings.window());
    by_result = ledger.has_result(frame.flow, previous);
    by_resend = ledger.resent(frame.flow, previous, frame.rank);
    ina_report::check(by_result || by_resend, $sformatf(
                      "slot reused early: %s applied before rank %0d was sent the result of seq %0d",
                      frame.describe(),
                      frame.rank,
                      previous
                      ));
    if (!by_result && by_resend) reuses_after_resend++;
    slot = settings.base + frame.seq % settings.window();
    if (env.model.slots[slot].count != 1) return;
    ledger.reuses++;
    if (generator.lacking(frame.flow, previous) != 0) ledger.reuses_with_lagging_worker++;
  endfunction

  // Tests
  task mix_traffic();
    setup_phase_flows();
    start_background();
    wait_phase("mixed traffic", budget, 1);
    finish_phase("mixed traffic");
  endtask

  // Both lanes carry frames of one slot nearly all the time
  task mix_pairs();
    pairs_shape   = 1;
    pair_gap_min  = 0;
    pair_gap_span = 4;
    setup_phase_flows();
    start_background();
    wait_phase("pair traffic", budget, 1);
    finish_phase("pair traffic");
  endtask

  task mix_reset();
    int unsigned rounds;
    int kinds[$] = '{0, 1, 2, 3};
    if (!$value$plusargs("resets=%d", rounds)) rounds = 3;
    kinds.shuffle();
    for (int round = 0; round < int'(rounds); round++) begin
      setup_phase_flows();
      start_background();
      wait_phase($sformatf("traffic before reset %0d", round), budget / 4 + $urandom % (budget / 4),
                 0);
      reset_in_traffic(kinds[round%4], round);
    end
    setup_phase_flows();
    start_background();
    wait_phase("traffic after the last reset", budget, 1);
    finish_phase("traffic after the last reset");
    env.monitor.allow_abandon = 0;
  endtask

  // Flows of a phase: one group of 64, one of two, one of one, the others
  // random, half of them starting a few windows before the sequence wrap. The
  // pair shape has four small groups on windows of 2 and 4, all near the wrap.
  task setup_phase_flows();
    int unsigned base = 0;
    int unsigned limit = SLOTS - FREE_SLOTS;
    int unsigned flows = pairs_shape ? PAIR_FLOWS : PHASE_FLOWS;
    spare_used = 0;
    for (int i = 0; i < int'(flows); i++) begin
      int unsigned left = flows - 1 - i;
      int unsigned log2_window = 1 + $urandom % (pairs_shape ? 2 : MAX_LOG2_WINDOW);
      int unsigned group;
      int flow;
      seq_t start;
      ina_flow_config settings;
      while (log2_window > 1 && base + (1 << log2_window) + 2 * left > limit) log2_window--;
      case (i)
        0: group = RANKS;
        1: group = 2;
        2: group = 1;
        default: group = 2 + $urandom % 40;
      endcase
      if (pairs_shape) group = 2 + $urandom % 7;
      start = seq_t'($urandom);
      if (i % 2 == 0 || pairs_shape) start = seq_t'(-(1 + $urandom % (3 << log2_window)));
      settings = mix_config(base, log2_window, group, start);
      base += settings.window();
      flow = new_flow_number();
      add_flow(flow, settings);
      last_op   = OP_SETUP;
      last_flow = flow;
    end
  endtask

  function ina_flow_config mix_config(int unsigned base, int unsigned log2_window,
                                      int unsigned group, seq_t start);
    ina_flow_config settings = new();
    settings.log2_window = log2_window;
    settings.group_size  = group;
    settings.contiguous  = $urandom % 3 != 0;
    settings.build_mask();
    settings.base = base;
    settings.group_tag = 8'($urandom);
    settings.start = start;
    return settings;
  endfunction

  task start_background();
    generator.contributions = 0;
    phase_teardowns = 0;
    shaping = 1;
    injecting = 1;
    control_running = 1;
    drains_abandoned = 0;
    shaper_stopped = 0;
    injector_stopped = 0;
    control_stopped = 0;
    fork
      shape_ready();
      inject_pairs();
      control_loop();
    join_none
    generator.running = 1;
  endtask

  task wait_phase(string what, int unsigned contributions, bit all_teardowns);
    longint unsigned start = tb_cycle;
    while ((generator.contributions < contributions ||
            (all_teardowns && phase_teardowns < teardowns_planned)) &&
           tb_cycle - start < finish_limit)
      cycles(1);
    ina_report::note($sformatf(
                     "%s: %0d contributions and %0d teardowns in %0d cycles",
                     what,
                     generator.contributions,
                     phase_teardowns,
                     tb_cycle - start
                     ));
    ina_report::check(
        generator.contributions >= contributions, $sformatf(
        "%s: %0d of %0d contributions sent", what, generator.contributions, contributions));
    if (all_teardowns)
      ina_report::check(phase_teardowns >= teardowns_planned, $sformatf(
                        "%s: %0d of %0d teardowns done", what, phase_teardowns, teardowns_planned));
  endtask

  // The workers finish what they started, then every check of the phase
  task finish_phase(string what);
    longint unsigned start;
    control_running = 0;
    while (!control_stopped) cycles(1);
    foreach (generator.flows[f]) if (!generator.flows[f].bounded) generator.flows[f].bound_here();

    start = tb_cycle;
    while (!(generator.finished() && generator.storm.size() == 0) && tb_cycle - start < finish_limit)
      cycles(1);
    injecting = 0;
    while (!injector_stopped) cycles(1);
    shaping = 0;
    while (!shaper_stopped) cycles(1);
    generator.running = 0;
    wait_lanes_bounded(what);
    wait_expected(what, RESULT_WAIT);
    cycles(300);

    check_workers_served();
    foreach (generator.flows[f]) check_flow_applied(f);
    check_flow_bits(what);
    env.registers.check_counters();
  endtask

  // Result port ready: always, random, or held low for a long stall
  task shape_ready();
    while (shaping) begin
      int unsigned pick = $urandom % 100;
      int unsigned length;
      int unsigned percent;
      int unsigned bubbles;
      if (pick < 45) begin
        percent = 100;
        length  = 100 + $urandom % 400;
      end else if (pick < 80) begin
        percent = 20 + $urandom % 75;
        length  = 100 + $urandom % 500;
      end else begin
        percent = 0;
        length  = 300 + $urandom % long_stall_max;
        long_stalls++;
      end
      env.result_ready.ready_percent = percent;

      // Now and then the lanes leave idle cycles before and inside frames
      bubbles = $urandom % 100 < 15 ? 10 : 0;
      for (int lane = 0; lane < 2; lane++) begin
        env.lanes[lane].gap_percent   = bubbles;
        env.lanes[lane].stall_percent = bubbles;
      end
      for (int i = 0; i < int'(length) && shaping; i++) begin
        stall_left = percent == 0 ? length - i : 0;
        stall_age  = percent == 0 ? i : 0;
        cycles(1);
        if (percent == 0) stalled_cycles++;
        if (bubbles != 0) bubble_cycles++;
      end
    end
    stall_left = 0;
    stall_age = 0;
    env.result_ready.ready_percent = 100;
    for (int lane = 0; lane < 2; lane++) begin
      env.lanes[lane].gap_percent   = 0;
      env.lanes[lane].stall_percent = 0;
    end
    shaper_stopped = 1;
  endtask

  // Frames that end on both lanes in one cycle
  task inject_pairs();
    while (injecting) begin
      ina_frame first;
      ina_frame second;
      int kind;
      cycles(pair_gap_min + $urandom % pair_gap_span);
      if (!injecting) break;
      generator.hold = 1;
      wait_lanes_bounded("lining up both lanes");
      kind = $urandom % 4;
      if (pairs_shape) kind = $urandom % 20 < 12 ? 0 : $urandom % 4;
      make_pair(kind, first, second);
      if (first != null) begin
        @(posedge env.lane_ports[0].clk);
        env.lanes[0].send(first);
        if (second != null) env.lanes[1].send(second);
        pairs_sent[kind]++;
        while (env.lanes[0].pending.size() != 0 || env.lanes[1].pending.size() != 0) cycles(1);
      end
      generator.hold = 0;
    end
    generator.hold   = 0;
    injector_stopped = 1;
  endtask

  function void make_pair(inout int kind, output ina_frame first, output ina_frame second);
    bit found = 0;
    first  = null;
    second = null;
    case (kind)
      0: found = pair_same_sequence(first, second);
      1: found = pair_bad_completion(first, second);
      2: found = pair_copy_and_new(first, second);
      default: ;
    endcase
    if (!found) begin
      kind  = 3;
      first = generator.twin_frame();
      if (first != null) second = first.copy();
    end
    if (first != null && second != null && $urandom % 2 == 1 && kind != 1) begin
      ina_frame swap = first;
      first  = second;
      second = swap;
    end
  endfunction

  // A ready worker's next contribution, handed out as the generator would
  function ina_frame take(ina_flow_workers workers, int index);
    int rank = workers.ready[index];
    ina_frame frame = new(workers.flow, workers.next_seq[rank], rank);
    workers.ready.delete(index);
    generator.values.fill(frame, workers.settings);
    frame.reserved = {7{$urandom}};
    workers.sent[workers.key(rank, frame.seq)] = frame;
    workers.sent_at[workers.key(rank, frame.seq)] = tb_cycle;
    workers.advance(rank);
    generator.contributions++;
    return frame;
  endfunction

  function void shuffled_flows(ref int flows[$]);
    flows.delete();
    foreach (generator.flows[f]) flows.push_back(f);
    flows.shuffle();
  endfunction

  // Two workers of one flow send the same sequence
  function bit pair_same_sequence(output ina_frame first, output ina_frame second);
    int flows[$];
    shuffled_flows(flows);
    foreach (flows[k]) begin
      ina_flow_workers workers = generator.flows[flows[k]];
      for (int i = 0; i < workers.ready.size(); i++)
      for (int j = i + 1; j < workers.ready.size(); j++) begin
        if (workers.next_seq[workers.ready[i]] != workers.next_seq[workers.ready[j]]) continue;
        first  = take(workers, j);
        second = take(workers, i);
        return 1;
      end
    end
    return 0;
  endfunction

  // The contribution that completes a slot, with a bad or malformed copy
  // before it, after it, or alone so that the worker sends it again on its
  // timer
  function bit pair_bad_completion(output ina_frame first, output ina_frame second);
    int flows[$];
    shuffled_flows(flows);
    foreach (flows[k]) begin
      ina_flow_workers workers = generator.flows[flows[k]];
      for (int i = 0; i < workers.ready.size(); i++) begin
        ina_frame frame;
        ina_frame bad;
        int rank = workers.ready[i];
        if (!completes(workers.flow, workers.next_seq[rank], rank)) continue;
        frame = take(workers, i);
        bad   = frame.copy();
        case ($urandom % 4)
          0: bad.beats = FRAME_BEATS - 1;
          1: bad.beats = FRAME_BEATS + 1 + $urandom % 2;
          default: bad.bad = 1;
        endcase
        case ($urandom % 3)
          0: begin
            first  = bad;
            second = frame;
          end
          1: begin
            first  = frame;
            second = bad;
          end
          default: begin
            first  = bad;
            second = null;
          end
        endcase
        return 1;
      end
    end
    return 0;
  endfunction

  // A copy of a frame whose result its worker lacks, against a new
  // contribution of the same flow, on the same slot where one is ready
  function bit pair_copy_and_new(output ina_frame first, output ina_frame second);
    ina_flow_workers workers;
    int unsigned window;
    int pick = -1;
    first = generator.copy_in_flight();
    if (first == null || !generator.flows.exists(int'(first.flow))) return 0;
    workers = generator.flows[int'(first.flow)];
    window  = workers.settings.window();
    for (int i = 0; i < workers.ready.size(); i++) begin
      if (workers.next_seq[workers.ready[i]] % window == first.seq % window) begin
        pick = i;
        break;
      end
    end
    if (pick < 0 && workers.ready.size() != 0) pick = $urandom % workers.ready.size();
    second = pick < 0 ? null : take(workers, pick);
    return 1;
  endfunction

  function bit completes(int flow, seq_t seq, int rank);
    ina_flow_config settings = env.model.flow_config[flow];
    ina_slot slot;
    rank_mask_t with_rank;
    if (settings == null || env.model.flow_state[flow] != FLOW_ACTIVE) return 0;
    slot = env.model.slots[settings.base+seq%settings.window()];
    with_rank = slot.bitmap;
    with_rank[rank] = 1'b1;
    return slot.state == SLOT_ACTIVE && slot.tag == seq && !slot.bitmap[rank] &&
        with_rank == settings.mask;
  endfunction

  // Control port: the only thread on the APB while traffic runs
  task control_loop();
    longint unsigned next_teardown = tb_cycle + 1000 + $urandom % 2000;
    while (control_running || (draining.size() != 0 && !drains_abandoned)) begin
      cycles(10 + $urandom % 120);
      if (drains_abandoned) break;
      if (draining.size() != 0) begin
        if ($urandom % 4 == 0) refused_while_draining();
        else poll_draining();
        continue;
      end
      if (!control_running) continue;
      if (phase_teardowns < teardowns_planned && tb_cycle >= next_teardown) begin
        teardown_in_traffic(1);
        // Now and then a second flow drains behind the first
        if ($urandom % 3 == 0 && phase_teardowns < teardowns_planned) begin
          teardown_in_traffic(1);
          double_teardowns++;
        end
        next_teardown = tb_cycle + 1500 + $urandom % 3000;
        continue;
      end
      if (can_clear_counters()) begin
        clear_counters_in_stall();
        continue;
      end
      case ($urandom % 7)
        0, 1: read_counter();
        2, 3: read_status();
        4, 5: interrupt_check();
        default: refused_setup();
      endcase
    end
    control_stopped = 1;
  endtask

  // A result packet waits on a port that has been stalled for a while and
  // stays so, so no packet counter can move while the clear is written. The
  // stall must be old, because the last beat before it is counted a few
  // cycles later. Drop counters are left alone, because commits go on.
  function bit can_clear_counters();
    return stall_age > QUIET_CYCLES && stall_left > 4 * QUIET_CYCLES &&
        env.result_port.tvalid === 1'b1 && cleared_stall != long_stalls;
  endfunction

  task clear_counters_in_stall();
    env.registers.write(REG_CNT_CLEAR, 32'hF00);
    env.registers.clear_baseline();
    for (int n = COUNTER_RESULT; n <= int'(COUNTER_INVALID); n++) counter_seen[n] = 0;
    quiet_clears++;
    cleared_stall = long_stalls;
    for (int n = COUNTER_RESULT; n <= int'(COUNTER_INVALID); n++) begin
      bit [31:0] value;
      env.registers.read(REG_CNT_BASE + 12'(4 * n), value);
      ina_report::check(value == 0, $sformatf(
                        "counter %0d reads %0d after a clear with the result port stalled", n, value
                        ));
    end
  endtask

  function longint unsigned counter_bound(int n);
    case (n)
      COUNTER_RESULT: return env.monitor.packets_seen[0] - env.registers.packets_at_clear[0];
      COUNTER_ABORTED: return env.monitor.packets_seen[2] - env.registers.packets_at_clear[2];
      COUNTER_RESEND: return env.monitor.packets_seen[1] - env.registers.packets_at_clear[1];
      COUNTER_INVALID: return env.monitor.invalid_seen - env.registers.invalid_at_clear;
      default: return env.model.drops[n];
    endcase
  endfunction

  // A counter never falls and never runs ahead of the events seen at the
  // ports. The malformed counter is left out of the bound, because a long
  // frame can be known as malformed before its tlast.
  task read_counter();
    int n = $urandom % COUNTERS;
    bit [31:0] value;
    env.registers.read(REG_CNT_BASE + 12'(4 * n), value);
    counter_reads++;
    ina_report::check(value >= counter_seen[n], $sformatf(
                      "counter %0d fell from %0d to %0d during traffic", n, counter_seen[n], value
                      ));
    counter_seen[n] = value;
    if (n == int'(DROP_MALFORMED) || n == int'(DROP_RESEND_FULL)) return;
    ina_report::check(longint'(value) <= counter_bound(n), $sformatf(
                      "counter %0d reads %0d during traffic, ahead of the %0d events seen",
                      n,
                      value,
                      counter_bound(
                          n
                      )
                      ));
  endtask

  // CMD_STATUS names the latest op, the flow bitmaps follow the ops
  task read_status();
    bit [31:0] value;
    bit [31:0] low;
    bit [31:0] high;
    bit [63:0] active;
    bit [63:0] drain_bits;
    bit [63:0] model_active = '0;
    bit [63:0] model_draining = '0;
    bit [31:0] expected = (last_status << 16) | (32'(last_flow & 'h3F) << 8) | (last_op << 4);
    env.registers.read(REG_CMD_STATUS, value);
    ina_report::check(value == expected, $sformatf(
                      "CMD_STATUS reads %08h during traffic, expected %08h", value, expected));
    env.registers.read(REG_FLOW_ACTIVE_LO, low);
    env.registers.read(REG_FLOW_ACTIVE_HI, high);
    active = {high, low};
    env.registers.read(REG_FLOW_DRAINING_LO, low);
    env.registers.read(REG_FLOW_DRAINING_HI, high);
    drain_bits = {high, low};
    for (int f = 0; f < int'(FLOWS); f++) begin
      model_active[f]   = env.model.flow_state[f] == FLOW_ACTIVE;
      model_draining[f] = env.model.flow_state[f] == FLOW_DRAINING;
    end
    status_reads++;
    ina_report::check(active == model_active && (drain_bits & ~model_draining) == 0, $sformatf(
                      "flows active %016h draining %016h during traffic, model %016h and %016h",
                      active,
                      drain_bits,
                      model_active,
                      model_draining
                      ));
  endtask

  // A new enable, then irq against status and enable before and after a W1C
  task interrupt_check();
    bit [31:0] value;
    bit [31:0] after;
    bit [ 2:0] clear = 3'($urandom);
    int_enable = 3'($urandom);
    env.registers.write(REG_INT_ENABLE, 32'(int_enable));
    env.registers.expect_read(REG_INT_ENABLE, 32'(int_enable), "INT_ENABLE during traffic");
    if (draining.size() != 0) return;
    env.registers.read(REG_INT_STATUS, value);
    check_irq(value, "after an INT_ENABLE write");
    env.registers.write(REG_INT_STATUS, 32'(clear));
    env.registers.read(REG_INT_STATUS, after);
    ina_report::check(after == (value & ~32'(clear)), $sformatf(
                      "INT_STATUS %08h after writing %0h to %08h", after, clear, value));
    check_irq(after, "after a W1C write");
  endtask

  // irq is a flop that changes with the status bits, and nothing fires here
  function void check_irq(bit [31:0] status, string what);
    bit expected = |(status[2:0] & int_enable);
    irq_checks++;
    ina_report::check(env.control_port.irq === expected, $sformatf(
                      "irq is %b %s, INT_STATUS %08h INT_ENABLE %0h",
                      env.control_port.irq,
                      what,
                      status,
                      int_enable
                      ));
  endfunction

  // Setup of an active flow, or of a range that another flow owns, is refused
  task refused_setup();
    ina_flow_config settings;
    setup_status_e status;
    int flows[$];
    int flow;
    shuffled_flows(flows);
    if (flows.size() == 0) return;
    if ($urandom % 2 == 0) begin
      flow = flows[0];
      settings = mix_config(configs[flow].base, configs[flow].log2_window, 2, seq_t'($urandom));
    end else begin
      flow = new_flow_number();
      settings = mix_config(configs[flows[0]].base, 1, 2, seq_t'($urandom));
    end
    if ($urandom % 2 == 0) env.registers.setup_flow(flow, settings, status);
    else refused_pair(flow, settings, flows[$urandom%flows.size()], status);
    ina_report::check(status != SETUP_OK, $sformatf(
                      "setup of flow %0d over a running flow accepted", flow));
    last_op = OP_SETUP;
    last_flow = flow;
    last_status = int'(status);
    refused_setups++;
  endtask

  // A teardown of a running flow written while the refused setup is still in
  // flight must itself be refused and leave the flow running
  task refused_pair(input int flow, input ina_flow_config settings, input int running,
                    output setup_status_e status);
    setup_status_e expected;
    bit [31:0] value;
    bit error;
    int unsigned polls = 0;
    env.registers.stage(settings);
    expected = env.model.setup(flow, settings);
    env.apb.write(REG_CMD, (OP_SETUP << 8) | flow, error);
    ina_report::check(!error, $sformatf("setup CMD write for flow %0d refused", flow));
    env.apb.write(REG_CMD, (OP_TEARDOWN << 8) | running, error);
    ina_report::check(error, $sformatf(
                      "teardown of flow %0d written while the setup of flow %0d was busy was accepted",
                      running,
                      flow
                      ));
    do begin
      env.registers.read(REG_CMD_STATUS, value);
      polls++;
    end while (value[0] && polls < env.registers.command_timeout);
    status = setup_status_e'(value[18:16]);
    ina_report::check(
        !value[0] && value[5:4] == OP_SETUP && value[13:8] == flow && status == expected, $sformatf(
        "CMD_STATUS %08h after a setup of flow %0d and a refused teardown, expected status %s",
        value,
        flow,
        expected.name()
        ));
    env.registers.check_op_interrupt(0, $sformatf("refused setup of flow %0d", flow));
  endtask

  // Teardown of a flow with half-full slots while the others run
  task teardown_in_traffic(bit set_up_again);
    int candidates[$];
    int flow;
    ina_flow_workers workers;
    ina_flow_config settings;
    bit accepted;
    int unsigned partial = 0;
    longint unsigned since_tlast;
    foreach (generator.flows[f]) if (generator.flows[f].ranks.size() >= 2) candidates.push_back(f);
    if (candidates.size() == 0) return;
    flow = candidates[$urandom%candidates.size()];
    workers = generator.flows[flow];
    settings = workers.settings;
    generator.remove_flow(flow);
    wait_flow_quiet(flow);
    if ($urandom % 2 == 0) make_partial(flow, workers, QUIET_CYCLES);
    else close_behind(flow, workers);

    for (int s = settings.base; s < int'(settings.base + settings.window()); s++)
      if (env.model.slots[s].state == SLOT_ACTIVE) partial++;
    since_tlast = probe.last_end.exists(flow) ? tb_cycle - probe.last_end[flow] : 0;
    env.registers.teardown_start(flow, accepted);
    ina_report::check(accepted, $sformatf("teardown of active flow %0d refused", flow));
    last_op = OP_TEARDOWN;
    last_flow = flow;
    last_status = 0;
    partial_slots += partial;
    phase_teardowns++;
    ina_report::note($sformatf(
                     "teardown of flow %0d with %0d partial slots, written %0d cycles after its last tlast, %0d flows still running",
                     flow,
                     partial,
                     since_tlast,
                     generator.flows.size()
                     ));
    if (!set_up_again) return;
    old_jobs[flow] = workers;
    draining.push_back(flow);
    drain_started[flow] = tb_cycle;
    send_while_draining(flow, workers);
  endtask

  // Old-job frames that end after the teardown op are dropped as inactive
  task send_while_draining(int flow, ina_flow_workers workers);
    int unsigned count = 1 + $urandom % 2;
    longint unsigned seen = probe.drain_seen;
    longint unsigned start = tb_cycle;
    seq_t span = furthest_sequence(workers) - workers.settings.start;
    for (int i = 0; i < int'(count); i++) begin
      ina_frame frame;
      bit [39:0] entry;
      if (span == 0) frame = make_frame(flow, workers.settings.start, workers.ranks[0]);
      else
        frame = make_frame(
            flow,
            workers.settings.start + seq_t'($urandom % span),
            workers.ranks[$urandom%workers.ranks.size()]
        );
      entry = probe.key(frame);
      probe.drain_keys[entry] = probe.drain_keys.exists(entry) ? probe.drain_keys[entry] + 1 : 1;
      probe.drain_sent++;
      send(frame);
    end
    while (probe.drain_seen < seen + count && tb_cycle - start < wait_limit) cycles(1);
  endtask

  // Frames of the flow that never reached a lane are lost on the way
  function void forget_frames(int flow);
    ina_frame keep[$];
    foreach (generator.extra[i])
    if (int'(generator.extra[i].flow) != flow) keep.push_back(generator.extra[i]);
    generator.extra = keep;
    keep.delete();
    foreach (generator.storm[i]) begin
      ina_frame frame = generator.storm[i];
      bit [39:0] entry = probe.key(frame);
      if (int'(frame.flow) != flow) begin
        keep.push_back(frame);
        continue;
      end
      if (probe.late_keys.exists(entry)) begin
        probe.late_keys[entry]--;
        if (probe.late_keys[entry] == 0) probe.late_keys.delete(entry);
        probe.late_sent--;
      end
    end
    generator.storm = keep;
    for (int lane = 0; lane < 2; lane++) begin
      ina_frame pending[$] = env.lanes[lane].pending;
      keep.delete();
      foreach (pending[i]) if (int'(pending[i].flow) != flow) keep.push_back(pending[i]);
      env.lanes[lane].pending = keep;
    end
  endfunction

  // Frames already on a lane end, and the flow's last tlast falls well
  // before the teardown write
  task wait_flow_quiet(int flow);
    longint unsigned start = tb_cycle;
    longint unsigned sent_before[2];
    bit busy_before[2];
    cycles(2);
    forget_frames(flow);
    for (int lane = 0; lane < 2; lane++) begin
      busy_before[lane] = env.lanes[lane].busy;
      sent_before[lane] = env.lanes[lane].frames_sent;
    end
    while (tb_cycle - start < wait_limit) begin
      bit quiet = 1;
      for (int lane = 0; lane < 2; lane++)
      if (busy_before[lane] && env.lanes[lane].frames_sent == sent_before[lane]) quiet = 0;
      if (quiet && (!probe.last_end.exists(
              flow
          ) || tb_cycle >= probe.last_end[flow] + QUIET_CYCLES))
        return;
      cycles(1);
    end
    ina_report::fail($sformatf(
                     "flow %0d still had frames on a lane after %0d cycles", flow, wait_limit));
  endtask

  // One more contribution ends two to five cycles before the teardown write.
  // Its tlast comes before the write, so the contribution must be applied.
  task close_behind(int flow, ina_flow_workers workers);
    longint unsigned commits_before;
    longint unsigned start;
    if (workers.ready.size() == 0) return;
    commits_before = probe.commits_of.exists(flow) ? probe.commits_of[flow] : 0;
    send(take(workers, $urandom % workers.ready.size()));
    start = tb_cycle;
    while ((probe.commits_of.exists(
        flow
    ) ? probe.commits_of[flow] : 0) == commits_before && tb_cycle - start < wait_limit)
      cycles(1);
    close_teardowns++;
    cycles($urandom % 4);
  endtask

  // Sends one more contribution when every slot of the flow is fresh or done
  task make_partial(int flow, ina_flow_workers workers, int unsigned margin);
    ina_flow_config  settings = workers.settings;
    longint unsigned commits_before;
    longint unsigned start;
    for (int s = settings.base; s < int'(settings.base + settings.window()); s++)
      if (env.model.slots[s].state == SLOT_ACTIVE) return;
    if (workers.ready.size() == 0) begin
      ina_report::note($sformatf("flow %0d has no ready worker to leave a slot half full", flow));
      return;
    end
    commits_before = probe.commits_of.exists(flow) ? probe.commits_of[flow] : 0;
    send(take(workers, $urandom % workers.ready.size()));
    start = tb_cycle;
    while ((probe.commits_of.exists(
        flow
    ) ? probe.commits_of[flow] : 0) == commits_before && tb_cycle - start < wait_limit)
      cycles(1);
    cycles(margin);
  endtask

  // Drained flows: flow bits, interrupt and TEARDOWN_FLOW, then each number
  // is set up again. Flows finish in the order of the draining list, because a
  // second teardown is only written while the first flow drains or after it.
  // A flow that still drained at the first bitmap read can finish before the
  // TEARDOWN_FLOW read or the W1C, so we read the bitmaps again behind both
  // and retire such a flow in this poll.
  task poll_draining();
    bit [31:0] low;
    bit [31:0] high;
    bit [63:0] active;
    bit [63:0] drain_bits;
    bit [31:0] value;
    bit [31:0] named_flow;
    int order[$];
    int finished[$];
    int still[$];
    int first_named = -1;
    int last_named;
    bit named = 0;
    env.registers.read(REG_FLOW_ACTIVE_LO, low);
    env.registers.read(REG_FLOW_ACTIVE_HI, high);
    active = {high, low};
    env.registers.read(REG_FLOW_DRAINING_LO, low);
    env.registers.read(REG_FLOW_DRAINING_HI, high);
    drain_bits = {high, low};
    foreach (draining[i]) begin
      int flow = draining[i];
      ina_report::check(!active[flow], $sformatf("flow %0d active while it drains", flow));
      if (!drain_bits[flow]) finished.push_back(flow);
      else if (tb_cycle - drain_started[flow] <= DRAIN_LIMIT) still.push_back(flow);
      else
        ina_report::fail($sformatf("flow %0d still draining after %0d cycles", flow, DRAIN_LIMIT));
    end
    order = draining;
    draining = still;
    if (finished.size() == 0) return;

    foreach (finished[i]) env.model.teardown_done(finished[i]);
    env.registers.read(REG_INT_STATUS, value);
    ina_report::check(
        value[INT_BIT_TEARDOWN_DONE], $sformatf(
        "INT_STATUS %08h lacks teardown_done once flow %0d is idle", value, finished[0]));
    check_irq(value, $sformatf("after the teardown of flow %0d", finished[0]));
    env.registers.read(REG_TEARDOWN_FLOW, named_flow);
    // The bit is left set at times, so that the interrupt checks see it
    if ($urandom % 2 == 0) env.registers.write(REG_INT_STATUS, INT_TEARDOWN_DONE);

    // Flows that finished behind the first bitmap read
    foreach (order[i]) if (!drain_bits[order[i]]) first_named = i;
    last_named = order.size() - 1;
    if (still.size() != 0) begin
      env.registers.read(REG_FLOW_DRAINING_LO, low);
      env.registers.read(REG_FLOW_DRAINING_HI, high);
      drain_bits = {high, low};
      for (int i = order.size() - 1; i > first_named; i--) begin
        if (drain_bits[order[i]]) last_named = i - 1;
      end
      draining.delete();
      foreach (still[i]) begin
        if (drain_bits[still[i]]) begin
          draining.push_back(still[i]);
        end else begin
          env.model.teardown_done(still[i]);
          finished.push_back(still[i]);
        end
      end
    end

    for (int i = first_named; i <= last_named; i++) if (named_flow == 32'(order[i])) named = 1;
    ina_report::check(named, $sformatf(
                      "TEARDOWN_FLOW reads %0d, drain order %p, flows %0d to %0d of it finished",
                      named_flow,
                      order,
                      first_named,
                      last_named
                      ));
    foreach (finished[i]) begin
      teardowns_done++;
      set_up_again(finished[i]);
    end
  endtask

  // Non-optional packets of the flow that the scoreboard still waits for
  function int unsigned packets_waiting(int flow);
    int unsigned count = 0;
    foreach (env.scoreboard.expected[key]) begin
      ina_packet waiting[$] = env.scoreboard.expected[key];
      foreach (waiting[i]) if (int'(waiting[i].flow) == flow && !waiting[i].optional) count++;
    end
    return count;
  endfunction

  // A flow whose aborted result waits behind a stalled port is still
  // draining when the op takes effect, so setup of its number is refused as
  // busy and setup of another number on its range as overlapping
  task refused_while_draining();
    int flow = draining[$urandom%draining.size()];
    ina_flow_config settings;
    setup_status_e status;
    int target = flow;
    if (stall_left < 4 * QUIET_CYCLES || packets_waiting(flow) == 0) return;
    settings = mix_config(configs[flow].base, 1, 2, seq_t'($urandom));
    if ($urandom % 2 == 0) target = new_flow_number();
    env.registers.setup_flow(target, settings, status);
    ina_report::check(
        status == (target == flow ? SETUP_BUSY : SETUP_OVERLAP), $sformatf(
        "setup of flow %0d on the range of draining flow %0d gave %s", target, flow, status.name()
        ));
    last_op = OP_SETUP;
    last_flow = target;
    last_status = int'(status);
    refused_while_drain++;
  endtask

  function seq_t furthest_sequence(ina_flow_workers workers);
    seq_t start = workers.settings.start;
    seq_t furthest = start;
    foreach (workers.ranks[i]) begin
      seq_t ahead = workers.next_seq[workers.ranks[i]] - start;
      if (ahead > furthest - start) furthest = workers.next_seq[workers.ranks[i]];
    end
    return furthest;
  endfunction

  // The flow number again on its range, starting at or beyond every sequence
  // that the old job sent, and late packets of the old job behind it
  task set_up_again(int flow);
    ina_flow_workers old = old_jobs[flow];
    ina_flow_config old_settings = old.settings;
    seq_t furthest = furthest_sequence(old);
    seq_t span = furthest - old_settings.start;
    int unsigned late = 4 + $urandom % 9;
    bit swap = !spare_used && $urandom % 3 == 0;
    ina_flow_config settings = mix_config(
        old_settings.base,
        1 + $urandom % old_settings.log2_window,
        1 + $urandom % RANKS,
        furthest + seq_t'($urandom % (2 * old_settings.window() + 1))
    );

    // Now and then the number moves to the spare slots and a new flow takes its range
    if (swap) begin
      settings.base = SLOTS - FREE_SLOTS;
      settings.log2_window = 1 + $urandom % 4;
      spare_used = 1;
      swaps++;
    end
    add_flow(flow, settings);
    last_op = OP_SETUP;
    last_flow = flow;
    last_status = 0;
    old_jobs.delete(flow);
    resetups_done++;
    if (swap) begin
      int other = new_flow_number();
      add_flow(other, mix_config(
               old_settings.base,
               1 + $urandom % old_settings.log2_window,
               1 + $urandom % RANKS,
               seq_t'($urandom)
               ));
      last_flow = other;
    end

    // The last sequence that the old job sent, then older ones
    if (span != 0) begin
      queue_late(make_frame(flow, furthest - 1, old.ranks[$urandom%old.ranks.size()]));
      late--;
    end

    foreach (old.sent[entry]) begin
      if (late == 0) break;
      if ($urandom % 2 == 0) continue;
      queue_late(old.sent[entry].copy());
      late--;
    end
    while (late != 0 && span != 0) begin
      seq_t seq = old_settings.start + seq_t'($urandom % span);
      queue_late(make_frame(flow, seq, old.ranks[$urandom%old.ranks.size()]));
      late--;
    end
  endtask

  function void queue_late(ina_frame frame);
    bit [39:0] entry = probe.key(frame);
    frame.bad = 0;
    probe.late_keys[entry] = probe.late_keys.exists(entry) ? probe.late_keys[entry] + 1 : 1;
    probe.late_sent++;
    generator.storm.push_back(frame);
  endfunction

  task check_flow_bits(string what);
    bit [31:0] low;
    bit [31:0] high;
    bit [63:0] active;
    bit [63:0] drain_bits;
    bit [63:0] model_active = '0;
    env.registers.read(REG_FLOW_ACTIVE_LO, low);
    env.registers.read(REG_FLOW_ACTIVE_HI, high);
    active = {high, low};
    env.registers.read(REG_FLOW_DRAINING_LO, low);
    env.registers.read(REG_FLOW_DRAINING_HI, high);
    drain_bits = {high, low};
    for (int f = 0; f < int'(FLOWS); f++) model_active[f] = env.model.flow_state[f] == FLOW_ACTIVE;
    ina_report::check(active == model_active && drain_bits == 0, $sformatf(
                      "%s: flows active %016h draining %016h, model %016h and none",
                      what,
                      active,
                      drain_bits,
                      model_active
                      ));
  endtask

  // Reset
  task reset_in_traffic(int kind, int round);
    string when = $sformatf("reset %0d", round);
    bit [31:0] value;
    bit found = 0;
    bit packet_open;
    longint unsigned start;
    longint unsigned edge_two;
    int idle_flow;
    ina_frame first_frames[2];
    string kind_names[4] = '{"mid-frame", "flow draining", "op in flight", "APB write in flight"};

    // The generator keeps both lanes busy while the other threads stop
    injecting = 0;
    while (!injector_stopped) cycles(1);
    drains_abandoned = 1;
    control_running  = 0;
    while (!control_stopped) cycles(1);
    shaping = 0;
    while (!shaper_stopped) cycles(1);

    case (kind)
      // Both lanes inside a frame and a result packet half sent
      0: begin
        start = tb_cycle;
        while (!found && tb_cycle - start < wait_limit) begin
          cycles(1);
          found = env.monitor.packet != null && env.monitor.result_beat >= 1 &&
              env.monitor.result_beat <= 6 && env.monitor.lane_beats[0].size() != 0 &&
              env.monitor.lane_beats[1].size() != 0;
        end
        ina_report::check(found, $sformatf(
                          "%s: no moment with both lanes and a result packet mid-frame", when));
      end
      // A flow drains behind a stalled result port
      1: begin
        teardown_in_traffic(0);
        env.result_ready.ready_percent = 0;
        cycles(50 + $urandom % 200);
      end
      // An APB write in its access phase
      3: begin
        env.control_port.psel = 1'b1;
        env.control_port.penable = 1'b0;
        env.control_port.pwrite = 1'b1;
        env.control_port.paddr = REG_INT_ENABLE;
        env.control_port.pwdata = 32'h7;
        env.control_port.pstrb = 4'hF;
        env.control_port.pprot = 3'h0;
        cycles(1);
        env.control_port.penable = 1'b1;
      end
      // A setup op in flight
      default: begin
        ina_flow_config settings = mix_config(SLOTS - FREE_SLOTS, 2, 3, seq_t'($urandom));
        bit error;
        idle_flow = new_flow_number();
        env.registers.stage(settings);
        env.apb.write(REG_CMD, (OP_SETUP << 8) | idle_flow, error);
        ina_report::check(!error, $sformatf("%s: setup CMD write refused", when));
      end
    endcase

    packet_open = env.monitor.packet != null;
    env.monitor.allow_abandon = 1;
    ina_report::note($sformatf(
                     "%s (%s): lanes busy %0d %0d, result %s at beat %0d, port ready %0d%%",
                     when,
                     kind_names[kind],
                     env.lanes[0].busy,
                     env.lanes[1].busy,
                     packet_open ? env.monitor.packet.describe() : "none",
                     env.monitor.result_beat,
                     env.result_ready.ready_percent
                     ));
    env.reset_port.rst_n = 1'b0;
    // Reset drops tvalid under a stalled beat, which the hold rule must not count
    env.monitor.previous_stalled = 1'b0;
    resets_done++;
    reset_violations = 0;
    fork
      watch_reset_ports(when);
    join_none

    // Everything in flight is gone
    cycles(1);
    env.apb.drive_idle();
    generator.running = 0;
    generator.hold = 0;
    generator.flows.delete();
    generator.extra.delete();
    generator.storm.delete();
    generator.tries.delete();
    for (int lane = 0; lane < 2; lane++) begin
      env.lanes[lane].pending.delete();
      env.lanes[lane].abort_frame = 1;
    end
    cycles(2);
    for (int lane = 0; lane < 2; lane++) env.monitor.lane_beats[lane].delete();
    forget_state();
    env.result_ready.ready_percent = 100;
    cycles($urandom % 6);

    // Edge 1 samples rst_n high, the block leaves reset on edge 2, and a
    // header presented from edge 2 on is taken on edge 4
    env.reset_port.rst_n = 1'b1;
    @(posedge env.result_port.clk);
    @(posedge env.result_port.clk);
    edge_two = tb_cycle;
    first_frames[0] = make_frame(new_flow_number(), seq_t'($urandom), $urandom % RANKS);
    first_frames[1] = make_frame($urandom % FLOWS, seq_t'($urandom), $urandom % RANKS);
    first_frames[1].bad = 1;
    env.lanes[0].send(first_frames[0]);
    env.lanes[1].send(first_frames[1]);
    @(negedge env.result_port.clk);
    env.apb.expect_no_wait = 1;
    env.apb.wait_limit = 16;
    env.registers.read(REG_ID, value);
    env.apb.expect_no_wait = 0;
    env.apb.wait_limit = 0;
    ina_report::check(value == ID_VALUE && env.apb.access_cycle == edge_two + 2, $sformatf(
                      "%s: ID read from the first cycle gave %08h in cycle %0d, the block left reset in %0d",
                      when,
                      value,
                      env.apb.access_cycle,
                      edge_two
                      ));

    start = tb_cycle;
    while (!(ledger.last_frame[0] != null && ledger.last_frame[1] != null) && tb_cycle - start < 200)
      cycles(1);
    for (int lane = 0; lane < 2; lane++) begin
      ina_frame seen = ledger.last_frame[lane];
      ina_report::check(seen != null && seen.end_cycle == edge_two + 10, $sformatf(
                        "%s: frame presented on lane %0d from edge 2 ended in cycle %0d, expected %0d",
                        when,
                        lane,
                        seen == null ? 0 : seen.end_cycle,
                        edge_two + 10
                        ));
    end
    ina_report::check(reset_violations == 0, $sformatf(
                      "%s: %0d port rules broken in reset", when, reset_violations));
    if (kind == 0)
      ina_report::check(env.monitor.packet != null, $sformatf(
                        "%s: the open result packet was not kept for the next first beat", when));

    // Registers at their reset values, counters with the two first-cycle drops
    foreach (map.entries[i]) begin
      ina_register_entry entry = map.entries[i];
      if (entry.address >= REG_CNT_BASE) continue;
      env.registers.expect_read(entry.address, entry.reset_value, $sformatf(
                                "%s: %s", when, entry.name));
    end
    ina_report::check(env.control_port.irq === 1'b0, $sformatf("%s: irq high after reset", when));
    cycles(8);
    env.registers.check_counters();
    ina_report::check(env.model.drops[DROP_INACTIVE] == 1 && env.model.drops[DROP_BAD] == 1,
                      $sformatf(
                      "%s: the model counts %0d inactive and %0d bad first-cycle frames",
                      when,
                      env.model.drops[DROP_INACTIVE],
                      env.model.drops[DROP_BAD]
                      ));
  endtask

  // While rst_n is low and up to the edge on which the block leaves reset
  task watch_reset_ports(string when);
    int unsigned edges_after_release = 0;
    forever begin
      @(posedge env.result_port.clk);
      if (env.reset_port.rst_n === 1'b1) edges_after_release++;
      if (edges_after_release > 2) break;
      if (env.lane_ports[0].tready !== 1'b0 || env.lane_ports[1].tready !== 1'b0 ||
          env.result_port.tvalid !== 1'b0 || env.control_port.pready !== 1'b0 ||
          env.control_port.irq !== 1'b0) begin
        reset_violations++;
        ina_report::fail($sformatf(
                         "%s, edge %0d after release: tready %b %b, m_axis_tvalid %b, pready %b, irq %b",
                         when,
                         edges_after_release,
                         env.lane_ports[0].tready,
                         env.lane_ports[1].tready,
                         env.result_port.tvalid,
                         env.control_port.pready,
                         env.control_port.irq
                         ));
      end
    end
  endtask

  // The testbench's view of the block after a reset
  function void forget_state();
    env.model.reset();
    env.model.clear_drops();
    env.scoreboard.clear();
    env.registers.clear_baseline();
    ledger.results.delete();
    ledger.early_resends.delete();
    ledger.completed_at.delete();
    ledger.applied.delete();
    ledger.resent_to.delete();
    ledger.resend_cycles.delete();
    ledger.last_frame[0] = null;
    ledger.last_frame[1] = null;
    probe.forget();
    configs.delete();
    draining.delete();
    drain_started.delete();
    old_jobs.delete();
    foreach (counter_seen[n]) counter_seen[n] = 0;
    int_enable  = 0;
    last_op     = 0;
    last_flow   = 0;
    last_status = 0;
  endfunction

  // What met in the run; a feature that never happened fails the test
  function void report_mix();
    ina_report::note($sformatf(
                     "mix: %0d same-slot pairs in one cycle (%0d both applied), %0d bad and %0d malformed frames that would have completed",
                     probe.same_slot_pairs,
                     probe.same_slot_applied,
                     probe.bad_would_complete,
                     probe.malformed_would_complete
                     ));
    ina_report::note($sformatf(
                     "mix: %0d contributions applied across the wrap, %0d retransmits after completion",
                     probe.wrapped_applied,
                     probe.retransmits
                     ));
    ina_report::note($sformatf(
                     "mix: injected pairs %0d same sequence, %0d bad completion, %0d copy and new, %0d twins",
                     pairs_sent[0],
                     pairs_sent[1],
                     pairs_sent[2],
                     pairs_sent[3]
                     ));
    ina_report::note($sformatf(
                     "mix: %0d long stalls, %0d cycles with the result port held low, %0d with lane bubbles, %0d counter clears in a stall, %0d reuses after a re-send only",
                     long_stalls,
                     stalled_cycles,
                     bubble_cycles,
                     quiet_clears,
                     reuses_after_resend
                     ));
    ina_report::note($sformatf(
                     "mix: %0d teardowns done (%0d right behind a tlast of the flow) with %0d partial slots, %0d set up again (%0d on other slots), %0d late packets sent, %0d committed, %0d sent while draining",
                     teardowns_done,
                     close_teardowns,
                     partial_slots,
                     resetups_done,
                     swaps,
                     probe.late_sent,
                     probe.late_seen,
                     probe.drain_sent
                     ));
    ina_report::note($sformatf(
                     "mix: %0d counter reads, %0d status reads, %0d irq checks, %0d refused setups (%0d against a draining flow), %0d double teardowns, %0d resets",
                     counter_reads,
                     status_reads,
                     irq_checks,
                     refused_setups,
                     refused_while_drain,
                     double_teardowns,
                     resets_done
                     ));
    ina_report::note($sformatf(
                     "mix: %0d malformed, %0d bad, %0d duplicate and %0d resend-full drops in the last phase",
                     env.model.drops[DROP_MALFORMED],
                     env.model.drops[DROP_BAD],
                     env.model.drops[DROP_DUPLICATE],
                     env.scoreboard.optional_outstanding
                     ));
    ina_report::check(probe.same_slot_applied != 0,
                      "mix: no two contributions of one slot ended on both lanes in one cycle");
    ina_report::check(probe.bad_would_complete != 0,
                      "mix: no bad frame would have completed a slot");
    ina_report::check(probe.wrapped_applied != 0,
                      "mix: nothing was applied across the sequence wrap");
    ina_report::check(probe.retransmits != 0, "mix: no retransmit after completion");
    ina_report::check(env.scoreboard.matched[KIND_ABORTED] != 0, "mix: no aborted result");
    ina_report::check(env.scoreboard.matched[KIND_RESEND] != 0, "mix: no re-send");
    ina_report::check(long_stalls != 0, "mix: no long stall of the result port");
    ina_report::check(resetups_done != 0 && probe.late_sent != 0,
                      "mix: no flow set up again with late packets of its old job");
    ina_report::check(probe.late_seen == probe.late_sent, $sformatf(
                      "mix: %0d late packets sent, %0d committed", probe.late_sent, probe.late_seen
                      ));
    ina_report::check(
        probe.drain_seen == probe.drain_sent, $sformatf(
        "mix: %0d packets sent while draining, %0d committed", probe.drain_sent, probe.drain_seen));
    ina_report::check(counter_reads != 0 && status_reads != 0 && irq_checks != 0,
                      "mix: no register traffic during the run");
  endfunction
endclass
