-- Meadowlark-RMA transport protocol, message level
--
-- One requester and one responder with a 3-bit PSN space, a window of two
-- frames, a one-bit selective bitmap and a two-entry replay cache. Both
-- channels hold three messages and lose, duplicate and reorder them. Frame 0
-- is a PUT and frame 1 a fenced FADD in session 0, and frame 2 a FADD in
-- session 1 after both ends reopen the link with a new epoch.

const
  PSN_MOD: 8;
  WIN: 2;
  NF: 3;
  CHAN: 3;
  CACHE: 2;

type
  psn_t: 0..PSN_MOD-1;
  frame_t: 0..NF-1;
  epoch_t: 0..1;
  value_t: 0..3;
  seq_t: 0..3;
  fstate_t: enum { F_UNSENT, F_OPEN, F_RETIRED };
  op_t: enum { OP_PUT, OP_FADD };
  kind_t: enum { M_REQ, M_ACK, M_RESP };

  msg_t: record
    kind: kind_t;
    epoch: epoch_t;
    op: op_t;
    psn: psn_t;
    seq: seq_t;
    cum: psn_t;
    sack: boolean;
    value: value_t;
  end;

  slot_t: 0..CHAN-1;
  chan_t: array [slot_t] of msg_t;
  chan_valid_t: array [slot_t] of boolean;
  cache_t: record
    valid: boolean;
    seq: seq_t;
    value: value_t;
  end;

var
  -- channels
  to_resp: chan_t;
  to_resp_v: chan_valid_t;
  to_req: chan_t;
  to_req_v: chan_valid_t;

  -- requester
  rq_epoch: epoch_t;
  fst: array [frame_t] of fstate_t;
  rq_next: psn_t;
  rq_base: psn_t;
  rq_commit: 0..NF;
  rq_outstanding: 0..NF;
  result: array [frame_t] of value_t;

  -- responder
  rs_epoch: epoch_t;
  rs_cum: psn_t;
  rs_recv: array [psn_t] of boolean;
  rs_done: array [psn_t] of boolean;
  rs_queue: array [0..WIN-1] of psn_t;
  rs_queue_op: array [0..WIN-1] of op_t;
  rs_queue_seq: array [0..WIN-1] of seq_t;
  rs_count: 0..WIN;
  rs_ack_pending: boolean;
  mem: value_t;
  cache: array [0..CACHE-1] of cache_t;

  -- observers
  exec_count: array [frame_t] of 0..2;
  exec_value: array [frame_t] of value_t;
  finished: boolean;

-- Frame table
function frame_op(f: frame_t): op_t;
begin
  if f = 0 then return OP_PUT; else return OP_FADD; endif;
end;

function frame_epoch(f: frame_t): epoch_t;
begin
  if f = 2 then return 1; else return 0; endif;
end;

function frame_psn(f: frame_t): psn_t;
begin
  if f = 2 then return 0; else return f; endif;
end;

function frame_seq(f: frame_t): seq_t;
begin
  if f = 1 then return 0; else return 1; endif;
end;

function frame_fence(f: frame_t): boolean;
begin
  return f = 1;
end;

function frame_of(e: epoch_t; p: psn_t): frame_t;
begin
  if e = 1 then return 2; else return p; endif;
end;

function frame_exists(e: epoch_t; p: psn_t): boolean;
begin
  if e = 1 then return p = 0; else return p <= 1; endif;
end;

function dist(a: psn_t; b: psn_t): psn_t;
begin
  return (a + PSN_MOD - b) % PSN_MOD;
end;

-- Send a message if the channel has room, else it is lost
procedure send_to_resp(m: msg_t);
var placed: boolean;
begin
  placed := false;
  for i: slot_t do
    if !placed & !to_resp_v[i] then
      to_resp[i] := m;
      to_resp_v[i] := true;
      placed := true;
    endif;
  endfor;
end;

procedure send_to_req(m: msg_t);
var placed: boolean;
begin
  placed := false;
  for i: slot_t do
    if !placed & !to_req_v[i] then
      to_req[i] := m;
      to_req_v[i] := true;
      placed := true;
    endif;
  endfor;
end;

procedure take_from_resp(i: slot_t);
begin
  undefine to_resp[i];
  to_resp_v[i] := false;
end;

procedure take_from_req(i: slot_t);
begin
  undefine to_req[i];
  to_req_v[i] := false;
end;

-- Build the responder's acknowledgment fields
function ack_msg(k: kind_t; p: psn_t; v: value_t): msg_t;
var m: msg_t;
begin
  undefine m;
  m.kind := k;
  m.epoch := rs_epoch;
  m.op := OP_PUT;
  m.psn := p;
  m.seq := 0;
  m.cum := rs_cum;
  m.sack := rs_done[(rs_cum + 1) % PSN_MOD];
  m.value := v;
  return m;
end;

-- Retire an open frame
procedure retire(f: frame_t);
begin
  assert exec_count[f] = 1 "frame retired without exactly one execution";
  assert rq_outstanding > 0 "outstanding count underflows";
  rq_outstanding := rq_outstanding - 1;
  fst[f] := F_RETIRED;
end;

-- Advance the requester's base over retired frames
procedure advance_base();
var f: frame_t;
begin
  while rq_base != rq_next & frame_exists(rq_epoch, rq_base) &
        fst[frame_of(rq_epoch, rq_base)] = F_RETIRED do
    rq_base := (rq_base + 1) % PSN_MOD;
  endwhile;
end;

-- Take the acknowledgment fields of any frame
procedure take_ack(m: msg_t);
var f: frame_t; p: psn_t;
begin
  if dist(m.cum, rq_base) <= dist(rq_next, rq_base) then
    p := rq_base;
    while p != m.cum do
      f := frame_of(rq_epoch, p);
      if fst[f] = F_OPEN & frame_op(f) = OP_PUT then
        retire(f);
      endif;
      p := (p + 1) % PSN_MOD;
    endwhile;
    p := (m.cum + 1) % PSN_MOD;
    if m.sack & dist(p, rq_base) < dist(rq_next, rq_base) then
      f := frame_of(rq_epoch, p);
      if fst[f] = F_OPEN & frame_op(f) = OP_PUT then
        retire(f);
      endif;
    endif;
    advance_base();
  endif;
end;

startstate
begin
  undefine to_resp;
  undefine to_req;
  for i: slot_t do
    to_resp_v[i] := false;
    to_req_v[i] := false;
  endfor;
  rq_epoch := 0;
  for f: frame_t do
    fst[f] := F_UNSENT;
    result[f] := 0;
    exec_count[f] := 0;
    exec_value[f] := 0;
  endfor;
  rq_next := 0;
  rq_base := 0;
  rq_commit := 0;
  rq_outstanding := 0;
  rs_epoch := 0;
  rs_cum := 0;
  for p: psn_t do
    rs_recv[p] := false;
    rs_done[p] := false;
  endfor;
  undefine rs_queue;
  undefine rs_queue_op;
  undefine rs_queue_seq;
  rs_count := 0;
  rs_ack_pending := false;
  mem := 0;
  for c: 0..CACHE-1 do
    cache[c].valid := false;
    undefine cache[c].seq;
    undefine cache[c].value;
  endfor;
  finished := false;
end;

-- Requester: send the next frame of the session
ruleset f: frame_t do
  rule "send new frame"
    fst[f] = F_UNSENT & frame_epoch(f) = rq_epoch &
    frame_psn(f) = rq_next & dist(rq_next, rq_base) < WIN &
    (!frame_fence(f) | rq_outstanding = 0)
  ==>
  var m: msg_t;
  begin
    undefine m;
    m.kind := M_REQ;
    m.epoch := rq_epoch;
    m.op := frame_op(f);
    m.psn := rq_next;
    m.seq := frame_seq(f);
    m.cum := 0;
    m.sack := false;
    m.value := 0;
    send_to_resp(m);
    fst[f] := F_OPEN;
    rq_outstanding := rq_outstanding + 1;
    rq_next := (rq_next + 1) % PSN_MOD;
  end;

  -- Timeout and fast retransmission, at any time, of a sent frame only
  rule "retransmit"
    fst[f] = F_OPEN & frame_epoch(f) = rq_epoch
  ==>
  var m: msg_t;
  begin
    undefine m;
    m.kind := M_REQ;
    m.epoch := rq_epoch;
    m.op := frame_op(f);
    m.psn := frame_psn(f);
    m.seq := frame_seq(f);
    m.cum := 0;
    m.sack := false;
    m.value := 0;
    send_to_resp(m);
  end;
endruleset;

-- Requester: receive
ruleset i: slot_t do
  rule "requester receives"
    to_req_v[i]
  ==>
  var m: msg_t; f: frame_t;
  begin
    m := to_req[i];
    take_from_req(i);
    if m.epoch = rq_epoch then
      take_ack(m);
      if m.kind = M_RESP then
        assert frame_exists(rq_epoch, m.psn) "RESP for a PSN never sent";
        f := frame_of(rq_epoch, m.psn);
        assert frame_op(f) = OP_FADD "RESP for a PUT-only frame";
        assert fst[f] != F_UNSENT "RESP for an unsent frame";
        if fst[f] = F_OPEN then
          result[f] := m.value;
          retire(f);
          advance_base();
        endif;
      endif;
    endif;
  end;
endruleset;

-- Requester: commit in ring order
rule "commit"
  rq_commit < NF & fst[rq_commit] = F_RETIRED
==>
begin
  if frame_op(rq_commit) = OP_FADD then
    assert result[rq_commit] = exec_value[rq_commit] "FADD result differs from its execution";
  endif;
  rq_commit := rq_commit + 1;
end;

-- Both ends reopen the link with a new epoch once the old session is quiet
rule "reopen session"
  rq_epoch = 0 & fst[0] = F_RETIRED & fst[1] = F_RETIRED & rs_count = 0
==>
begin
  rq_epoch := 1;
  rq_next := 0;
  rq_base := 0;
  rs_epoch := 1;
  rs_cum := 0;
  for p: psn_t do
    rs_recv[p] := false;
    rs_done[p] := false;
  endfor;
  rs_ack_pending := false;
  for c: 0..CACHE-1 do
    cache[c].valid := false;
    undefine cache[c].seq;
    undefine cache[c].value;
  endfor;
end;

-- Responder: receive a REQ
ruleset i: slot_t do
  rule "responder receives"
    to_resp_v[i]
  ==>
  var m: msg_t; d: psn_t; back: psn_t; c: 0..CACHE-1;
  begin
    m := to_resp[i];
    take_from_resp(i);
    if m.epoch = rs_epoch then
      d := dist(m.psn, rs_cum);
      back := dist(rs_cum, m.psn);
      if d < WIN & !rs_recv[m.psn] then
        assert rs_count < WIN "accepted beyond the window";
        rs_recv[m.psn] := true;
        rs_queue[rs_count] := m.psn;
        rs_queue_op[rs_count] := m.op;
        rs_queue_seq[rs_count] := m.seq;
        rs_count := rs_count + 1;
      elsif d < WIN & !rs_done[m.psn] then
        -- still executing, dropped
      elsif (d < WIN & rs_done[m.psn]) | (back >= 1 & back <= WIN) then
        if m.op = OP_PUT then
          rs_ack_pending := true;
        else
          c := m.seq % CACHE;
          assert cache[c].valid & cache[c].seq = m.seq "replay cache misses a duplicate atomic";
          send_to_req(ack_msg(M_RESP, m.psn, cache[c].value));
        endif;
      endif;
    endif;
  end;
endruleset;

-- Responder: execute and complete the oldest accepted frame
rule "responder completes"
  rs_count > 0
==>
var p: psn_t; f: frame_t; c: 0..CACHE-1; op: op_t; s: seq_t; old: value_t;
begin
  p := rs_queue[0];
  op := rs_queue_op[0];
  s := rs_queue_seq[0];
  f := frame_of(rs_epoch, p);
  exec_count[f] := exec_count[f] + 1;
  assert exec_count[f] <= 1 "frame executed twice";
  if op = OP_FADD then
    old := mem;
    exec_value[f] := old;
    mem := (mem + 1) % 4;
    c := s % CACHE;
    cache[c].valid := true;
    cache[c].seq := s;
    cache[c].value := old;
  endif;
  rs_done[p] := true;
  while rs_done[rs_cum] do
    rs_recv[rs_cum] := false;
    rs_done[rs_cum] := false;
    rs_cum := (rs_cum + 1) % PSN_MOD;
  endwhile;
  if rs_count = 2 then
    rs_queue[0] := rs_queue[1];
    rs_queue_op[0] := rs_queue_op[1];
    rs_queue_seq[0] := rs_queue_seq[1];
  endif;
  undefine rs_queue[rs_count - 1];
  undefine rs_queue_op[rs_count - 1];
  undefine rs_queue_seq[rs_count - 1];
  rs_count := rs_count - 1;
  if op = OP_PUT then
    rs_ack_pending := true;
  else
    send_to_req(ack_msg(M_RESP, p, old));
  endif;
end;

-- Responder: send a coalesced ACK from the latest state
rule "responder acknowledges"
  rs_ack_pending
==>
begin
  rs_ack_pending := false;
  send_to_req(ack_msg(M_ACK, 0, 0));
end;

-- Channels lose and duplicate
ruleset i: slot_t do
  rule "lose toward responder" to_resp_v[i] ==> begin take_from_resp(i); end;
  rule "duplicate toward responder"
    to_resp_v[i] & exists j: slot_t do !to_resp_v[j] endexists
  ==>
  begin
    send_to_resp(to_resp[i]);
  end;
  rule "lose toward requester" to_req_v[i] ==> begin take_from_req(i); end;
  rule "duplicate toward requester"
    to_req_v[i] & exists j: slot_t do !to_req_v[j] endexists
  ==>
  begin
    send_to_req(to_req[i]);
  end;
endruleset;

-- Mark the end of the work so that it is not taken for a deadlock
rule "finished"
  rq_commit = NF
==>
begin
  finished := !finished;
end;

invariant "every frame executes at most once"
  forall f: frame_t do exec_count[f] <= 1 endforall;

invariant "a retired frame has executed"
  forall f: frame_t do fst[f] = F_RETIRED -> exec_count[f] = 1 endforall;

invariant "commit follows ring order"
  forall f: frame_t do f < rq_commit -> fst[f] = F_RETIRED endforall;

invariant "the fenced frame leaves only after the frame before it retired"
  fst[1] != F_UNSENT -> fst[0] = F_RETIRED;

invariant "the base never passes the next PSN"
  dist(rq_next, rq_base) <= WIN;

invariant "the responder window stays within the sent range"
  rs_epoch = rq_epoch -> dist(rq_next, rs_cum) <= WIN;

liveness "the work can always complete"
  rq_commit = NF;
