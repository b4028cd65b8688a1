-- Worker and engine retransmission protocol of one flow, at message level

-- SEQ_MOD stands in for the 24-bit sequence space, and SEQ_START puts its
-- wrap two sequences into the run.
const
  NUM_WORKERS: 3;
  WINDOW: 2;
  SEQ_MOD: 8;
  SEQ_START: 6;
  NUM_SEQS: 6;

type
  worker_t: scalarset(NUM_WORKERS);
  seq_t: 0..NUM_SEQS-1;
  progress_t: 0..NUM_SEQS;
  offset_t: 0..WINDOW-1;
  slot_t: 0..WINDOW-1;
  wire_t: 0..SEQ_MOD-1;
  serial_t: -(SEQ_MOD/2)..(SEQ_MOD/2)-1;
  slot_state_t: enum { FRESH, ACTIVE, DONE };
  bitmap_t: array[worker_t] of boolean;

  -- The engine sees tag and the wire sequence only. The gen fields hold the
  -- unwrapped sequence (offset from SEQ_START) for the checks alone.
  slot_entry_t: record
    state: slot_state_t;
    tag: wire_t;
    gen: seq_t;
    bitmap: bitmap_t;
    prev_held: boolean;
  end;

  store_entry_t: record
    valid: boolean;
    tag: wire_t;
    gen: seq_t;
    data: bitmap_t;
  end;

  worker_entry_t: record
    low: progress_t;
    got: array[offset_t] of boolean;
  end;

var
  slots: array[slot_t] of slot_entry_t;
  store: array[slot_t] of store_entry_t;
  workers: array[worker_t] of worker_entry_t;
  uplink: array[worker_t] of array[seq_t] of boolean;
  downlink: array[worker_t] of array[seq_t] of boolean;
  applied: array[worker_t] of array[seq_t] of boolean;

-- Sequence helpers

function wire_of(s: progress_t): wire_t;
begin
  return (SEQ_START + s) % SEQ_MOD;
end;

function slot_of(s: seq_t): slot_t;
begin
  return (SEQ_START + s) % WINDOW;
end;

function serial(a: wire_t; b: wire_t): serial_t;
var diff: 0..SEQ_MOD-1;
begin
  diff := (a + SEQ_MOD - b) % SEQ_MOD;
  if diff >= SEQ_MOD / 2 then
    return diff - SEQ_MOD;
  endif;
  return diff;
end;

function full(b: bitmap_t): boolean;
begin
  return forall w: worker_t do b[w] endforall;
end;

-- Engine

-- A result for a worker that already holds it would only be ignored, so it
-- is not put on the link.
procedure send_result(w: worker_t; s: seq_t; data: bitmap_t);
begin
  assert full(data) "result misses a contributor";
  if s >= workers[w].low & !workers[w].got[s - workers[w].low] then
    downlink[w][s] := true;
  endif;
end;

procedure resend(w: worker_t; k: slot_t; s: seq_t);
begin
  assert store[k].valid & store[k].tag = wire_of(s) "re-send of a result that is not stored";
  assert store[k].gen = s "re-send of another generation";
  send_result(w, s, store[k].data);
end;

procedure apply(w: worker_t; k: slot_t; s: seq_t);
begin
  assert !applied[w][s] "contribution applied twice";
  assert slots[k].gen = s "contribution applied to another generation";
  applied[w][s] := true;
  slots[k].bitmap[w] := true;

  if full(slots[k].bitmap) then
    slots[k].state := DONE;
    store[k].valid := true;
    store[k].tag := slots[k].tag;
    store[k].gen := slots[k].gen;
    store[k].data := slots[k].bitmap;
    for v: worker_t do
      send_result(v, s, slots[k].bitmap);
    endfor;
  endif;
end;

procedure open_generation(k: slot_t; s: seq_t; prev_held: boolean);
begin
  slots[k].state := ACTIVE;
  slots[k].tag := wire_of(s);
  slots[k].gen := s;
  for v: worker_t do
    slots[k].bitmap[v] := false;
  endfor;
  slots[k].prev_held := prev_held;
end;

-- Classification of a commit, as in the slot table
procedure commit(w: worker_t; s: seq_t);
var k: slot_t;
var d: serial_t;
begin
  k := slot_of(s);

  if slots[k].state = FRESH then
    -- a fresh slot takes the first sequence of the start window that maps to it
    assert s < WINDOW "fresh slot got a sequence outside the start window";
    open_generation(k, s, false);
    apply(w, k, s);
    return;
  endif;

  d := serial(wire_of(s), slots[k].tag);

  if slots[k].state = ACTIVE then
    if d = 0 then
      if !slots[k].bitmap[w] then
        apply(w, k, s);
      endif;
    elsif d = -WINDOW then
      assert slots[k].prev_held "retransmit of a result never stored";
      resend(w, k, s);
    elsif d > 0 then
      error "too new for an active slot";
    endif;
  else
    if d = 0 then
      resend(w, k, s);
    elsif d = WINDOW then
      assert slots[k].gen + WINDOW = s "slot reused by an aliased sequence";
      open_generation(k, s, true);
      apply(w, k, s);
    elsif d > 0 then
      error "too new for a done slot";
    endif;
  endif;
end;

-- Worker

-- Copies of a contribution whose sender already holds the result leave the
-- link with it. At the engine such a copy can only be dropped as stale or
-- duplicate, or trigger a re-send that its worker ignores.
procedure receive(w: worker_t; s: seq_t);
var d: serial_t;
begin
  d := serial(wire_of(s), wire_of(workers[w].low));
  assert d >= 0 & d < WINDOW "result outside the window of its worker";
  assert workers[w].low + d = s "result taken for another sequence";
  workers[w].got[d] := true;
  uplink[w][s] := false;
  downlink[w][s] := false;

  while workers[w].got[0] do
    for j: offset_t do
      if j < WINDOW - 1 then
        workers[w].got[j] := workers[w].got[j + 1];
      else
        workers[w].got[j] := false;
      endif;
    endfor;
    workers[w].low := workers[w].low + 1;
  endwhile;
end;

startstate
begin
  for k: slot_t do
    slots[k].state := FRESH;
    undefine slots[k].tag;
    undefine slots[k].gen;
    undefine slots[k].bitmap;
    undefine slots[k].prev_held;
    store[k].valid := false;
    undefine store[k].tag;
    undefine store[k].gen;
    undefine store[k].data;
  endfor;
  for w: worker_t do
    workers[w].low := 0;
    for j: offset_t do
      workers[w].got[j] := false;
    endfor;
    for s: seq_t do
      uplink[w][s] := false;
      downlink[w][s] := false;
      applied[w][s] := false;
    endfor;
  endfor;
end;

-- A worker sends seq + W only after it holds the result of seq, and sends
-- again any contribution whose result it lacks.
ruleset w: worker_t; j: offset_t do
  rule "worker sends"
    workers[w].low + j < NUM_SEQS &
    !workers[w].got[j] &
    !uplink[w][workers[w].low + j]
  ==>
  begin
    uplink[w][workers[w].low + j] := true;
  end;
endruleset;

-- Links lose, duplicate and reorder. A message stays until it is lost, so
-- every delivery may be followed by another copy.
ruleset w: worker_t; s: seq_t do
  rule "contribution lost"
    uplink[w][s]
  ==>
  begin
    uplink[w][s] := false;
  end;

  rule "contribution arrives"
    uplink[w][s]
  ==>
  begin
    commit(w, s);
  end;

  rule "result lost"
    downlink[w][s]
  ==>
  begin
    downlink[w][s] := false;
  end;

  rule "result arrives"
    downlink[w][s]
  ==>
  begin
    receive(w, s);
  end;
endruleset;

-- Checks

invariant "slot done exactly when bitmap equals mask"
  forall k: slot_t do
    (slots[k].state = ACTIVE -> !full(slots[k].bitmap)) &
    (slots[k].state = DONE -> full(slots[k].bitmap))
  endforall;

-- A result that some worker lacks is still in the slot or in the result
-- store, so no slot is reused before its window advances.
invariant "no result lost to early reuse"
  forall w: worker_t do
    forall j: offset_t do
      (workers[w].low + j < NUM_SEQS & !workers[w].got[j]) ->
        (slots[slot_of(workers[w].low + j)].state = FRESH |
         slots[slot_of(workers[w].low + j)].gen <= workers[w].low + j |
         (store[slot_of(workers[w].low + j)].valid &
          store[slot_of(workers[w].low + j)].gen = workers[w].low + j))
    endforall
  endforall;

invariant "a worker never runs more than a window ahead"
  forall w: worker_t do
    forall v: worker_t do
      workers[w].low <= workers[v].low + WINDOW
    endforall
  endforall;

liveness "every worker gets every result"
  forall w: worker_t do
    workers[w].low = NUM_SEQS
  endforall;
