// Worker traffic through a lossy network

class ina_loss_generator extends ina_worker_generator;
  // Frames that a worker believes sent but that never reach a lane
  int unsigned drop_percent;
  longint unsigned dropped;

  // Frames injected by a test, interleaved with the workers' own traffic
  ina_frame storm[$];
  int unsigned storm_percent = 50;

  // Lanes get nothing from the workers while a test lines up both lanes
  bit hold;

  // Retransmit timer that doubles with every try and stops while copies wait
  // for a lane. A fixed timer floods the lanes once a 64-worker generation
  // takes longer than the timeout, and then no new contribution gets through.
  int unsigned backoff_timeout;
  int unsigned backoff_steps = 3;
  int unsigned backlog_limit = 16;
  int unsigned tries[bit [39:0]];
  longint unsigned last_backoff_scan;

  virtual function ina_frame next_frame(int lane);
    ina_frame frame;
    if (hold) return null;
    if (running && backoff_timeout != 0 && tb_cycle >= last_backoff_scan + 64) scan_backoff();
    if (storm.size() != 0 && $urandom_range(99) < storm_percent) return storm.pop_front();
    frame = super.next_frame(lane);
    if (frame == null) return storm.size() != 0 ? storm.pop_front() : null;
    if (drop_percent == 0 || $urandom_range(99) >= drop_percent) return frame;
    dropped++;
    return null;
  endfunction

  function void scan_backoff();
    last_backoff_scan = tb_cycle;
    foreach (flows[f]) begin
      ina_flow_workers workers = flows[f];
      foreach (workers.sent_at[entry]) begin
        bit [39:0] id = {8'(f), entry};
        int unsigned done = tries.exists(id) ? tries[id] : 0;
        longint unsigned timeout = longint'(backoff_timeout) << (done < backoff_steps ? done : backoff_steps);
        if (extra.size() >= backlog_limit) return;
        if (tb_cycle - workers.sent_at[entry] < timeout) continue;
        workers.sent_at[entry] = tb_cycle;
        tries[id] = done + 1;
        extra.push_back(workers.sent[entry].copy());
        retransmissions++;
      end
    end
  endfunction

  // One frame for both lanes at once: a ready worker's next contribution, or
  // a copy of one whose result its worker still lacks
  function ina_frame twin_frame();
    ina_frame frame;
    int unsigned saved_bad = bad_percent;
    int unsigned saved_duplicate = duplicate_percent;
    int unsigned saved_malformed = malformed_percent;
    if ($urandom_range(1) == 0) begin
      bad_percent = 0;
      duplicate_percent = 0;
      malformed_percent = 0;
      frame = super.next_frame(0);
      bad_percent = saved_bad;
      duplicate_percent = saved_duplicate;
      malformed_percent = saved_malformed;
      if (frame != null) return frame;
    end
    return copy_in_flight();
  endfunction

  function ina_frame copy_in_flight();
    int candidates[$];
    ina_flow_workers workers;
    int unsigned pick;
    int unsigned index = 0;
    foreach (flows[f]) if (flows[f].sent.size() != 0) candidates.push_back(f);
    if (candidates.size() == 0) return null;
    workers = flows[candidates[$urandom%candidates.size()]];
    pick = $urandom % workers.sent.size();
    foreach (workers.sent[entry]) begin
      if (index == pick) return workers.sent[entry].copy();
      index++;
    end
    return null;
  endfunction

  // Ranks of a flow that still wait for the result of a sequence they sent
  function int unsigned lacking(int flow, seq_t seq);
    int unsigned count = 0;
    if (!flows.exists(flow)) return 0;
    foreach (flows[flow].ranks[i]) if (flows[flow].sent.exists(flows[flow].key(flows[flow].ranks[i], seq))) count++;
    return count;
  endfunction
endclass
