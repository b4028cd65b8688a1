// Loss, duplicate and retransmission tests

`include "ina_tb_loss_generator.sv"
`include "ina_tb_loss_ledger.sv"

class ina_loss_tests extends ina_directed_tests;
  // Bound of a wait for expected packets, in cycles
  localparam int unsigned RESULT_WAIT = 4000;

  ina_loss_generator generator;
  ina_loss_ledger ledger;

  // Copies of one frame on both lanes in the same cycle
  bit copies_running;
  bit copies_stopped;
  longint unsigned copies_sent;

  function new(ina_env environment);
    super.new(environment, 20000);
    generator = new();
    env.use_generator(generator);

    ledger = new(env.model, env.scoreboard);
    ledger.generator = generator;
    env.monitor.commit_listeners.push_back(ledger.commit_tap);
    env.scoreboard.listeners.push_back(ledger.packet_tap);
  endfunction

  task run_loss(string name);
    case (name)
      "loss_random": loss_random();
      "loss_directed": loss_directed();
      "loss_collide": loss_collide();
      "loss_storm": loss_storm();
      default: ina_report::fail($sformatf("unknown test %s", name));
    endcase
    ledger.final_check();
  endtask

  // Frame helpers
  function ina_frame frame_of(int flow, seq_t seq, int rank);
    ina_frame frame = make_frame(flow, seq, rank);
    return frame;
  endfunction

  function ina_frame bad_copy(ina_frame frame);
    ina_frame copy = frame.copy();
    copy.bad = 1;
    return copy;
  endfunction

  function ina_flow_config flow_config(int unsigned log2_window, int unsigned group_size, seq_t start);
    ina_flow_config settings = make_config(log2_window, group_size);
    settings.start = start;
    return settings;
  endfunction

  function void check_outcome(int lane, ina_frame frame, outcome_e expected, string what);
    ina_frame seen = ledger.last_frame[lane];
    if (seen == null || seen.flow != frame.flow || seen.seq != frame.seq || seen.rank != frame.rank) begin
      ina_report::fail($sformatf("%s: %s was not committed on lane %0d", what, frame.describe(), lane));
      return;
    end
    ina_report::check(ledger.last_outcome[lane] == expected, $sformatf(
                      "%s: the model classifies flow %0d seq %06h rank %0d as %s, the classification table gives %s",
                      what,
                      frame.flow,
                      frame.seq,
                      frame.rank,
                      ledger.last_outcome[lane].name(),
                      expected.name()
                      ));
  endfunction

  // One frame on one lane, then the model's classification against the table
  task commit_expect(ina_frame frame, int lane, outcome_e expected, string what);
    send(frame, lane);
    wait_lanes_bounded(what);
    cycles(1);
    check_outcome(lane, frame, expected, what);
  endtask

  // Two frames whose tlast handshakes fall in the same cycle
  task send_pair(ina_frame first, ina_frame second, string what);
    wait_lanes_bounded(what);
    @(posedge env.lane_ports[0].clk);
    env.lanes[0].send(first);
    env.lanes[1].send(second);
    wait_lanes_bounded(what);
    cycles(1);
    if (ledger.last_frame[0] == null || ledger.last_frame[1] == null
        || ledger.last_frame[0].end_cycle != ledger.last_frame[1].end_cycle)
      ina_report::fail($sformatf("%s: the two frames did not end in one cycle", what));
  endtask

  // Counters
  function string counter_label(int n);
    string names[12] = '{
        "bad",
        "malformed",
        "inactive",
        "outside the group",
        "duplicate",
        "stale",
        "too new",
        "re-send queue full",
        "results",
        "aborted results",
        "re-sends",
        "invalid"
    };
    return names[n];
  endfunction

  task expect_counter(int n, longint unsigned expected, string what);
    bit [31:0] value;
    env.registers.read(REG_CNT_BASE + 12'(4 * n), value);
    ina_report::check(value == 32'(expected), $sformatf(
                      "%s: %s counter reads %0d, the model gives %0d", what, counter_label(n), value, expected));
  endtask

  task expect_drops(string what);
    cycles(8);
    for (int n = 0; n < int'(DROP_REASONS); n++) expect_counter(n, env.model.drops[n], what);
  endtask

  // Retransmits of one sequence until every rank of the flow got its re-send
  task serve_lost_result(int flow, seq_t seq, ina_frame originals[int], bit interleave, string what);
    ina_flow_config settings = configs[flow];
    for (int round = 0; round < 16; round++) begin
      int missing[$];
      longint unsigned start;
      for (int r = 0; r < int'(RANKS); r++) if (settings.mask[r] && !ledger.resent(flow, seq, r)) missing.push_back(r);
      if (missing.size() == 0) begin
        ina_report::note($sformatf("%s: every worker has the result of seq %0d after %0d rounds", what, seq, round));
        ina_report::pass();
        return;
      end
      missing.shuffle();
      foreach (missing[i]) begin
        ina_frame copy = originals[missing[i]].copy();
        if (interleave) generator.storm.push_back(copy);
        else send(copy, i % 2);
      end
      start = tb_cycle;
      while (generator.storm.size() != 0 && tb_cycle - start < wait_limit) cycles(1);
      if (!interleave) wait_lanes_bounded(what);
      cycles(400);
    end
    ina_report::fail($sformatf("%s: workers still lack the result of seq %0d after 16 rounds of retransmits", what, seq
                     ));
  endtask

  // Use case 4: self-clocked workers behind a lossy, duplicating network
  task loss_random();
    int unsigned groups[6] = '{2, 3, 4, 7, 16, 64};
    int unsigned budget;
    int unsigned finish_limit;
    longint unsigned start;
    int flows[$];

    if (!$value$plusargs("contributions=%d", budget)) budget = 2500;
    if (!$value$plusargs("finish_limit=%d", finish_limit)) finish_limit = 400000;
    foreach (groups[i]) begin
      ina_flow_config settings = make_config(1 + $urandom % 4, groups[i], $urandom % 3 != 0);
      // One flow runs across the sequence wrap
      if (i == 0) settings.start = seq_t'(-2 * int'(settings.window()));
      flows.push_back(new_flow_number());
      add_flow(flows[i], settings);
    end

    env.model.resend_optional = 1;
    generator.drop_percent = 4;
    generator.duplicate_percent = 4;
    generator.bad_percent = 3;
    generator.result_loss_percent = 6;
    generator.retransmit_timeout = 0;
    generator.backoff_timeout = 1500;
    generator.budget = budget;
    generator.contributions = 0;
    env.scoreboard.latency = new("loss", 128, 0);

    copies_running = 1;
    fork
      copy_injector();
    join_none
    generator.running = 1;
    start = tb_cycle;
    while (generator.contributions < budget && tb_cycle - start < finish_limit) cycles(1);
    ina_report::note($sformatf("%0d contributions in %0d cycles", generator.contributions, tb_cycle - start));

    // Timeouts keep the workers retransmitting until each has every result
    while (!(generator.finished() && generator.storm.size() == 0) && tb_cycle - start < finish_limit) cycles(1);
    copies_running = 0;
    while (!copies_stopped) cycles(1);
    generator.running = 0;
    wait_lanes_bounded("end of the loss traffic");
    cycles(300);

    check_workers_served();
    foreach (flows[i]) check_flow_applied(flows[i]);
    ina_report::check(ledger.same_cycle_copies != 0, "no copy of a frame ended on both lanes in one cycle");
    ina_report::note($sformatf(
                     "%0d retransmissions, %0d frames dropped on the way, %0d copies on both lanes, %0d re-sends seen",
                     generator.retransmissions,
                     generator.dropped,
                     copies_sent,
                     env.monitor.packets_seen[1]
                     ));
    report_outcomes();
    env.scoreboard.latency.report();
    env.registers.check_counters();
  endtask

  // Lines both lanes up every few hundred cycles and sends one frame on each
  task copy_injector();
    copies_stopped = 0;
    while (copies_running) begin
      ina_frame frame;
      cycles(150 + $urandom % 250);
      if (!copies_running) break;
      generator.hold = 1;
      wait_lanes_bounded("lining up both lanes");
      frame = generator.twin_frame();
      if (frame != null) begin
        @(posedge env.lane_ports[0].clk);
        env.lanes[0].send(frame);
        env.lanes[1].send(frame.copy());
        copies_sent++;
        while (env.lanes[0].pending.size() != 0 || env.lanes[1].pending.size() != 0) cycles(1);
      end
      generator.hold = 0;
    end
    copies_stopped = 1;
  endtask

  function void check_workers_served();
    foreach (generator.flows[f]) begin
      ina_flow_workers workers = generator.flows[f];
      ina_report::check(workers.finished(), $sformatf(
                        "flow %0d: %0d contributions still lack their result", f, workers.sent.size()));
      foreach (workers.sent[entry]) begin
        ina_report::note($sformatf("flow %0d rank %0d never got the result of seq %0d", f, entry[31:24], entry[23:0]));
      end
    end
  endfunction

  // Every sequence of the flow made one result from one copy of each rank
  function void check_flow_applied(int flow);
    ina_flow_workers workers = generator.flows[flow];
    ina_flow_config settings = configs[flow];
    int unsigned missing_results = 0;
    int unsigned missing_contributions = 0;
    seq_t count;
    if (!workers.bounded) begin
      ina_report::fail($sformatf("flow %0d: the workers never reached their last sequence", flow));
      return;
    end
    count = workers.end_seq - settings.start;
    for (seq_t k = 0; k < count; k++) begin
      seq_t seq = settings.start + k;
      if (!ledger.has_result(flow, seq)) missing_results++;
      for (int r = 0; r < int'(RANKS); r++) begin
        if (settings.mask[r] && !ledger.was_applied(flow, seq, r)) missing_contributions++;
      end
    end
    ina_report::check(missing_results == 0 && missing_contributions == 0, $sformatf(
                      "flow %0d: %0d of %0d sequences without a result, %0d contributions never applied",
                      flow,
                      missing_results,
                      count,
                      missing_contributions
                      ));
  endfunction

  function void report_outcomes();
    string line = "classified:";
    foreach (ledger.outcomes[outcome]) line = {line, $sformatf(" %s %0d", outcome.name(), ledger.outcomes[outcome])};
    ina_report::note(line);
  endfunction

  // Retransmits, bad frames, wrap, stale and too-new packets, one at a time
  task loss_directed();
    int flow_a = new_flow_number();
    int flow_b;
    int flow_c;
    ina_flow_config a;
    ina_flow_config b;
    ina_flow_config c;
    ina_frame frames[int];
    ina_frame frame;
    seq_t s;
    seq_t q;

    a = flow_config(1, 3, seq_t'($urandom));
    add_flow(flow_a, a, 0);
    flow_b = new_flow_number();
    b = flow_config(2, 2, 24'hFFFFFE);
    add_flow(flow_b, b, 0);
    flow_c = new_flow_number();
    c = flow_config(2, 4, seq_t'($urandom));
    add_flow(flow_c, c, 0);
    env.model.resend_optional = 0;

    // Retransmit after completion, before the slot is reused; the result is invalid
    s = a.start;
    for (int r = 0; r < 3; r++) begin
      frames[r] = frame_of(flow_a, s, r);
      frames[r].values[63] = r == 0 ? FP32_POS_INF : r == 1 ? FP32_NEG_INF : frames[r].values[63];
      commit_expect(frames[r], r % 2, r == 2 ? OUTCOME_COMPLETE : OUTCOME_NEW, "first generation");
    end
    wait_expected("result of an invalid sum", RESULT_WAIT);
    expect_model_invalid(flow_a, s, 1, "inf - inf sets invalid");
    commit_expect(frames[1].copy(), 0, OUTCOME_RETRANSMIT, "retransmit before reuse");
    wait_expected("re-send before reuse", RESULT_WAIT);
    commit_expect(frames[2].copy(), 1, OUTCOME_RETRANSMIT, "second retransmit before reuse");
    wait_expected("second re-send before reuse", RESULT_WAIT);

    // Retransmit after the slot is reused by seq + W
    commit_expect(frame_of(flow_a, s + 2, 0), 0, OUTCOME_NEW, "reuse of the slot");
    commit_expect(frame_of(flow_a, s + 2, 2), 1, OUTCOME_NEW, "reuse of the slot");
    commit_expect(frames[1].copy(), 1, OUTCOME_RETRANSMIT, "retransmit after reuse");
    wait_expected("re-send of the previous generation", RESULT_WAIT);
    commit_expect(frame_of(flow_a, s + 2, 1), 0, OUTCOME_COMPLETE, "next generation");
    wait_expected("result of the next generation", RESULT_WAIT);

    // Late copies once the next generation has completed
    commit_expect(frames[0].copy(), 0, OUTCOME_STALE, "late retransmit after the next generation");
    commit_expect(frames[2].copy(), 1, OUTCOME_STALE, "late retransmit after the next generation");
    expect_drops("late retransmits");

    // Duplicate in an active slot
    frame = frame_of(flow_a, s + 1, 0);
    commit_expect(frame, 0, OUTCOME_NEW, "active slot");
    commit_expect(frame.copy(), 1, OUTCOME_DUPLICATE, "duplicate in an active slot");
    commit_expect(frame_of(flow_a, s + 1, 2), 1, OUTCOME_NEW, "active slot");
    commit_expect(frame_of(flow_a, s + 1, 1), 0, OUTCOME_COMPLETE, "active slot");
    wait_expected("result after a duplicate", RESULT_WAIT);
    expect_drops("duplicate");

    // A bad frame that would have completed the mask
    q = c.start;
    directed_bad_completion(flow_c, q);

    // Bad and good copies of the completing frame in one cycle, both orders
    for (int order = 0; order < 2; order++) begin
      seq_t seq = q + seq_t'(2 + order);
      for (int r = 0; r < 3; r++) commit_expect(frame_of(flow_c, seq, r), r % 2, OUTCOME_NEW, "bad pair");
      frame = frame_of(flow_c, seq, 3);
      if (order == 0) send_pair(bad_copy(frame), frame, "bad copy on lane 0, good on lane 1");
      else send_pair(frame, bad_copy(frame), "good copy on lane 0, bad on lane 1");
      check_outcome(order, bad_copy(frame), OUTCOME_BAD, "bad copy of the completing frame");
      check_outcome(1 - order, frame, OUTCOME_COMPLETE, "good copy of the completing frame");
      wait_expected("result of a pair with one bad copy", RESULT_WAIT);
    end
    expect_drops("bad frames");

    directed_wrap(flow_b, b);
    expect_drops("sequence wrap");
    wait_expected("end of the directed cases", RESULT_WAIT);
    cycles(20);
    env.registers.check_counters();
  endtask

  task directed_bad_completion(int flow, seq_t q);
    ina_frame frame;
    longint unsigned packets_before;

    for (int r = 0; r < 3; r++) commit_expect(frame_of(flow, q, r), r % 2, OUTCOME_NEW, "before a bad frame");
    frame = frame_of(flow, q, 3);
    packets_before = env.monitor.result_beats;
    commit_expect(bad_copy(frame), 1, OUTCOME_BAD, "bad completing frame");
    cycles(400);
    ina_report::check(env.monitor.result_beats == packets_before && !ledger.has_result(flow, q), $sformatf(
                      "flow %0d seq %0d: a result left after a bad completing frame", flow, q));
    commit_expect(frame, 0, OUTCOME_COMPLETE, "good copy after a bad frame");
    wait_expected("result after the good copy", RESULT_WAIT);

    // Short and long frames that would have completed the mask
    for (int r = 0; r < 3; r++) commit_expect(frame_of(flow, q + 1, r), r % 2, OUTCOME_NEW, "before a malformed frame");
    frame = frame_of(flow, q + 1, 3);
    packets_before = env.monitor.result_beats;
    begin
      ina_frame shorter = frame.copy();
      ina_frame longer = frame.copy();
      shorter.beats = FRAME_BEATS - 1;
      longer.beats  = FRAME_BEATS + 2;
      commit_expect(shorter, 0, OUTCOME_MALFORMED, "eight-beat completing frame");
      commit_expect(longer, 1, OUTCOME_MALFORMED, "eleven-beat completing frame");
    end
    cycles(400);
    ina_report::check(env.monitor.result_beats == packets_before && !ledger.has_result(flow, q + 1), $sformatf(
                      "flow %0d seq %0d: a result left after a malformed completing frame", flow, q + 1));
    commit_expect(frame, 1, OUTCOME_COMPLETE, "good copy after malformed frames");
    wait_expected("result after malformed frames", RESULT_WAIT);
  endtask

  // Window of four sequences starting two below the wrap at 2^24
  task directed_wrap(int flow, ina_flow_config b);
    ina_frame frames[seq_t][int];
    seq_t window_seqs[4] = '{24'hFFFFFE, 24'hFFFFFF, 24'h000000, 24'h000001};

    // Fresh slots
    commit_expect(frame_of(flow, 24'hFFFFFD, 0), 0, OUTCOME_STALE, "fresh slot, seq before the start");
    commit_expect(frame_of(flow, 24'h000002, 1), 1, OUTCOME_TOO_NEW, "fresh slot, seq a window past the start");

    // First window across the wrap
    foreach (window_seqs[k]) begin
      seq_t seq = window_seqs[k];
      for (int r = 0; r < 2; r++) begin
        frames[seq][r] = frame_of(flow, seq, r);
        commit_expect(frames[seq][r], (k + r) % 2, r == 1 ? OUTCOME_COMPLETE : OUTCOME_NEW, "window across the wrap");
      end
    end
    wait_expected("results across the wrap", RESULT_WAIT);

    // Reuse and a retransmit across the wrap
    commit_expect(frame_of(flow, 24'h000002, 0), 0, OUTCOME_NEW, "reuse across the wrap");
    commit_expect(frame_of(flow, 24'h000003, 0), 1, OUTCOME_NEW, "reuse across the wrap");
    commit_expect(frames[24'hFFFFFF][1].copy(), 0, OUTCOME_RETRANSMIT, "retransmit across the wrap");
    wait_expected("re-send across the wrap", RESULT_WAIT);
    commit_expect(frame_of(flow, 24'h000002, 1), 1, OUTCOME_COMPLETE, "reuse across the wrap");
    commit_expect(frame_of(flow, 24'h000003, 1), 0, OUTCOME_COMPLETE, "reuse across the wrap");
    wait_expected("second window across the wrap", RESULT_WAIT);
    commit_expect(frames[24'hFFFFFF][0].copy(), 1, OUTCOME_STALE, "late copy across the wrap");

    // Too new and stale around an active and a done slot
    commit_expect(frame_of(flow, 24'h000004, 0), 0, OUTCOME_NEW, "reuse of slot 0");
    commit_expect(frame_of(flow, 24'h000008, 1), 1, OUTCOME_TOO_NEW, "seq + W while the slot is active");
    commit_expect(frames[24'h000000][1].copy(), 0, OUTCOME_RETRANSMIT, "retransmit of the previous generation");
    commit_expect(frame_of(flow, 24'hFFFFFC, 1), 1, OUTCOME_STALE, "two windows back");
    commit_expect(frame_of(flow, 24'h000004, 1), 0, OUTCOME_COMPLETE, "slot 0");
    wait_expected("slot 0 after the wrap", RESULT_WAIT);
    commit_expect(frame_of(flow, 24'h00000C, 0), 1, OUTCOME_TOO_NEW, "two windows ahead of a done slot");
    commit_expect(frame_of(flow, 24'h7FFFFD, 0), 0, OUTCOME_TOO_NEW, "largest positive distance");
    commit_expect(frame_of(flow, 24'h800001, 1), 1, OUTCOME_STALE, "distance of -2^23");
    commit_expect(frame_of(flow, 24'h800005, 0), 0, OUTCOME_STALE, "smallest negative distance past -2^23");
  endtask

  // A completing contribution and a copy that becomes a retransmit meet a full
  // result queue and a stalled port
  task loss_collide();
    int flow_t = new_flow_number();
    int flow_fill;
    ina_flow_config t;
    ina_flow_config fill;
    seq_t fill_seq;
    ina_frame frames[seq_t][int];
    int unsigned fill_count;
    int unsigned hold_cycles;

    if (!$value$plusargs("fill=%d", fill_count)) fill_count = 10;
    if (!$value$plusargs("hold=%d", hold_cycles)) hold_cycles = 300;
    t = flow_config(1, 3, seq_t'($urandom));
    add_flow(flow_t, t, 0);
    flow_fill = new_flow_number();
    fill = flow_config(5, 1, seq_t'($urandom));
    add_flow(flow_fill, fill, 0);
    fill_seq = fill.start;
    env.model.resend_optional = 0;

    for (int k = 0; k < 4; k++) begin
      seq_t  seq = t.start + seq_t'(2 * k);
      string name;
      for (int r = 0; r < 3; r++) frames[seq][r] = frame_of(flow_t, seq, r);
      if (k == 0) frames[seq][2].values[9] = FP32_POS_INF;
      if (k == 0) frames[seq][1].values[9] = FP32_NEG_INF;

      // Stalled port, two contributions applied, then the result queue filled
      env.result_ready.ready_percent = 0;
      commit_expect(frames[seq][0], 0, OUTCOME_NEW, "before the collision");
      commit_expect(frames[seq][1], 1, OUTCOME_NEW, "before the collision");
      cycles(40);
      for (int i = 0; i < int'(fill_count); i++) begin
        send(frame_of(flow_fill, fill_seq, 0), i % 2);
        fill_seq++;
      end
      wait_lanes_bounded("filling the result queue");
      cycles(60);

      case (k)
        0: begin
          name = "completing frame on lane 0, copy of an applied one on lane 1";
          send_pair(frames[seq][2], frames[seq][0].copy(), name);
          check_outcome(0, frames[seq][2], OUTCOME_COMPLETE, name);
          check_outcome(1, frames[seq][0], OUTCOME_RETRANSMIT, name);
        end
        1: begin
          name = "retransmit of the previous generation on lane 0, completing frame on lane 1";
          send_pair(frames[seq_t'(seq-2)][2].copy(), frames[seq][2], name);
          check_outcome(0, frames[seq_t'(seq-2)][2], OUTCOME_RETRANSMIT, name);
          check_outcome(1, frames[seq][2], OUTCOME_COMPLETE, name);
        end
        2: begin
          name = "copy of an applied frame on lane 0, completing frame on lane 1";
          send_pair(frames[seq][0].copy(), frames[seq][2], name);
          check_outcome(0, frames[seq][0], OUTCOME_DUPLICATE, name);
          check_outcome(1, frames[seq][2], OUTCOME_COMPLETE, name);
        end
        default: begin
          name = "completing frame on both lanes";
          send_pair(frames[seq][2], frames[seq][2].copy(), name);
          check_outcome(0, frames[seq][2], OUTCOME_COMPLETE, name);
          check_outcome(1, frames[seq][2], OUTCOME_RETRANSMIT, name);
        end
      endcase

      // Port held off, then everything must leave within the watchdog
      cycles(hold_cycles);
      env.result_ready.ready_percent = 100;
      wait_expected(name, 3000);
      report_order(flow_t, seq, name);
      if (k == 1) report_order(flow_t, seq_t'(seq - 2), name);
    end
    expect_drops("collisions");
    cycles(20);
    env.registers.check_counters();
  endtask

  function void report_order(int flow, seq_t seq, string what);
    bit [31:0] entry = ledger.slot_key(flow, seq);
    string line;
    if (!ledger.results.exists(entry)) return;
    line =
        $sformatf("%s: result of seq %0d left at cycle %0d, re-sends at", what, seq, ledger.results[entry].first_cycle);
    if (ledger.resend_cycles.exists(entry)) begin
      longint unsigned cycles_seen[$] = ledger.resend_cycles[entry];
      foreach (cycles_seen[i]) line = {line, $sformatf(" %0d", cycles_seen[i])};
    end
    ina_report::note(line);
  endfunction

  // A lost multicast in a 64-worker group: first against a stalled port, then
  // while two other flows run at rate
  task loss_storm();
    int flow_wide = new_flow_number();
    int flow_plug;
    int others[2];
    ina_flow_config wide;
    ina_flow_config plug;
    ina_frame originals[int];
    seq_t s;
    longint unsigned start;
    longint unsigned full_before;
    bit [31:0] counter_before;
    bit [31:0] counter_after;
    int unsigned baseline;

    if (!$value$plusargs("baseline=%d", baseline)) baseline = 600;
    wide = flow_config(1, 64, seq_t'($urandom));
    add_flow(flow_wide, wide, 0);
    flow_plug = new_flow_number();
    plug = flow_config(1, 1, seq_t'($urandom));
    add_flow(flow_plug, plug, 0);
    others[0] = new_flow_number();
    add_flow(others[0], make_config(3, 8), 1);
    others[1] = new_flow_number();
    add_flow(others[1], make_config(2, 2), 1);
    ledger.latency_flows[others[0]] = 1;
    ledger.latency_flows[others[1]] = 1;
    env.model.resend_optional = 0;
    s = wide.start;

    // The multicast of s leaves and every worker loses it
    for (int r = 0; r < 64; r++) begin
      originals[r] = frame_of(flow_wide, s, r);
      send(originals[r], r % 2);
    end
    wait_expected("first result of the wide flow", RESULT_WAIT);

    // One result stuck on the port, then 64 retransmits
    env.result_ready.ready_percent = 0;
    send(frame_of(flow_plug, plug.start, 0), 0);
    wait_lanes_bounded("result to stall the port");
    cycles(60);
    ina_report::check(env.result_port.tvalid === 1'b1 && env.result_port.tuser[USER_FLOW_LSB+:8] == 8'(flow_plug),
                      "the result of the plug flow is not waiting on the stalled port");
    ledger.predict_resend_room = 1;
    // The first re-send is taken as the next packet behind the stalled one
    ledger.resend_room = RESEND_QUEUE_DEPTH + 1;
    for (int r = 0; r < 64; r++) send(originals[r].copy(), r % 2);
    wait_lanes_bounded("retransmits against a stalled port");
    cycles(40);
    ledger.predict_resend_room = 0;
    expect_counter(DROP_RESEND_FULL, env.model.drops[DROP_RESEND_FULL], "64 retransmits against a stalled port");
    ina_report::note($sformatf("%0d retransmits found the re-send queue full", ledger.predicted_resend_full));
    cycles(100);
    env.result_ready.ready_percent = 100;
    wait_expected("re-sends after the port stall", 3000);

    // Remaining workers retransmit with the port running
    env.model.resend_optional = 1;
    serve_lost_result(flow_wide, s, originals, 0, "wide flow, idle lanes");

    // Other flows alone, then the storm on top of them
    ledger.phase = "baseline";
    generator.budget = 64'hFFFF_FFFF;
    generator.contributions = 0;
    generator.running = 1;
    start = tb_cycle;
    while (generator.contributions < baseline && tb_cycle - start < wait_limit) cycles(1);

    ledger.phase = "storm";
    ledger.enforce_latency = 1;
    env.monitor.start_ready_count();
    full_before = env.scoreboard.optional_outstanding;
    env.registers.read(REG_CNT_BASE + 12'(4 * DROP_RESEND_FULL), counter_before);
    for (int r = 0; r < 64; r++) begin
      originals[r] = frame_of(flow_wide, s + 1, r);
      generator.storm.push_back(originals[r]);
    end
    start = tb_cycle;
    while (!ledger.has_result(flow_wide, s + 1) && tb_cycle - start < wait_limit) cycles(1);
    ina_report::check(ledger.has_result(flow_wide, s + 1), "second result of the wide flow never left");
    serve_lost_result(flow_wide, s + 1, originals, 1, "wide flow, other flows at rate");
    env.monitor.count_ready = 0;
    ledger.phase = "after";
    ledger.enforce_latency = 0;
    check_ready(1);
    cycles(8);
    env.registers.read(REG_CNT_BASE + 12'(4 * DROP_RESEND_FULL), counter_after);
    ina_report::check(counter_after - counter_before == 32'(env.scoreboard.optional_outstanding - full_before),
                      $sformatf(
                      "storm at rate: re-send queue full counter rose by %0d, %0d re-sends never left",
                      counter_after - counter_before,
                      env.scoreboard.optional_outstanding - full_before
                      ));
    ina_report::note(
        $sformatf(
        "%0d re-sends lost to a full queue during the storm", env.scoreboard.optional_outstanding - full_before));

    // Wind down
    generator.budget = generator.contributions + 1;
    start = tb_cycle;
    while (!generator.finished() && tb_cycle - start < wait_limit) cycles(1);
    ina_report::check(generator.finished(), "workers of the other flows still lack results");
    generator.running = 0;
    wait_expected("end of the storm", RESULT_WAIT);
    cycles(100);
    ledger.report_latency();

    // Every lost re-send is counted once
    env.model.drops[DROP_RESEND_FULL] += env.scoreboard.optional_outstanding;
    env.model.resend_optional = 0;
    env.registers.check_counters();
  endtask
endclass
