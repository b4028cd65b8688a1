// Top-level tests, selected by name

// Ill-conditioned groups: exponents over 60 binades, condition numbers up to 1e3
class ina_illcond_values extends ina_value_policy;
  int unsigned lowest_exponent = 97;
  int unsigned binades = 60;
  real min_log_condition = 0.0;
  real max_log_condition = 3.0;
  fp32_t group_values[bit [31:0]][RANKS][ELEMENTS];
  int unsigned served[bit [31:0]];

  virtual function void fill(ina_frame frame, ina_flow_config settings);
    bit [31:0] key = {frame.flow, frame.seq};
    int position = 0;
    if (!group_values.exists(key)) make_group(key, settings);
    for (int r = 0; r < int'(frame.rank); r++) if (settings.mask[r]) position++;
    frame.values = group_values[key][position];
    served[key]++;
    if (served[key] == $countones(settings.mask)) begin
      group_values.delete(key);
      served.delete(key);
    end
  endfunction

  virtual function void make_group(bit [31:0] key, ina_flow_config settings);
    int unsigned group = $countones(settings.mask);
    for (int i = 0; i < int'(ELEMENTS); i++) begin
      real partial = 0.0;
      real magnitude = 0.0;
      real condition;
      real target;
      int unsigned closer = $urandom % group;
      for (int r = 0; r < int'(group); r++) begin
        fp32_t value;
        if (r == int'(closer) && group > 1) continue;
        value = fp32_random(lowest_exponent, lowest_exponent + binades - 1);
        group_values[key][r][i] = value;
        partial += fp32_to_real(value);
        magnitude += fp32_to_real(value) < 0.0 ? -fp32_to_real(value) : fp32_to_real(value);
      end
      if (group == 1) continue;

      // The last value cancels most of the others, leaving sum = |values| / condition
      condition = 10.0 ** (min_log_condition +
                           ($urandom % 1001) / 1000.0 * (max_log_condition - min_log_condition));
      target = (magnitude + (partial < 0.0 ? -partial : partial)) / condition;
      if ($urandom % 2 == 1) target = -target;
      group_values[key][closer][i] = real_to_fp32(target - partial);
    end
  endfunction
endclass

// Sums whose rounded result depends on the summation order: condition
// numbers near 1/eps, or magnitudes at which a phase can overflow
class ina_order_values extends ina_illcond_values;
  function new();
    min_log_condition = 5.0;
    max_log_condition = 9.0;
  endfunction

  virtual function void make_group(bit [31:0] key, ina_flow_config settings);
    int unsigned group = $countones(settings.mask);
    if ($urandom % 3 != 0) begin
      super.make_group(key, settings);
      return;
    end
    for (int r = 0; r < int'(group); r++)
    for (int i = 0; i < int'(ELEMENTS); i++) group_values[key][r][i] = fp32_random(244, 254);
  endfunction
endclass

// Lockstep workers that take turns by worker rather than by flow. Every ready
// worker of every flow is equally likely to send next, so a flow's share of
// the lanes grows with its group.
class ina_worker_turn_generator extends ina_worker_generator;
  virtual function bit choose_worker(output ina_flow_workers workers, output int rank);
    int unsigned ready_total = 0;
    int unsigned pick;

    foreach (flows[f]) ready_total += flows[f].ready.size();
    if (ready_total == 0) return 0;

    // Walk the flows to the picked worker
    pick = $urandom % ready_total;
    foreach (flows[f]) begin
      if (pick < flows[f].ready.size()) begin
        workers = flows[f];
        break;
      end
      pick -= flows[f].ready.size();
    end
    rank = workers.ready[pick];
    workers.ready.delete(pick);
    return 1;
  endfunction
endclass

class ina_tests;
  ina_env env;
  int unsigned next_base;
  int next_flow;
  ina_flow_config configs[int];
  bit reserved_flows[int];
  int unsigned counter_checks;
  // Lane deassertions and cycles counted when the budget was reached
  longint unsigned budget_ready_low[2];
  longint unsigned budget_cycles;
  longint unsigned budget_reached_at;

  function new(ina_env env);
    this.env = env;
  endfunction

  task cycles(int unsigned count);
    env.cycles(count);
  endtask

  // Reset with every port idle, then the two synchronizer cycles
  task reset_block(int unsigned length = 6);
    env.reset_port.rst_n = 1'b0;
    env.monitor.flush();
    cycles(length);
    env.reset_port.rst_n = 1'b1;
    cycles(4);
    env.model.reset();
    env.model.clear_drops();
    env.scoreboard.clear();
    env.registers.clear_baseline();
    next_base = 0;
    configs.delete();
  endtask

  task run(string name);
    string path;
    bit found;
    if ($value$plusargs("dump=%s", path)) env.open_dump(path);
    dispatch(name, found);
    if (!found) ina_report::fail($sformatf("unknown test %s", name));
    report_outcomes();
    env.scoreboard.final_check();
    env.close_dump();
  endtask

  function void report_outcomes();
    string line = "commits:";
    foreach (env.monitor.outcomes[outcome])
    line = {line, $sformatf(" %s %0d", outcome.name(), env.monitor.outcomes[outcome])};
    $display("%s", line);
  endfunction

  virtual task dispatch(input string name, output bit found);
    found = 1;
    case (name)
      "smoke": smoke();
      "lockstep": lockstep();
      "latency": latency();
      "burst": burst();
      "corner": corner();
      "illcond": illcond();
      "order": order();
      "mix_traffic": ina_mix_tests::launch(env, name);
      "mix_reset": ina_mix_tests::launch(env, name);
      "mix_pairs": ina_mix_tests::launch(env, name);
      "teardown_traffic", "teardown_resend", "teardown_stalled", "teardown_c4", "setup_draining", "stale_job", "regs",
          "reset_traffic": begin
        ina_ctrl_tests control = new(env);
        control.run(name);
      end
      default: found = 0;
    endcase
  endtask

  // Flow helpers
  function ina_flow_config make_config(int unsigned log2_window, int unsigned group_size,
                                       bit contiguous = 1);
    ina_flow_config settings = new();
    if (!settings.randomize()) ina_report::fail("flow configuration does not randomize");
    settings.log2_window = log2_window;
    settings.group_size  = group_size;
    settings.contiguous  = contiguous;
    settings.build_mask();
    settings.base = next_base;
    next_base += settings.window();
    return settings;
  endfunction

  function int new_flow_number();
    int flow;
    do flow = $urandom % FLOWS; while (configs.exists(flow) || reserved_flows.exists(flow));
    return flow;
  endfunction

  task add_flow(int flow, ina_flow_config settings, bit to_generator = 1);
    configs[flow] = settings;
    env.setup_flow(flow, settings);
    if (to_generator) env.generator.add_flow(flow, settings);
    ina_report::note($sformatf("flow %0d: %s", flow, settings.describe()));
  endtask

  function ina_frame make_frame(int flow, seq_t seq, int rank);
    ina_frame frame = new(flow, seq, rank);
    frame.fill_random();
    frame.reserved = {7{$urandom}};
    return frame;
  endfunction

  function void send(ina_frame frame, int lane = -1);
    if (lane < 0) lane = $urandom % 2;
    env.lanes[lane].send(frame);
  endfunction

  task wait_lanes();
    while (!env.lanes_idle()) cycles(1);
  endtask

  task wait_results();
    wait_lanes();
    while (!env.scoreboard.idle()) cycles(1);
  endtask

  function int slot_of(int flow, seq_t seq);
    return configs[flow].base + (seq % configs[flow].window());
  endfunction

  // Checks of the model against rules that the specification states outright
  function void expect_model(int flow, seq_t seq, int element, fp32_t value, string rule);
    ina_slot slot = env.model.slots[slot_of(flow, seq)];
    if (!slot.stored_valid || slot.stored_seq != seq) begin
      ina_report::fail($sformatf("model holds no result of flow %0d seq %0d for %s", flow, seq, rule
                       ));
      return;
    end
    ina_report::check(slot.stored_data[element] == value, $sformatf(
                      "model: %s, flow %0d seq %0d element %0d is %08h, rule gives %08h",
                      rule,
                      flow,
                      seq,
                      element,
                      slot.stored_data[element],
                      value
                      ));
  endfunction

  function void expect_model_invalid(int flow, seq_t seq, bit invalid, string rule);
    ina_slot slot = env.model.slots[slot_of(flow, seq)];
    ina_report::check(
        slot.stored_valid && slot.stored_seq == seq && slot.stored_invalid == invalid, $sformatf(
        "model: %s, flow %0d seq %0d invalid flag should be %0d", rule, flow, seq, invalid));
  endfunction

  // Random traffic helpers
  task run_generator(longint unsigned budget, string latency_name, int unsigned latency_limit,
                     bit enforce_latency, bit count_ready);
    longint unsigned beats_before[2];
    longint unsigned start_cycle;
    longint unsigned traffic_cycles;
    env.scoreboard.latency = new(latency_name, latency_limit, enforce_latency);
    env.generator.budget = budget;
    env.generator.contributions = 0;
    foreach (beats_before[l]) beats_before[l] = env.monitor.beats_seen[l];
    if (count_ready) env.monitor.start_ready_count();
    start_cycle = tb_cycle;
    env.generator.running = 1;
    while (env.generator.contributions < budget) cycles(1);
    traffic_cycles = tb_cycle - start_cycle;
    budget_ready_low = env.monitor.ready_low_with_valid;
    budget_cycles = env.monitor.counted_cycles;
    budget_reached_at = tb_cycle;
    ina_report::note($sformatf(
                     "%0d contributions in %0d cycles, lane load %0.3f and %0.3f beats a cycle",
                     env.generator.contributions,
                     traffic_cycles,
                     real'(env.monitor.beats_seen[0] - beats_before[0]) / traffic_cycles,
                     real'(env.monitor.beats_seen[1] - beats_before[1]) / traffic_cycles
                     ));
    // Ready is counted until every frame has gone and every result has left
    env.drain();
    env.monitor.count_ready = 0;
    env.generator.running   = 0;
    ina_report::note($sformatf(
                     "%0d contributions sent in all, %0d results",
                     env.generator.contributions,
                     env.model.completed
                     ));
    env.scoreboard.latency.report();
  endtask

  function void check_ready(bit enforce);
    for (int lane = 0; lane < 2; lane++) begin
      string line = $sformatf(
          "lane %0d tready low in %0d of %0d cycles (%0d with tvalid high)",
          lane,
          env.monitor.ready_low[lane],
          env.monitor.counted_cycles,
          env.monitor.ready_low_with_valid[lane]
      );
      if (env.monitor.first_ready_low[lane].size() != 0) begin
        line = {line, ", first at cycle"};
        for (int i = 0; i < env.monitor.first_ready_low[lane].size(); i++)
        line = {line, $sformatf(" %0d", env.monitor.first_ready_low[lane][i])};
      end
      if (enforce) ina_report::check(env.monitor.ready_low[lane] == 0, line);
      ina_report::note(line);
    end
  endfunction

  // Tests
  task smoke();
    ina_flow_config settings = make_config(1, 2);
    settings.start = 0;
    add_flow(3, settings);
    env.generator.limit_sequences(6);
    run_generator(12, "smoke", 80, 0, 0);
    ina_report::check(env.scoreboard.matched[0] == 6, $sformatf(
                      "smoke expected 6 results, saw %0d", env.scoreboard.matched[0]));
  endtask

  // Eight flows from 2 to 64 workers, both lanes busy all the time
  task lockstep();
    int unsigned groups[8];
    int unsigned log2_windows[8];
    int unsigned budget;
    string shape;
    string window_shape;
    string pick;
    if (!$value$plusargs("contributions=%d", budget)) budget = 4000;
    if (!$value$plusargs("groups=%s", shape)) shape = "mixed";
    if (!$value$plusargs("windows=%s", window_shape)) window_shape = "small";
    if (!$value$plusargs("pick=%s", pick)) pick = "flows";
    case (window_shape)
      "small", "large": ;
      default: begin
        ina_report::fail($sformatf("unknown lockstep window shape %s", window_shape));
        return;
      end
    endcase
    case (pick)
      "flows":   ;
      "workers": use_worker_turns();
      default: begin
        ina_report::fail($sformatf("unknown lockstep pick %s", pick));
        return;
      end
    endcase
    case (shape)
      "mixed": begin
        groups = '{2, 64, 0, 0, 0, 0, 0, 0};
        for (int i = 2; i < 8; i++) groups[i] = 3 + $urandom % 46;
      end
      // Two-worker groups load the egress to 8/9 at line rate
      "pairs":  groups = '{default: 2};
      "wide":   groups = '{default: 64};
      "ladder": groups = '{2, 3, 4, 8, 16, 32, 48, 64};
      default: begin
        ina_report::fail($sformatf("unknown lockstep group shape %s", shape));
        return;
      end
    endcase
    groups.shuffle();
    if (window_shape == "large") draw_large_windows(log2_windows);
    foreach (groups[i]) begin
      ina_flow_config settings;
      if (window_shape == "large")
        settings = make_config(log2_windows[i], groups[i], $urandom % 4 != 0);
      else settings = make_config(1 + $urandom % 4, groups[i], $urandom % 4 != 0);
      // One flow crosses the sequence wrap
      if (i == 0) settings.start = seq_t'(-(3 * settings.window()));
      add_flow(new_flow_number(), settings);
    end
    run_generator(budget, "lockstep", 128, 1, 1);
    check_ready(1);
    check_lockstep(budget);
    env.registers.check_counters();
  endtask

  // Windows of 64 and 32, and six of 2 to 16 in the 32 slots left over
  function void draw_large_windows(output int unsigned log2_windows[8]);
    int unsigned spare;
    log2_windows[0] = MAX_LOG2_WINDOW;
    log2_windows[1] = MAX_LOG2_WINDOW - 1;
    spare = SLOTS - (1 << log2_windows[0]) - (1 << log2_windows[1]);
    for (int i = 2; i < 8; i++) begin
      // Leave the smallest window for every flow still to come
      int unsigned room = spare - 2 * (7 - i);
      int unsigned log2_largest = room >= 16 ? 4 : room >= 8 ? 3 : room >= 4 ? 2 : 1;
      log2_windows[i] = 1 + $urandom % log2_largest;
      spare -= 1 << log2_windows[i];
    end
    log2_windows.shuffle();
  endfunction

  // Swap in the generator that picks the next contribution by worker
  function void use_worker_turns();
    ina_worker_turn_generator turns = new();
    env.use_generator(turns);
  endfunction

  // Counts and figures of a lockstep run
  function void check_lockstep(int unsigned budget);
    longint unsigned expected_results = 0;
    longint unsigned results_matched;
    longint unsigned commits = 0;
    ina_latency_stats latency = env.scoreboard.latency;
    longint unsigned latency_total = 0;
    int unsigned latency_min = 0;
    int unsigned steady_max = 0;
    int unsigned steady_misses = 0;
    int unsigned tail_max = 0;
    int unsigned tail_misses = 0;

    foreach (env.generator.flows[f]) begin
      ina_flow_workers workers = env.generator.flows[f];
      int unsigned group = workers.ranks.size();
      ina_report::check(workers.contributions % group == 0, $sformatf(
                        "flow %0d sent %0d contributions, not whole sequences of %0d",
                        f,
                        workers.contributions,
                        group
                        ));
      expected_results += workers.contributions / group;
    end
    foreach (env.monitor.outcomes[outcome]) begin
      commits += env.monitor.outcomes[outcome];
      if (outcome != OUTCOME_NEW && outcome != OUTCOME_COMPLETE)
        ina_report::fail($sformatf(
                         "lockstep traffic had %0d commits classified %s",
                         env.monitor.outcomes[outcome],
                         outcome.name()
                         ));
    end
    ina_report::check(env.generator.contributions >= budget, $sformatf(
                      "%0d contributions sent, %0d asked for", env.generator.contributions, budget
                      ));
    ina_report::check(commits == env.generator.contributions, $sformatf(
                      "%0d contributions sent, %0d committed", env.generator.contributions, commits
                      ));
    results_matched = env.scoreboard.matched[KIND_RESULT];
    ina_report::check(
        results_matched == expected_results && env.model.completed == expected_results, $sformatf(
        "%0d results expected from the workers, model made %0d, %0d matched",
        expected_results,
        env.model.completed,
        results_matched
        ));
    ina_report::check(
        env.scoreboard.matched[KIND_RESEND] == 0 && env.scoreboard.matched[KIND_ABORTED] == 0,
        "lockstep traffic made re-sends or aborted results");

    if (latency.samples.size() != 0) latency_min = latency.samples[0];
    foreach (latency.samples[i]) begin
      latency_total += latency.samples[i];
      if (latency.samples[i] < latency_min) latency_min = latency.samples[i];
      if (latency.reference_cycles[i] < budget_reached_at) begin
        if (latency.samples[i] > steady_max) steady_max = latency.samples[i];
        if (latency.samples[i] > latency.limit) steady_misses++;
      end else begin
        if (latency.samples[i] > tail_max) tail_max = latency.samples[i];
        if (latency.samples[i] > latency.limit) tail_misses++;
      end
    end
    $display("line rate: %0d contributions, %0d results, lane deassertions %0d and %0d",
             env.generator.contributions, latency.samples.size(),
             env.monitor.ready_low_with_valid[0], env.monitor.ready_low_with_valid[1]);
    $display(
        "line rate: %0d and %0d of them in the first %0d cycles, before the budget was reached",
        budget_ready_low[0], budget_ready_low[1], budget_cycles);
    $display("line rate: tready low %0d and %0d of %0d cycles", env.monitor.ready_low[0],
             env.monitor.ready_low[1], env.monitor.counted_cycles);
    $display("line rate: latency min %0d mean %0.1f max %0d cycles, %0d over %0d", latency_min,
             latency.samples.size() == 0 ? 0.0 : real'(latency_total) / latency.samples.size(),
             latency.maximum(), latency.misses, latency.limit);
    $display("line rate: completed before the budget was reached, max %0d cycles, %0d over %0d",
             steady_max, steady_misses, latency.limit);
    $display("line rate: completed after the budget was reached, max %0d cycles, %0d over %0d",
             tail_max, tail_misses, latency.limit);
  endfunction

  task latency();
    int flows[4];
    int unsigned groups[4] = '{1, 2, 5, 64};
    seq_t next[int];
    int unsigned trials;
    int unsigned budget;
    if (!$value$plusargs("trials=%d", trials)) trials = 40;
    if (!$value$plusargs("contributions=%d", budget)) budget = 3000;

    // Unloaded: the completing contribution meets an idle block
    foreach (groups[i]) begin
      ina_flow_config settings = make_config(1 + $urandom % 2, groups[i]);
      flows[i] = new_flow_number();
      add_flow(flows[i], settings, 0);
      next[flows[i]] = settings.start;
    end
    env.scoreboard.latency = new("unloaded", 80, 1);
    for (int trial = 0; trial < int'(trials); trial++) begin
      int flow = flows[$urandom%4];
      ina_flow_config settings = configs[flow];
      int ranks[$];
      for (int r = 0; r < int'(RANKS); r++) if (settings.mask[r]) ranks.push_back(r);
      ranks.shuffle();
      for (int i = 0; i + 1 < ranks.size(); i++) send(make_frame(flow, next[flow], ranks[i]));
      wait_lanes();
      cycles(150);
      send(make_frame(flow, next[flow], ranks[ranks.size()-1]));
      wait_results();
      cycles(20);
      next[flow] = next[flow] + 1;
    end
    env.scoreboard.latency.report();

    // Saturated: lockstep traffic on eight more flows
    for (int i = 0; i < 8; i++) begin
      int unsigned group = i == 0 ? 2 : i == 1 ? 64 : 2 + $urandom % 40;
      add_flow(new_flow_number(), make_config(1 + $urandom % 3, group));
    end
    run_generator(budget, "saturated", 128, 1, 1);
    check_ready(0);
  endtask

  // Both lanes complete two-worker slots back to back
  task burst();
    int flows[$];
    for (int i = 0; i < 8; i++) begin
      ina_flow_config settings = make_config(4, 2);
      flows.push_back(new_flow_number());
      add_flow(flows[i], settings, 0);
    end
    for (int round = 0; round < 2; round++) begin
      int order[$];
      for (int rank = 0; rank < 2; rank++) begin
        foreach (flows[i]) for (int s = 0; s < 16; s++) order.push_back(i * 16 + s);
        order.shuffle();
        if (rank == 1) begin
          env.scoreboard.latency = new($sformatf("burst round %0d", round), 128, 0);
          env.monitor.start_ready_count();
        end
        foreach (order[k]) begin
          int   flow = flows[order[k]/16];
          seq_t seq = configs[flow].start + seq_t'(round * 16 + order[k] % 16);
          send(make_frame(flow, seq, rank), k % 2);
        end
        order.delete();
        wait_results();
        cycles(100);
      end
      env.monitor.count_ready = 0;
      env.scoreboard.latency.report();
      check_ready(0);
    end
  endtask

  // Numeric corner cases with their rules checked on the model as well
  task corner();
    int flow_four = new_flow_number();
    int flow_one;
    int flow_twelve;
    ina_flow_config four;
    ina_flow_config one;
    ina_flow_config twelve;
    seq_t s;
    ina_frame frame;
    ina_frame frames[$];

    four = make_config(1, 4);
    add_flow(flow_four, four, 0);
    flow_one = new_flow_number();
    one = make_config(1, 1);
    add_flow(flow_one, one, 0);
    flow_twelve = new_flow_number();
    twelve = make_config(1, 12);
    add_flow(flow_twelve, twelve, 0);
    s = four.start;

    // All -0 gives -0
    for (int r = 0; r < 4; r++) begin
      frame = make_frame(flow_four, s, r);
      frame.fill_constant(FP32_NEG_ZERO);
      send(frame);
    end
    wait_results();
    for (int i = 0; i < int'(ELEMENTS); i++)
      expect_model(flow_four, s, i, FP32_NEG_ZERO, "sum of -0 is -0");

    // Mixed zeros give +0
    frames.delete();
    for (int r = 0; r < 4; r++) begin
      frame = make_frame(flow_four, s + 1, r);
      foreach (frame.values[i]) frame.values[i] = (i + r) % 4 == 0 ? FP32_POS_ZERO : FP32_NEG_ZERO;
      frames.push_back(frame);
    end
    foreach (frames[r]) send(frames[r]);
    wait_results();
    for (int i = 0; i < int'(ELEMENTS); i++)
      expect_model(flow_four, s + 1, i, FP32_POS_ZERO, "mixed zeros give +0");

    // inf - inf in the last element group
    for (int r = 0; r < 4; r++) begin
      frame = make_frame(flow_four, s + 2, r);
      frame.values[50] = r == 0 ? FP32_POS_INF : r == 1 ? FP32_NEG_INF : fp32_random(120, 130);
      frame.values[63] = r == 2 ? FP32_POS_INF : r == 3 ? FP32_NEG_INF : fp32_random(120, 130);
      send(frame, r % 2);
    end
    wait_results();
    expect_model(flow_four, s + 2, 50, FP32_QNAN, "inf - inf is the canonical NaN");
    expect_model(flow_four, s + 2, 63, FP32_QNAN, "inf - inf is the canonical NaN");
    expect_model_invalid(flow_four, s + 2, 1, "a NaN element sets invalid");

    // Re-send after completion repeats the flag, then again from the next generation
    send(make_frame(flow_four, s + 2, 1));
    wait_results();

    // inf - inf in the first group, NaN inputs with payloads
    for (int r = 0; r < 4; r++) begin
      frame = make_frame(flow_four, s + 3, r);
      frame.values[0] = r == 1 ? FP32_POS_INF : r == 2 ? FP32_NEG_INF : fp32_random(1, 254);
      frame.values[7] = r == 3 ? 32'h7F80_0001 : fp32_random(1, 254);
      frame.values[40] = r == 0 ? 32'hFFC1_2345 : fp32_random(1, 254);
      send(frame);
    end
    wait_results();
    expect_model(flow_four, s + 3, 0, FP32_QNAN, "inf - inf is the canonical NaN");
    expect_model(flow_four, s + 3, 7, FP32_QNAN, "a NaN input gives the canonical NaN");
    expect_model(flow_four, s + 3, 40, FP32_QNAN, "a NaN input gives the canonical NaN");

    // Next generation of the slot of s + 2, then a late retransmit of s + 2
    for (int r = 0; r < 3; r++) send(make_frame(flow_four, s + 4, r));
    wait_lanes();
    send(make_frame(flow_four, s + 2, 3));
    wait_lanes();
    send(make_frame(flow_four, s + 4, 3));
    wait_results();

    // Subnormal inputs and sums
    for (int r = 0; r < 4; r++) begin
      frame = make_frame(flow_four, s + 5, r);
      foreach (frame.values[i]) frame.values[i] = fp32_random_subnormal();
      frame.values[0] = 32'h0000_0001;
      frame.values[1] = r < 2 ? FP32_MIN_NORMAL : 32'h8000_0001;
      frame.values[2] = r == 0 ? 32'h0080_0003 : r == 1 ? 32'h8080_0000 : fp32_random_subnormal();
      send(frame);
    end
    wait_results();
    expect_model(flow_four, s + 5, 0, 32'h0000_0004, "four smallest subnormals sum exactly");

    // Overflow of a partial sum stays infinite: commit order fixed on one lane
    for (int r = 0; r < 12; r++) begin
      frame = make_frame(flow_twelve, twelve.start, r);
      foreach (frame.values[i])
      frame.values[i] = r < 8 ? FP32_MAX_FINITE : {1'b1, FP32_MAX_FINITE[30:0]};
      frame.values[5] = r < 8 ? {1'b1, FP32_MAX_FINITE[30:0]} : FP32_MAX_FINITE;
      send(frame, 0);
    end
    wait_results();
    expect_model(flow_twelve, twelve.start, 0, FP32_POS_INF,
                 "an overflowed partial sum stays infinite");
    expect_model(flow_twelve, twelve.start, 5, FP32_NEG_INF,
                 "an overflowed partial sum stays infinite");

    // Order-sensitive sums with both lanes ending in one cycle
    for (int round = 0; round < 6; round++) begin
      seq_t seq = twelve.start + seq_t'(1 + round);
      frames.delete();
      for (int r = 0; r < 12; r++) begin
        frame = make_frame(flow_twelve, seq, r);
        frame.fill_random(100 + round * 4, 130 + round * 4);
        frames.push_back(frame);
      end
      frames.shuffle();
      foreach (frames[k]) send(frames[k], k % 2);
      wait_results();
    end

    // One worker: the result is its contribution
    for (int k = 0; k < 4; k++) begin
      frame = make_frame(flow_one, one.start + seq_t'(k), 0);
      frame.fill_random(1, 254);
      if (k == 1) frame.values[9] = FP32_NEG_ZERO;
      if (k == 2) frame.values[33] = 32'hFFC0_0001;
      send(frame);
      wait_results();
      foreach (frame.values[i])
      if (!fp32_is_nan(frame.values[i]))
        expect_model(flow_one, one.start + seq_t'(k), i, frame.values[i],
                     "one worker gives its contribution");
      expect_model_invalid(flow_one, one.start + seq_t'(k), k == 2, "a NaN element sets invalid");
    end
  endtask

  // Results that tell the commit order, the phase rotation and the fold apart
  task order();
    ina_order_values values = new();
    int unsigned groups[6] = '{5, 6, 9, 13, 24, 64};
    int unsigned budget;
    if (!$value$plusargs("contributions=%d", budget)) budget = 3000;
    env.generator.values = values;
    foreach (groups[i]) add_flow(new_flow_number(), make_config(1 + $urandom % 2, groups[i]));
    run_generator(budget, "order", 128, 0, 0);
  endtask

  task illcond();
    ina_illcond_values values = new();
    int unsigned groups[8] = '{2, 3, 7, 16, 33, 64, 5, 12};
    int unsigned budget;
    if (!$value$plusargs("contributions=%d", budget)) budget = 3000;
    env.generator.values = values;
    foreach (groups[i]) add_flow(new_flow_number(), make_config(1 + $urandom % 3, groups[i]));
    run_generator(budget, "illcond", 128, 0, 0);
  endtask
endclass
