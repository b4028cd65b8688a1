-- Requester and responder state pipelines of the host transport, cycle by cycle

-- Every QP runs three PSNs in a lifetime: work request 0 holds PSNs 0 and 1,
-- work request 1 holds PSN 2, and both messages carry an immediate. The
-- send queue holds two work requests. Reads are numbered modulo 4 with at
-- most two outstanding. INPUT_BUDGET bounds the inputs from outside per run
-- (setup, reset, post, ACK, data and errors). Sends, expiries, completions
-- and placement reports are raised from the state whenever they are due.
-- With REQUESTER_ON or RESPONDER_ON at 0 that pipeline is left out, and a
-- stand-in producer takes completion credit in any cycle.
const
  NUM_QPS: 2;
  WINDOW: 4;
  NUM_PSNS: 3;
  SQ_DEPTH: 2;
  CQ_CREDITS: 2;
  READ_MOD: 4;
  MAX_READS: 2;
  RETRY_LIMIT: 1;
  REORDER_THRESHOLD: 2;
  INPUT_BUDGET: 3;
  REQUESTER_ON: 1;
  RESPONDER_ON: 1;

type
  qp_t: 0..NUM_QPS-1;
  psn_t: 0..NUM_PSNS-1;
  psn_count_t: 0..NUM_PSNS;
  wr_t: 0..SQ_DEPTH-1;
  wr_count_t: 0..SQ_DEPTH;
  read_t: 0..READ_MOD-1;
  credit_t: 0..CQ_CREDITS;
  retry_t: 0..RETRY_LIMIT;
  sack_t: 0..3;
  budget_t: 0..INPUT_BUDGET;

  mode_t: enum { QP_RESET, QP_READY, QP_ERROR };
  send_state_t: enum { IN_FLIGHT, LOST, RETRANSMITTED, ACKED };
  recv_state_t: enum { EMPTY, SEEN, PLACED };

  req_op_kind_t: enum { REQ_SETUP, REQ_RESET, REQ_ACK, REQ_EXPIRY, REQ_FETCH_ERROR,
                        REQ_COMPLETION, REQ_POST, REQ_SEND };
  resp_op_kind_t: enum { RESP_SETUP, RESP_RESET, RESP_DATA, RESP_PLACED,
                         RESP_WRITE_ERROR, RESP_COMPLETION };

  req_state_t: record
    mode: mode_t;
    snd_una: psn_count_t;
    snd_nxt: psn_count_t;
    psn_state: array[psn_t] of send_state_t;
    posted: wr_count_t;
    completed: wr_count_t;
    last_read: array[wr_t] of read_t;
    retry: retry_t;
    probe_due: boolean;
    timer_epoch: boolean;
  end;

  resp_state_t: record
    mode: mode_t;
    rcv_nxt: psn_count_t;
    psn_state: array[psn_t] of recv_state_t;
  end;

  -- psn is the cumulative PSN of an ACK, the PSN of a fetch error, and the
  -- PSN of data or a placement report. epoch is the timer epoch of an expiry.
  req_op_t: record
    qp: qp_t;
    psn: psn_count_t;
    sack: sack_t;
    held: boolean;
    nak: boolean;
    epoch: boolean;
  end;

  resp_op_t: record
    qp: qp_t;
    psn: psn_t;
  end;

  req_stage_t: record
    valid: boolean;
    kind: req_op_kind_t;
    op: req_op_t;
    state: req_state_t;
  end;

  resp_stage_t: record
    valid: boolean;
    kind: resp_op_kind_t;
    op: resp_op_t;
    state: resp_state_t;
    due: boolean;
  end;

  req_slot_t: record
    valid: boolean;
    op: req_op_t;
  end;

  resp_slot_t: record
    valid: boolean;
    op: resp_op_t;
  end;

  ack_content_t: record
    mode: mode_t;
    rcv_nxt: psn_count_t;
    placed: array[psn_t] of boolean;
  end;

var
  -- state tables, written only by stage 3
  req_table: array[qp_t] of req_state_t;
  resp_table: array[qp_t] of resp_state_t;

  -- one input register per source
  req_slots: array[req_op_kind_t] of req_slot_t;
  resp_slots: array[resp_op_kind_t] of resp_slot_t;

  req_s2: req_stage_t;
  req_s3: req_stage_t;
  resp_s2: resp_stage_t;
  resp_s3: resp_stage_t;

  -- beside the pipelines
  credit: credit_t;
  posts_reserved: 0..2;
  cq_entries: credit_t;
  reads_issued: read_t;
  reads_returned: read_t;
  ack_owed: array[qp_t] of boolean;
  last_ack: array[qp_t] of ack_content_t;
  budget: budget_t;
  event_taken: boolean;

-- Work request layout

function wr_first(w: wr_t): psn_t;
begin
  if w = 0 then return 0; endif;
  return 2;
end;

function wr_last(w: wr_t): psn_t;
begin
  if w = 0 then return 1; endif;
  return 2;
end;

function wr_of(p: psn_t): wr_t;
begin
  if p < 2 then return 0; endif;
  return 1;
end;

function posted_psns(n: wr_count_t): psn_count_t;
begin
  if n = 0 then return 0; endif;
  return wr_last(n - 1) + 1;
end;

function message_end(p: psn_t): boolean;
begin
  return p = 1 | p = 2;
end;

-- Reads

function reads_outstanding(): 0..READ_MOD-1;
begin
  return (reads_issued + READ_MOD - reads_returned) % READ_MOD;
end;

-- A number is outstanding while it lies in [reads_returned, reads_issued)
function read_returned(r: read_t): boolean;
begin
  return (r + READ_MOD - reads_returned) % READ_MOD >= reads_outstanding();
end;

function wr_reads_done(s: req_state_t; w: wr_t): boolean;
begin
  return isundefined(s.last_read[w]) | read_returned(s.last_read[w]);
end;

-- Requester decisions

function req_can_complete(s: req_state_t): boolean;
begin
  if s.mode = QP_RESET | s.completed = s.posted then
    return false;
  endif;
  -- a flushed work request also waits for its reads
  if !wr_reads_done(s, s.completed) then
    return false;
  endif;
  return s.mode = QP_ERROR | s.snd_una > wr_last(s.completed);
end;

-- Completions leave in posting order, each on a credit taken here
procedure req_complete(var s: req_state_t);
begin
  while credit > 0 & req_can_complete(s) do
    assert wr_reads_done(s, s.completed) "work request completed with a read outstanding";
    credit := credit - 1;
    cq_entries := cq_entries + 1;
    undefine s.last_read[s.completed];
    s.completed := s.completed + 1;
  endwhile;
end;

procedure req_fail(var s: req_state_t);
begin
  s.mode := QP_ERROR;
  undefine s.snd_una;
  undefine s.snd_nxt;
  undefine s.psn_state;
  undefine s.retry;
  s.probe_due := false;
  undefine s.timer_epoch;
end;

procedure req_clear(var s: req_state_t);
begin
  s.mode := QP_RESET;
  undefine s.snd_una;
  undefine s.snd_nxt;
  undefine s.psn_state;
  s.posted := 0;
  s.completed := 0;
  undefine s.last_read;
  undefine s.retry;
  s.probe_due := false;
  undefine s.timer_epoch;
end;

function lowest_lost(s: req_state_t): psn_count_t;
begin
  for p: psn_t do
    if p >= s.snd_una & p < s.snd_nxt then
      if s.psn_state[p] = LOST then
        return p;
      endif;
    endif;
  endfor;
  return NUM_PSNS;
end;

function req_has_send(s: req_state_t): boolean;
begin
  return s.mode = QP_READY &
         (lowest_lost(s) < NUM_PSNS | s.probe_due |
          (s.snd_nxt < posted_psns(s.posted) & s.snd_nxt - s.snd_una < WINDOW));
end;

procedure req_send(var s: req_state_t);
var p: psn_count_t;
begin
  if !req_has_send(s) then
    return;
  endif;
  p := lowest_lost(s);
  if p < NUM_PSNS then
    assert s.psn_state[p] != ACKED "acknowledged PSN chosen for retransmission";
    s.psn_state[p] := RETRANSMITTED;
  elsif s.probe_due then
    p := s.snd_una;
    s.probe_due := false;
  else
    p := s.snd_nxt;
    assert p < s.snd_una + WINDOW "PSN sent at or beyond snd_una + W";
    s.psn_state[p] := IN_FLIGHT;
    s.snd_nxt := s.snd_nxt + 1;
  endif;
  assert reads_outstanding() < MAX_READS "send without tx buffer room";
  s.last_read[wr_of(p)] := reads_issued;
  reads_issued := (reads_issued + 1) % READ_MOD;
end;

function ack_fits(s: req_state_t; cumulative: psn_count_t; sack: sack_t;
                  held: boolean): boolean;
begin
  if cumulative < s.snd_una | cumulative > s.snd_nxt then
    return false;
  endif;
  for i: 0..1 do
    if (sack >> i) % 2 = 1 & cumulative + 1 + i >= s.snd_nxt then
      return false;
    endif;
  endfor;
  return !held | cumulative < s.snd_nxt;
end;

procedure req_ack(var s: req_state_t; op: req_op_t);
var top: psn_count_t;
begin
  if s.mode != QP_READY | !ack_fits(s, op.psn, op.sack, op.held) then
    req_complete(s);
    return;
  endif;

  -- cumulative, selective and held parts
  if op.psn > s.snd_una then
    for p: psn_t do
      if p < op.psn then
        undefine s.psn_state[p];
      endif;
    endfor;
    s.snd_una := op.psn;
    s.retry := 0;
    s.probe_due := false;
    s.timer_epoch := !s.timer_epoch;
  endif;
  for i: 0..1 do
    if (op.sack >> i) % 2 = 1 then
      s.psn_state[op.psn + 1 + i] := ACKED;
    endif;
  endfor;
  if op.held then
    s.psn_state[op.psn] := ACKED;
    s.retry := 0;
    s.timer_epoch := !s.timer_epoch;
  endif;

  -- The highest acknowledged PSN is taken from the window itself
  top := s.snd_una;
  for p: psn_t do
    if p >= s.snd_una & p < s.snd_nxt then
      if s.psn_state[p] = ACKED then
        top := p + 1;
      endif;
    endif;
  endfor;
  for p: psn_t do
    if p >= s.snd_una & p < s.snd_nxt then
      if s.psn_state[p] = IN_FLIGHT & p + REORDER_THRESHOLD < top then
        s.psn_state[p] := LOST;
      endif;
    endif;
  endfor;

  if op.nak then
    req_fail(s);
  endif;
  req_complete(s);
end;

procedure req_expiry(var s: req_state_t; op: req_op_t);
var probe: boolean;
begin
  if s.mode != QP_READY then
    return;
  endif;
  if s.snd_una = s.snd_nxt | s.timer_epoch != op.epoch then
    return;
  endif;
  if s.retry = RETRY_LIMIT then
    req_fail(s);
    req_complete(s);
    return;
  endif;
  s.retry := s.retry + 1;
  probe := true;
  for p: psn_t do
    if p >= s.snd_una & p < s.snd_nxt then
      if s.psn_state[p] != ACKED then
        s.psn_state[p] := LOST;
        probe := false;
      endif;
    endif;
  endfor;
  s.probe_due := probe;
end;

-- Stage 2 of the requester: the new state and the credit take
procedure req_decide(kind: req_op_kind_t; op: req_op_t; var s: req_state_t);
begin
  switch kind
  case REQ_SETUP:
    if s.mode = QP_RESET then
      s.mode := QP_READY;
      s.snd_una := 0;
      s.snd_nxt := 0;
      s.retry := 0;
      s.timer_epoch := false;
    endif;
  case REQ_RESET:
    if s.completed = s.posted &
       forall w: wr_t do wr_reads_done(s, w) endforall then
      req_clear(s);
    endif;
  case REQ_POST:
    -- the credit reserved at issue comes back unless the post is refused
    assert posts_reserved > 0 "post decided without a reserved credit";
    posts_reserved := posts_reserved - 1;
    if s.mode = QP_READY & s.posted < SQ_DEPTH then
      s.posted := s.posted + 1;
      credit := credit + 1;
    else
      cq_entries := cq_entries + 1;
    endif;
  case REQ_SEND:
    req_send(s);
  case REQ_ACK:
    req_ack(s, op);
  case REQ_EXPIRY:
    req_expiry(s, op);
  case REQ_FETCH_ERROR:
    if s.mode = QP_READY then
      if op.psn >= s.snd_una & op.psn < s.snd_nxt then
        if s.psn_state[op.psn] != ACKED then
          req_fail(s);
          req_complete(s);
        endif;
      endif;
    endif;
  case REQ_COMPLETION:
    req_complete(s);
  endswitch;
end;

-- Responder decisions

function resp_held(s: resp_state_t): boolean;
begin
  return s.mode = QP_READY & s.rcv_nxt < NUM_PSNS & s.psn_state[s.rcv_nxt] = PLACED;
end;

-- rcv_nxt passes a message end only on a credit taken here
procedure resp_advance(var s: resp_state_t);
begin
  while resp_held(s) do
    if message_end(s.rcv_nxt) then
      if credit = 0 then
        return;
      endif;
      credit := credit - 1;
      cq_entries := cq_entries + 1;
    endif;
    undefine s.psn_state[s.rcv_nxt];
    s.rcv_nxt := s.rcv_nxt + 1;
  endwhile;
end;

function ack_content(s: resp_state_t): ack_content_t;
var a: ack_content_t;
begin
  a.mode := s.mode;
  if s.mode = QP_READY then
    a.rcv_nxt := s.rcv_nxt;
    for p: psn_t do
      a.placed[p] := p >= s.rcv_nxt & s.psn_state[p] = PLACED;
    endfor;
  else
    undefine a.rcv_nxt;
    undefine a.placed;
  endif;
  return a;
end;

-- Stage 2 of the responder. due is set when the operation owes an ACK.
procedure resp_decide(kind: resp_op_kind_t; op: resp_op_t; var s: resp_state_t;
                      var due: boolean);
var d: -NUM_PSNS..NUM_PSNS;
begin
  due := false;
  switch kind
  case RESP_SETUP:
    if s.mode = QP_RESET then
      s.mode := QP_READY;
      s.rcv_nxt := 0;
      for p: psn_t do
        s.psn_state[p] := EMPTY;
      endfor;
    endif;
  case RESP_RESET:
    -- refused while a placement report or a completion is still to come
    if s.mode = QP_READY then
      if resp_held(s) |
         exists p: psn_t do p >= s.rcv_nxt & s.psn_state[p] = SEEN endexists then
        return;
      endif;
    endif;
    s.mode := QP_RESET;
    undefine s.rcv_nxt;
    undefine s.psn_state;
  case RESP_DATA:
    if s.mode = QP_ERROR then
      due := true;
    elsif s.mode = QP_READY then
      d := op.psn - s.rcv_nxt;
      if d >= 0 then
        if s.psn_state[op.psn] = EMPTY then
          s.psn_state[op.psn] := SEEN;
          due := d > 0;
        elsif s.psn_state[op.psn] = PLACED then
          due := true;
        endif;
      else
        due := true;
      endif;
    endif;
  case RESP_PLACED:
    assert s.mode = QP_READY & op.psn >= s.rcv_nxt & s.psn_state[op.psn] = SEEN
      "placement report for a PSN that is not waiting";
    s.psn_state[op.psn] := PLACED;
    resp_advance(s);
    due := true;
  case RESP_WRITE_ERROR:
    if s.mode = QP_READY then
      if exists p: psn_t do p >= s.rcv_nxt & s.psn_state[p] = SEEN endexists then
        return;
      endif;
      s.mode := QP_ERROR;
      undefine s.rcv_nxt;
      undefine s.psn_state;
      due := true;
    endif;
  case RESP_COMPLETION:
    if s.mode = QP_READY then
      d := s.rcv_nxt;
      resp_advance(s);
      due := s.rcv_nxt != d;
    endif;
  endswitch;
end;

-- What is waiting, as the summary flags show it

function resp_placed_pending(q: qp_t; p: psn_t): boolean;
begin
  return (resp_slots[RESP_PLACED].valid & resp_slots[RESP_PLACED].op.qp = q &
          resp_slots[RESP_PLACED].op.psn = p) |
         (resp_s2.valid & resp_s2.kind = RESP_PLACED & resp_s2.op.qp = q & resp_s2.op.psn = p) |
         (resp_s3.valid & resp_s3.kind = RESP_PLACED & resp_s3.op.qp = q & resp_s3.op.psn = p);
end;

function sends_in_pipe(): 0..3;
var n: 0..3;
begin
  n := 0;
  if req_slots[REQ_SEND].valid then n := n + 1; endif;
  if req_s2.valid & req_s2.kind = REQ_SEND then n := n + 1; endif;
  return n;
end;

-- Pipelines

-- One cycle of the requester pipeline. The table read of stage 1 is
-- registered and misses this cycle's write, so both stage 2 and the value
-- latched for stage 1 take the stage 3 state of the same QP. A post reserves
-- its credit at issue, ahead of the takes of both stages 2 in the cycle.
procedure req_cycle();
var s: req_state_t;
var old_table: array[qp_t] of req_state_t;
var pick: req_op_kind_t;
var picked: boolean;
begin
  old_table := req_table;

  -- stage 3
  if req_s3.valid then
    req_table[req_s3.op.qp] := req_s3.state;
  endif;

  -- stage 1 choice, fixed priority in the order of the kinds
  picked := false;
  for k: req_op_kind_t do
    if !picked & req_slots[k].valid & (k != REQ_POST | credit > 0) then
      pick := k;
      picked := true;
    endif;
  endfor;
  if picked & pick = REQ_POST then
    credit := credit - 1;
    posts_reserved := posts_reserved + 1;
  endif;

  -- stage 2
  if req_s2.valid then
    s := req_s2.state;
    if req_s3.valid & req_s3.op.qp = req_s2.op.qp then
      s := req_s3.state;
    endif;
    assert s = req_table[req_s2.op.qp] "requester decides from a stale state";
    req_decide(req_s2.kind, req_s2.op, s);
    req_s3.valid := true;
    req_s3.kind := req_s2.kind;
    req_s3.op := req_s2.op;
    req_s3.state := s;
  else
    req_s3.valid := false;
    undefine req_s3.kind;
    undefine req_s3.op;
    undefine req_s3.state;
  endif;

  -- stage 1 read
  if picked then
    req_s2.valid := true;
    req_s2.kind := pick;
    req_s2.op := req_slots[pick].op;
    req_s2.state := old_table[req_s2.op.qp];
    if req_table[req_s2.op.qp] != old_table[req_s2.op.qp] then
      req_s2.state := req_table[req_s2.op.qp];
    endif;
    req_slots[pick].valid := false;
    undefine req_slots[pick].op;
  else
    req_s2.valid := false;
    undefine req_s2.kind;
    undefine req_s2.op;
    undefine req_s2.state;
  endif;
end;

-- The responder pipeline has the same stages and forwards. Stage 3 sets the
-- owed ACK flag with its write.
procedure resp_cycle();
var s: resp_state_t;
var old_table: array[qp_t] of resp_state_t;
var due: boolean;
var pick: resp_op_kind_t;
var picked: boolean;
var q: qp_t;
begin
  old_table := resp_table;

  -- stage 3
  if resp_s3.valid then
    q := resp_s3.op.qp;
    resp_table[q] := resp_s3.state;
    if resp_s3.kind = RESP_SETUP | resp_s3.kind = RESP_RESET then
      ack_owed[q] := false;
      last_ack[q] := ack_content(resp_s3.state);
    elsif resp_s3.due then
      ack_owed[q] := true;
    endif;
  endif;

  -- stage 2
  if resp_s2.valid then
    s := resp_s2.state;
    if resp_s3.valid & resp_s3.op.qp = resp_s2.op.qp then
      s := resp_s3.state;
    endif;
    assert s = resp_table[resp_s2.op.qp] "responder decides from a stale state";
    resp_decide(resp_s2.kind, resp_s2.op, s, due);
    resp_s3.valid := true;
    resp_s3.kind := resp_s2.kind;
    resp_s3.op := resp_s2.op;
    resp_s3.state := s;
    resp_s3.due := due;
  else
    resp_s3.valid := false;
    undefine resp_s3.kind;
    undefine resp_s3.op;
    undefine resp_s3.state;
    undefine resp_s3.due;
  endif;

  -- stage 1
  picked := false;
  for k: resp_op_kind_t do
    if !picked & resp_slots[k].valid then
      pick := k;
      picked := true;
    endif;
  endfor;
  if picked then
    resp_s2.valid := true;
    resp_s2.kind := pick;
    resp_s2.op := resp_slots[pick].op;
    resp_s2.state := old_table[resp_s2.op.qp];
    if resp_table[resp_s2.op.qp] != old_table[resp_s2.op.qp] then
      resp_s2.state := resp_table[resp_s2.op.qp];
    endif;
    resp_slots[pick].valid := false;
    undefine resp_slots[pick].op;
  else
    resp_s2.valid := false;
    undefine resp_s2.kind;
    undefine resp_s2.op;
    undefine resp_s2.state;
  endif;
end;

-- Both QPs start set up at both ends
startstate
begin
  for q: qp_t do
    req_clear(req_table[q]);
    req_table[q].mode := QP_READY;
    req_table[q].snd_una := 0;
    req_table[q].snd_nxt := 0;
    req_table[q].retry := 0;
    req_table[q].timer_epoch := false;
    resp_table[q].mode := QP_READY;
    resp_table[q].rcv_nxt := 0;
    for p: psn_t do
      resp_table[q].psn_state[p] := EMPTY;
    endfor;
    ack_owed[q] := false;
    last_ack[q] := ack_content(resp_table[q]);
  endfor;
  for k: req_op_kind_t do
    req_slots[k].valid := false;
    undefine req_slots[k].op;
  endfor;
  for k: resp_op_kind_t do
    resp_slots[k].valid := false;
    undefine resp_slots[k].op;
  endfor;
  req_s2.valid := false;
  undefine req_s2.kind;
  undefine req_s2.op;
  undefine req_s2.state;
  req_s3 := req_s2;
  resp_s2.valid := false;
  undefine resp_s2.kind;
  undefine resp_s2.op;
  undefine resp_s2.state;
  undefine resp_s2.due;
  resp_s3 := resp_s2;
  credit := CQ_CREDITS;
  posts_reserved := 0;
  cq_entries := 0;
  reads_issued := 0;
  reads_returned := 0;
  budget := INPUT_BUDGET;
  event_taken := false;
end;

-- Read numbers are kept relative to the returned count, which is the same
-- numbering seen from the oldest outstanding read
procedure rebase(var s: req_state_t; r: read_t);
begin
  for w: wr_t do
    if !isundefined(s.last_read[w]) then
      s.last_read[w] := (s.last_read[w] + READ_MOD - r) % READ_MOD;
    endif;
  endfor;
end;

procedure rebase_reads();
var r: read_t;
begin
  r := reads_returned;
  for q: qp_t do
    rebase(req_table[q], r);
  endfor;
  if req_s2.valid then
    rebase(req_s2.state, r);
  endif;
  if req_s3.valid then
    rebase(req_s3.state, r);
  endif;
  reads_issued := (reads_issued + READ_MOD - r) % READ_MOD;
  reads_returned := 0;
end;

procedure fill_req_slot(kind: req_op_kind_t; q: qp_t);
begin
  req_slots[kind].valid := true;
  req_slots[kind].op.qp := q;
  undefine req_slots[kind].op.psn;
  req_slots[kind].op.sack := 0;
  req_slots[kind].op.held := false;
  req_slots[kind].op.nak := false;
  req_slots[kind].op.epoch := false;
end;

-- The tx scheduler and the completion sources raise their operations from
-- the summary flags as soon as their input is free, lowest QP first
procedure raise_from_flags();
begin
  for q: qp_t do
    if !req_slots[REQ_SEND].valid & req_has_send(req_table[q]) &
       reads_outstanding() + sends_in_pipe() < MAX_READS then
      fill_req_slot(REQ_SEND, q);
    endif;
    if !req_slots[REQ_COMPLETION].valid & credit > 0 & req_can_complete(req_table[q]) then
      fill_req_slot(REQ_COMPLETION, q);
    endif;
    if !resp_slots[RESP_COMPLETION].valid & credit > 0 & resp_held(resp_table[q]) then
      resp_slots[RESP_COMPLETION].valid := true;
      resp_slots[RESP_COMPLETION].op.qp := q;
      resp_slots[RESP_COMPLETION].op.psn := 0;
    endif;
  endfor;
end;

-- With one pipeline left out, the other producer takes a credit in any
-- cycle, after the requester and before the responder
procedure other_take(take: boolean);
begin
  if take & credit > 0 then
    credit := credit - 1;
    cq_entries := cq_entries + 1;
  endif;
end;

-- Clock. The host may take a completion, a read may return, and the egress
-- may send the owed ACK of one QP, all in the same cycle as the pipelines.
ruleset host_takes: boolean; read_returns: boolean; egress: 0..NUM_QPS;
        other_takes: boolean do
  rule "cycle"
    (!other_takes | REQUESTER_ON + RESPONDER_ON = 1) &
    (!host_takes | cq_entries > 0) &
    (!read_returns | reads_outstanding() > 0) &
    (egress = 0 | ack_owed[egress - 1])
  ==>
  begin
    if egress > 0 then
      -- the egress reads the table before this cycle's write lands
      last_ack[egress - 1] := ack_content(resp_table[egress - 1]);
      ack_owed[egress - 1] := false;
    endif;
    if REQUESTER_ON = 1 then
      req_cycle();
    endif;
    other_take(other_takes & REQUESTER_ON = 0);
    if RESPONDER_ON = 1 then
      resp_cycle();
    endif;
    other_take(other_takes & RESPONDER_ON = 0);
    if host_takes then
      credit := credit + 1;
      cq_entries := cq_entries - 1;
    endif;
    if read_returns then
      reads_returned := (reads_returned + 1) % READ_MOD;
    endif;
    rebase_reads();
    raise_from_flags();
    event_taken := false;
  end;
endruleset;

-- Inputs from outside, within the budget

ruleset q: qp_t do
  rule "requester setup"
    REQUESTER_ON = 1 &
    !event_taken & budget > 0 & !req_slots[REQ_SETUP].valid
  ==>
  begin
    budget := budget - 1;
    event_taken := true;
    req_slots[REQ_SETUP].valid := true;
    req_slots[REQ_SETUP].op.qp := q;
    undefine req_slots[REQ_SETUP].op.psn;
    req_slots[REQ_SETUP].op.sack := 0;
    req_slots[REQ_SETUP].op.held := false;
    req_slots[REQ_SETUP].op.nak := false;
    req_slots[REQ_SETUP].op.epoch := false;
  end;

  rule "requester reset"
    REQUESTER_ON = 1 &
    !event_taken & budget > 0 & !req_slots[REQ_RESET].valid
  ==>
  begin
    budget := budget - 1;
    event_taken := true;
    req_slots[REQ_RESET].valid := true;
    req_slots[REQ_RESET].op.qp := q;
    undefine req_slots[REQ_RESET].op.psn;
    req_slots[REQ_RESET].op.sack := 0;
    req_slots[REQ_RESET].op.held := false;
    req_slots[REQ_RESET].op.nak := false;
    req_slots[REQ_RESET].op.epoch := false;
  end;

  rule "post"
    REQUESTER_ON = 1 &
    !event_taken & budget > 0 & !req_slots[REQ_POST].valid
  ==>
  begin
    budget := budget - 1;
    event_taken := true;
    req_slots[REQ_POST].valid := true;
    req_slots[REQ_POST].op.qp := q;
    undefine req_slots[REQ_POST].op.psn;
    req_slots[REQ_POST].op.sack := 0;
    req_slots[REQ_POST].op.held := false;
    req_slots[REQ_POST].op.nak := false;
    req_slots[REQ_POST].op.epoch := false;
  end;

  rule "responder setup"
    RESPONDER_ON = 1 &
    !event_taken & budget > 0 & !resp_slots[RESP_SETUP].valid
  ==>
  begin
    budget := budget - 1;
    event_taken := true;
    resp_slots[RESP_SETUP].valid := true;
    resp_slots[RESP_SETUP].op.qp := q;
    resp_slots[RESP_SETUP].op.psn := 0;
  end;

  rule "responder reset"
    RESPONDER_ON = 1 &
    !event_taken & budget > 0 & !resp_slots[RESP_RESET].valid
  ==>
  begin
    budget := budget - 1;
    event_taken := true;
    resp_slots[RESP_RESET].valid := true;
    resp_slots[RESP_RESET].op.qp := q;
    resp_slots[RESP_RESET].op.psn := 0;
  end;

  rule "write error"
    RESPONDER_ON = 1 &
    !event_taken & budget > 0 & !resp_slots[RESP_WRITE_ERROR].valid & resp_table[q].mode = QP_READY
  ==>
  begin
    budget := budget - 1;
    event_taken := true;
    resp_slots[RESP_WRITE_ERROR].valid := true;
    resp_slots[RESP_WRITE_ERROR].op.qp := q;
    resp_slots[RESP_WRITE_ERROR].op.psn := 0;
  end;
endruleset;

-- An ACK as a correct responder builds it from PSNs that were sent
ruleset q: qp_t; cumulative: psn_count_t; sack: sack_t; held: boolean; nak: boolean do
  rule "ACK"
    REQUESTER_ON = 1 &
    !event_taken & budget > 0 & !req_slots[REQ_ACK].valid & req_table[q].mode = QP_READY &
    ack_fits(req_table[q], cumulative, sack, held)
  ==>
  begin
    budget := budget - 1;
    event_taken := true;
    req_slots[REQ_ACK].valid := true;
    req_slots[REQ_ACK].op.qp := q;
    req_slots[REQ_ACK].op.psn := cumulative;
    req_slots[REQ_ACK].op.sack := sack;
    req_slots[REQ_ACK].op.held := held;
    req_slots[REQ_ACK].op.nak := nak;
    req_slots[REQ_ACK].op.epoch := false;
  end;
endruleset;

ruleset q: qp_t; p: psn_t do
  rule "fetch error"
    REQUESTER_ON = 1 &
    !event_taken & budget > 0 & !req_slots[REQ_FETCH_ERROR].valid & req_table[q].mode = QP_READY &
    p < req_table[q].snd_nxt
  ==>
  begin
    budget := budget - 1;
    event_taken := true;
    req_slots[REQ_FETCH_ERROR].valid := true;
    req_slots[REQ_FETCH_ERROR].op.qp := q;
    req_slots[REQ_FETCH_ERROR].op.psn := p;
    req_slots[REQ_FETCH_ERROR].op.sack := 0;
    req_slots[REQ_FETCH_ERROR].op.held := false;
    req_slots[REQ_FETCH_ERROR].op.nak := false;
    req_slots[REQ_FETCH_ERROR].op.epoch := false;
  end;

  rule "data"
    RESPONDER_ON = 1 &
    !event_taken & budget > 0 & !resp_slots[RESP_DATA].valid
  ==>
  begin
    budget := budget - 1;
    event_taken := true;
    resp_slots[RESP_DATA].valid := true;
    resp_slots[RESP_DATA].op.qp := q;
    resp_slots[RESP_DATA].op.psn := p;
  end;

  -- The placement unit reports each accepted PSN once, at the earliest in
  -- the cycle after its acceptance is written
  rule "placement report"
    RESPONDER_ON = 1 &
    !event_taken & !resp_slots[RESP_PLACED].valid & resp_table[q].mode = QP_READY &
    p >= resp_table[q].rcv_nxt & resp_table[q].psn_state[p] = SEEN &
    !resp_placed_pending(q, p)
  ==>
  begin
    event_taken := true;
    resp_slots[RESP_PLACED].valid := true;
    resp_slots[RESP_PLACED].op.qp := q;
    resp_slots[RESP_PLACED].op.psn := p;
  end;
endruleset;

-- Operations raised from the summary flags, which stage 3 keeps in flops

ruleset q: qp_t do
  rule "timer expiry"
    REQUESTER_ON = 1 &
    !event_taken & !req_slots[REQ_EXPIRY].valid & req_table[q].mode = QP_READY &
    req_table[q].snd_una != req_table[q].snd_nxt
  ==>
  begin
    event_taken := true;
    req_slots[REQ_EXPIRY].valid := true;
    req_slots[REQ_EXPIRY].op.qp := q;
    undefine req_slots[REQ_EXPIRY].op.psn;
    req_slots[REQ_EXPIRY].op.sack := 0;
    req_slots[REQ_EXPIRY].op.held := false;
    req_slots[REQ_EXPIRY].op.nak := false;
    req_slots[REQ_EXPIRY].op.epoch := req_table[q].timer_epoch;
  end;

endruleset;

-- Checks

-- Every credit not free is a completion in the queue or the reserve of a post
invariant "no lost completion"
  credit + cq_entries + posts_reserved = CQ_CREDITS;

invariant "reads within the tx buffer"
  reads_outstanding() <= MAX_READS;

-- A record-valued call inside a property does not compile in rumur
function ack_current(q: qp_t): boolean;
var a: ack_content_t;
begin
  a := ack_content(resp_table[q]);
  return a = last_ack[q];
end;

-- An ACK not owed describes the state as it is now
invariant "no lost ACK"
  forall q: qp_t do
    !ack_owed[q] -> ack_current(q)
  endforall;

-- With both pipelines and all inputs empty, a QP that waits for a completion
-- has a credit for it, or the host has one to return
invariant "no deadlock"
  (!req_s2.valid & !req_s3.valid & !resp_s2.valid & !resp_s3.valid &
   (forall k: req_op_kind_t do !req_slots[k].valid endforall) &
   (forall k: resp_op_kind_t do !resp_slots[k].valid endforall)) ->
  (posts_reserved = 0 &
   forall q: qp_t do
     (req_can_complete(req_table[q]) | resp_held(resp_table[q])) ->
       (credit > 0 | cq_entries > 0)
   endforall);
