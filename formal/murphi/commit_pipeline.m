-- Commit pipeline, slot table, pass scheduler and egress of one flow, cycle by cycle

-- Lane buffers hold two packets instead of four, the re-send queue one
-- descriptor, and a result is one beat instead of eight, to keep the state
-- space small. The result queue has one place per slot, as in the design, and
-- no hold for room. PASS_CYCLES and FOLD_GAP are the design's figures.
const
  NUM_WORKERS: 2;
  WINDOW: 2;
  NUM_SEQS: 3;
  BUFFER_DEPTH: 2;
  RESULT_QUEUE_DEPTH: 2;
  RESEND_QUEUE_DEPTH: 1;
  PASS_CYCLES: 4;
  FOLD_GAP: 6;
  FOLD_CYCLES: 3;
  RESULT_BEATS: 1;
  EXTRA_BUDGET: 1;

type
  worker_t: 0..NUM_WORKERS-1;
  lane_t: 0..1;
  seq_t: 0..NUM_SEQS-1;
  progress_t: 0..NUM_SEQS;
  offset_t: 0..WINDOW-1;
  slot_t: 0..WINDOW-1;
  count_t: 0..NUM_WORKERS;
  distance_t: -NUM_SEQS..NUM_SEQS;
  entry_index_t: 0..BUFFER_DEPTH-1;
  used_t: 0..BUFFER_DEPTH;
  stamp_t: 0..2*BUFFER_DEPTH-1;
  busy_t: 0..PASS_CYCLES-1;
  age_t: 0..FOLD_GAP;
  fold_t: 0..FOLD_CYCLES;
  beats_t: 0..RESULT_BEATS;
  budget_t: 0..EXTRA_BUDGET;
  arrival_t: 0..NUM_WORKERS*WINDOW;
  bitmap_t: array[worker_t] of boolean;

  slot_state_t: enum { FRESH, ACTIVE, DONE };
  entry_state_t: enum { UNCOMMITTED, COMMITTED };
  stream_kind_t: enum { IDLE, RESULT, RESEND };
  verdict_t: enum { NEW, DROP, RETRANSMIT };

  buffer_entry_t: record
    state: entry_state_t;
    rank: worker_t;
    seq: seq_t;
    count: count_t;
    completing: boolean;
    stamp: stamp_t;
  end;

  lane_buffer_t: record
    used: used_t;
    request: boolean;
    entries: array[entry_index_t] of buffer_entry_t;
  end;

  slot_entry_t: record
    state: slot_state_t;
    gen: seq_t;
    bitmap: bitmap_t;
    count: count_t;
    prev_held: boolean;
  end;

  commit_stage_t: record
    valid: boolean;
    lane: lane_t;
    entry: slot_entry_t;
  end;

  -- applied and next_count are checking state, the rest is scheduler state
  pass_state_t: record
    age: age_t;
    applied: bitmap_t;
    next_count: count_t;
  end;

  store_entry_t: record
    valid: boolean;
    gen: seq_t;
    data: bitmap_t;
    fold: fold_t;
  end;

  result_desc_t: record
    slot: slot_t;
    gen: seq_t;
  end;

  resend_desc_t: record
    slot: slot_t;
    seq: seq_t;
    rank: worker_t;
  end;

  stream_t: record
    kind: stream_kind_t;
    slot: slot_t;
    seq: seq_t;
    rank: worker_t;
    beats: beats_t;
  end;

  worker_entry_t: record
    low: progress_t;
    sent: array[offset_t] of boolean;
    got: array[offset_t] of boolean;
    lost: array[offset_t] of boolean;
  end;

var
  lanes: array[lane_t] of lane_buffer_t;
  commit_stage: commit_stage_t;
  slots: array[slot_t] of slot_entry_t;
  passes: array[slot_t] of pass_state_t;
  pass_busy: busy_t;
  store: array[slot_t] of store_entry_t;
  result_queue_used: 0..RESULT_QUEUE_DEPTH;
  result_queue: array[0..RESULT_QUEUE_DEPTH-1] of result_desc_t;
  resend_queue_used: 0..RESEND_QUEUE_DEPTH;
  resend_queue: array[0..RESEND_QUEUE_DEPTH-1] of resend_desc_t;
  resend_first: boolean;
  stream: stream_t;
  workers: array[worker_t] of worker_entry_t;
  extra_budget: budget_t;
  answer_clear: array[lane_t] of boolean;
  idle_query: array[lane_t] of seq_t;

-- Helpers

function slot_of(s: seq_t): slot_t;
begin
  return s % WINDOW;
end;

function full(b: bitmap_t): boolean;
begin
  return forall w: worker_t do b[w] endforall;
end;

function committed_entries(): 0..2*BUFFER_DEPTH;
var total: 0..2*BUFFER_DEPTH;
begin
  total := 0;
  for l: lane_t do
    for i: entry_index_t do
      if i < lanes[l].used then
        if lanes[l].entries[i].state = COMMITTED then
          total := total + 1;
        endif;
      endif;
    endfor;
  endfor;
  return total;
end;

procedure remove_entry(l: lane_t; index: entry_index_t);
var stamp: stamp_t;
var was_committed: boolean;
begin
  was_committed := lanes[l].entries[index].state = COMMITTED;
  if was_committed then
    stamp := lanes[l].entries[index].stamp;
  endif;
  for i: entry_index_t do
    if i >= index & i + 1 < lanes[l].used then
      lanes[l].entries[i] := lanes[l].entries[i + 1];
    endif;
  endfor;
  undefine lanes[l].entries[lanes[l].used - 1];
  lanes[l].used := lanes[l].used - 1;

  -- keep stamps dense so that equal orders give equal states
  if was_committed then
    for m: lane_t do
      for i: entry_index_t do
        if i < lanes[m].used then
          if lanes[m].entries[i].state = COMMITTED then
            if lanes[m].entries[i].stamp > stamp then
              lanes[m].entries[i].stamp := lanes[m].entries[i].stamp - 1;
            endif;
          endif;
        endif;
      endfor;
    endfor;
  endif;
end;

function oldest_uncommitted(l: lane_t): entry_index_t;
begin
  for i: entry_index_t do
    if i < lanes[l].used then
      if lanes[l].entries[i].state = UNCOMMITTED then
        return i;
      endif;
    endif;
  endfor;
  error "commit without an uncommitted entry";
  return 0;
end;

-- Workers

procedure receive(w: worker_t; s: seq_t);
var j: offset_t;
begin
  if s >= workers[w].low & s < workers[w].low + WINDOW then
    j := s - workers[w].low;
    assert workers[w].sent[j] "result for a contribution never sent";
    workers[w].got[j] := true;
    workers[w].lost[j] := false;
  endif;

  while workers[w].low < NUM_SEQS & workers[w].got[0] do
    for i: offset_t do
      if i < WINDOW - 1 then
        workers[w].sent[i] := workers[w].sent[i + 1];
        workers[w].got[i] := workers[w].got[i + 1];
        workers[w].lost[i] := workers[w].lost[i + 1];
      else
        workers[w].sent[i] := false;
        workers[w].got[i] := false;
        workers[w].lost[i] := false;
      endif;
    endfor;
    workers[w].low := workers[w].low + 1;
  endwhile;
end;

procedure lose(w: worker_t; s: seq_t);
begin
  if s >= workers[w].low & s < workers[w].low + WINDOW then
    if !workers[w].got[s - workers[w].low] then
      workers[w].lost[s - workers[w].low] := true;
    endif;
  endif;
end;

-- A worker sends its next sequence when the window allows, sends again a
-- contribution whose result it lost, and, within a small budget, sends a
-- duplicate or an early retransmit of anything it has sent.
function can_send(w: worker_t; j: offset_t): boolean;
begin
  if workers[w].low + j >= NUM_SEQS then
    return false;
  endif;
  if !workers[w].sent[j] then
    return j = 0 | workers[w].sent[j - 1];
  endif;
  return (!workers[w].got[j] & workers[w].lost[j]) | extra_budget > 0;
end;

procedure send(w: worker_t; j: offset_t);
begin
  if !workers[w].sent[j] then
    workers[w].sent[j] := true;
  elsif !(!workers[w].got[j] & workers[w].lost[j]) then
    extra_budget := extra_budget - 1;
  endif;
end;

-- Egress

function stored(k: slot_t; s: seq_t): boolean;
begin
  return store[k].valid & store[k].gen = s & store[k].fold = 0;
end;

procedure finish_stream(lose_mask: bitmap_t);
begin
  assert store[stream.slot].valid & store[stream.slot].gen = stream.seq
    "send read another generation from the result store";
  assert full(store[stream.slot].data) "result misses a contributor";
  if stream.kind = RESULT then
    for w: worker_t do
      if lose_mask[w] then
        lose(w, stream.seq);
      else
        receive(w, stream.seq);
      endif;
    endfor;
  else
    if lose_mask[stream.rank] then
      lose(stream.rank, stream.seq);
    else
      receive(stream.rank, stream.seq);
    endif;
  endif;
  stream.kind := IDLE;
  undefine stream.slot;
  undefine stream.seq;
  undefine stream.rank;
  stream.beats := 0;
end;

procedure start_result();
begin
  stream.kind := RESULT;
  stream.slot := result_queue[0].slot;
  stream.seq := result_queue[0].gen;
  undefine stream.rank;
  stream.beats := RESULT_BEATS;
  for i: 0..RESULT_QUEUE_DEPTH-1 do
    if i + 1 < result_queue_used then
      result_queue[i] := result_queue[i + 1];
    endif;
  endfor;
  undefine result_queue[result_queue_used - 1];
  result_queue_used := result_queue_used - 1;
  resend_first := true;
end;

procedure start_resend();
begin
  stream.kind := RESEND;
  stream.slot := resend_queue[0].slot;
  stream.seq := resend_queue[0].seq;
  stream.rank := resend_queue[0].rank;
  stream.beats := RESULT_BEATS;
  for i: 0..RESEND_QUEUE_DEPTH-1 do
    if i + 1 < resend_queue_used then
      resend_queue[i] := resend_queue[i + 1];
    endif;
  endfor;
  undefine resend_queue[resend_queue_used - 1];
  resend_queue_used := resend_queue_used - 1;
  resend_first := false;
end;

-- Round robin at packet boundaries over the heads that can start. A result
-- can start while its fold runs, because each beat waits for its group.
-- A re-send starts only once its sequence is in the store.
procedure egress_step(ready: boolean; lose_mask: bitmap_t);
var result_can: boolean;
var resend_can: boolean;
begin
  if stream.kind != IDLE then
    if ready & store[stream.slot].fold = 0 then
      stream.beats := stream.beats - 1;
      if stream.beats = 0 then
        finish_stream(lose_mask);
      endif;
    endif;
  else
    result_can := result_queue_used > 0;
    resend_can := resend_queue_used > 0;
    if resend_can then
      resend_can := stored(resend_queue[0].slot, resend_queue[0].seq);
    endif;
    if resend_can & (resend_first | !result_can) then
      start_resend();
    elsif result_can then
      start_result();
    endif;
  endif;
end;

-- Pass scheduler

function older_in_other_lane(l: lane_t; e: buffer_entry_t): boolean;
begin
  return exists i: entry_index_t do
    i < lanes[1 - l].used &
    lanes[1 - l].entries[i].state = COMMITTED &
    slot_of(lanes[1 - l].entries[i].seq) = slot_of(e.seq) &
    lanes[1 - l].entries[i].stamp < e.stamp
  endexists;
end;

function others_waiting(k: slot_t; except_a: stamp_t; except_b: stamp_t): boolean;
begin
  return exists l: lane_t do
    exists i: entry_index_t do
      i < lanes[l].used &
      lanes[l].entries[i].state = COMMITTED &
      slot_of(lanes[l].entries[i].seq) = k &
      lanes[l].entries[i].stamp != except_a &
      lanes[l].entries[i].stamp != except_b
    endexists
  endexists;
end;

-- A queued or streaming send of a result other than generation gen of slot k.
-- A re-send of gen itself can be queued before its completing pass issues,
-- so the hold must compare sequence tags or that pass waits forever.
function previous_send_pending(k: slot_t; gen: seq_t): boolean;
begin
  return
    (exists i: 0..RESULT_QUEUE_DEPTH-1 do
       i < result_queue_used & result_queue[i].slot = k
     endexists) |
    (exists i: 0..RESEND_QUEUE_DEPTH-1 do
       i < resend_queue_used & resend_queue[i].slot = k & resend_queue[i].seq != gen
     endexists) |
    (stream.kind = RESULT & stream.slot = k) |
    (stream.kind != IDLE & stream.slot = k & stream.seq != gen);
end;

-- The scheduler sees the egress's answer of the previous cycle, and only
-- when that answer was for the same slot and sequence (answer_clear). A lane
-- without a head keeps asking for its last head (idle_query), so a completing
-- head that commits into it can meet a stale answer for its own sequence. The
-- progress invariant asks the egress directly instead, because a stale answer
-- is replaced one cycle later.
function completing_may_go(k: slot_t; a: stamp_t; b: stamp_t; answered: boolean): boolean;
begin
  return
    !others_waiting(k, a, b) &
    passes[k].age = FOLD_GAP &
    answered;
end;

function answer_of(l: lane_t; registered: boolean): boolean;
var e: buffer_entry_t;
begin
  if registered then
    return answer_clear[l];
  endif;
  e := lanes[l].entries[0];
  return !previous_send_pending(slot_of(e.seq), e.seq);
end;

function head_committed(l: lane_t): boolean;
begin
  return lanes[l].used > 0 & lanes[l].entries[0].state = COMMITTED;
end;

-- The hold of a merged pass is that of its completing head
function completing_lane(h0: buffer_entry_t): lane_t;
begin
  if h0.completing then
    return 0;
  endif;
  return 1;
end;

-- Both heads of a merge ask for the same sequence, so either answer will do
function merge_answered(): boolean;
begin
  return answer_clear[0] | answer_clear[1];
end;

function head_eligible(l: lane_t; registered: boolean): boolean;
var e: buffer_entry_t;
begin
  if !head_committed(l) then
    return false;
  endif;
  e := lanes[l].entries[0];
  if older_in_other_lane(l, e) then
    return false;
  endif;
  if e.completing then
    return completing_may_go(slot_of(e.seq), e.stamp, e.stamp, answer_of(l, registered));
  endif;
  return true;
end;

procedure apply_contribution(e: buffer_entry_t);
var k: slot_t;
begin
  k := slot_of(e.seq);
  assert slots[k].gen = e.seq "pass applies a contribution of another generation";
  assert !passes[k].applied[e.rank] "contribution applied by two passes";
  assert passes[k].next_count = e.count "contributions applied out of count order";
  passes[k].applied[e.rank] := true;
  passes[k].next_count := passes[k].next_count + 1;
end;

procedure issue_pass(k: slot_t; gen: seq_t; completing: boolean);
begin
  -- a fold must not read an accumulator word with a write in flight
  if completing then
    assert passes[k].age = FOLD_GAP "fold issued before the previous writes landed";
    assert !previous_send_pending(k, gen) "result store overwritten under a queued send";
    assert full(passes[k].applied) "result misses a contributor of its generation";
    assert passes[k].applied = slots[k].bitmap "result differs from the slot bitmap";
    store[k].valid := true;
    store[k].gen := gen;
    store[k].data := passes[k].applied;
    store[k].fold := FOLD_CYCLES;
    result_queue[result_queue_used].slot := k;
    result_queue[result_queue_used].gen := gen;
    result_queue_used := result_queue_used + 1;
  endif;
  passes[k].age := 0;
  pass_busy := PASS_CYCLES - 1;
end;

procedure schedule_step();
var h0: buffer_entry_t;
var h1: buffer_entry_t;
var merged: boolean;
var pick: lane_t;
var pick_valid: boolean;
begin
  if pass_busy > 0 then
    pass_busy := pass_busy - 1;
    return;
  endif;

  -- merge two heads of one slot generation with consecutive counts
  if head_committed(0) & head_committed(1) then
    h0 := lanes[0].entries[0];
    h1 := lanes[1].entries[0];
    merged := slot_of(h0.seq) = slot_of(h1.seq) & h0.seq = h1.seq &
              (h0.count + 1 = h1.count | h1.count + 1 = h0.count);
    if merged & (h0.completing | h1.completing) then
      merged := completing_may_go(slot_of(h0.seq), h0.stamp, h1.stamp, merge_answered());
    endif;
    if merged then
      if h0.count < h1.count then
        apply_contribution(h0);
        apply_contribution(h1);
      else
        apply_contribution(h1);
        apply_contribution(h0);
      endif;
      issue_pass(slot_of(h0.seq), h0.seq, h0.completing | h1.completing);
      remove_entry(0, 0);
      remove_entry(1, 0);
      return;
    endif;
  endif;

  -- otherwise the older eligible head
  pick_valid := false;
  for l: lane_t do
    if head_eligible(l, true) then
      if !pick_valid then
        pick := l;
        pick_valid := true;
      elsif lanes[l].entries[0].stamp < lanes[pick].entries[0].stamp then
        pick := l;
      endif;
    endif;
  endfor;
  if pick_valid then
    h0 := lanes[pick].entries[0];
    apply_contribution(h0);
    issue_pass(slot_of(h0.seq), h0.seq, h0.completing);
    remove_entry(pick, 0);
  endif;
end;

-- Commit pipeline

procedure open_generation(var e: slot_entry_t; s: seq_t; prev_held: boolean);
begin
  e.state := ACTIVE;
  e.gen := s;
  for w: worker_t do
    e.bitmap[w] := false;
  endfor;
  e.count := 0;
  e.prev_held := prev_held;
end;

-- Classification and slot write, from the entry latched at the read stage
procedure commit_write_step();
var l: lane_t;
var index: entry_index_t;
var c: buffer_entry_t;
var e: slot_entry_t;
var k: slot_t;
var d: distance_t;
var verdict: verdict_t;
begin
  if !commit_stage.valid then
    return;
  endif;

  l := commit_stage.lane;
  index := oldest_uncommitted(l);
  c := lanes[l].entries[index];
  e := commit_stage.entry;
  k := slot_of(c.seq);
  verdict := DROP;

  if e.state = FRESH then
    assert c.seq < WINDOW "fresh slot got a sequence outside the start window";
    open_generation(e, c.seq, false);
    verdict := NEW;
  else
    d := c.seq - e.gen;
    if e.state = ACTIVE then
      if d = 0 then
        if !e.bitmap[c.rank] then
          verdict := NEW;
        endif;
      elsif d = -WINDOW & e.prev_held then
        verdict := RETRANSMIT;
      elsif d > 0 then
        error "too new for an active slot";
      endif;
    else
      if d = 0 then
        verdict := RETRANSMIT;
      elsif d = WINDOW then
        assert full(passes[k].applied) "slot reused before its completing pass";
        open_generation(e, c.seq, true);
        passes[k].next_count := 0;
        for w: worker_t do
          passes[k].applied[w] := false;
        endfor;
        verdict := NEW;
      elsif d > 0 then
        error "too new for a done slot";
      endif;
    endif;
  endif;

  if verdict = NEW then
    c.state := COMMITTED;
    c.count := e.count;
    e.bitmap[c.rank] := true;
    e.count := e.count + 1;
    c.completing := full(e.bitmap);
    if c.completing then
      e.state := DONE;
    endif;
    c.stamp := committed_entries();
    lanes[l].entries[index] := c;
  else
    remove_entry(l, index);
  endif;

  -- a full re-send queue drops the retransmit, and its worker sends it again
  if verdict = RETRANSMIT & resend_queue_used < RESEND_QUEUE_DEPTH then
    resend_queue[resend_queue_used].slot := k;
    resend_queue[resend_queue_used].seq := c.seq;
    resend_queue[resend_queue_used].rank := c.rank;
    resend_queue_used := resend_queue_used + 1;
  endif;

  slots[k] := e;
  commit_stage.valid := false;
  undefine commit_stage.lane;
  undefine commit_stage.entry;
end;

-- One commit a cycle, lane 0 first. The read comes after this cycle's
-- write, which is the forward from the write stage.
procedure commit_read_step();
var c: buffer_entry_t;
begin
  for l: lane_t do
    if !commit_stage.valid & lanes[l].request then
      c := lanes[l].entries[oldest_uncommitted(l)];
      commit_stage.valid := true;
      commit_stage.lane := l;
      commit_stage.entry := slots[slot_of(c.seq)];
      lanes[l].request := false;
    endif;
  endfor;
end;

procedure arrive(l: lane_t; w: worker_t; s: seq_t);
var i: entry_index_t;
begin
  i := lanes[l].used;
  lanes[l].entries[i].state := UNCOMMITTED;
  lanes[l].entries[i].rank := w;
  lanes[l].entries[i].seq := s;
  undefine lanes[l].entries[i].count;
  undefine lanes[l].entries[i].completing;
  undefine lanes[l].entries[i].stamp;
  lanes[l].used := lanes[l].used + 1;
  lanes[l].request := true;
end;

-- A packet is nine beats, so a lane has committed its previous packet
-- before the next one ends.
function lane_ready(l: lane_t): boolean;
begin
  return lanes[l].used < BUFFER_DEPTH & !lanes[l].request &
         !(commit_stage.valid & commit_stage.lane = l);
end;

procedure cycle(send0: boolean; w0: worker_t; j0: offset_t;
                send1: boolean; w1: worker_t; j1: offset_t;
                ready: boolean; lose_mask: bitmap_t);
var s0: seq_t;
var s1: seq_t;
var take1: boolean;
var query_seq: array[lane_t] of seq_t;
var query_clear: array[lane_t] of boolean;
begin
  -- sends are taken before this cycle's results move the windows
  if send0 then
    s0 := workers[w0].low + j0;
    send(w0, j0);
  endif;
  take1 := send1;
  if take1 then
    take1 := can_send(w1, j1);
  endif;
  if take1 then
    s1 := workers[w1].low + j1;
    send(w1, j1);
  endif;

  egress_step(ready, lose_mask);

  -- the egress answers this cycle's queries in the next cycle
  for l: lane_t do
    if head_committed(l) then
      query_seq[l] := lanes[l].entries[0].seq;
    else
      query_seq[l] := idle_query[l];
    endif;
    query_clear[l] := !previous_send_pending(slot_of(query_seq[l]), query_seq[l]);
  endfor;

  schedule_step();
  commit_write_step();
  commit_read_step();

  -- an answer counts only for a head of the same sequence
  for l: lane_t do
    answer_clear[l] := false;
    if head_committed(l) then
      answer_clear[l] := query_clear[l] & lanes[l].entries[0].seq = query_seq[l];
      undefine idle_query[l];
    else
      idle_query[l] := query_seq[l];
    endif;
  endfor;

  if send0 then
    arrive(0, w0, s0);
  endif;
  if take1 then
    arrive(1, w1, s1);
  endif;

  for k: slot_t do
    if passes[k].age < FOLD_GAP then
      passes[k].age := passes[k].age + 1;
    endif;
    if store[k].valid & store[k].fold > 0 then
      store[k].fold := store[k].fold - 1;
    endif;
  endfor;
end;

startstate
begin
  for l: lane_t do
    lanes[l].used := 0;
    lanes[l].request := false;
    undefine lanes[l].entries;
  endfor;
  commit_stage.valid := false;
  undefine commit_stage.lane;
  undefine commit_stage.entry;
  for k: slot_t do
    slots[k].state := FRESH;
    undefine slots[k].gen;
    undefine slots[k].bitmap;
    undefine slots[k].count;
    undefine slots[k].prev_held;
    passes[k].age := FOLD_GAP;
    passes[k].next_count := 0;
    for w: worker_t do
      passes[k].applied[w] := false;
    endfor;
    store[k].valid := false;
    undefine store[k].gen;
    undefine store[k].data;
    store[k].fold := 0;
  endfor;
  pass_busy := 0;
  result_queue_used := 0;
  undefine result_queue;
  resend_queue_used := 0;
  undefine resend_queue;
  resend_first := false;
  stream.kind := IDLE;
  undefine stream.slot;
  undefine stream.seq;
  undefine stream.rank;
  stream.beats := 0;
  for w: worker_t do
    workers[w].low := 0;
    for j: offset_t do
      workers[w].sent[j] := false;
      workers[w].got[j] := false;
      workers[w].lost[j] := false;
    endfor;
  endfor;
  extra_budget := EXTRA_BUDGET;
  for l: lane_t do
    answer_clear[l] := false;
    idle_query[l] := 0;
  endfor;
end;

-- One rule is one clock cycle. Its parameters are the packets that end on
-- each lane, egress tready and which deliveries of a finishing send are lost.
function finishing(ready: boolean): boolean;
begin
  return stream.kind != IDLE & ready & stream.beats = 1 & store[stream.slot].fold = 0;
end;

-- Packet choice 0 is none, and choice n > 0 is worker (n - 1) / WINDOW
-- sending at window offset (n - 1) % WINDOW.
function arrival_ok(l: lane_t; n: arrival_t): boolean;
begin
  return n = 0 | (lane_ready(l) & can_send((n - 1) / WINDOW, (n - 1) % WINDOW));
end;

ruleset arrival0: arrival_t; arrival1: arrival_t;
        ready: boolean; lose: 0..(1 << NUM_WORKERS) - 1 do
  rule "cycle"
    (lose = 0 | (finishing(ready) &
                 (stream.kind = RESULT | lose = (1 << stream.rank)))) &
    arrival_ok(0, arrival0) &
    arrival_ok(1, arrival1)
  ==>
  var lose_mask: bitmap_t;
  begin
    for w: worker_t do
      lose_mask[w] := ((lose >> w) & 1) = 1;
    endfor;
    cycle(arrival0 != 0, (arrival0 + NUM_WORKERS * WINDOW - 1) % (NUM_WORKERS * WINDOW) / WINDOW,
          (arrival0 + NUM_WORKERS * WINDOW - 1) % WINDOW,
          arrival1 != 0, (arrival1 + NUM_WORKERS * WINDOW - 1) % (NUM_WORKERS * WINDOW) / WINDOW,
          (arrival1 + NUM_WORKERS * WINDOW - 1) % WINDOW,
          ready, lose_mask);
  end;
endruleset;

-- Checks

invariant "slot done exactly when bitmap equals mask"
  forall k: slot_t do
    (slots[k].state = ACTIVE -> !full(slots[k].bitmap)) &
    (slots[k].state = DONE -> full(slots[k].bitmap))
  endforall;

invariant "committed entries carry dense stamps"
  forall l: lane_t do
    forall i: entry_index_t do
      (i < lanes[l].used & lanes[l].entries[i].state = COMMITTED) ->
        lanes[l].entries[i].stamp < committed_entries()
    endforall
  endforall;

-- With tready high, work that is waiting always has a timer running toward
-- it, a commit in flight, a pass that can issue or a send that can move.
function pass_can_issue(): boolean;
var h0: buffer_entry_t;
var h1: buffer_entry_t;
begin
  if head_eligible(0, false) | head_eligible(1, false) then
    return true;
  endif;
  if head_committed(0) & head_committed(1) then
    h0 := lanes[0].entries[0];
    h1 := lanes[1].entries[0];
    if slot_of(h0.seq) = slot_of(h1.seq) & h0.seq = h1.seq &
       (h0.count + 1 = h1.count | h1.count + 1 = h0.count) then
      return completing_may_go(slot_of(h0.seq), h0.stamp, h1.stamp,
                               answer_of(completing_lane(h0), false));
    endif;
  endif;
  return false;
end;

function send_can_move(): boolean;
begin
  if stream.kind != IDLE then
    return store[stream.slot].fold = 0;
  endif;
  if result_queue_used > 0 then
    return true;
  endif;
  if resend_queue_used > 0 then
    return stored(resend_queue[0].slot, resend_queue[0].seq);
  endif;
  return false;
end;

function work_waiting(): boolean;
begin
  return lanes[0].used > 0 | lanes[1].used > 0 |
         result_queue_used > 0 | resend_queue_used > 0 | stream.kind != IDLE;
end;

function timer_running(): boolean;
begin
  return pass_busy > 0 |
         (exists k: slot_t do passes[k].age < FOLD_GAP | store[k].fold > 0 endexists);
end;

invariant "no deadlock: some commit, pass or send can happen"
  work_waiting() ->
    (timer_running() | commit_stage.valid | lanes[0].request | lanes[1].request |
     pass_can_issue() | send_can_move());
