// Event bookkeeping for the control tests: expected packets by kind, packets and commits seen

class ina_ctrl_scoreboard extends ina_scoreboard;
  longint unsigned expected_kind[3];
  longint unsigned expected_invalid;

  virtual function void expect_packet(ina_packet packet);
    super.expect_packet(packet);
    if (packet.optional) return;
    expected_kind[int'(packet.kind)]++;
    if (packet.invalid) expected_invalid++;
  endfunction

  function void clear_counts();
    foreach (expected_kind[k]) expected_kind[k] = 0;
    expected_invalid = 0;
  endfunction

  // Non-optional packets of one flow still expected
  function int unsigned waiting_for_flow(int flow);
    int unsigned count = 0;
    foreach (expected[key]) begin
      ina_packet waiting[$] = expected[key];
      foreach (waiting[i]) if (int'(waiting[i].flow) == flow && !waiting[i].optional) count++;
    end
    return count;
  endfunction
endclass

class ina_ctrl_packet_log extends ina_packet_listener;
  longint unsigned last_cycle[int];
  longint unsigned seen_kind[3];
  ina_packet packets[$];

  virtual function void packet_seen(ina_packet packet);
    last_cycle[int'(packet.flow)] = tb_cycle;
    seen_kind[int'(packet.kind)%3]++;
    packets.push_back(packet);
  endfunction

  function ina_packet find(result_kind_e kind, int flow, seq_t seq);
    for (int i = packets.size() - 1; i >= 0; i--)
    if (packets[i].kind == kind && int'(packets[i].flow) == flow && packets[i].seq == seq) return packets[i];
    return null;
  endfunction
endclass

class ina_ctrl_commit_log extends ina_commit_listener;
  longint unsigned of_flow[int];
  longint unsigned outcome_count[outcome_e];
  longint unsigned last_end[2];

  virtual function void frame_committed(ina_frame frame, outcome_e outcome);
    of_flow[int'(frame.flow)]++;
    outcome_count[outcome]++;
    if (frame.lane == 0 || frame.lane == 1) last_end[frame.lane] = frame.end_cycle;
  endfunction

  function longint unsigned committed(int flow);
    return of_flow.exists(flow) ? of_flow[flow] : 0;
  endfunction

  function longint unsigned outcomes(outcome_e outcome);
    return outcome_count.exists(outcome) ? outcome_count[outcome] : 0;
  endfunction
endclass

// Expected counter values: drops from the model, sent packets from the model's expectations
class ina_ctrl_counts;
  ina_model model;
  ina_ctrl_scoreboard scoreboard;
  // Retransmits lost to a full re-send queue, and the re-sends that were not, in storm steps
  longint unsigned resend_full;
  longint unsigned storm_resends;
  longint unsigned storm_invalid;
  longint unsigned base[COUNTERS];

  function new(ina_model model, ina_ctrl_scoreboard scoreboard);
    this.model = model;
    this.scoreboard = scoreboard;
  endfunction

  function longint unsigned raw(int n);
    if (n < int'(DROP_RESEND_FULL)) return model.drops[n];
    case (n)
      int'(DROP_RESEND_FULL): return resend_full;
      COUNTER_RESULT: return scoreboard.expected_kind[KIND_RESULT];
      COUNTER_ABORTED: return scoreboard.expected_kind[KIND_ABORTED];
      COUNTER_RESEND: return scoreboard.expected_kind[KIND_RESEND] + storm_resends;
      default: return scoreboard.expected_invalid + storm_invalid;
    endcase
  endfunction

  function bit [31:0] expected(int n);
    longint unsigned value = raw(n) - base[n];
    return value > 64'hFFFF_FFFF ? 32'hFFFF_FFFF : 32'(value);
  endfunction

  function void cleared(bit [11:0] bits);
    for (int n = 0; n < int'(COUNTERS); n++) if (bits[n]) base[n] = raw(n);
  endfunction

  // Everything returns to zero with the block's reset
  function void reset();
    model.clear_drops();
    scoreboard.clear_counts();
    resend_full   = 0;
    storm_resends = 0;
    storm_invalid = 0;
    foreach (base[n]) base[n] = 0;
  endfunction
endclass
