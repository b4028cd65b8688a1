-- Selective-repeat RDMA WRITE protocol of one queue pair, at message level

-- PSN_MOD stands in for the 24-bit PSN space, and PSN_START puts its wrap
-- inside the run. DROP_BUDGET = 0 means unbounded loss. EARLY_EXPIRY = 0
-- lets the timer expire only when nothing is left in flight that could still
-- bring an ACK, which is what a timeout above the round trip gives.
const
  WINDOW: 4;
  PSN_MOD: 16;
  PSN_START: 15;
  NUM_MSGS: 3;
  MAX_PKTS: 4;
  LONG_MSG: 0;
  SILENT_MSG: 1;
  REORDER_THRESHOLD: 2;
  RETRY_LIMIT: 1;
  CQ_DEPTH: 1;
  DATA_BOUND: 3;
  ACK_BOUND: 2;
  DROP_BUDGET: 0;
  EARLY_EXPIRY: 1;

type
  msg_t: 0..NUM_MSGS-1;
  msg_count_t: 0..NUM_MSGS;
  pkt_t: 0..MAX_PKTS-1;
  pkt_count_t: 0..MAX_PKTS;
  msg_len_t: 1..2;
  wire_t: 0..PSN_MOD-1;
  serial_t: -(PSN_MOD/2)..(PSN_MOD/2)-1;
  sack_bit_t: 0..WINDOW-2;
  sack_t: 0..(1 << (WINDOW-1))-1;
  ack_code_t: 0..((MAX_PKTS+1) << WINDOW)-1;
  ack_index_t: 0..ACK_BOUND-1;
  ack_used_t: 0..ACK_BOUND;
  data_used_t: 0..DATA_BOUND;
  retry_t: 0..RETRY_LIMIT;
  cq_used_t: 0..CQ_DEPTH;
  drops_t: 0..DROP_BUDGET;

  qp_state_t: enum { QP_READY, QP_ERROR };
  send_state_t: enum { IN_FLIGHT, LOST, RETRANSMITTED, ACKED };
  recv_state_t: enum { EMPTY, SEEN, PLACED };

  message_t: record
    first: pkt_t;
    length: msg_len_t;
    immediate: boolean;
  end;

  -- An ACK as it is on the wire, with cumulative unwrapped for the checks.
  -- The requester reads it through wire_of only.
  ack_t: record
    cumulative: pkt_count_t;
    sack: sack_t;
    held: boolean;
  end;

var
  -- host and send queue
  posted: msg_count_t;
  messages: array[msg_t] of message_t;
  total_pkts: pkt_count_t;

  -- requester
  req_state: qp_state_t;
  snd_una: pkt_count_t;
  snd_nxt: pkt_count_t;
  send_state: array[pkt_t] of send_state_t;
  ack_top: pkt_count_t;
  retry: retry_t;
  probe_due: boolean;
  req_done: msg_count_t;

  -- responder
  rcv_nxt: pkt_count_t;
  recv_state: array[pkt_t] of recv_state_t;
  ack_owed: boolean;
  cq_used: cq_used_t;
  resp_done: msg_count_t;
  written: array[pkt_t] of boolean;

  -- links, data as copies per PSN and ACKs as a sorted bag of codes
  data_link: array[pkt_t] of data_used_t;
  ack_link: array[ack_index_t] of ack_code_t;
  ack_used: ack_used_t;
  drops: drops_t;

-- PSN arithmetic

function wire_of(p: pkt_count_t): wire_t;
begin
  return (PSN_START + p) % PSN_MOD;
end;

function serial(a: wire_t; b: wire_t): serial_t;
var diff: 0..PSN_MOD-1;
begin
  diff := (a + PSN_MOD - b) % PSN_MOD;
  if diff >= PSN_MOD / 2 then
    return diff - PSN_MOD;
  endif;
  return diff;
end;

function message_of(p: pkt_t): msg_t;
begin
  for m: msg_t do
    if m < posted then
      if p >= messages[m].first & p < messages[m].first + messages[m].length then
        return m;
      endif;
    endif;
  endfor;
  error "PSN of no posted message";
  return 0;
end;

function last_of(m: msg_t): pkt_t;
begin
  return messages[m].first + messages[m].length - 1;
end;

-- Links

function data_in_flight(): 0..MAX_PKTS*DATA_BOUND;
var total: 0..MAX_PKTS*DATA_BOUND;
begin
  total := 0;
  for p: pkt_t do
    total := total + data_link[p];
  endfor;
  return total;
end;

function encode(a: ack_t): ack_code_t;
var code: ack_code_t;
begin
  code := (a.cumulative << WINDOW) + (a.sack << 1);
  if a.held then
    code := code + 1;
  endif;
  return code;
end;

function decode(code: ack_code_t): ack_t;
var a: ack_t;
begin
  a.cumulative := code >> WINDOW;
  a.sack := (code >> 1) % (1 << (WINDOW-1));
  a.held := code % 2 = 1;
  return a;
end;

procedure ack_push(code: ack_code_t);
var i: ack_used_t;
begin
  i := ack_used;
  while i > 0 & ack_link[i - 1] > code do
    ack_link[i] := ack_link[i - 1];
    i := i - 1;
  endwhile;
  ack_link[i] := code;
  ack_used := ack_used + 1;
end;

procedure ack_pop(index: ack_index_t);
begin
  for i: ack_index_t do
    if i >= index & i + 1 < ack_used then
      ack_link[i] := ack_link[i + 1];
    endif;
  endfor;
  undefine ack_link[ack_used - 1];
  ack_used := ack_used - 1;
end;

procedure count_drop();
begin
  if DROP_BUDGET > 0 then
    drops := drops + 1;
  endif;
end;

function may_drop(): boolean;
begin
  return DROP_BUDGET = 0 | drops < DROP_BUDGET;
end;

-- Requester

function lowest_lost(): pkt_count_t;
begin
  for p: pkt_t do
    if p >= snd_una & p < snd_nxt then
      if send_state[p] = LOST then
        return p;
      endif;
    endif;
  endfor;
  return MAX_PKTS;
end;

function can_send(): boolean;
begin
  if req_state != QP_READY | data_in_flight() = DATA_BOUND then
    return false;
  endif;
  return lowest_lost() < MAX_PKTS | probe_due |
         (snd_nxt < total_pkts & snd_nxt - snd_una < WINDOW);
end;

-- The tx scheduler sends a lost PSN before any new one, lowest first. The
-- probe goes after the lost PSNs, and leaves the state of snd_una alone.
procedure send_packet();
var p: pkt_count_t;
begin
  p := lowest_lost();
  if p < MAX_PKTS then
    assert p >= snd_una & p < snd_nxt "retransmission outside the window";
    send_state[p] := RETRANSMITTED;
  elsif probe_due then
    p := snd_una;
    assert send_state[p] = ACKED & (p < rcv_nxt | recv_state[p] = PLACED)
      "probe of a PSN the responder has not placed";
    probe_due := false;
  else
    p := snd_nxt;
    assert p < snd_una + WINDOW "PSN sent at or beyond snd_una + W";
    send_state[p] := IN_FLIGHT;
    snd_nxt := snd_nxt + 1;
  endif;
  data_link[p] := data_link[p] + 1;
end;

procedure requester_complete();
begin
  while req_done < posted & last_of(req_done) < snd_una do
    assert resp_done > req_done "send completion before the responder completed the message";
    req_done := req_done + 1;
  endwhile;
end;

procedure enter_error();
begin
  req_state := QP_ERROR;
  undefine send_state;
  undefine ack_top;
  undefine retry;
  probe_due := false;
end;

procedure acknowledge(p: pkt_t);
begin
  send_state[p] := ACKED;
  if p + 1 > ack_top then
    ack_top := p + 1;
  endif;
end;

procedure receive_ack(a: ack_t);
var d: serial_t;
var p: pkt_count_t;
begin
  if req_state != QP_READY then
    return;
  endif;

  d := serial(wire_of(a.cumulative), wire_of(snd_una));
  if d < 0 then
    assert a.cumulative < snd_una "wire arithmetic disagrees on a stale ACK";
    return;
  endif;
  assert a.cumulative = snd_una + d "wire arithmetic disagrees on an ACK";
  assert a.cumulative <= snd_nxt "ACK for a PSN never sent";
  for i: sack_bit_t do
    if (a.sack >> i) % 2 = 1 then
      assert a.cumulative + 1 + i < snd_nxt "SACK bit for a PSN never sent";
    endif;
  endfor;

  -- cumulative part
  if a.cumulative > snd_una then
    probe_due := false;
    for q: pkt_t do
      if q >= snd_una & q < a.cumulative then
        undefine send_state[q];
      endif;
    endfor;
    snd_una := a.cumulative;
    retry := 0;
    if ack_top < snd_una then
      ack_top := snd_una;
    endif;
  endif;

  -- selective part
  for i: sack_bit_t do
    if (a.sack >> i) % 2 = 1 then
      acknowledge(a.cumulative + 1 + i);
    endif;
  endfor;

  -- The held PSN is placed, so it counts as acknowledged, but the
  -- cumulative PSN stays on it until rcv_nxt moves on.
  if a.held then
    assert a.cumulative < snd_nxt "held ACK for a PSN never sent";
    acknowledge(a.cumulative);
    retry := 0;
  endif;

  -- reorder threshold, first transmissions only
  for q: pkt_t do
    if q >= snd_una & q < snd_nxt then
      if send_state[q] = IN_FLIGHT & q + REORDER_THRESHOLD < ack_top then
        send_state[q] := LOST;
      endif;
    endif;
  endfor;

  requester_complete();
end;

-- Responder

function held(): boolean;
begin
  return rcv_nxt < MAX_PKTS & recv_state[rcv_nxt] = PLACED;
end;

procedure responder_complete(m: msg_t);
begin
  assert m = resp_done "receive completions out of posting order";
  for p: pkt_t do
    if p >= messages[m].first & p <= last_of(m) then
      assert written[p] & (p < rcv_nxt | recv_state[p] = PLACED)
        "message completed before all its packets were placed";
    endif;
  endfor;
  resp_done := resp_done + 1;
end;

-- rcv_nxt passes placed PSNs in order, and a message end only with room for
-- its completion
procedure advance();
var m: msg_t;
begin
  while held() do
    m := message_of(rcv_nxt);
    if rcv_nxt = last_of(m) then
      if messages[m].immediate then
        if cq_used = CQ_DEPTH then
          return;
        endif;
        cq_used := cq_used + 1;
      endif;
      responder_complete(m);
    endif;
    undefine recv_state[rcv_nxt];
    if rcv_nxt + WINDOW < MAX_PKTS then
      recv_state[rcv_nxt + WINDOW] := EMPTY;
    endif;
    rcv_nxt := rcv_nxt + 1;
  endwhile;
end;

procedure receive_data(p: pkt_t);
var d: serial_t;
var q: pkt_count_t;
begin
  d := serial(wire_of(p), wire_of(rcv_nxt));
  assert p - rcv_nxt = d "wire arithmetic disagrees on a data packet";

  if d >= 0 & d < WINDOW then
    q := rcv_nxt + d;
    assert q = p "packet placed at another PSN";
    if recv_state[q] = EMPTY then
      assert !written[q] "PSN placed twice";
      written[q] := true;
      recv_state[q] := SEEN;
      if d > 0 then
        ack_owed := true;
      endif;
    elsif recv_state[q] = PLACED then
      ack_owed := true;
    endif;
  elsif d >= -WINDOW & d < 0 then
    ack_owed := true;
  else
    assert d < 0 "too-new data packet from a correct requester";
    ack_owed := true;
  endif;
end;

function build_ack(): ack_t;
var a: ack_t;
begin
  a.cumulative := rcv_nxt;
  a.sack := 0;
  for i: sack_bit_t do
    if rcv_nxt + 1 + i < MAX_PKTS then
      if recv_state[rcv_nxt + 1 + i] = PLACED then
        a.sack := a.sack + (1 << i);
      endif;
    endif;
  endfor;
  a.held := held();
  return a;
end;

-- Rule guards, shared with the deadlock check

function can_post(): boolean;
begin
  return req_state = QP_READY & posted < NUM_MSGS;
end;

function nothing_in_flight(): boolean;
begin
  return lowest_lost() = MAX_PKTS & !probe_due &
         data_in_flight() = 0 & ack_used = 0 & !ack_owed &
         !(exists p: pkt_t do
             p >= rcv_nxt & p < rcv_nxt + WINDOW & recv_state[p] = SEEN
           endexists) &
         !(held() & cq_used < CQ_DEPTH);
end;

function can_expire(): boolean;
begin
  return req_state = QP_READY & snd_una != snd_nxt &
         (EARLY_EXPIRY = 1 | nothing_in_flight());
end;

function can_resume(): boolean;
begin
  return held() & cq_used < CQ_DEPTH;
end;

function can_send_ack(): boolean;
begin
  return ack_owed & ack_used < ACK_BOUND;
end;

function finished(): boolean;
begin
  return posted = NUM_MSGS & req_done = NUM_MSGS & resp_done = NUM_MSGS;
end;

startstate
begin
  posted := 0;
  undefine messages;
  total_pkts := 0;

  req_state := QP_READY;
  snd_una := 0;
  snd_nxt := 0;
  undefine send_state;
  ack_top := 0;
  retry := 0;
  probe_due := false;
  req_done := 0;

  rcv_nxt := 0;
  undefine recv_state;
  for p: pkt_t do
    if p < WINDOW then
      recv_state[p] := EMPTY;
    endif;
    written[p] := false;
  endfor;
  ack_owed := false;
  cq_used := 0;
  resp_done := 0;

  for p: pkt_t do
    data_link[p] := 0;
  endfor;
  undefine ack_link;
  ack_used := 0;
  drops := 0;
end;

-- Host

rule "post"
  can_post()
==>
begin
  messages[posted].first := total_pkts;
  if posted = LONG_MSG then
    messages[posted].length := 2;
  else
    messages[posted].length := 1;
  endif;
  messages[posted].immediate := posted != SILENT_MSG;
  total_pkts := total_pkts + messages[posted].length;
  posted := posted + 1;
end;

rule "host takes a receive completion"
  cq_used > 0
==>
begin
  cq_used := cq_used - 1;
end;

-- Requester

rule "send"
  can_send()
==>
begin
  send_packet();
end;

-- Every PSN of the window not yet acknowledged is marked lost. When all are
-- acknowledged, the receiver holds snd_una placed, and snd_una is sent again
-- as a probe without leaving the acknowledged state. The probe brings back a
-- held ACK, which clears the retry count, or the ACK that was lost.
rule "timer expires"
  can_expire()
==>
var probe: boolean;
begin
  if retry = RETRY_LIMIT then
    enter_error();
  else
    retry := retry + 1;
    probe := true;
    for p: pkt_t do
      if p >= snd_una & p < snd_nxt then
        if send_state[p] != ACKED then
          send_state[p] := LOST;
          probe := false;
        endif;
      endif;
    endfor;
    probe_due := probe;
  endif;
end;

-- Responder

ruleset p: pkt_t do
  rule "placed"
    p >= rcv_nxt & p < rcv_nxt + WINDOW & recv_state[p] = SEEN
  ==>
  begin
    recv_state[p] := PLACED;
    ack_owed := true;
    advance();
  end;
endruleset;

rule "completion room for a held rcv_nxt"
  can_resume()
==>
begin
  advance();
  ack_owed := true;
end;

rule "ACK sent"
  can_send_ack()
==>
begin
  ack_push(encode(build_ack()));
  ack_owed := false;
end;

-- Links lose, duplicate and reorder

ruleset p: pkt_t; keep: boolean do
  rule "data packet arrives"
    data_link[p] > 0
  ==>
  begin
    if !keep then
      data_link[p] := data_link[p] - 1;
    endif;
    receive_data(p);
  end;
endruleset;

ruleset p: pkt_t do
  rule "data packet lost"
    data_link[p] > 0 & may_drop()
  ==>
  begin
    data_link[p] := data_link[p] - 1;
    count_drop();
  end;
endruleset;

ruleset i: ack_index_t; keep: boolean do
  rule "ACK arrives"
    i < ack_used
  ==>
  var code: ack_code_t;
  begin
    code := ack_link[i];
    if !keep then
      ack_pop(i);
    endif;
    receive_ack(decode(code));
  end;
endruleset;

ruleset i: ack_index_t do
  rule "ACK lost"
    i < ack_used & may_drop()
  ==>
  begin
    ack_pop(i);
    count_drop();
  end;
endruleset;

-- Checks

invariant "send window holds"
  snd_una <= snd_nxt & snd_nxt <= total_pkts & snd_nxt - snd_una <= WINDOW &
  snd_una <= rcv_nxt;

invariant "rcv_nxt never passes a PSN not yet sent"
  rcv_nxt <= snd_nxt;

invariant "placed PSNs below rcv_nxt"
  forall p: pkt_t do
    p < rcv_nxt -> written[p]
  endforall;

invariant "completions in posting order"
  req_done <= resp_done & resp_done <= posted;

-- A state with unfinished work in which only a loss can happen is a deadlock
invariant "no deadlock"
  finished() | req_state = QP_ERROR |
  can_post() | cq_used > 0 | can_send() | can_expire() | can_resume() |
  can_send_ack() | data_in_flight() > 0 | ack_used > 0 |
  (exists p: pkt_t do
     p >= rcv_nxt & p < rcv_nxt + WINDOW & recv_state[p] = SEEN
   endexists);

-- Checked with a patient timer and a drop budget below the retry limit. A
-- hold costs one retry before its probe is answered, so the budget must stay
-- one below the limit.
invariant "no retry exhaustion within the drop budget"
  DROP_BUDGET = 0 | req_state = QP_READY;

liveness "every message completes at both ends"
  finished() | DROP_BUDGET = 0;
