// Directed tests of the cases that the protocol models found

class ina_model_commit_log extends ina_commit_listener;
  ina_frame frames  [$];
  outcome_e outcomes[$];

  virtual function void frame_committed(ina_frame frame, outcome_e outcome);
    frames.push_back(frame);
    outcomes.push_back(outcome);
  endfunction
endclass

class ina_model_packet_log extends ina_packet_listener;
  ina_packet packets[$];

  virtual function void packet_seen(ina_packet packet);
    packets.push_back(packet);
  endfunction
endclass

class ina_model_tests extends ina_directed_tests;
  localparam int unsigned LANE_FRAMES = 4;
  localparam seq_t SEQ_TOP = 24'hFFFFFF;
  localparam int unsigned RESULT_WAIT = 1000;

  ina_model_commit_log commit_log;
  ina_model_packet_log packet_log;
  outcome_e timed_outcomes[$];

  // One-worker flow whose frames fill a lane behind a held head
  int fill_flow = -1;
  seq_t fill_next;

  int unsigned resends_compared;
  int unsigned resends_first;

  function new(ina_env environment);
    super.new(environment, 4000);
    commit_log = new();
    packet_log = new();
    env.monitor.commit_listeners.push_back(commit_log);
    env.scoreboard.listeners.push_back(packet_log);
    env.model.resend_optional = 0;
  endfunction

  task run_model(string name);
    case (name)
      "model_resend_race": resend_race();
      "model_resend_tag": resend_tag();
      "model_forward": forward();
      "model_fold_gap": fold_gap();
      "model_queue_hold": queue_hold();
      "model_order": order_behind_held_head();
      "model_stale_done": stale_done();
      "model_resend_active": resend_active();
      "model_drops": protocol_drops();
      "model_wrap": wrap_widest();
      default: ina_report::fail($sformatf("unknown test %s", name));
    endcase
    if (resends_compared != 0)
      ina_report::note($sformatf(
                       "%0d re-sends compared with their results, %0d of them left first",
                       resends_compared,
                       resends_first
                       ));
    cycles(20);
    env.registers.check_counters();
  endtask

  task wait_lane_idle(int lane, string what);
    longint unsigned start = tb_cycle;
    while (!env.lanes[lane].idle()) begin
      if (tb_cycle - start > wait_limit) begin
        ina_report::fail($sformatf(
                         "%s: lane %0d still busy after %0d cycles", what, lane, wait_limit));
        return;
      end
      cycles(1);
    end
  endtask

  task release_port_after(int unsigned count);
    cycles(count);
    env.result_ready.ready_percent = 100;
  endtask

  // Frames whose tlast handshakes fall at the given cycles. A frame pushed
  // after a rising edge starts on the next falling edge and ends nine rising
  // edges later, so the ends hold while tready stays high.
  task send_timed(ina_frame frames[$], int lanes[$], int ends[$], string what);
    int first = ends[0];
    int last = ends[0];
    int mark;
    int matched[$];
    bit used[int];
    foreach (ends[i]) begin
      if (ends[i] < first) first = ends[i];
      if (ends[i] > last) last = ends[i];
    end
    wait_lanes_bounded(what);
    mark = commit_log.frames.size();
    @(posedge env.lane_ports[0].clk);
    for (int t = first; t <= last; t++) begin
      foreach (frames[i]) if (ends[i] == t) env.lanes[lanes[i]].send(frames[i]);
      @(posedge env.lane_ports[0].clk);
    end
    wait_lanes_bounded(what);
    cycles(1);

    // Each frame against its commit
    timed_outcomes.delete();
    foreach (frames[i]) begin
      int hit = -1;
      for (int j = mark; j < commit_log.frames.size() && hit < 0; j++) begin
        ina_frame seen = commit_log.frames[j];
        if (used.exists(j)) continue;
        if (seen.lane == lanes[i] && seen.flow == frames[i].flow && seen.seq == frames[i].seq
            && seen.rank == frames[i].rank)
          hit = j;
      end
      matched.push_back(hit);
      if (hit < 0) begin
        ina_report::fail($sformatf("%s: %s never committed", what, frames[i].describe()));
        timed_outcomes.push_back(OUTCOME_MALFORMED);
        continue;
      end
      used[hit] = 1;
      timed_outcomes.push_back(commit_log.outcomes[hit]);
    end
    if (matched[0] < 0) return;
    foreach (frames[i]) begin
      longint spacing;
      if (matched[i] < 0) continue;
      spacing = longint'(commit_log.frames[matched[i]].end_cycle)
          - longint'(commit_log.frames[matched[0]].end_cycle);
      ina_report::check(spacing == longint'(ends[i] - ends[0]), $sformatf(
                        "%s: frame %0d ended %0d cycles after frame 0, planned %0d",
                        what,
                        i,
                        spacing,
                        ends[i] - ends[0]
                        ));
    end
  endtask

  function void expect_outcome(int index, outcome_e want, string what);
    ina_report::check(timed_outcomes[index] == want, $sformatf(
                      "%s: frame %0d classified %s, the classification table gives %s",
                      what,
                      index,
                      timed_outcomes[index].name(),
                      want.name()
                      ));
  endfunction

  // One frame on one lane, committed before anything else is sent
  task send_one(ina_frame frame, int lane, outcome_e want, string what);
    int mark;
    wait_lanes_bounded(what);
    mark = commit_log.frames.size();
    send(frame, lane);
    wait_lanes_bounded(what);
    cycles(1);
    if (commit_log.frames.size() != mark + 1) begin
      ina_report::fail($sformatf("%s: %s was not committed alone", what, frame.describe()));
      return;
    end
    ina_report::check(commit_log.outcomes[mark] == want, $sformatf(
                      "%s: %s classified %s, the classification table gives %s",
                      what,
                      frame.describe(),
                      commit_log.outcomes[mark].name(),
                      want.name()
                      ));
  endtask

  // Frame helpers
  task add_directed_flow(output int flow, input int unsigned log2_window, input int unsigned group,
                         input bit fixed_start = 0, input seq_t start = 0);
    ina_flow_config settings = make_config(log2_window, group);
    flow = new_flow_number();
    if (fixed_start) settings.start = start;
    add_flow(flow, settings, 0);
  endtask

  // Element 63 becomes inf - inf, so the result carries the invalid flag
  function void make_invalid(ina_frame frame, int rank);
    frame.values[63] = rank == 0 ? FP32_POS_INF : FP32_NEG_INF;
  endfunction

  function ina_frame frame_with_flag(int flow, seq_t seq, int rank, bit invalid);
    ina_frame frame = make_frame(flow, seq, rank);
    if (invalid && rank < 2) make_invalid(frame, rank);
    return frame;
  endfunction

  task read_counter(input int n, output bit [31:0] value);
    env.registers.read(REG_CNT_BASE + 12'(4 * n), value);
  endtask

  task expect_counter_step(int n, bit [31:0] start_value, int unsigned step, string what);
    bit [31:0] value;
    cycles(4);
    read_counter(n, value);
    ina_report::check(value - start_value == step, $sformatf(
                      "%s: %s counter rose by %0d, expected %0d",
                      what,
                      drop_reason_name(
                          n
                      ),
                      value - start_value,
                      step
                      ));
    ina_report::check(env.model.drops[n] == value, $sformatf(
                      "%s: %s counter reads %0d, the model gives %0d",
                      what,
                      drop_reason_name(
                          n
                      ),
                      value,
                      env.model.drops[n]
                      ));
  endtask

  // Seen packets
  function ina_packet last_packet(result_kind_e kind, int flow, seq_t seq, int dest = -1);
    for (int i = packet_log.packets.size() - 1; i >= 0; i--) begin
      ina_packet packet = packet_log.packets[i];
      if (packet.kind == kind && packet.flow == flow && packet.seq == seq
          && (dest < 0 || packet.dest == dest))
        return packet;
    end
    return null;
  endfunction

  function int unsigned count_packets(result_kind_e kind);
    int unsigned count = 0;
    foreach (packet_log.packets[i]) if (packet_log.packets[i].kind == kind) count++;
    return count;
  endfunction

  // The re-send must repeat the multicast result exactly, flags included
  function void compare_resend(int flow, seq_t seq, int rank, string what);
    ina_packet   result = last_packet(KIND_RESULT, flow, seq);
    ina_packet   resend = last_packet(KIND_RESEND, flow, seq, rank);
    int unsigned differing = 0;
    if (result == null || resend == null) begin
      ina_report::fail($sformatf(
                       "%s: no %s of flow %0d seq %0d seen",
                       what,
                       result == null ? "result" : "re-send",
                       flow,
                       seq
                       ));
      return;
    end
    foreach (result.data[i]) if (result.data[i] != resend.data[i]) differing++;
    ina_report::check(
        differing == 0 && result.invalid == resend.invalid && result.bitmap == resend.bitmap,
        $sformatf(
        "%s: re-send to rank %0d differs from the result of seq %0d in %0d elements, invalid %0d against %0d",
        what,
        rank,
        seq,
        differing,
        resend.invalid,
        result.invalid
        ));
    resends_compared++;
    if (resend.first_cycle < result.first_cycle) resends_first++;
    ina_report::note(
        $sformatf(
        "%s: result at cycle %0d, re-send at %0d", what, result.first_cycle, resend.first_cycle));
  endfunction

  // Result queue
  task setup_fill_flow();
    ina_flow_config settings = make_config(5, 1);
    fill_flow = new_flow_number();
    add_flow(fill_flow, settings, 0);
    fill_next = settings.start;
  endtask

  function ina_frame fill_frame();
    ina_frame frame = make_frame(fill_flow, fill_next, 0);
    fill_next++;
    return frame;
  endfunction

  // Waits until no frame has been committed for a while
  task wait_lanes_stalled(string what);
    longint unsigned start = tb_cycle;
    int unsigned quiet = 0;
    while (quiet < 100 && tb_cycle - start < wait_limit) begin
      int count_before = commit_log.frames.size();
      cycles(1);
      if (commit_log.frames.size() == count_before) quiet++;
      else quiet = 0;
    end
    if (quiet < 100) ina_report::fail($sformatf("%s: lanes never settled", what));
  endtask

  // Completes count sequences of a two-rank flow against a stalled port, so
  // that their results stay pending and hold the next generation of each slot
  task complete_pending(int flow, seq_t first, int count, string what);
    env.result_ready.ready_percent = 0;
    cycles(2);
    for (int i = 0; i < count; i++)
      for (int r = 0; r < 2; r++) send(make_frame(flow, first + seq_t'(i), r), r);
    wait_lanes_bounded(what);
    cycles(40);
  endtask

  // Fills the lane behind a completing head that the busy hold should keep
  // back. With the port stalled, tready falls only if the head stays.
  task check_head_held(int lane, string what);
    int unsigned frames = 0;
    while (frames < LANE_FRAMES && env.lane_ports[lane].tready === 1'b1) begin
      send(fill_frame(), lane);
      wait_lane_idle(lane, what);
      cycles(4);
      frames++;
    end
    cycles(20);
    ina_report::check(env.lane_ports[lane].tready === 1'b0, $sformatf(
                      "%s: lane %0d took %0d frames behind the completing head without stopping",
                      what,
                      lane,
                      frames
                      ));
  endtask

  // Duplicate of the completing contribution committed before the
  // completing pass issues: unloaded, port stalled for 50 cycles, and the
  // pass held at its lane head by the slot's pending previous result. The
  // last case used to be a full result queue, which can no longer fill.
  task resend_race();
    int completing_ends[3] = '{0, 1, 3};
    int copy_ends[4] = '{9, 10, 12, 15};
    int flow;
    seq_t seq;
    int cases = 0;

    add_directed_flow(flow, 1, 2);
    seq = configs[flow].start;
    setup_fill_flow();
    for (int mode = 0; mode < 3; mode++) begin
      foreach (completing_ends[a]) begin
        foreach (copy_ends[e]) begin
          ina_frame first;
          ina_frame completing;
          ina_frame frames[$];
          int lanes[$];
          int ends[$];
          string what;
          if (mode == 2 && e > 1) continue;

          // Both slots of the flow complete once more and stay pending
          if (mode == 2) begin
            complete_pending(flow, seq, 2, "previous generation");
            seq = seq + 2;
          end
          what = $sformatf(
              "%s, seq %0d: rank 1 on lane 1 at 0, rank 0 on lane 0 at %0d, its copy on lane 1 at %0d",
              mode == 0 ? "unloaded" : mode == 1 ? "port stalled" : "slot busy",
              seq,
              completing_ends[a],
              copy_ends[e]
          );
          first = frame_with_flag(flow, seq, 1, cases % 2);
          completing = frame_with_flag(flow, seq, 0, cases % 2);
          frames = '{first, completing, completing.copy()};
          lanes = '{1, 0, 1};
          ends = '{0, completing_ends[a], copy_ends[e]};

          if (mode == 1) begin
            env.result_ready.ready_percent = 0;
            fork
              release_port_after(59);
            join_none
          end
          send_timed(frames, lanes, ends, what);

          // Lane 0 commits first when both end in one cycle
          if (completing_ends[a] == 0) begin
            expect_outcome(1, OUTCOME_NEW, what);
            expect_outcome(0, OUTCOME_COMPLETE, what);
          end else begin
            expect_outcome(0, OUTCOME_NEW, what);
            expect_outcome(1, OUTCOME_COMPLETE, what);
          end
          expect_outcome(2, OUTCOME_RETRANSMIT, what);
          if (mode == 2) begin
            check_head_held(completing_ends[a] == 0 ? 1 : 0, what);
            cycles(50);
            env.result_ready.ready_percent = 100;
          end
          wait_expected(what, RESULT_WAIT);
          compare_resend(flow, seq, 0, what);
          seq++;
          cases++;
        end
      end
    end
  endtask

  // A re-send requested while the next generation is still being folded, or
  // while its completing pass waits at the lane head for the pending result
  // of the previous generation. The last case used to wait on a full result
  // queue, which can no longer fill.
  task resend_tag();
    int completing_lanes[11] = '{0, 0, 1, 0, 1, 0, 1, 0, 1, 0, 1};
    int copy_ends[11] = '{0, 1, 1, 2, 2, 4, 4, -1, -1, -2, -3};
    int flow;
    seq_t q;
    int cases = 0;

    add_directed_flow(flow, 1, 2);
    q = configs[flow].start;
    setup_fill_flow();
    for (int mode = 0; mode < 3; mode++) begin
      foreach (copy_ends[c]) begin
        ina_frame earlier[2];
        ina_frame completing;
        ina_frame copy;
        ina_frame frames[$];
        int lanes[$];
        int ends[$];
        bit previous = copy_ends[c] < 0;
        int lane = completing_lanes[c];
        string what;
        if (mode == 2 && !(c inside {1, 2, 7, 8})) continue;
        what = $sformatf(
            "%s, seq %0d completing on lane %0d at 0, %s on lane %0d at %0d",
            mode == 0 ? "unloaded" : mode == 1 ? "port stalled" : "slot busy",
            q + 2,
            lane,
            previous ? $sformatf(
                "rank 1's copy of seq %0d", q
            ) : "its copy",
            1 - lane,
            copy_ends[c]
        );

        // Generation q, then the first contribution of q + 2 in the same slot.
        // With the slot busy, the result of q stays pending until the end.
        if (mode == 2) begin
          env.result_ready.ready_percent = 0;
          cycles(2);
        end
        foreach (earlier[r]) begin
          earlier[r] = frame_with_flag(flow, q, r, cases % 2 == 0);
          send(earlier[r], r);
        end
        if (mode == 2) begin
          wait_lanes_bounded(what);
          cycles(40);
        end else begin
          wait_expected(what, RESULT_WAIT);
        end
        send_one(frame_with_flag(flow, q + 2, 0, cases % 2 == 1), 0, OUTCOME_NEW, what);
        cycles(10);

        completing = frame_with_flag(flow, q + 2, 1, cases % 2 == 1);
        copy = previous ? earlier[1].copy() : completing.copy();
        frames = '{completing, copy};
        lanes = '{lane, 1 - lane};
        ends = '{0, copy_ends[c]};
        if (mode == 1) begin
          env.result_ready.ready_percent = 0;
          fork
            release_port_after(59);
          join_none
        end
        send_timed(frames, lanes, ends, what);
        expect_outcome(0, OUTCOME_COMPLETE, what);
        expect_outcome(1, OUTCOME_RETRANSMIT, what);
        if (mode == 2) begin
          check_head_held(lane, what);
          cycles(50);
          env.result_ready.ready_percent = 100;
        end
        wait_expected(what, RESULT_WAIT);
        compare_resend(flow, previous ? q : q + 2, 1, what);
        q = q + 4;
        cases++;
      end
    end
  endtask

  // A copy one to three cycles behind, or in the same cycle as, the first
  // contribution of a rank: fresh slot, reused slot, active slot
  task forward();
    int flow;
    seq_t s;
    bit [31:0] duplicates_before;

    add_directed_flow(flow, 3, 3);
    s = configs[flow].start;
    read_counter(DROP_DUPLICATE, duplicates_before);
    for (int stage = 0; stage < 3; stage++) begin
      for (int lane = 0; lane < 2; lane++) begin
        for (int offset = 0; offset < 4; offset++) begin
          seq_t seq = s + seq_t'(stage * 8 + lane * 4 + offset);
          int ranks[$] = '{0, 1, 2};
          ina_frame frame;
          ina_frame frames[$];
          int lanes[$];
          int ends[$];
          string what = $sformatf(
              "%s slot, seq %0d: first copy on lane %0d at 0, second on lane %0d at %0d",
              stage == 0 ? "fresh" : stage == 1 ? "reused" : "active",
              seq,
              lane,
              1 - lane,
              offset
          );
          ranks.shuffle();
          if (stage == 2) send_one(make_frame(flow, seq, ranks[2]), 1 - lane, OUTCOME_NEW, what);

          frame  = make_frame(flow, seq, ranks[0]);
          frames = '{frame, frame.copy()};
          lanes  = '{lane, 1 - lane};
          ends   = '{0, offset};
          send_timed(frames, lanes, ends, what);
          expect_outcome(offset == 0 && lane == 1 ? 1 : 0, OUTCOME_NEW, what);
          expect_outcome(offset == 0 && lane == 1 ? 0 : 1, OUTCOME_DUPLICATE, what);

          if (stage == 2) begin
            send_one(make_frame(flow, seq, ranks[1]), lane, OUTCOME_COMPLETE, what);
          end else begin
            send_one(make_frame(flow, seq, ranks[1]), lane, OUTCOME_NEW, what);
            send_one(make_frame(flow, seq, ranks[2]), 1 - lane, OUTCOME_COMPLETE, what);
          end
          wait_expected(what, RESULT_WAIT);
        end
      end
      expect_counter_step(
          DROP_DUPLICATE, duplicates_before, 8 * (stage + 1), $sformatf(
          "copies in %s slots", stage == 0 ? "fresh" : stage == 1 ? "reused" : "active"));
    end
  endtask

  // The last two contributions of a slot end close together on both lanes,
  // so the completing pass can follow the previous pass on its slot at once
  task fold_gap();
    int groups [3] = '{2, 5, 6};
    int offsets[6] = '{0, 1, 2, 3, 4, 6};
    foreach (groups[g]) begin
      int   group = groups[g];
      int   flow;
      seq_t seq;
      add_directed_flow(flow, 1, group);
      seq = configs[flow].start;
      for (int lane = 0; lane < 2; lane++) begin
        foreach (offsets[o]) begin
          int ranks[$];
          ina_frame frames[$];
          int lanes[$];
          int ends[$];
          string what = $sformatf(
              "group of %0d, seq %0d: last two on lane %0d at 0 and lane %0d at %0d",
              group,
              seq,
              lane,
              1 - lane,
              offsets[o]
          );
          ranks.delete();
          for (int r = 0; r < group; r++) ranks.push_back(r);
          ranks.shuffle();
          for (int k = 0; k + 2 < group; k++) send(make_frame(flow, seq, ranks[k]), k % 2);
          wait_lanes_bounded(what);
          cycles(20);

          frames = '{make_frame(flow, seq, ranks[group-2]), make_frame(flow, seq, ranks[group-1])};
          lanes  = '{lane, 1 - lane};
          ends   = '{0, offsets[o]};
          send_timed(frames, lanes, ends, what);
          expect_outcome(offsets[o] == 0 && lane == 1 ? 1 : 0, OUTCOME_NEW, what);
          expect_outcome(offsets[o] == 0 && lane == 1 ? 0 : 1, OUTCOME_COMPLETE, what);
          wait_expected(what, RESULT_WAIT);
          seq++;
        end
      end
    end
  endtask

  // Port stalled while more slots complete than the flows' windows and both
  // lane buffers hold, across several flows. The result queue has a place
  // for every slot and no longer fills, so the hold for room in it is gone.
  // Instead each flow runs past its window, and the completing contribution
  // of seq + W waits at its lane head for the pending result of seq.
  task queue_hold();
    int unsigned groups[4] = '{1, 1, 2, 3};
    int unsigned windows[4] = '{2, 1, 2, 1};
    int flows[4];
    int unsigned slots = 0;
    seq_t next[4];
    int unsigned completions;
    int unsigned made = 0;
    int unsigned sent = 0;
    longint unsigned completed_before;
    int unsigned results_before;

    foreach (flows[i]) begin
      add_directed_flow(flows[i], windows[i], groups[i]);
      next[i] = configs[flows[i]].start;
      slots += configs[flows[i]].window();
    end
    completions = slots + 2 * LANE_FRAMES + 6;

    // Workers would wait for their results, but these send on
    completed_before = env.model.completed;
    results_before = count_packets(KIND_RESULT);
    env.result_ready.ready_percent = 0;
    cycles(2);
    env.monitor.start_ready_count();
    while (made < completions) begin
      int i = made % 4;
      for (int r = 0; r < int'(groups[i]); r++) begin
        send(make_frame(flows[i], next[i], r), sent % 2);
        sent++;
      end
      next[i] = next[i] + 1;
      made++;
    end
    wait_lanes_stalled("completions against a stalled port");
    ina_report::note($sformatf(
                     "%0d completions from %0d frames, %0d committed while the port was stalled",
                     completions,
                     sent,
                     env.model.completed - completed_before
                     ));
    ina_report::check(
        env.monitor.ready_low_with_valid[0] + env.monitor.ready_low_with_valid[1] != 0
        && !env.lanes_idle(),
        "no lane backpressure with completing heads waiting for their pending results");
    cycles(300);
    env.monitor.count_ready = 0;
    check_ready(0);
    env.result_ready.ready_percent = 100;
    wait_expected("results after the stall", 3000);
    ina_report::check(env.model.completed - completed_before == completions && count_packets(
                      KIND_RESULT) - results_before == completions, $sformatf(
                      "%0d slots completed and %0d results seen, %0d expected",
                      env.model.completed - completed_before,
                      count_packets(
                          KIND_RESULT
                      ) - results_before,
                      completions
                      ));
  endtask

  // Flow B's first contributions wait on lane 0 behind flow A's completing
  // head, held by the pending result of A's previous generation in its slot,
  // while the rest arrive on lane 1
  task order_behind_held_head();
    int   flow_a;
    int   groups [2] = '{8, 12};
    seq_t a;

    add_directed_flow(flow_a, 1, 2);
    a = configs[flow_a].start;
    foreach (groups[g]) begin
      int   group = groups[g];
      int   flow_b;
      seq_t b;
      add_directed_flow(flow_b, 1, group);
      b = configs[flow_b].start;
      for (int round = 0; round < 2; round++) begin
        int ranks[$];
        ina_frame frame;
        string what = $sformatf("group of %0d, seq %0d", group, b + 2);

        // An earlier generation leaves its sums in the slot's memory
        for (int r = 0; r < group; r++) send(make_frame(flow_b, b, r), r % 2);
        wait_expected(what, RESULT_WAIT);

        // A's seq a completes against the stalled port and stays pending
        complete_pending(flow_a, a, 1, what);
        send_one(make_frame(flow_a, a + 2, 0), 1, OUTCOME_NEW, what);
        cycles(20);

        // Commit order gives k: the three on lane 0 first, then lane 1
        ranks.delete();
        for (int r = 0; r < group; r++) ranks.push_back(r);
        ranks.shuffle();
        env.lanes[0].send(make_frame(flow_a, a + 2, 1));
        for (int k = 0; k < group; k++) begin
          frame = make_frame(flow_b, b + 2, ranks[k]);
          // Phase p sees -max, max, max from k = p, p + 4, p + 8, which
          // overflows in any other order
          if (group > 8)
            for (int p = 0; p < 3; p++)
            frame.values[p] = k == p ? {1'b1, FP32_MAX_FINITE[30:0]} :
                  k == p + 4 || k == p + 8 ? FP32_MAX_FINITE : FP32_POS_ZERO;
          if (k < 3) env.lanes[0].send(frame);
          else begin
            if (k == 3) begin
              wait_lane_idle(0, what);
              cycles(4);
            end
            env.lanes[1].send(frame);
          end
        end
        cycles(120);
        ina_report::check(env.lane_ports[0].tready === 1'b0, $sformatf(
                          "%s: lane 0 took frames behind the completing head of flow A", what));
        ina_report::check(
            env.lane_ports[1].tready === 1'b0 && !env.lanes[1].idle(), $sformatf(
            "%s: lane 1 kept taking frames while older ones of its slot waited on lane 0", what));
        env.result_ready.ready_percent = 100;
        wait_expected(what, 3000);
        if (group > 8)
          for (int p = 0; p < 3; p++)
          expect_model(flow_b, b + 2, p, FP32_MAX_FINITE, "-max, max, max in commit order");
        a = a + 4;
        b = b + 4;
      end
    end
  endtask

  // A copy of seq q after q + W has completed is stale, also one cycle later
  task stale_done();
    int copy_lanes[6] = '{1, 1, 0, 1, 0, 1};
    int copy_ends[6] = '{0, 1, 1, 3, 3, 40};
    int flow;
    seq_t q;
    bit [31:0] stale_before;

    add_directed_flow(flow, 1, 3);
    q = configs[flow].start;
    for (int c = -1; c < 6; c++) begin
      ina_frame earlier[3];
      ina_frame completing;
      ina_frame frames[$];
      int lanes[$];
      int ends[$];
      int unsigned resends_before;
      int copy_lane = c < 0 ? 1 : copy_lanes[c];
      int copy_end = c < 0 ? -1 : copy_ends[c];
      string what = $sformatf(
          "seq %0d completing on lane %0d at 0, rank 1's copy of seq %0d on lane %0d at %0d",
          q + 2,
          1 - copy_lane,
          q,
          copy_lane,
          copy_end
      );

      foreach (earlier[r]) begin
        earlier[r] = make_frame(flow, q, r);
        send(earlier[r], r % 2);
      end
      wait_expected(what, RESULT_WAIT);
      send(make_frame(flow, q + 2, 0), 0);
      send(make_frame(flow, q + 2, 1), 1);
      wait_lanes_bounded(what);
      cycles(10);

      read_counter(DROP_STALE, stale_before);
      resends_before = count_packets(KIND_RESEND);
      completing = make_frame(flow, q + 2, 2);
      frames = '{completing, earlier[1].copy()};
      lanes = '{1 - copy_lane, copy_lane};
      ends = '{0, copy_end};
      send_timed(frames, lanes, ends, what);
      expect_outcome(0, OUTCOME_COMPLETE, what);

      // One cycle earlier the slot was still active and the copy is served
      expect_outcome(1, c < 0 ? OUTCOME_RETRANSMIT : OUTCOME_STALE, what);
      wait_expected(what, RESULT_WAIT);
      cycles(150);
      expect_counter_step(DROP_STALE, stale_before, c < 0 ? 0 : 1, what);
      if (c < 0) compare_resend(flow, q, 1, what);
      else
        ina_report::check(count_packets(KIND_RESEND) == resends_before, $sformatf(
                          "%s: a re-send left for a stale copy", what));

      // The stored result of q + 2 is unchanged
      send_one(make_frame(flow, q + 2, 0), 0, OUTCOME_RETRANSMIT, what);
      wait_expected(what, RESULT_WAIT);
      compare_resend(flow, q + 2, 0, what);
      q = q + 4;
    end
  endtask

  // Rank 2 lost the multicast of q and retransmits it just as q + 2 takes
  // the slot
  task resend_active();
    int   copy_lanes[6] = '{1, 0, 1, 0, 1, 1};
    int   copy_ends [6] = '{0, 0, 1, 1, 3, 30};
    int   flow;
    seq_t q;

    add_directed_flow(flow, 1, 3);
    q = configs[flow].start;
    for (int stall = 0; stall < 2; stall++) begin
      foreach (copy_ends[c]) begin
        ina_frame earlier[3];
        ina_frame frames[$];
        int lanes[$];
        int ends[$];
        int copy_lane = copy_lanes[c];
        string what = $sformatf(
            "%sseq %0d rank 0 on lane %0d at 0, rank 2's retransmit of seq %0d on lane %0d at %0d",
            stall ? "port stalled, " : "",
            q + 2,
            1 - copy_lane,
            q,
            copy_lane,
            copy_ends[c]
        );

        foreach (earlier[r]) begin
          earlier[r] = make_frame(flow, q, r);
          if (c % 2 == 1 && r < 2) make_invalid(earlier[r], r);
          send(earlier[r], r % 2);
        end
        wait_expected(what, RESULT_WAIT);

        frames = '{make_frame(flow, q + 2, 0), earlier[2].copy()};
        lanes  = '{1 - copy_lane, copy_lane};
        ends   = '{0, copy_ends[c]};
        if (stall) begin
          env.result_ready.ready_percent = 0;
          fork
            release_port_after(59);
          join_none
        end
        send_timed(frames, lanes, ends, what);
        expect_outcome(0, OUTCOME_NEW, what);
        expect_outcome(1, OUTCOME_RETRANSMIT, what);
        wait_expected(what, RESULT_WAIT);
        compare_resend(flow, q, 2, what);

        // Rank 2 now holds the result and completes q + 2
        send_one(make_frame(flow, q + 2, 1), 1, OUTCOME_NEW, what);
        send_one(make_frame(flow, q + 2, 2), 0, OUTCOME_COMPLETE, what);
        wait_expected(what, RESULT_WAIT);
        q = q + 4;
      end
    end
  endtask

  // Workers that follow the protocol never cause a stale or too-new drop;
  // illegal packets cause each
  task protocol_drops();
    int unsigned groups[4] = '{2, 3, 9, 33};
    int unsigned budget;
    int flow;
    seq_t s;
    bit [31:0] stale_before;
    bit [31:0] too_new_before;
    bit [31:0] value;

    if (!$value$plusargs("contributions=%d", budget)) budget = 900;
    foreach (groups[i]) begin
      ina_flow_config settings = make_config(1 + $urandom % 4, groups[i], $urandom % 4 != 0);
      if (i == 0) settings.start = seq_t'(-(3 * settings.window()));
      add_flow(new_flow_number(), settings);
    end
    run_generator(budget, "self-clocked workers", 128, 0, 0);
    read_counter(DROP_STALE, value);
    ina_report::check(value == 0, $sformatf("self-clocked workers: %0d stale drops", value));
    read_counter(DROP_TOO_NEW, value);
    ina_report::check(value == 0, $sformatf("self-clocked workers: %0d too-new drops", value));
    env.registers.check_counters();

    // Illegal packets, one of each kind
    add_directed_flow(flow, 2, 2);
    s = configs[flow].start;
    read_counter(DROP_STALE, stale_before);
    read_counter(DROP_TOO_NEW, too_new_before);
    send_one(make_frame(flow, s - 1, 0), 0, OUTCOME_STALE, "fresh slot, one before the start");
    send_one(make_frame(flow, s + 4, 0), 1, OUTCOME_TOO_NEW, "fresh slot, a window past the start");
    send_one(make_frame(flow, s - 100, 1), 0, OUTCOME_STALE, "fresh slot, far before the start");
    send_one(make_frame(flow, s + 100, 1), 1, OUTCOME_TOO_NEW, "fresh slot, far past the start");
    send_one(make_frame(flow, s, 0), 0, OUTCOME_NEW, "first contribution");
    send_one(make_frame(flow, s + 4, 1), 1, OUTCOME_TOO_NEW, "active slot, d = W");
    send_one(make_frame(flow, s - 4, 1), 0, OUTCOME_STALE, "active slot, d = -W, no result held");
    send_one(make_frame(flow, s, 1), 1, OUTCOME_COMPLETE, "completion");
    send_one(make_frame(flow, s + 8, 0), 0, OUTCOME_TOO_NEW, "done slot, d = 2W");
    send_one(make_frame(flow, s - 4, 0), 1, OUTCOME_STALE, "done slot, d = -W");
    wait_expected("illegal packets", RESULT_WAIT);
    expect_counter_step(DROP_STALE, stale_before, 4, "illegal packets");
    expect_counter_step(DROP_TOO_NEW, too_new_before, 4, "illegal packets");
  endtask

  // Window of 64 starting at 2^24 - 1: directed on one flow, self-clocked
  // workers for three windows on another
  task wrap_widest();
    int flow;
    int flow_workers;
    ina_flow_config settings;
    ina_frame top[2];
    ina_frame last[2];

    add_directed_flow(flow, 6, 2, 1, SEQ_TOP);
    settings = make_config(6, 2);
    settings.start = SEQ_TOP;
    flow_workers = new_flow_number();
    add_flow(flow_workers, settings);

    // Fresh slots around the wrap
    send_one(make_frame(flow, SEQ_TOP - 1, 0), 0, OUTCOME_STALE, "one before a start of 2^24 - 1");
    send_one(make_frame(flow, 24'h00003F, 1), 1, OUTCOME_TOO_NEW, "64 past a start of 2^24 - 1");
    foreach (top[r]) begin
      top[r]  = make_frame(flow, SEQ_TOP, r);
      last[r] = make_frame(flow, 24'h00003E, r);
    end
    send_one(top[0], 0, OUTCOME_NEW, "start of the window");
    send_one(last[1], 1, OUTCOME_NEW, "end of the window, past the wrap");
    send_one(top[1], 1, OUTCOME_COMPLETE, "start of the window");
    send_one(last[0], 0, OUTCOME_COMPLETE, "end of the window, past the wrap");
    wait_expected("first window across the wrap", RESULT_WAIT);

    // Reuse of the slot of 2^24 - 1 by seq 63
    send_one(make_frame(flow, 24'h00003F, 0), 0, OUTCOME_NEW, "reuse at d = 64 across the wrap");
    send_one(top[1].copy(), 1, OUTCOME_RETRANSMIT, "retransmit at d = -64 across the wrap");
    send_one(make_frame(flow, SEQ_TOP - 64, 1), 0, OUTCOME_STALE, "d = -128 across the wrap");
    send_one(make_frame(flow, 24'h00007F, 0), 1, OUTCOME_TOO_NEW, "d = 64 while active");
    wait_expected("re-send across the wrap", RESULT_WAIT);
    compare_resend(flow, SEQ_TOP, 1, "re-send across the wrap");
    send_one(make_frame(flow, 24'h00003F, 1), 1, OUTCOME_COMPLETE, "seq 63 completes");
    send_one(top[0].copy(), 0, OUTCOME_STALE, "d = -64 on a done slot");
    send_one(last[0].copy(), 1, OUTCOME_RETRANSMIT, "retransmit of seq 62");
    wait_expected("after the reuse across the wrap", RESULT_WAIT);
    compare_resend(flow, 24'h00003E, 0, "re-send of seq 62");

    // Three windows of self-clocked workers
    env.generator.limit_sequences(3 * 64);
    run_generator(2 * 3 * 64, "window of 64 across the wrap", 128, 0, 0);
    ina_report::check(env.generator.finished(), "workers of the 64-slot flow lack results");
    ina_report::check(env.model.slots[settings.base+63].tag == 24'h00007F, $sformatf(
                      "model: slot of seq 2^24 - 1 holds tag %06h after three windows, expected 00007f",
                      env.model.slots[settings.base+63].tag
                      ));
  endtask
endclass
