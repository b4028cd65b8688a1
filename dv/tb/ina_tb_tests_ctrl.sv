// Control, teardown and reset tests

// Commits of one flow, with the model's outcome at their tlast
class ina_flow_commit_log extends ina_commit_listener;
  int flow = -1;
  ina_frame frames[$];
  outcome_e outcomes[$];

  virtual function void frame_committed(ina_frame frame, outcome_e outcome);
    if (int'(frame.flow) != flow) return;
    frames.push_back(frame);
    outcomes.push_back(outcome);
  endfunction
endclass

class ina_ctrl_tests extends ina_directed_tests;
  ina_ctrl_port port;
  ina_ctrl_scoreboard scoreboard;
  ina_ctrl_packet_log packets;
  ina_ctrl_commit_log commits;
  ina_ctrl_counts counts;
  longint unsigned sent_of_flow[int];

  // Reset observations
  int unsigned reset_violations;
  longint unsigned release_edge;
  bit first_cycle_ready[2];
  int unsigned ready_edge[2];
  bit first_beat_seen;

  function new(ina_env env);
    super.new(env, 20000);
    scoreboard = new();
    scoreboard.listeners = env.scoreboard.listeners;
    env.scoreboard = scoreboard;
    env.model.scoreboard = scoreboard;
    env.monitor.scoreboard = scoreboard;
    packets = new();
    scoreboard.listeners.push_back(packets);
    commits = new();
    env.monitor.commit_listeners.push_back(commits);
    port   = new(env.control_port, env.model);
    counts = new(env.model, scoreboard);
  endfunction

  task run(string name);
    fork
      port.watch_irq();
    join_none
    counts.reset();
    case (name)
      "teardown_traffic": teardown_under_traffic();
      "teardown_resend": teardown_resend();
      "teardown_stalled": teardown_stalled();
      "teardown_c4": teardown_c4();
      "setup_draining": setup_draining();
      "stale_job": stale_job();
      "regs": regs();
      "reset_traffic": reset_in_traffic();
      default: ina_report::fail($sformatf("unknown test %s", name));
    endcase
  endtask

  // Helpers
  function string counter_name(int n);
    case (n)
      0: return "CNT_DROP_BAD";
      1: return "CNT_DROP_MALFORMED";
      2: return "CNT_DROP_INACTIVE";
      3: return "CNT_DROP_RANK";
      4: return "CNT_DROP_DUPLICATE";
      5: return "CNT_DROP_STALE";
      6: return "CNT_DROP_TOO_NEW";
      7: return "CNT_DROP_RESEND_FULL";
      8: return "CNT_RESULT";
      9: return "CNT_ABORTED";
      10: return "CNT_RESEND";
      default: return "CNT_INVALID";
    endcase
  endfunction

  function ina_flow_config flow_settings(int unsigned base, int unsigned log2_window, rank_mask_t mask, bit [7:0] tag,
                                         seq_t start);
    ina_flow_config settings = new();
    settings.base = base;
    settings.log2_window = log2_window;
    settings.mask = mask;
    settings.group_size = $countones(mask);
    settings.group_tag = tag;
    settings.start = start;
    return settings;
  endfunction

  function rank_mask_t random_mask(int unsigned size);
    rank_mask_t mask = '0;
    while ($countones(mask) < int'(size)) mask[$urandom%RANKS] = 1'b1;
    return mask;
  endfunction

  function void ranks_of(rank_mask_t mask, ref int ranks[$]);
    ranks.delete();
    for (int r = 0; r < int'(RANKS); r++) if (mask[r]) ranks.push_back(r);
  endfunction

  function longint unsigned sent(int flow);
    return sent_of_flow.exists(flow) ? sent_of_flow[flow] : 0;
  endfunction

  function void send(ina_frame frame, int lane = -1);
    if (lane < 0) lane = $urandom % 2;
    sent_of_flow[int'(frame.flow)] = sent(int'(frame.flow)) + 1;
    env.lanes[lane].send(frame);
  endfunction

  // Every group rank, or a random part of it, sends one sequence
  function void send_ranks(int flow, seq_t seq, int ranks[$], bit partial);
    int chosen[$] = ranks;
    chosen.shuffle();
    if (partial && chosen.size() > 1) chosen = chosen[0:$urandom%(chosen.size()-1)];
    foreach (chosen[i]) send(make_frame(flow, seq, chosen[i]));
  endfunction

  // Every frame sent for the flow has reached its tlast
  task wait_committed(int flow, string what);
    longint unsigned start = tb_cycle;
    while (commits.committed(
        flow
    ) < sent(
        flow
    )) begin
      if (tb_cycle - start > wait_limit) begin
        ina_report::fail($sformatf(
                         "%s: %0d of %0d frames of flow %0d committed after %0d cycles",
                         what,
                         commits.committed(
                             flow
                         ),
                         sent(
                             flow
                         ),
                         flow,
                         wait_limit
                         ));
        return;
      end
      cycles(1);
    end
  endtask

  task wait_flow_packets(int flow, string what);
    longint unsigned start = tb_cycle;
    while (scoreboard.waiting_for_flow(
        flow
    ) != 0) begin
      if (tb_cycle - start > wait_limit) begin
        ina_report::fail($sformatf(
                         "%s: %0d packets of flow %0d still missing after %0d cycles",
                         what,
                         scoreboard.waiting_for_flow(
                             flow
                         ),
                         flow,
                         wait_limit
                         ));
        return;
      end
      cycles(1);
    end
  endtask

  // One bound for the lanes and the packets together
  task wait_all(string what);
    longint unsigned start = tb_cycle;
    wait_lanes_bounded(what);
    if (!env.lanes_idle()) return;
    wait_packets_bounded(what, wait_limit, start);
    cycles(20);
  endtask

  task check_counters(string when);
    bit [31:0] values[COUNTERS];
    cycles(8);
    port.read_counters(values);
    foreach (values[n])
      ina_report::check(values[n] == counts.expected(n), $sformatf(
                        "%s: %s reads %0d, expected %0d", when, counter_name(n), values[n], counts.expected(n)));
  endtask

  task check_int_status(bit [2:0] expected, string when);
    bit [31:0] value;
    port.read(REG_INT_STATUS, value);
    ina_report::check(value == 32'(expected), $sformatf(
                      "%s: INT_STATUS reads %08h, expected %08h", when, value, 32'(expected)));
  endtask

  task clear_interrupts();
    port.write(REG_INT_STATUS, 32'h7);
  endtask

  // Teardown-done of one flow: after its last packet, with the flow number and the bit
  task check_teardown_done(int flow, longint unsigned teardown_cycle, string when);
    longint unsigned rise = port.irq_rise_after(teardown_cycle);
    longint unsigned last = packets.last_cycle.exists(flow) ? packets.last_cycle[flow] : 0;
    bit [31:0] value;
    port.read(REG_INT_STATUS, value);
    ina_report::check(value[INT_BIT_TEARDOWN_DONE], $sformatf("%s: INT_STATUS %08h lacks teardown_done", when, value));
    port.read_check(REG_TEARDOWN_FLOW, flow, $sformatf("%s: TEARDOWN_FLOW", when));
    ina_report::check(
        rise != 0 && rise > last, $sformatf(
        "%s: irq for teardown_done of flow %0d rose at cycle %0d, its last packet ended at %0d", when, flow, rise, last
        ));
    ina_report::check(
        scoreboard.waiting_for_flow(flow) == 0, $sformatf(
        "%s: flow %0d idle with %0d of its packets not sent", when, flow, scoreboard.waiting_for_flow(flow)));
    port.write(REG_INT_STATUS, INT_TEARDOWN_DONE);
  endtask

  function void check_same_data(ina_packet seen, fp32_t values[ELEMENTS], string what);
    int unsigned wrong = 0;
    if (seen == null) begin
      ina_report::fail($sformatf("%s: packet never seen", what));
      return;
    end
    foreach (values[i]) if (seen.data[i] != values[i]) wrong++;
    ina_report::check(wrong == 0, $sformatf("%s: %0d elements differ", what, wrong));
  endfunction

  // Stops the background flows and waits for their last results
  task stop_generator();
    env.generator.budget = env.generator.contributions + 1;
    env.drain();
    env.generator.running = 0;
  endtask

  // Teardown of half-full slots while other flows run at line rate
  task teardown_under_traffic();
    int unsigned groups[4] = '{2, 3, 8, 24};
    int unsigned next_base = 0;
    int unsigned rounds;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 4;
    port.write(REG_INT_ENABLE, INT_TEARDOWN_DONE);

    foreach (groups[i]) begin
      int flow = 40 + i;
      ina_flow_config settings = flow_settings(
          next_base, 1 + $urandom % 3, random_mask(groups[i]), 8'($urandom), seq_t'($urandom)
      );
      next_base += settings.window();
      port.setup_ok(flow, settings);
      env.generator.add_flow(flow, settings);
      ina_report::note($sformatf("background flow %0d: %s", flow, settings.describe()));
    end
    env.generator.running = 1;
    cycles(300);

    for (int round = 0; round < int'(rounds); round++) begin
      ina_flow_config settings = flow_settings(
          64 + 16 * (round % 4), 2 + $urandom % 3, random_mask(2 + $urandom % 7), 8'($urandom), seq_t'($urandom)
      );
      teardown_round(round, 20 + round, settings, round % 2 == 1);
    end
    two_teardowns();

    stop_generator();
    check_counters("after the teardown rounds");
    port.check_flow_bits("after the teardown rounds");
  endtask

  task teardown_round(int flow, int reuse_flow, ina_flow_config settings, bit stall);
    int ranks[$];
    int unsigned window = settings.window();
    int unsigned mode[];
    bit [63:0] active;
    bit [63:0] draining;
    bit [31:0] value;
    longint unsigned teardown_cycle;
    int unsigned code;
    bit done;
    ina_flow_config reuse;
    string when = $sformatf("teardown round of flow %0d", flow);

    ina_report::note($sformatf("%s: %s, egress %s", when, settings.describe(), stall ? "stalled" : "ready"));
    port.setup_ok(flow, settings);
    ranks_of(settings.mask, ranks);

    // First window: slots untouched, partial, complete, or complete and reused
    mode = new[window];
    foreach (mode[s]) mode[s] = $urandom % 4;
    mode[0] = 1;
    mode[1] = 3;
    foreach (mode[s]) if (mode[s] != 0) send_ranks(flow, settings.start + seq_t'(s), ranks, mode[s] == 1);
    wait_committed(flow, when);
    wait_flow_packets(flow, when);

    // Workers hold those results, so they may start the next generation and ask again
    foreach (mode[s]) if (mode[s] == 3) send_ranks(flow, settings.start + seq_t'(window + s), ranks, 1);
    foreach (mode[s]) begin
      if (mode[s] != 2) continue;
      send(make_frame(flow, settings.start + seq_t'(s), ranks[$urandom%ranks.size()]));
      break;
    end
    wait_committed(flow, when);
    wait_flow_packets(flow, when);

    if (stall) env.result_ready.ready_percent = 0;
    port.write(REG_INT_STATUS, INT_TEARDOWN_DONE);
    port.teardown(flow, code);
    teardown_cycle = port.apb.access_cycle;
    port.flow_bits(active, draining);
    ina_report::check(!active[flow], $sformatf("%s: still active after the teardown op", when));

    if (stall) begin
      ina_report::check(draining[flow], $sformatf("%s: not draining while its aborted results wait", when));
      send(make_frame(flow, settings.start + seq_t'(1), ranks[0]), 0);
      cycles(150);
      port.read(REG_INT_STATUS, value);
      ina_report::check(!value[INT_BIT_TEARDOWN_DONE], $sformatf(
                        "%s: teardown_done raised while the egress holds the aborted results", when));
      port.flow_bits(active, draining);
      ina_report::check(draining[flow], $sformatf("%s: left draining with the egress stalled", when));
      env.result_ready.ready_percent = 100;
    end

    port.wait_drained(flow, wait_limit, done);
    wait_committed(flow, when);
    if (done) check_teardown_done(flow, teardown_cycle, when);

    // The range serves a new flow
    reuse = flow_settings(
        settings.base,
        1 + $urandom % settings.log2_window,
        random_mask(
            1 + $urandom % 6
        ),
        8'($urandom),
        seq_t'($urandom)
    );
    port.setup_ok(reuse_flow, reuse);
    ranks_of(reuse.mask, ranks);
    for (int s = 0; s < int'(reuse.window()); s++) send_ranks(reuse_flow, reuse.start + seq_t'(s), ranks, 0);
    wait_committed(reuse_flow, when);
    wait_flow_packets(reuse_flow, when);
    port.teardown(reuse_flow, code);
    port.wait_drained(reuse_flow, wait_limit, done);
    clear_interrupts();
  endtask

  // Two teardowns end before software looks: TEARDOWN_FLOW names the later one
  task two_teardowns();
    ina_flow_config quick = flow_settings(64, 2, 'b11, 8'h51, 24'h00_1000);
    ina_flow_config slow = flow_settings(72, 2, 'b111, 8'h52, 24'h00_2000);
    int quick_ranks[$];
    int slow_ranks[$];
    int unsigned code;
    bit done;
    bit [63:0] active;
    bit [63:0] draining;
    longint unsigned start;
    bit quick_first = 0;

    port.setup_ok(30, quick);
    port.setup_ok(31, slow);
    ranks_of(quick.mask, quick_ranks);
    ranks_of(slow.mask, slow_ranks);
    for (int s = 0; s < 4; s++) begin
      send_ranks(30, quick.start + seq_t'(s), quick_ranks, 0);
      send_ranks(31, slow.start + seq_t'(s), slow_ranks, 1);
    end
    wait_committed(30, "two teardowns");
    wait_committed(31, "two teardowns");
    wait_flow_packets(30, "two teardowns");
    wait_flow_packets(31, "two teardowns");

    clear_interrupts();
    env.result_ready.ready_percent = 0;
    port.teardown(31, code);
    port.teardown(30, code);
    start = tb_cycle;
    while (tb_cycle - start < 400) begin
      port.flow_bits(active, draining);
      if (!active[30] && !draining[30]) begin
        quick_first = 1;
        break;
      end
    end
    ina_report::check(draining[31], "two teardowns: flow 31 left draining with the egress stalled");
    env.result_ready.ready_percent = 100;
    port.wait_drained(31, wait_limit, done);
    port.wait_drained(30, wait_limit, done);
    if (quick_first) begin
      port.read_check(REG_TEARDOWN_FLOW, 31, "two teardowns, flow 30 first");
    end else begin
      bit [31:0] value;
      port.read(REG_TEARDOWN_FLOW, value);
      ina_report::note($sformatf("flow 30 drained only with the egress running; TEARDOWN_FLOW reads %0d", value));
      ina_report::check(value == 30 || value == 31, $sformatf("two teardowns: TEARDOWN_FLOW reads %0d", value));
    end
    port.check_flow_bits("two teardowns");
    check_int_status(3'b101, "two teardowns");
    clear_interrupts();
  endtask

  // A queued re-send of seq 40 meets the abort of 42 in the same slot
  task teardown_resend();
    ina_flow_config settings = flow_settings(10, 1, 'b11, 8'h33, 40);
    ina_flow_config filler = flow_settings(20, 1, 'b1, 8'h44, 0);
    ina_flow_config next = flow_settings(10, 1, 'b111, 8'h35, 500);
    ina_frame first[2];
    ina_frame partial_41;
    ina_frame partial_42;
    ina_packet result_40;
    ina_packet resend_40;
    bit [31:0] value;
    bit [63:0] active;
    bit [63:0] draining;
    longint unsigned teardown_cycle;
    int unsigned code;
    bit done;
    int ranks[$];

    port.write(REG_INT_ENABLE, INT_TEARDOWN_DONE);
    port.setup_ok(3, settings);
    port.setup_ok(4, filler);

    // Seq 40 completes and its result goes out
    for (int r = 0; r < 2; r++) begin
      first[r] = make_frame(3, 40, r);
      send(first[r], r);
    end
    wait_committed(3, "seq 40");
    wait_flow_packets(3, "seq 40");
    result_40 = packets.find(KIND_RESULT, 3, 40);
    if (result_40 == null) ina_report::fail("result of seq 40 never seen");

    // Rank 0 sends 41 and, holding the result of 40, starts 42 in slot 40's place
    partial_41 = make_frame(3, 41, 0);
    partial_42 = make_frame(3, 42, 0);
    send(partial_41, 0);
    send(partial_42, 0);
    wait_committed(3, "seqs 41 and 42");

    // With the egress stalled, a result of another flow streams and rank 1's retransmit queues behind it
    env.result_ready.ready_percent = 0;
    send(make_frame(4, 0, 0), 1);
    wait_committed(4, "filler result");
    cycles(20);
    send(first[1].copy(), 1);
    wait_committed(3, "retransmit of 40");
    cycles(20);

    port.write(REG_INT_STATUS, INT_TEARDOWN_DONE);
    port.teardown(3, code);
    teardown_cycle = port.apb.access_cycle;
    cycles(100);
    port.read(REG_INT_STATUS, value);
    ina_report::check(!value[INT_BIT_TEARDOWN_DONE], "teardown_done raised while the re-send of 40 waits");
    port.flow_bits(active, draining);
    ina_report::check(!active[3] && draining[3], $sformatf(
                      "flow 3 active %0d draining %0d during the stall", active[3], draining[3]));

    env.result_ready.ready_percent = 100;
    port.wait_drained(3, wait_limit, done);
    if (done) check_teardown_done(3, teardown_cycle, "flow 3 teardown");
    wait_all("flow 3 teardown");

    // The re-send carries 40, the aborted results carry the lone contributions
    resend_40 = packets.find(KIND_RESEND, 3, 40);
    if (result_40 != null) check_same_data(resend_40, result_40.data, "re-send of seq 40 against its result");
    if (resend_40 != null)
      ina_report::check(resend_40.dest == 1, $sformatf("re-send of 40 went to tdest %0d", resend_40.dest));
    check_same_data(packets.find(KIND_ABORTED, 3, 42), partial_42.values, "aborted seq 42 against rank 0's data");
    check_same_data(packets.find(KIND_ABORTED, 3, 41), partial_41.values, "aborted seq 41 against rank 0's data");

    // Another flow on the same range
    port.setup_ok(9, next);
    ranks_of(next.mask, ranks);
    send_ranks(9, 500, ranks, 0);
    send_ranks(9, 501, ranks, 0);
    wait_committed(9, "flow 9 on the freed range");
    wait_all("flow 9 on the freed range");
    check_counters("after the re-send and teardown case");
  endtask

  // A completing contribution still waits in a lane when its flow is torn
  // down, with no send of the flow queued. We hold it on lane 0 behind flow
  // 50's seq 4, which waits for the pending result of seq 0 in its slot. A
  // completing head can no longer wait at the head of a lane without a send of
  // its own flow queued, because the result queue has a place for every slot.
  task teardown_stalled();
    ina_flow_config filler = flow_settings(0, 2, 'b1, 8'h50, 0);
    ina_flow_config target = flow_settings(64, 1, 'b11, 8'h51, 7000);
    ina_flow_config other = flow_settings(80, 1, 'b11, 8'h53, 0);
    ina_flow_config replacement = flow_settings(64, 1, 'b11, 8'h52, 100);
    longint unsigned teardown_cycle;
    int unsigned code;
    bit [31:0] value;
    bit [63:0] active;
    bit [63:0] draining;
    bit done;

    port.write(REG_INT_ENABLE, INT_TEARDOWN_DONE);
    port.setup_ok(50, filler);
    port.setup_ok(51, target);

    env.result_ready.ready_percent = 0;
    send(make_frame(51, 7000, 0), 1);
    wait_committed(51, "first contribution of flow 51");

    // Seq 0 to 3 of flow 50 complete, seq 4 waits at the head of lane 0
    for (int s = 0; s < 7; s++) send(make_frame(50, seq_t'(s), 0), 0);
    wait_committed(50, "one-worker results");
    cycles(50);

    // The completing contribution takes the last entry of lane 0
    send(make_frame(51, 7000, 1), 0);
    wait_committed(51, "completing contribution of flow 51");
    send(make_frame(50, 7, 0), 0);
    cycles(100);
    ina_report::check(env.lane_ports[0].tready !== 1'b1 && env.lanes[0].busy,
                      "lane 0 still takes frames, so flow 50's seq 4 did not wait for the pending result of seq 0");
    ina_report::check(!packets.last_cycle.exists(51), "flow 51 result left while the egress was stalled");

    port.write(REG_INT_STATUS, INT_TEARDOWN_DONE);
    port.teardown(51, code);
    teardown_cycle = port.apb.access_cycle;
    port.flow_bits(active, draining);
    ina_report::check(!active[51] && draining[51], $sformatf(
                      "flow 51 active %0d draining %0d after its teardown", active[51], draining[51]));

    // Same range refused while the flow drains, another range taken
    port.setup(52, replacement, code);
    ina_report::check(code == SETUP_OVERLAP, $sformatf(
                      "setup on a draining range gave %s, expected overlap", status_name(code)));
    port.setup_ok(53, other);
    send(make_frame(53, 0, 0), 1);
    cycles(200);
    port.read(REG_INT_STATUS, value);
    ina_report::check(!value[INT_BIT_TEARDOWN_DONE], "teardown_done raised before the result of flow 51 left");
    port.flow_bits(active, draining);
    ina_report::check(draining[51], "flow 51 left draining with its completing contribution still in lane 0");

    // Egress recovers and everything drains
    env.result_ready.ready_percent = 100;
    port.wait_drained(51, wait_limit, done);
    if (done) check_teardown_done(51, teardown_cycle, "flow 51 teardown");
    wait_committed(50, "one-worker results");
    wait_committed(53, "flow 53");

    port.setup_ok(52, replacement);
    for (int r = 0; r < 2; r++) send(make_frame(52, 100, r), r);
    send(make_frame(53, 0, 1), 0);
    wait_committed(52, "flow 52 on the freed range");
    wait_all("after the stalled teardown");
    check_counters("after the stalled teardown");
  endtask

  // Flow and slots of the teardown sweep, and the cycles from the launch of a
  // frame to its tlast
  localparam int TEARDOWN_C4_FLOW = 6;
  localparam int unsigned TEARDOWN_C4_BASE = 20;
  localparam int unsigned TEARDOWN_C4_TLAST = 9;

  // Teardown writes swept across two commits of the flow that end in one cycle
  task teardown_c4();
    ina_flow_commit_log log = new();
    int first_offset;
    int last_offset;
    int round = 0;
    if (!$value$plusargs("first_offset=%d", first_offset)) first_offset = -14;
    if (!$value$plusargs("last_offset=%d", last_offset)) last_offset = 4;
    log.flow = TEARDOWN_C4_FLOW;
    env.monitor.commit_listeners.push_back(log);
    port.write(REG_INT_ENABLE, INT_TEARDOWN_DONE);

    for (int offset = first_offset; offset <= last_offset; offset++) begin
      teardown_c4_round(log, offset, round);
      round++;
    end

    check_counters("after the teardown sweep");
    port.check_flow_bits("after the teardown sweep");
    ina_report::check(
        env.coverage.teardown_c4_waits != 0, $sformatf(
        "teardown sweep: no write landed between the two commits, offsets %0d to %0d", first_offset, last_offset));
    ina_report::note($sformatf("teardown sweep: %0d rounds split the two commits", env.coverage.teardown_c4_waits));
  endtask

  // One round: slot 0 waits on a queued re-send with one contribution of its
  // new generation, then rank 1 completes it on lane 0 while rank 0 starts the
  // next sequence on lane 1, and the teardown is written offset cycles from
  // their common tlast
  task teardown_c4_round(ina_flow_commit_log log, int offset, int round);
    int flow = TEARDOWN_C4_FLOW;
    ina_flow_config settings = flow_settings(TEARDOWN_C4_BASE, 1, 'b11, 8'(8'h60 + round), seq_t'(1000 * (round + 1)));
    seq_t start = settings.start;
    string when = $sformatf("teardown round %0d, offset %0d", round, offset);
    ina_frame first[2];
    ina_frame meet[2];
    slot_state_e states_before[int];
    bit [31:0] dropped_before;
    bit [31:0] dropped_after;
    bit [31:0] value;
    longint unsigned launch;
    longint unsigned teardown_cycle;
    longint unsigned idle_cycle;
    int unsigned model_applied;
    int unsigned block_applied;
    int unsigned polls;
    bit error;
    bit done;

    port.setup_ok(flow, settings);

    // Two sequences complete and leave
    for (int s = 0; s < 2; s++) begin
      for (int r = 0; r < 2; r++) begin
        ina_frame frame = make_frame(flow, start + seq_t'(s), r);
        if (s == 0) first[r] = frame;
        send(frame, r);
      end
    end
    wait_committed(flow, when);
    wait_flow_packets(flow, when);

    // With the egress stalled, rank 1's retransmit of start queues a re-send of
    // slot 0, and rank 0 starts start + 2 there
    env.result_ready.ready_percent = 0;
    send(first[1].copy(), 1);
    wait_committed(flow, when);
    send(make_frame(flow, start + 2, 0), 0);
    wait_committed(flow, when);
    cycles(20);

    port.read(REG_CNT_BASE + 12'(4 * int'(DROP_INACTIVE)), dropped_before);
    log.frames.delete();
    log.outcomes.delete();
    meet[0] = make_frame(flow, start + 2, 1);
    meet[1] = make_frame(flow, start + 3, 0);

    // Both frames leave on one rising edge, so their tlasts share a cycle
    launch  = tb_cycle + 24;
    fork
      begin
        while (tb_cycle < launch) @(posedge env.lane_ports[0].clk);
        send(meet[0], 0);
        send(meet[1], 1);
      end
      begin
        bit taken;
        port.align_access(longint'(launch) + longint'(TEARDOWN_C4_TLAST) + longint'(offset));
        port.command_write(2, flow, error);
        teardown_cycle = port.apb.access_cycle;
        ina_report::check(!error, $sformatf("%s: teardown CMD write refused", when));
        for (int s = 0; s < 2; s++) states_before[s] = env.model.slots[TEARDOWN_C4_BASE+s].state;
        taken = env.model.teardown(flow, tb_cycle);
        ina_report::check(taken, $sformatf("%s: model refused the teardown", when));

        // The read that sees busy clear was taken after the op completed
        polls = 0;
        do begin
          port.read(REG_CMD_STATUS, value);
          polls++;
        end while (value[0] && polls < port.poll_limit);
        idle_cycle = port.apb.access_cycle - 1;
        ina_report::check(!value[0] && value[18:16] == SETUP_OK, $sformatf(
                          "%s: CMD_STATUS %08h after the teardown", when, value));
      end
    join
    wait_committed(flow, when);
    cycles(20);
    port.read(REG_CNT_BASE + 12'(4 * int'(DROP_INACTIVE)), dropped_after);

    // The block's order against the model's
    model_applied = 0;
    foreach (log.outcomes[i]) if (log.outcomes[i] != OUTCOME_INACTIVE) model_applied++;
    block_applied = 2 - (dropped_after - dropped_before);
    if (log.frames.size() != 2 || log.frames[0].end_cycle != log.frames[1].end_cycle) begin
      ina_report::fail($sformatf("%s: the two frames did not end in one cycle", when));
    end else if (dropped_after - dropped_before > 2) begin
      ina_report::fail($sformatf("%s: %0d inactive drops for two frames", when, dropped_after - dropped_before));
    end else if (block_applied < model_applied) begin
      ina_report::fail($sformatf("%s: the block dropped a frame whose tlast came before the teardown write", when));
    end else if (block_applied != 0 && log.frames[0].end_cycle >= idle_cycle) begin
      ina_report::fail($sformatf("%s: the block applied a frame whose tlast came after the teardown completed", when));
    end else begin
      ina_report::note($sformatf(
                       "%s: tlast at %0d, teardown write at %0d, block applied %0d of 2",
                       when,
                       log.frames[0].end_cycle,
                       teardown_cycle,
                       block_applied
                       ));
      if (block_applied > model_applied) replay_teardown(flow, log.frames, block_applied, states_before, when);
      env.coverage.teardown_meet(log.frames[0], log.frames[1], int'(block_applied));
    end

    // Nothing of the flow can leave before the re-send
    cycles(100);
    port.read(REG_INT_STATUS, value);
    ina_report::check(!value[INT_BIT_TEARDOWN_DONE], $sformatf(
                      "%s: teardown_done raised while the re-send of slot 0 waits", when));

    env.result_ready.ready_percent = 100;
    port.wait_drained(flow, wait_limit, done);
    if (done) check_teardown_done(flow, teardown_cycle, when);
    wait_all(when);
  endtask

  // The model took the teardown before frames that the block applied. A
  // teardown written while they were in flight may land on either side, so the
  // model now takes it after the first applied ones instead.
  function void replay_teardown(int flow, ina_frame frames[$], int unsigned applied, slot_state_e states_before[int],
                                string when);
    ina_flow_config settings = env.model.flow_config[flow];

    // Undo the teardown and the inactive drops
    foreach (states_before[s]) begin
      ina_slot slot = env.model.slots[TEARDOWN_C4_BASE+s];
      ina_packet probe = new();
      ina_packet waiting[$];
      string key;
      if (states_before[s] != SLOT_ACTIVE) continue;
      probe.kind = KIND_ABORTED;
      probe.flow = 8'(flow);
      probe.seq = slot.tag;
      probe.dest = settings.group_tag;
      key = probe.key();
      if (!scoreboard.expected.exists(key) || scoreboard.expected[key].size() == 0) begin
        ina_report::fail($sformatf("%s: aborted result %s not expected before the replay", when, key));
        continue;
      end
      // A queue inside an associative array is popped through a copy, because
      // one of our simulators refuses pop_back on it in place.
      waiting = scoreboard.expected[key];
      probe = waiting.pop_back();
      if (waiting.size() == 0) scoreboard.expected.delete(key);
      else scoreboard.expected[key] = waiting;
      scoreboard.outstanding--;
      scoreboard.expected_kind[KIND_ABORTED]--;
      if (probe.invalid) scoreboard.expected_invalid--;
      slot.state = SLOT_ACTIVE;
    end
    env.model.flow_state[flow] = FLOW_ACTIVE;

    // Commit the applied frames again, then the teardown
    for (int i = 0; i < int'(applied); i++) begin
      env.model.drops[DROP_INACTIVE]--;
      env.model.commits--;
      void'(env.model.commit(frames[i], FRAME_BEATS, 1'b0));
    end
    void'(env.model.teardown(flow, tb_cycle));
  endfunction

  // Setup while a teardown is still draining
  task setup_draining();
    ina_flow_config settings = flow_settings(32, 2, 'hF, 8'h12, 3000);
    ina_flow_config elsewhere = flow_settings(40, 1, 'b11, 8'h13, 10);
    ina_flow_config same_range = flow_settings(32, 2, 'b11, 8'h14, 20);
    ina_flow_config overlapping = flow_settings(34, 2, 'b11, 8'h14, 20);
    ina_flow_config empty_mask = flow_settings(32, 2, '0, 8'h14, 20);
    ina_flow_config bad_window = flow_settings(32, 0, '0, 8'h14, 20);
    int ranks[$];
    int unsigned code;
    bit done;
    bit [63:0] active;
    bit [63:0] draining;
    longint unsigned teardown_cycle;

    port.write(REG_INT_ENABLE, INT_TEARDOWN_DONE);
    port.setup_ok(12, settings);
    ranks_of(settings.mask, ranks);
    send(make_frame(12, 3000, 0));
    send(make_frame(12, 3000, 1));
    send(make_frame(12, 3001, 2));
    send_ranks(12, 3002, ranks, 0);
    wait_committed(12, "flow 12");
    wait_flow_packets(12, "flow 12");

    env.result_ready.ready_percent = 0;
    clear_interrupts();
    port.teardown(12, code);
    teardown_cycle = port.apb.access_cycle;
    clear_interrupts();

    setup_refused(12, settings, SETUP_BUSY, "same flow, same range");
    setup_refused(12, elsewhere, SETUP_BUSY, "same flow, free range");
    setup_refused(12, bad_window, SETUP_BUSY, "same flow, bad window and mask");
    setup_refused(13, same_range, SETUP_OVERLAP, "other flow, same range");
    setup_refused(13, overlapping, SETUP_OVERLAP, "other flow, overlapping range");
    setup_refused(13, empty_mask, SETUP_MASK, "other flow, same range, empty mask");
    port.teardown(12, code);
    ina_report::check(code == SETUP_STATE, $sformatf("teardown of a draining flow gave %s", status_name(code)));
    check_int_status(3'b010, "second teardown of a draining flow");
    clear_interrupts();

    // Frames of a draining flow are inactive
    send(make_frame(12, 3003, 3), 0);
    wait_committed(12, "frame of a draining flow");
    port.flow_bits(active, draining);
    ina_report::check(!active[12] && draining[12], "flow 12 left draining with the egress stalled");
    port.check_flow_bits("during the drain");

    env.result_ready.ready_percent = 100;
    port.wait_drained(12, wait_limit, done);
    if (done) check_teardown_done(12, teardown_cycle, "flow 12 teardown");

    port.setup_ok(13, same_range);
    port.setup_ok(12, elsewhere);
    for (int r = 0; r < 2; r++) begin
      send(make_frame(13, 20, r));
      send(make_frame(12, 10, r));
    end
    wait_committed(13, "flow 13");
    wait_committed(12, "flow 12 again");
    wait_all("setup after the drain");
    check_counters("after the draining setups");
  endtask

  task setup_refused(int flow, ina_flow_config settings, setup_status_e expected, string what);
    int unsigned code;
    port.setup(flow, settings, code);
    ina_report::check(code == int'(expected), $sformatf(
                      "setup while draining, %s: %s, expected %s", what, status_name(code), expected.name()));
    check_int_status(3'b010, $sformatf("setup while draining, %s", what));
    clear_interrupts();
  endtask

  // Late packets of an old job after a new job starts beyond it
  task stale_job();
    stale_round(7, 48, 1000, 1014);
    stale_round(8, 56, 24'hFFFF_F8, 24'h00_000A);
  endtask

  task stale_round(int flow, int unsigned base, seq_t old_start, seq_t new_start);
    ina_flow_config old_job = flow_settings(base, 2, 'b11, 8'h70, old_start);
    ina_flow_config new_job = flow_settings(base, 2, 'b11, 8'h71, new_start);
    ina_frame late[$];
    int unsigned code;
    bit done;
    string when = $sformatf("flow %0d job from %0d to job from %0d", flow, old_start, new_start);

    port.setup_ok(flow, old_job);
    // Old job: ten sequences, self-clocked one window at a time
    for (int window = 0; window < 3; window++) begin
      for (int s = 0; s < 4; s++) begin
        seq_t seq = old_start + seq_t'(4 * window + s);
        if (4 * window + s >= 10) break;
        for (int r = 0; r < 2; r++) send(make_frame(flow, seq, r));
      end
      wait_committed(flow, when);
      wait_flow_packets(flow, when);
    end
    // Rank 0 runs ahead while rank 1's frames are still in the network
    send(make_frame(flow, old_start + 10, 0));
    send(make_frame(flow, old_start + 11, 0));
    late.push_back(make_frame(flow, old_start + 10, 1));
    late.push_back(make_frame(flow, old_start + 8, 1));
    late.push_back(make_frame(flow, old_start + 11, 1));
    late.push_back(make_frame(flow, old_start + 13, 0));
    wait_committed(flow, when);
    port.teardown(flow, code);
    port.wait_drained(flow, wait_limit, done);
    wait_all(when);
    clear_interrupts();

    port.setup_ok(flow, new_job);
    foreach (late[i]) send(late[i].copy());
    wait_committed(flow, when);
    for (int r = 0; r < 2; r++) send(make_frame(flow, new_start, r));
    send(make_frame(flow, new_start + 1, 0));
    wait_committed(flow, when);
    foreach (late[i]) send(late[i].copy());
    send(make_frame(flow, new_start - 3, 1));
    send(make_frame(flow, new_start + 1 + 4, 1));
    wait_committed(flow, when);
    send(make_frame(flow, new_start + 1, 1));
    wait_committed(flow, when);
    wait_all(when);
    ina_report::check(commits.outcomes(OUTCOME_STALE) >= 9, $sformatf(
                      "%s: the model classified only %0d frames as stale", when, commits.outcomes(OUTCOME_STALE)));
    check_counters(when);
    port.teardown(flow, code);
    port.wait_drained(flow, wait_limit, done);
    clear_interrupts();
  endtask

  // Register access, commands, interrupts and counters
  task regs();
    regs_reset_values("after reset");
    regs_unmapped();
    regs_read_only();
    regs_read_write();
    regs_commands();
    regs_setup_checks();
    regs_interrupts();
    regs_timing();
    regs_counters();
    port.check_flow_bits("end of the register test");
  endtask

  task regs_reset_values(string when);
    foreach (port.map.entries[i]) begin
      ina_register_entry entry = port.map.entries[i];
      bit [31:0] value;
      port.read_check(entry.address, entry.reset_value, $sformatf("%s, %s", when, entry.name));
      // The low address bits are ignored
      port.read(entry.address | 12'(1 + $urandom % 3), value);
      ina_report::check(value == entry.reset_value, $sformatf(
                        "%s, %s at a byte offset reads %08h", when, entry.name, value));
    end
    ina_report::check(env.control_port.irq === 1'b0, $sformatf("%s: irq is not low", when));
  endtask

  task regs_unmapped();
    int unsigned holes = 0;
    for (int unsigned address = 0; address < 4096; address += 4) begin
      if (port.map.find(12'(address)) != null) continue;
      holes++;
      port.read_refused(12'(address), "unmapped");
      port.write_refused(12'(address), $urandom, 4'($urandom), "unmapped");
    end
    ina_report::note($sformatf("%0d unmapped words read and written", holes));
    regs_reset_values("after writes to unmapped words");
  endtask

  task regs_read_only();
    foreach (port.map.entries[i]) begin
      ina_register_entry entry = port.map.entries[i];
      if (entry.access != ACCESS_RO) continue;
      port.write_refused(entry.address, ~entry.reset_value, 4'hF, entry.name);
      port.write_refused(entry.address, $urandom, 4'h0, entry.name);
      port.write_refused(entry.address, $urandom, 4'($urandom), entry.name);
      port.read_check(entry.address, entry.reset_value, $sformatf("%s after refused writes", entry.name));
    end
  endtask

  task regs_read_write();
    foreach (port.map.entries[i]) begin
      ina_register_entry entry = port.map.entries[i];
      bit [31:0] shadow = entry.reset_value;
      if (entry.access != ACCESS_RW) continue;
      port.write(entry.address, '1);
      shadow = entry.field_mask;
      port.read_check(entry.address, shadow, $sformatf("%s after all ones", entry.name));
      port.write(entry.address, 32'h0, 4'h0);
      port.read_check(entry.address, shadow, $sformatf("%s after a write without strobes", entry.name));
      for (int k = 0; k < 6; k++) begin
        bit [31:0] data = $urandom;
        bit [ 3:0] strobe = 4'($urandom);
        port.write(entry.address | 12'($urandom % 4), data, strobe);
        shadow = strobe_merge(shadow, data, strobe) & entry.field_mask;
        port.read_check(entry.address, shadow, $sformatf("%s after %08h with strobes %04b", entry.name, data, strobe));
      end
      port.write(entry.address, 32'h0);
      port.read_check(entry.address, 32'h0, $sformatf("%s after zero", entry.name));
    end
    // W1C with nothing pending, and WO registers read as zero
    port.write(REG_INT_STATUS, '1);
    port.write(REG_INT_STATUS, '1, 4'h0);
    port.read_check(REG_INT_STATUS, 0, "INT_STATUS with nothing pending");
    port.read_check(REG_CMD, 0, "CMD");
    port.read_check(REG_CNT_CLEAR, 0, "CNT_CLEAR");
  endtask

  task regs_commands();
    ina_flow_config example = flow_settings(8, 2, 'hF, 8'h21, 100);
    ina_flow_config second = flow_settings(16, 1, 'b11, 8'h22, 0);
    ina_flow_config staged = flow_settings(40, 1, 'b11, 8'h24, 0);
    bit [31:0] value;
    bit error;
    int unsigned code;

    // Refused commands change nothing
    port.stage(example);
    port.write_refused(REG_CMD, 32'h005, 4'hF, "CMD op 0");
    port.write_refused(REG_CMD, 32'h305, 4'hF, "CMD op 3");
    port.write_refused(REG_CMD, 32'h105, 4'b0111, "CMD strobes 0111");
    port.write_refused(REG_CMD, 32'h105, 4'b1110, "CMD strobes 1110");
    port.write_refused(REG_CMD, 32'h105, 4'b1101, "CMD strobes 1101");
    port.write_refused(REG_CMD, 32'h105, 4'b0000, "CMD strobes 0000");
    port.write_refused(REG_CMD, 32'h205, 4'b0011, "CMD teardown strobes 0011");
    cycles(10);
    port.read_check(REG_CMD_STATUS, 0, "CMD_STATUS after refused commands");
    check_int_status(3'b000, "after refused commands");
    port.check_flow_bits("after refused commands");

    // The example of the specification
    port.write(REG_CMD, 32'h105);
    void'(env.model.setup(5, example));
    port.read_check(REG_CMD_STATUS, 32'h511, "CMD_STATUS right after the setup of flow 5");
    port.wait_idle(value);
    ina_report::check(value == 32'h510, $sformatf("CMD_STATUS after the setup of flow 5 reads %08h", value));
    check_int_status(3'b001, "after the setup of flow 5");
    ina_report::check(env.control_port.irq === 1'b0, "irq high with every source disabled");
    port.read_check(REG_FLOW_ACTIVE_LO, 32'h20, "FLOW_ACTIVE_LO after the setup of flow 5");
    clear_interrupts();

    // A command while busy is refused and has no effect
    port.stage(second);
    port.command_write(1, 6, error);
    ina_report::check(!error, "setup of flow 6 refused");
    void'(env.model.setup(6, second));
    port.command_write(1, 7, error);
    ina_report::check(error, "CMD write while busy accepted");
    port.wait_idle(value);
    ina_report::check(value == 32'h0610, $sformatf("CMD_STATUS after the busy refusal reads %08h", value));
    port.check_flow_bits("after a command refused while busy");
    check_int_status(3'b001, "after a command refused while busy");
    clear_interrupts();

    // Staging written during a setup does not reach that setup
    port.stage(staged);
    port.command_write(1, 8, error);
    ina_report::check(!error, "setup of flow 8 refused");
    void'(env.model.setup(8, staged));
    port.write(REG_CFG_BASE, 44);
    port.write(REG_CFG_MASK_LO, 0);
    port.wait_idle(value);
    ina_report::check(value == 32'h0810, $sformatf("CMD_STATUS after the setup of flow 8 reads %08h", value));
    port.read_check(REG_CFG_BASE, 44, "CFG_BASE written during a setup");
    clear_interrupts();
    // Flow 8 holds slots 40 and 41, not 44 and 45
    setup_expect(9, flow_settings(41, 1, 'b1, 0, 0), SETUP_OVERLAP, "range of a setup staged before its CMD");
    setup_expect(9, flow_settings(44, 1, 'b1, 0, 0), SETUP_OK, "range staged after the CMD write");
    port.teardown(9, code);
    port.wait_drained(9, wait_limit, error);
    clear_interrupts();
  endtask

  // One setup with its expected status from the specification and the model
  task setup_expect(int flow, ina_flow_config settings, setup_status_e expected, string what);
    int unsigned code;
    port.setup(flow, settings, code);
    ina_report::check(code == int'(expected), $sformatf(
                      "%s: setup of flow %0d gave %s, expected %s", what, flow, status_name(code), expected.name()));
    check_int_status(expected == SETUP_OK ? 3'b001 : 3'b010, what);
    clear_interrupts();
  endtask

  task regs_setup_checks();
    int unsigned code;
    bit done;
    rank_mask_t high_only = '0;
    high_only[40] = 1'b1;

    // Flows 5 (slots 8 to 11), 6 (16, 17) and 8 (40, 41) are active
    setup_expect(5, flow_settings(127, 0, '0, 0, 0), SETUP_BUSY, "busy before window, range and mask");
    setup_expect(6, flow_settings(16, 1, 'b11, 0, 0), SETUP_BUSY, "busy with a valid configuration");
    setup_expect(42, flow_settings(127, 0, '0, 0, 0), SETUP_WINDOW, "window 0 before range and mask");
    setup_expect(42, flow_settings(8, 7, 'b1, 0, 0), SETUP_WINDOW, "window 7 before overlap");
    setup_expect(42, flow_settings(0, 8, 'b1, 0, 0), SETUP_WINDOW, "window 8 keeps only its field");
    setup_expect(42, flow_settings(125, 2, '0, 0, 0), SETUP_RANGE, "range before mask");
    setup_expect(42, flow_settings(120, 4, 'b1, 0, 0), SETUP_RANGE, "range of 120 + 16");
    setup_expect(42, flow_settings(10, 2, '0, 0, 0), SETUP_MASK, "mask before overlap");
    setup_expect(42, flow_settings(10, 2, 'b1, 0, 0), SETUP_OVERLAP, "overlap with flow 5");
    setup_expect(42, flow_settings(17, 1, 'b1, 0, 0), SETUP_OVERLAP, "overlap with one slot of flow 6");
    setup_expect(42, flow_settings(124, 2, high_only, 0, 0), SETUP_OK, "range ending at 128, high ranks only");
    setup_expect(63, flow_settings(64, 6, '1, 0, 0), SETUP_OVERLAP, "64 slots overlapping flow 42");
    port.teardown(12, code);
    ina_report::check(code == SETUP_STATE, $sformatf("teardown of an idle flow gave %s", status_name(code)));
    check_int_status(3'b010, "teardown of an idle flow");
    clear_interrupts();
    port.teardown(42, code);
    port.wait_drained(42, wait_limit, done);
    check_int_status(3'b101, "teardown of flow 42");
    port.read_check(REG_TEARDOWN_FLOW, 42, "TEARDOWN_FLOW after flow 42");
    clear_interrupts();
    setup_expect(63, flow_settings(64, 6, '1, 0, 0), SETUP_OK, "64 slots from 64");
    port.check_flow_bits("after the setup checks");
    port.teardown(63, code);
    port.wait_drained(63, wait_limit, done);
    port.read_check(REG_TEARDOWN_FLOW, 63, "TEARDOWN_FLOW after flow 63");
    clear_interrupts();
  endtask

  // irq as a flop: it follows status and enable one edge after the write
  task check_irq_next(bit expected, string what);
    @(posedge env.control_port.clk);
    ina_report::check(env.control_port.irq === expected, $sformatf(
                      "%s: irq is %b, expected %b", what, env.control_port.irq, expected));
    @(negedge env.control_port.clk);
  endtask

  task regs_interrupts();
    int unsigned code;
    bit done;
    port.write(REG_INT_ENABLE, 0);
    clear_interrupts();
    port.setup_ok(20, flow_settings(100, 1, 'b1, 8'h20, 0));
    check_int_status(3'b001, "op_done with every source disabled");
    ina_report::check(env.control_port.irq === 1'b0, "irq high with every source disabled");

    port.write(REG_INT_ENABLE, 32'h2);
    check_irq_next(0, "op_done pending, op_error enabled");
    port.write(REG_INT_ENABLE, 32'h1);
    check_irq_next(1, "op_done pending and enabled");
    port.write(REG_INT_ENABLE, 32'h0);
    check_irq_next(0, "op_done pending, enable cleared");
    port.write(REG_INT_ENABLE, 32'h7);
    check_irq_next(1, "op_done pending, all enabled");

    // Write-one-to-clear needs the bit and its byte strobe
    port.write(REG_INT_STATUS, 32'h1, 4'h0);
    check_int_status(3'b001, "W1C without strobes");
    port.write(REG_INT_STATUS, 32'h6);
    check_int_status(3'b001, "W1C of other bits");
    port.write(REG_INT_STATUS, 32'h1, 4'b1110);
    check_int_status(3'b001, "W1C with byte 0 not strobed");
    port.write(REG_INT_STATUS, 32'h1, 4'b0001);
    check_irq_next(0, "op_done cleared");
    check_int_status(3'b000, "W1C of op_done");

    port.teardown(21, code);
    check_int_status(3'b010, "op_error");
    ina_report::check(env.control_port.irq === 1'b1, "irq low with op_error pending and enabled");
    port.write(REG_INT_STATUS, 32'h2);
    check_irq_next(0, "op_error cleared");

    port.teardown(20, code);
    port.wait_drained(20, wait_limit, done);
    check_int_status(3'b101, "teardown of flow 20");
    port.read_check(REG_TEARDOWN_FLOW, 20, "TEARDOWN_FLOW after flow 20");
    port.write(REG_INT_STATUS, 32'h1);
    check_irq_next(1, "teardown_done still pending");
    port.write(REG_INT_ENABLE, 32'h3);
    check_irq_next(0, "teardown_done pending but disabled");
    port.write(REG_INT_STATUS, 32'h4);
    check_int_status(3'b000, "all cleared");
    port.write(REG_INT_ENABLE, 0);
  endtask

  // Requests that meet an op completing: timed from the op's own latency
  function ina_flow_config timed_settings(int flow);
    return flow_settings(100 + 2 * (flow - 22), 1, 'b1, 8'(flow), 0);
  endfunction

  task timed_setup(input int flow, output longint unsigned accepted);
    bit error;
    port.stage(timed_settings(flow));
    port.command_write(1, flow, error);
    accepted = port.apb.access_cycle;
    if (error) ina_report::fail($sformatf("timed setup of flow %0d refused", flow));
    else void'(env.model.setup(flow, timed_settings(flow)));
  endtask

  task op_latency(input int flow, output int unsigned latency);
    longint unsigned accepted;
    longint unsigned rise;
    longint unsigned start;
    bit [31:0] value;
    clear_interrupts();
    timed_setup(flow, accepted);
    start = tb_cycle;
    do begin
      cycles(1);
      rise = port.irq_rise_after(accepted);
    end while (rise == 0 && tb_cycle - start < 1000);
    latency = rise == 0 ? 0 : int'(rise - accepted);
    if (rise == 0) ina_report::fail($sformatf("op_done of the setup of flow %0d never raised irq", flow));
    port.wait_idle(value);
    clear_interrupts();
  endtask

  task regs_timing();
    int unsigned latency;
    int unsigned again;
    longint unsigned accepted;
    bit [31:0] value;
    bit error;
    bit done;

    port.write(REG_INT_ENABLE, 32'h3);
    op_latency(22, latency);
    op_latency(23, again);
    ina_report::note($sformatf("setup ops complete %0d and %0d cycles after their CMD access", latency, again));
    if (latency != again || latency < 3) begin
      ina_report::fail(
          $sformatf("setup latency %0d then %0d: the timed cases need a fixed latency of 3 or more", latency, again));
      return;
    end

    // CMD write in the cycle the op completes: refused
    timed_setup(24, accepted);
    port.align_access(accepted + latency - 1);
    port.command_write(2, 23, error);
    ina_report::check(error, "CMD write in the cycle its predecessor completes was accepted");
    port.wait_idle(value);
    ina_report::check(value == 32'h1810, $sformatf("CMD_STATUS reads %08h after the refused write", value));
    port.check_flow_bits("after a CMD write refused in the completing cycle");
    clear_interrupts();

    // One cycle later: accepted
    timed_setup(25, accepted);
    port.align_access(accepted + latency);
    port.command_write(2, 24, error);
    ina_report::check(!error, "CMD write in the cycle busy clears was refused");
    if (!error) void'(env.model.teardown(24, tb_cycle));
    port.wait_idle(value);
    ina_report::check(value == 32'h1820, $sformatf("CMD_STATUS reads %08h after the back-to-back teardown", value));
    port.wait_drained(24, wait_limit, done);
    clear_interrupts();

    // CMD_STATUS read with its setup phase in the completing cycle shows busy
    timed_setup(27, accepted);
    port.align_access(accepted + latency);
    port.read(REG_CMD_STATUS, value);
    ina_report::check(value[0] == 1, $sformatf("CMD_STATUS set up in the completing cycle reads %08h", value));
    port.read(REG_CMD_STATUS, value);
    ina_report::check(value == 32'h1B10, $sformatf("CMD_STATUS after the completing cycle reads %08h", value));
    clear_interrupts();
    timed_setup(28, accepted);
    port.align_access(accepted + latency + 1);
    port.read(REG_CMD_STATUS, value);
    ina_report::check(value == 32'h1C10, $sformatf("CMD_STATUS set up in the cycle after completion reads %08h", value
                      ));

    // W1C in the cycle the source fires, then one cycle later
    timed_setup(29, accepted);
    port.align_access(accepted + latency - 1);
    port.write(REG_INT_STATUS, 32'h1);
    check_int_status(3'b001, "W1C of an earlier op_done in the cycle a new one fires");
    port.write(REG_INT_STATUS, 32'h1);
    timed_setup(30, accepted);
    port.align_access(accepted + latency - 1);
    port.write(REG_INT_STATUS, 32'h1);
    check_int_status(3'b001, "W1C in the cycle op_done fires");
    clear_interrupts();
    timed_setup(31, accepted);
    port.align_access(accepted + latency);
    port.write(REG_INT_STATUS, 32'h1);
    check_int_status(3'b000, "W1C in the cycle after op_done fires");

    // INT_ENABLE written in the cycle the status bit is set
    port.write(REG_INT_ENABLE, 0);
    clear_interrupts();
    timed_setup(32, accepted);
    port.align_access(accepted + latency - 1);
    port.write(REG_INT_ENABLE, 32'h1);
    cycles(2);
    ina_report::check(port.irq_rise_after(accepted) == accepted + latency, $sformatf(
                      "enable written as op_done fires: irq rose at %0d, expected %0d",
                      port.irq_rise_after(
                          accepted
                      ),
                      accepted + latency
                      ));
    port.wait_idle(value);
    clear_interrupts();
    port.write(REG_INT_ENABLE, 0);

    for (int flow = 22; flow <= 32; flow ++) begin
      int unsigned code;
      if (flow == 24 || flow == 26) continue;
      port.teardown(flow, code);
      port.wait_drained(flow, wait_limit, done);
    end
    clear_interrupts();
    port.check_flow_bits("after the timed cases");
  endtask

  task regs_counters();
    ina_flow_config pair = flow_settings(64, 2, 'b11, 8'h44, 200);
    ina_flow_config single = flow_settings(70, 1, 'b1, 8'h45, 0);
    ina_flow_config storm = flow_settings(80, 1, 'b11, 8'h46, 0);
    ina_frame frame;
    ina_frame bad[2];
    longint unsigned retransmits;
    longint unsigned resends;
    longint unsigned dropped;
    int unsigned code;
    bit done;

    port.write(REG_CNT_CLEAR, 32'hFFF);
    counts.cleared('1);
    check_counters("after clearing all counters");
    port.setup_ok(33, pair);
    port.setup_ok(34, single);
    port.setup_ok(36, storm);
    clear_interrupts();

    // Bad, and bad as well as short
    frame = make_frame(33, 200, 0);
    frame.bad = 1;
    send(frame, 0);
    frame = make_frame(33, 200, 0);
    frame.bad = 1;
    frame.beats = 4;
    send(frame, 1);
    wait_committed(33, "bad frames");
    check_counters("bad frames");

    // Malformed by length, flow and rank
    frame = make_frame(33, 200, 0);
    frame.beats = 5;
    send(frame, 0);
    frame = make_frame(33, 200, 0);
    frame.beats = 12;
    send(frame, 1);
    wait_committed(33, "short and long frames");
    send(make_frame(70, 200, 0), 0);
    send(make_frame(255, 200, 0), 1);
    wait_committed(70, "flow out of range");
    wait_committed(255, "flow out of range");
    send(make_frame(33, 200, 64), 0);
    send(make_frame(33, 200, 200), 1);
    wait_committed(33, "rank out of range");
    check_counters("malformed frames");

    // Both lanes drop in one cycle
    wait_all("before the paired drops");
    for (int lane = 0; lane < 2; lane++) begin
      bad[lane] = make_frame(33, 200, lane);
      bad[lane].bad = 1;
      send(bad[lane], lane);
    end
    wait_committed(33, "paired bad frames");
    ina_report::check(commits.last_end[0] == commits.last_end[1], $sformatf(
                      "paired bad frames ended at cycles %0d and %0d", commits.last_end[0], commits.last_end[1]));
    for (int lane = 0; lane < 2; lane++) begin
      frame = make_frame(33, 200, lane);
      frame.beats = 3;
      send(frame, lane);
    end
    wait_committed(33, "paired short frames");
    ina_report::check(commits.last_end[0] == commits.last_end[1], $sformatf(
                      "paired short frames ended at cycles %0d and %0d", commits.last_end[0], commits.last_end[1]));
    check_counters("bad and short frames on both lanes in one cycle");

    // Classification drops
    send(make_frame(35, 0, 0));
    wait_committed(35, "idle flow");
    send(make_frame(33, 200, 5));
    send(make_frame(33, 199, 0));
    send(make_frame(33, 204, 0));
    wait_committed(33, "rank, stale and too new");
    send(make_frame(33, 200, 0));
    wait_committed(33, "first contribution");
    send(make_frame(33, 200, 0));
    wait_committed(33, "duplicate");
    check_counters("inactive, rank, stale, too new and duplicate");

    // Result, re-send, then stale and too new against a done slot
    send(make_frame(33, 200, 1));
    wait_committed(33, "completion");
    wait_all("result of seq 200");
    send(make_frame(33, 200, 0));
    send(make_frame(33, 196, 1));
    send(make_frame(33, 208, 1));
    wait_committed(33, "re-send, stale, too new");
    wait_all("re-send of seq 200");
    check_counters("result and re-send");

    // Invalid result and its re-send
    frame = make_frame(34, 0, 0);
    frame.values[17] = 32'h7FC0_0001;
    frame.values[63] = FP32_NEG_INF;
    send(frame);
    wait_committed(34, "NaN result");
    wait_all("NaN result");
    send(make_frame(34, 0, 0));
    wait_committed(34, "re-send of the NaN result");
    wait_all("re-send of the NaN result");
    check_counters("invalid result and re-send");

    // Retransmit storm against a stalled egress
    for (int r = 0; r < 2; r++) send(make_frame(36, 0, r), r);
    wait_committed(36, "storm flow result");
    wait_all("storm flow result");
    env.result_ready.ready_percent = 0;
    env.model.resend_optional = 1;
    retransmits = commits.outcomes(OUTCOME_RETRANSMIT);
    resends = packets.seen_kind[KIND_RESEND];
    for (int k = 0; k < 14; k++) send(make_frame(36, 0, k % 2), k % 2);
    wait_committed(36, "retransmit storm");
    cycles(100);
    env.result_ready.ready_percent = 100;
    wait_all("re-sends of the storm");
    cycles(200);
    env.model.resend_optional = 0;
    retransmits = commits.outcomes(OUTCOME_RETRANSMIT) - retransmits;
    resends = packets.seen_kind[KIND_RESEND] - resends;
    dropped = retransmits - resends;
    ina_report::note($sformatf("storm: %0d retransmits, %0d re-sent, %0d dropped", retransmits, resends, dropped));
    // The queue holds eight, and the specification does not say how many the stalled egress takes from it
    ina_report::check(retransmits == 14 && resends >= RESEND_QUEUE_DEPTH && dropped >= 1, $sformatf(
                      "storm of 14 retransmits against a stalled egress: %0d classified, %0d re-sent, %0d dropped",
                      retransmits,
                      resends,
                      dropped
                      ));
    counts.storm_resends += resends;
    counts.resend_full += dropped;
    check_counters("retransmit storm");

    // Aborted result
    send(make_frame(33, 201, 0));
    wait_committed(33, "partial slot");
    port.teardown(33, code);
    port.wait_drained(33, wait_limit, done);
    wait_all("aborted result");
    check_counters("aborted result");

    // Clearing by bit and by byte strobe
    port.write(REG_CNT_CLEAR, 32'h20);
    counts.cleared(12'h020);
    check_counters("after clearing CNT_DROP_STALE");
    port.write(REG_CNT_CLEAR, 32'hFFF, 4'b0010);
    counts.cleared(12'hF00);
    check_counters("after clearing byte 1 only");
    port.write(REG_CNT_CLEAR, 32'hFFF, 4'b0000);
    check_counters("after a clear without strobes");
    port.read_check(REG_CNT_CLEAR, 0, "CNT_CLEAR");
    port.write(REG_CNT_CLEAR, 32'hFFF);
    counts.cleared('1);
    check_counters("after clearing all");
    ina_report::note("counter saturation needs 2^32 events and is not reached in simulation");
    clear_interrupts();
  endtask

  // Reset in mid-traffic and an access in the first cycle after it
  task reset_in_traffic();
    reset_round(0);
    reset_round(1);
  endtask

  // Port rules from the reset edge up to the second rising edge after rst_n rises,
  // then the edge on which each lane first shows tready
  task watch_reset();
    int unsigned edges_after_release = 0;
    ready_edge[0] = 0;
    ready_edge[1] = 0;
    forever begin
      @(posedge env.result_port.clk);
      if (env.reset_port.rst_n === 1'b1) edges_after_release++;
      if (edges_after_release > 2) begin
        if (edges_after_release == 4) begin
          first_cycle_ready[0] = env.lane_ports[0].tready === 1'b1 && ready_edge[0] == 0;
          first_cycle_ready[1] = env.lane_ports[1].tready === 1'b1 && ready_edge[1] == 0;
        end
        foreach (ready_edge[lane])
        if (ready_edge[lane] == 0 && env.lane_ports[lane].tready === 1'b1) ready_edge[lane] = edges_after_release;
        if (edges_after_release == 12) break;
        continue;
      end
      if (edges_after_release == 2) release_edge = tb_cycle;
      if (env.lane_ports[0].tready !== 1'b0 || env.lane_ports[1].tready !== 1'b0 || env.result_port.tvalid !== 1'b0
          || env.control_port.pready !== 1'b0 || env.control_port.irq !== 1'b0) begin
        reset_violations++;
        ina_report::fail($sformatf(
                         "in reset (edge %0d after release): tready %b %b, m_axis_tvalid %b, pready %b, irq %b",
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

  task watch_first_beat();
    forever begin
      @(posedge env.result_port.clk);
      if (env.result_port.tvalid !== 1'b1 || env.result_port.tready !== 1'b1) continue;
      ina_report::check(env.result_port.tuser[USER_FIRST] === 1'b1, "first result beat after reset lacks tuser.first");
      first_beat_seen = 1;
      break;
    end
  endtask

  task start_background(int round, ref int flows[$]);
    int unsigned groups[3] = '{2, 4, 9};
    int unsigned base = 0;
    flows.delete();
    foreach (groups[i]) begin
      int flow = 44 + i + 3 * round;
      ina_flow_config settings = flow_settings(
          base, 1 + $urandom % 3, random_mask(groups[i]), 8'($urandom), seq_t'($urandom)
      );
      base += settings.window();
      port.setup_ok(flow, settings);
      env.generator.add_flow(flow, settings);
      flows.push_back(flow);
    end
    env.generator.budget  = 64'hFFFF_FFFF;
    env.generator.running = 1;
  endtask

  task reset_round(int round);
    int flows[$];
    ina_frame frame;
    ina_frame first_frames[2];
    bit [31:0] value;
    bit [31:0] read_data;
    bit error;
    int unsigned code;
    bit done;
    longint unsigned start;
    bit found = 0;
    string when = $sformatf("reset round %0d", round);

    // State that reset must clear
    port.write(REG_INT_ENABLE, 32'h7);
    port.setup_ok(60, flow_settings(120, 1, 'b1, 8'h60, 0));
    port.teardown(60, code);
    port.wait_drained(60, wait_limit, done);
    frame = make_frame(60, 0, 0);
    frame.bad = 1;
    send(frame, 0);
    wait_committed(60, when);
    start_background(round, flows);
    if (round == 0) port.stage(flow_settings(99, 5, 64'h0123_4567_89AB_CDEF, 8'hA5, 24'h12_3456));
    else port.stage(flow_settings(110, 1, 'b1, 8'h61, 0));

    // Both lanes inside a frame and a result packet half sent
    start = tb_cycle;
    while (tb_cycle - start < wait_limit) begin
      cycles(1);
      if (env.monitor.packet != null && env.monitor.result_beat >= 2 && env.monitor.result_beat <= 4
          && env.monitor.lane_beats[0].size() != 0 && env.monitor.lane_beats[1].size() != 0) begin
        found = 1;
        break;
      end
    end
    ina_report::check(found, $sformatf("%s: no moment with both lanes and a result mid-packet", when));
    env.monitor.allow_abandon = 1;

    if (round == 0) begin
      // APB write in its access phase when reset is asserted
      env.control_port.psel = 1'b1;
      env.control_port.penable = 1'b0;
      env.control_port.pwrite = 1'b1;
      env.control_port.paddr = REG_CFG_GROUP_TAG;
      env.control_port.pwdata = 32'h5A;
      env.control_port.pstrb = 4'hF;
      env.control_port.pprot = 3'h0;
      cycles(1);
      env.control_port.penable = 1'b1;
      env.reset_port.rst_n = 1'b0;
    end else begin
      // An op in flight when reset is asserted
      port.command_write(1, 61, error);
      env.reset_port.rst_n = 1'b0;
    end
    ina_report::note($sformatf(
                     "%s: reset asserted with result %s at beat %0d",
                     when,
                     env.monitor.packet != null ? env.monitor.packet.describe() : "none",
                     env.monitor.result_beat
                     ));
    fork
      watch_reset();
      watch_first_beat();
    join_none
    first_beat_seen = 0;

    // Lanes hold their frames for a while, then give them up
    cycles(1);
    port.apb.drive_idle();
    cycles(3);
    env.generator.running = 0;
    env.generator.flows.delete();
    env.generator.extra.delete();
    for (int lane = 0; lane < 2; lane++) begin
      env.lanes[lane].pending.delete();
      env.lanes[lane].abort_frame = 1;
    end
    cycles(2);
    for (int lane = 0; lane < 2; lane++) env.monitor.lane_beats[lane].delete();
    env.model.reset();
    scoreboard.clear();
    counts.reset();

    // Round 1: a transfer whose setup phase falls in reset
    if (round == 1) begin
      fork
        begin
          port.apb.expect_no_wait = 0;
          port.access(1'b1, REG_INT_ENABLE, 32'h5, 4'hF, read_data, error);
          port.apb.expect_no_wait = 1;
        end
      join_none
    end
    cycles(2);
    env.reset_port.rst_n = 1'b1;
    @(posedge env.result_port.clk);
    @(posedge env.result_port.clk);

    // First cycle out of reset: a header beat and, in round 0, an APB setup phase
    first_frames[round] = make_frame(62, 0, 0);
    send(first_frames[round], round);
    @(negedge env.result_port.clk);
    if (round == 0) begin
      port.read(REG_ID, value);
      ina_report::check(value == ID_VALUE, $sformatf("%s: ID read from the first cycle reads %08h", when, value));
    end else begin
      while (port.apb.access_cycle < release_edge) cycles(1);
      cycles(2);
    end
    ina_report::check(port.apb.access_cycle == release_edge + 2, $sformatf(
                      "%s: APB transfer completed at cycle %0d, the block left reset at %0d",
                      when,
                      port.apb.access_cycle,
                      release_edge
                      ));
    while (ready_edge[round] == 0 && tb_cycle < release_edge + 12) cycles(1);
    ina_report::check(
        first_cycle_ready[round], $sformatf(
        "%s: lane %0d tready first high on edge %0d after rst_n rose, not on edge 4", when, round, ready_edge[round]));
    ina_report::check(reset_violations == 0, $sformatf("%s: %0d port rules broken in reset", when, reset_violations));
    ina_report::check(env.monitor.packet != null, $sformatf("%s: the receiver holds no open packet", when));
    wait_committed(62, when);

    // Registers back to their reset values
    foreach (port.map.entries[i]) begin
      ina_register_entry entry = port.map.entries[i];
      bit [31:0] expected = entry.reset_value;
      if (entry.address >= REG_CNT_BASE) continue;
      if (entry.address == REG_INT_ENABLE && round == 1) expected = 32'h5;
      port.read_check(entry.address, expected, $sformatf("%s, %s", when, entry.name));
    end
    check_counters(when);
    ina_report::check(env.control_port.irq === 1'b0, $sformatf("%s: irq high after reset", when));

    // Normal operation, including the flow whose op was lost
    port.write(REG_INT_ENABLE, 0);
    if (round == 1) port.setup_ok(61, flow_settings(110, 1, 'b1, 8'h61, 0));
    start_background(round, flows);
    env.generator.contributions = 0;
    env.generator.budget = 600;
    env.drain();
    env.generator.running = 0;
    ina_report::check(first_beat_seen, $sformatf("%s: no result after reset", when));
    env.monitor.allow_abandon = 0;
    check_counters($sformatf("%s, traffic after reset", when));
    port.check_flow_bits($sformatf("%s, traffic after reset", when));
    foreach (flows[i]) begin
      port.teardown(flows[i], code);
      port.wait_drained(flows[i], wait_limit, done);
    end
    if (round == 1) begin
      port.teardown(61, code);
      port.wait_drained(61, wait_limit, done);
    end
    clear_interrupts();
  endtask
endclass
