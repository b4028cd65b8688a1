// Self-clocked workers of the configured flows

// Payload values of a contribution
class ina_value_policy;
  int unsigned low_exponent  = 100;
  int unsigned high_exponent = 150;

  virtual function void fill(ina_frame frame, ina_flow_config settings);
    frame.fill_random(low_exponent, high_exponent);
  endfunction
endclass

class ina_flow_workers;
  int flow;
  ina_flow_config settings;
  int ranks[$];
  seq_t next_seq[RANKS];
  int ready[$];
  int waiting[seq_t][$];
  // Keyed by {rank, seq}
  bit received[bit [31:0]];
  ina_frame sent[bit [31:0]];
  longint unsigned sent_at[bit [31:0]];
  bit bounded;
  seq_t end_seq;
  longint unsigned contributions;

  function new(int flow, ina_flow_config settings);
    this.flow = flow;
    this.settings = settings;
    for (int r = 0; r < int'(RANKS); r++) begin
      if (!settings.mask[r]) continue;
      ranks.push_back(r);
      next_seq[r] = settings.start;
      ready.push_back(r);
    end
  endfunction

  function bit [31:0] key(int rank, seq_t seq);
    return {8'(rank), seq};
  endfunction

  function bit in_first_window(seq_t seq);
    seq_t offset = seq - settings.start;
    return offset < settings.window();
  endfunction

  // Stop after the sequences that any worker has started
  function void bound_here();
    seq_t furthest = settings.start;
    foreach (ranks[i]) begin
      seq_t ahead = next_seq[ranks[i]] - settings.start;
      if (ahead > furthest - settings.start) furthest = next_seq[ranks[i]];
    end
    bound_at(furthest);
  endfunction

  function void bound_at(seq_t seq);
    int keep[$];
    bounded = 1;
    end_seq = seq;
    foreach (ready[i]) if (next_seq[ready[i]] != end_seq) keep.push_back(ready[i]);
    ready = keep;
  endfunction

  // Called once the contribution of next_seq[rank] has been handed to a lane
  function void advance(int rank);
    seq_t following = next_seq[rank] + 1;
    seq_t needed;
    next_seq[rank] = following;
    contributions++;
    if (bounded && following == end_seq) return;
    if (in_first_window(following)) begin
      ready.push_back(rank);
      return;
    end
    needed = following - seq_t'(settings.window());
    if (received.exists(key(rank, needed))) begin
      received.delete(key(rank, needed));
      ready.push_back(rank);
      return;
    end
    waiting[needed].push_back(rank);
  endfunction

  function void deliver(int rank, seq_t seq);
    bit [31:0] entry = key(rank, seq);
    if (!sent.exists(entry)) return;
    sent.delete(entry);
    sent_at.delete(entry);
    if (waiting.exists(seq)) begin
      int ranks_waiting[$] = waiting[seq];
      foreach (ranks_waiting[i]) begin
        if (ranks_waiting[i] != rank) continue;
        ranks_waiting.delete(i);
        if (ranks_waiting.size() == 0) waiting.delete(seq);
        else waiting[seq] = ranks_waiting;
        if (!(bounded && next_seq[rank] == end_seq)) ready.push_back(rank);
        return;
      end
    end
    received[entry] = 1;
  endfunction

  function bit sending_done();
    return bounded && ready.size() == 0 && waiting.size() == 0;
  endfunction

  function bit finished();
    return sending_done() && sent.size() == 0;
  endfunction
endclass

typedef class ina_worker_generator;

class ina_generator_listener extends ina_packet_listener;
  ina_worker_generator generator;

  function new(ina_worker_generator generator);
    this.generator = generator;
  endfunction

  virtual function void packet_seen(ina_packet packet);
    generator.packet_seen(packet);
  endfunction
endclass

class ina_worker_generator extends ina_frame_source;
  ina_flow_workers flows[int];
  ina_value_policy values;
  ina_generator_listener listener;
  bit running;

  // Contributions before the sequences in flight are finished and sending stops
  longint unsigned budget = 64'hFFFF_FFFF;
  longint unsigned contributions;
  longint unsigned retransmissions;

  // Faults
  int unsigned result_loss_percent;
  int unsigned bad_percent;
  int unsigned duplicate_percent;
  int unsigned malformed_percent;
  int unsigned retransmit_timeout;
  longint unsigned last_timeout_scan;
  ina_frame extra[$];

  function new();
    values   = new();
    listener = new(this);
  endfunction

  function void add_flow(int flow, ina_flow_config settings);
    flows[flow] = new(flow, settings);
  endfunction

  function void remove_flow(int flow);
    flows.delete(flow);
  endfunction

  // Limit every flow to a number of sequences from its start
  function void limit_sequences(int unsigned count);
    foreach (flows[f]) flows[f].bound_at(flows[f].settings.start + seq_t'(count));
  endfunction

  // A ready worker of a flow picked at random, taken off its flow's ready list
  virtual function bit choose_worker(output ina_flow_workers workers, output int rank);
    int candidates[$];
    int pick;

    foreach (flows[f]) if (flows[f].ready.size() != 0) candidates.push_back(f);
    if (candidates.size() == 0) return 0;
    workers = flows[candidates[$urandom%candidates.size()]];
    pick = $urandom % workers.ready.size();
    rank = workers.ready[pick];
    workers.ready.delete(pick);
    return 1;
  endfunction

  virtual function ina_frame next_frame(int lane);
    ina_flow_workers workers;
    ina_frame frame;
    int rank;

    if (!running) return null;
    if (retransmit_timeout != 0 && tb_cycle >= last_timeout_scan + 64) scan_timeouts();
    if (extra.size() != 0) return extra.pop_front();
    if (malformed_percent != 0 && $urandom_range(99) < malformed_percent) return malformed_frame();

    if (!choose_worker(workers, rank)) return null;

    frame = new(workers.flow, workers.next_seq[rank], rank);
    values.fill(frame, workers.settings);
    frame.reserved = {7{$urandom}};
    workers.sent[workers.key(rank, frame.seq)] = frame;
    workers.sent_at[workers.key(rank, frame.seq)] = tb_cycle;
    workers.advance(rank);
    contributions++;
    if (contributions == budget) foreach (flows[f]) if (!flows[f].bounded) flows[f].bound_here();

    if (duplicate_percent != 0 && $urandom_range(99) < duplicate_percent)
      extra.push_back(frame.copy());
    if (bad_percent != 0 && $urandom_range(99) < bad_percent) begin
      ina_frame lost = frame.copy();
      lost.bad = 1;
      return lost;
    end
    return frame;
  endfunction

  // Workers that have waited too long for a result send their contribution again
  function void scan_timeouts();
    last_timeout_scan = tb_cycle;
    foreach (flows[f]) begin
      ina_flow_workers workers = flows[f];
      foreach (workers.sent_at[entry]) begin
        if (tb_cycle - workers.sent_at[entry] < retransmit_timeout) continue;
        workers.sent_at[entry] = tb_cycle;
        extra.push_back(workers.sent[entry].copy());
        retransmissions++;
      end
    end
  endfunction

  function ina_frame malformed_frame();
    ina_frame frame = new($urandom % FLOWS, $urandom, $urandom % RANKS);
    frame.fill_random();
    case ($urandom % 4)
      0: frame.beats = 1 + $urandom % (FRAME_BEATS - 1);
      1: frame.beats = FRAME_BEATS + 1 + $urandom % 3;
      2: frame.flow = 8'(FLOWS + $urandom % (256 - FLOWS));
      default: frame.rank = 8'(RANKS + $urandom % (256 - RANKS));
    endcase
    return frame;
  endfunction

  function void packet_seen(ina_packet packet);
    ina_flow_workers workers;
    if (!flows.exists(int'(packet.flow))) return;
    workers = flows[int'(packet.flow)];
    case (packet.kind)
      KIND_RESULT: begin
        foreach (workers.ranks[i]) begin
          if (result_loss_percent != 0 && $urandom_range(99) < result_loss_percent) continue;
          workers.deliver(workers.ranks[i], packet.seq);
        end
      end
      KIND_RESEND: workers.deliver(int'(packet.dest), packet.seq);
      default: ;
    endcase
  endfunction

  function bit sending_done();
    foreach (flows[f]) if (!flows[f].sending_done()) return 0;
    return extra.size() == 0;
  endfunction

  function bit finished();
    foreach (flows[f]) if (!flows[f].finished()) return 0;
    return extra.size() == 0;
  endfunction
endclass
