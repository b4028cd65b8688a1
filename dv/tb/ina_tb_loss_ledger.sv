// Port-level ledger of commits, results and re-sends for the loss tests

typedef class ina_loss_ledger;

class ina_loss_commit_tap extends ina_commit_listener;
  ina_loss_ledger ledger;

  function new(ina_loss_ledger owner);
    ledger = owner;
  endfunction

  virtual function void frame_committed(ina_frame frame, outcome_e outcome);
    ledger.committed(frame, outcome);
  endfunction
endclass

class ina_loss_packet_tap extends ina_packet_listener;
  ina_loss_ledger ledger;

  function new(ina_loss_ledger owner);
    ledger = owner;
  endfunction

  virtual function void packet_seen(ina_packet packet);
    ledger.packet_seen(packet);
  endfunction
endclass

class ina_loss_ledger;
  ina_model model;
  ina_scoreboard scoreboard;
  ina_loss_generator generator;
  ina_loss_commit_tap commit_tap;
  ina_loss_packet_tap packet_tap;

  // Keyed by {flow, seq} or {flow, seq, rank}
  ina_packet results[bit [31:0]];
  ina_packet early_resends[bit [31:0]][$];
  longint unsigned completed_at[bit [31:0]];
  int unsigned applied[bit [39:0]];
  rank_mask_t resent_to[bit [31:0]];
  longint unsigned resend_cycles[bit [31:0]][$];

  // Latest commit of each lane
  ina_frame last_frame[2];
  outcome_e last_outcome[2];
  longint unsigned commits;
  longint unsigned outcomes[outcome_e];

  // Both lanes ending a frame in one cycle
  longint unsigned same_cycle_pairs;
  longint unsigned same_cycle_copies;
  int unsigned copy_outcomes[string];

  // Slot reuse and re-sends
  longint unsigned reuses;
  longint unsigned reuses_with_lagging_worker;
  longint unsigned resends_checked;
  longint unsigned resends_before_result;

  // Re-send queue room, followed only while the result port is stalled
  bit predict_resend_room;
  int unsigned resend_room;
  longint unsigned predicted_resend_full;

  // Result latency by phase and flow
  string phase = "all";
  ina_latency_stats latency[string];
  bit latency_flows[int];
  int unsigned latency_limit = 128;
  bit enforce_latency;

  function new(ina_model reference_model, ina_scoreboard result_board);
    model = reference_model;
    scoreboard = result_board;
    commit_tap = new(this);
    packet_tap = new(this);
  endfunction

  function bit [31:0] slot_key(int flow, seq_t seq);
    return {8'(flow), seq};
  endfunction

  function bit [39:0] contribution_key(int flow, seq_t seq, int rank);
    return {8'(flow), seq, 8'(rank)};
  endfunction

  // Commits, in the order of the block's tlast handshakes
  function void committed(ina_frame frame, outcome_e outcome);
    commits++;
    outcomes[outcome]++;
    if (outcome == OUTCOME_NEW || outcome == OUTCOME_COMPLETE) note_applied(frame);
    if (outcome == OUTCOME_COMPLETE) completed_at[slot_key(frame.flow, frame.seq)] = frame.end_cycle;
    if (outcome == OUTCOME_RETRANSMIT && predict_resend_room) predict_resend(frame);
    note_pair(frame, outcome);
    last_frame[frame.lane]   = frame;
    last_outcome[frame.lane] = outcome;
  endfunction

  function void note_applied(ina_frame frame);
    bit [39:0] entry = contribution_key(frame.flow, frame.seq, frame.rank);
    ina_flow_config settings = model.flow_config[frame.flow];
    seq_t offset;
    seq_t previous;
    int unsigned slot;

    if (applied.exists(entry)) begin
      ina_report::fail($sformatf("%s applied a second time", frame.describe()));
      applied[entry]++;
      return;
    end
    applied[entry] = 1;

    // A slot serves seq only once the worker was sent the result of seq - W.
    // A re-send to the worker can leave before the multicast result.
    offset = frame.seq - settings.start;
    if (offset < seq_t'(settings.window())) return;
    previous = frame.seq - seq_t'(settings.window());
    ina_report::check(
        results.exists(slot_key(frame.flow, previous)) || resent(frame.flow, previous, frame.rank), $sformatf(
        "slot reused early: %s applied before the result of seq %0d left the block", frame.describe(), previous));
    slot = settings.base + frame.seq % settings.window();
    if (model.slots[slot].count != 1) return;
    reuses++;
    if (generator != null && generator.lacking(frame.flow, previous) != 0) reuses_with_lagging_worker++;
  endfunction

  // The queue only fills while the port is stalled, so every retransmit past
  // its room is dropped and counted
  function void predict_resend(ina_frame frame);
    ina_packet probe = new();
    ina_packet withdrawn;
    ina_packet waiting[$];
    string key;
    if (resend_room != 0) begin
      resend_room--;
      return;
    end
    predicted_resend_full++;
    model.drops[DROP_RESEND_FULL]++;
    probe.kind = KIND_RESEND;
    probe.flow = frame.flow;
    probe.seq = frame.seq;
    probe.dest = frame.rank;
    key = probe.key();
    if (!scoreboard.expected.exists(key) || scoreboard.expected[key].size() == 0) begin
      ina_report::fail($sformatf("the model expects no re-send for %s", frame.describe()));
      return;
    end
    waiting   = scoreboard.expected[key];
    withdrawn = waiting.pop_back();
    if (waiting.size() == 0) scoreboard.expected.delete(key);
    else scoreboard.expected[key] = waiting;
    if (withdrawn.optional) scoreboard.optional_outstanding--;
    else scoreboard.outstanding--;
  endfunction

  function void note_pair(ina_frame frame, outcome_e outcome);
    ina_frame other = last_frame[0];
    string label;
    if (frame.lane != 1 || other == null || other.end_cycle != frame.end_cycle) return;
    same_cycle_pairs++;
    if (other.flow != frame.flow || other.seq != frame.seq || other.rank != frame.rank) return;
    same_cycle_copies++;
    label = $sformatf("%s then %s", last_outcome[0].name(), outcome.name());
    copy_outcomes[label]++;
  endfunction

  // Results and re-sends that the scoreboard matched
  function void packet_seen(ina_packet packet);
    bit [31:0] entry = slot_key(packet.flow, packet.seq);
    case (packet.kind)
      KIND_RESULT: begin
        if (results.exists(entry)) begin
          ina_report::fail($sformatf("second result for flow %0d seq %0d", packet.flow, packet.seq));
          return;
        end
        results[entry] = packet;
        measure(packet, entry);
        if (early_resends.exists(entry)) begin
          ina_packet waiting[$] = early_resends[entry];
          foreach (waiting[i]) compare_resend(waiting[i], packet);
          early_resends.delete(entry);
        end
      end
      KIND_RESEND: begin
        resend_cycles[entry].push_back(packet.first_cycle);
        if (packet.dest < RANKS) begin
          if (!resent_to.exists(entry)) resent_to[entry] = '0;
          resent_to[entry][packet.dest] = 1'b1;
        end
        if (results.exists(entry)) begin
          compare_resend(packet, results[entry]);
        end else begin
          resends_before_result++;
          early_resends[entry].push_back(packet);
        end
      end
      default: ;
    endcase
  endfunction

  // A re-send repeats the result as it left the block
  function void compare_resend(ina_packet resend, ina_packet result);
    int unsigned wrong = 0;
    foreach (result.data[i]) if (result.data[i] != resend.data[i]) wrong++;
    resends_checked++;
    ina_report::check(wrong == 0 && resend.invalid == result.invalid && resend.bitmap == result.bitmap, $sformatf(
                      "re-send of flow %0d seq %0d to rank %0d (cycle %0d) differs from the result (cycle %0d): %0d elements, invalid %0d against %0d, bitmap %016h against %016h",
                      resend.flow,
                      resend.seq,
                      resend.dest,
                      resend.first_cycle,
                      result.first_cycle,
                      wrong,
                      resend.invalid,
                      result.invalid,
                      resend.bitmap,
                      result.bitmap
                      ));
  endfunction

  function void measure(ina_packet packet, bit [31:0] entry);
    string name;
    int unsigned cycles;
    if (!completed_at.exists(entry)) return;
    if (latency_flows.size() != 0 && !latency_flows.exists(int'(packet.flow))) return;
    cycles = int'(packet.first_cycle - completed_at[entry]);
    name   = $sformatf("%s flow %0d", phase, packet.flow);
    if (!latency.exists(name)) latency[name] = new(name, latency_limit, enforce_latency);
    latency[name].samples.push_back(cycles);
    if (cycles <= latency_limit) return;
    latency[name].misses++;
    if (enforce_latency)
      ina_report::fail($sformatf(
                       "%s: result of seq %0d left %0d cycles after its completing tlast, limit %0d",
                       name,
                       packet.seq,
                       cycles,
                       latency_limit
                       ));
  endfunction

  function bit has_result(int flow, seq_t seq);
    return results.exists(slot_key(flow, seq));
  endfunction

  function bit resent(int flow, seq_t seq, int rank);
    bit [31:0] entry = slot_key(flow, seq);
    return resent_to.exists(entry) && resent_to[entry][rank];
  endfunction

  function bit was_applied(int flow, seq_t seq, int rank);
    return applied.exists(contribution_key(flow, seq, rank));
  endfunction

  function void report_latency();
    foreach (latency[name]) latency[name].report();
  endfunction

  function void final_check();
    foreach (early_resends[entry]) begin
      ina_report::fail($sformatf("re-send of flow %0d seq %0d left, but its result never did", entry[31:24], entry[23:0]
                       ));
    end
    $display("ledger: %0d commits, %0d contributions applied, %0d re-sends compared with their results", commits,
             applied.size(), resends_checked);
    $display("ledger: %0d slot reuses, %0d of them while a worker still lacked the previous result", reuses,
             reuses_with_lagging_worker);
    $display("ledger: %0d re-sends left before their result, %0d pairs of frames ended in one cycle",
             resends_before_result, same_cycle_pairs);
    foreach (copy_outcomes[label]) begin
      $display("ledger: %0d copies of one frame on both lanes in one cycle: %s", copy_outcomes[label], label);
    end
  endfunction
endclass
