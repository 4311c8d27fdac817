-- Meadowlark-RMA transport protocol, message level

-- Frames: 0 PUT, 1 FADD and 2 fenced PUT in session 0, 3 FADD in session 1.
-- Each RULE_* constant keeps one rule, and false gives a variant that must fail
-- (model/variants.sh). With LIMIT_RETRIES false a peer never goes DOWN, so
-- the liveness property then asks that every frame can complete normally.

const
  PSN_MOD: 8;
  WIN: 2;
  NF: 4;
  CHAN: 2;
  CACHE: 2;
  RETRY_LIMIT: 1;
  LIMIT_RETRIES: true;

  RULE_DUP_BELOW: true;
  RULE_ACK_RANGE: true;
  RULE_ACK_TO_SENT: true;
  RULE_EPOCH: true;
  RULE_SENT_ONLY: true;
  RULE_REPLAY_CACHE: true;
  RULE_FIRST_RESP: true;
  RULE_REARM: true;
  RULE_LAND_AT_DOWN: true;
  RULE_SACK_HOLES: true;

type
  psn_t: 0..PSN_MOD-1;
  frame_t: 0..NF-1;
  epoch_t: 0..1;
  value_t: 0..3;
  seq_t: 0..3;
  credit_t: 1..WIN;
  fstate_t: enum {
    F_QUEUED, F_FORMED, F_OPEN, F_ANSWERED,
    F_OK, F_RETRY_EXCEEDED, F_PEER_DOWN
  };
  op_t: enum { OP_PUT, OP_FADD };
  kind_t: enum { M_REQ, M_ACK, M_RESP };

  msg_t: record
    kind: kind_t;
    epoch: epoch_t;
    psn: psn_t;
    cum: psn_t;
    sack: boolean;
    value: value_t;
    held: boolean;  -- observer: the responder held the frame at cum
  end;

  slot_t: scalarset(CHAN);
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
  rq_up: boolean;
  rq_epoch: epoch_t;
  fst: array [frame_t] of fstate_t;
  rq_next: psn_t;
  rq_sent: psn_t;
  rq_base: psn_t;
  rq_retry: 0..RETRY_LIMIT;
  rq_armed: boolean;
  rq_credit: credit_t;
  rq_commit: 0..NF;
  rq_outstanding: 0..NF;
  result: array [frame_t] of value_t;
  other_done: boolean;

  -- responder
  rs_epoch: epoch_t;
  rs_cum: psn_t;
  rs_recv: array [psn_t] of boolean;
  rs_done: array [psn_t] of boolean;
  rs_queue: array [0..WIN-1] of frame_t;
  rs_count: 0..WIN;
  rs_ack_pending: boolean;
  mem: value_t;
  cache: array [0..CACHE-1] of cache_t;

  -- observers
  exec_count: array [frame_t] of 0..2;
  exec_value: array [frame_t] of value_t;
  land_pending: array [frame_t] of boolean;
  finished: boolean;

-- Frame table
function frame_op(f: frame_t): op_t;
begin
  if f = 1 | f = 3 then return OP_FADD; else return OP_PUT; endif;
end;

function frame_epoch(f: frame_t): epoch_t;
begin
  if f = 3 then return 1; else return 0; endif;
end;

function frame_psn(f: frame_t): psn_t;
begin
  if f = 3 then return 0; else return f; endif;
end;

function frame_seq(f: frame_t): seq_t;
begin
  if f = 3 then return 1; else return 0; endif;
end;

function frame_fence(f: frame_t): boolean;
begin
  return f = 2;
end;

function frame_exists(e: epoch_t; p: psn_t): boolean;
begin
  if e = 1 then return p = 0; else return p <= 2; endif;
end;

function frame_of(e: epoch_t; p: psn_t): frame_t;
begin
  if e = 1 then return 3; else return p; endif;
end;

function dist(a: psn_t; b: psn_t): psn_t;
begin
  return (a + PSN_MOD - b) % PSN_MOD;
end;

function retired(f: frame_t): boolean;
begin
  return fst[f] = F_OK | fst[f] = F_RETRY_EXCEEDED | fst[f] = F_PEER_DOWN;
end;

-- Frames ahead of the fence, here and at the other destination, retired
function fence_clear(f: frame_t): boolean;
begin
  return !frame_fence(f) | (retired(0) & retired(1) & other_done);
end;

-- Frames that a deadline covers: sent ones, or in the variant formed ones
function timed(f: frame_t): boolean;
begin
  if RULE_SENT_ONLY then
    return fst[f] = F_OPEN | fst[f] = F_ANSWERED;
  else
    return fst[f] = F_FORMED | fst[f] = F_OPEN | fst[f] = F_ANSWERED;
  endif;
end;

function any_timed(): boolean;
begin
  for f: frame_t do
    if frame_epoch(f) = rq_epoch & timed(f) then return true; endif;
  endfor;
  return false;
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

-- Put a copy of a REQ frame on the wire
procedure send_req(f: frame_t);
var m: msg_t;
begin
  assert fence_clear(f) "a fenced frame leaves before the frames ahead of it retired";
  undefine m;
  m.kind := M_REQ;
  m.epoch := frame_epoch(f);
  m.psn := frame_psn(f);
  send_to_resp(m);
end;

-- Build the responder's acknowledgment fields
function ack_msg(k: kind_t; p: psn_t; v: value_t): msg_t;
var m: msg_t;
begin
  undefine m;
  m.kind := k;
  m.epoch := rs_epoch;
  if k = M_RESP then
    m.psn := p;
    m.value := v;
  endif;
  m.cum := rs_cum;
  if RULE_SACK_HOLES then
    m.sack := rs_done[(rs_cum + 1) % PSN_MOD] & !rs_recv[rs_cum];
  else
    m.sack := rs_done[(rs_cum + 1) % PSN_MOD];
  endif;
  m.held := m.sack & rs_recv[rs_cum];
  return m;
end;

-- Set or clear the deadline after a change of the unretired frames
procedure update_deadline(oldest_retired: boolean);
begin
  if !any_timed() then
    rq_armed := false;
  elsif oldest_retired & !RULE_REARM then
    rq_armed := false;
  elsif oldest_retired then
    rq_armed := true;
  endif;
end;

-- Advance the base over retired frames
procedure advance_base();
begin
  while rq_base != rq_next & frame_exists(rq_epoch, rq_base) &
        retired(frame_of(rq_epoch, rq_base)) do
    rq_base := (rq_base + 1) % PSN_MOD;
  endwhile;
end;

-- Retire a frame normally
procedure retire_ok(f: frame_t);
var oldest: boolean;
begin
  assert exec_count[f] = 1 "frame retired without exactly one execution";
  assert rq_outstanding > 0 "outstanding count underflows";
  oldest := frame_psn(f) = rq_base;
  rq_outstanding := rq_outstanding - 1;
  fst[f] := F_OK;
  if oldest then rq_retry := 0; endif;
  advance_base();
  update_deadline(oldest);
end;

-- Take the acknowledgment fields of any frame
procedure take_ack(m: msg_t);
var f: frame_t; p: psn_t; top: psn_t; in_range: boolean; sack_ok: boolean;
begin
  if RULE_ACK_TO_SENT then top := rq_sent; else top := rq_next; endif;
  in_range := dist(m.cum, rq_base) <= dist(top, rq_base) | !RULE_ACK_RANGE;
  if in_range then
    p := (m.cum + 1) % PSN_MOD;
    sack_ok := m.sack & (dist(p, rq_base) < dist(top, rq_base) | !RULE_ACK_RANGE);

    -- Retire PUT-only frames below the ACK PSN and at the SACK bit
    p := rq_base;
    while p != m.cum do
      if frame_exists(rq_epoch, p) then
        f := frame_of(rq_epoch, p);
        if fst[f] = F_OPEN & frame_op(f) = OP_PUT then retire_ok(f); endif;
      endif;
      p := (p + 1) % PSN_MOD;
    endwhile;
    p := (m.cum + 1) % PSN_MOD;
    if sack_ok & frame_exists(rq_epoch, p) then
      f := frame_of(rq_epoch, p);
      if fst[f] = F_OPEN & frame_op(f) = OP_PUT then retire_ok(f); endif;
    endif;

    -- Fast retransmission of the hole at the ACK PSN
    if sack_ok & frame_exists(rq_epoch, m.cum) then
      f := frame_of(rq_epoch, m.cum);
      if fst[f] = F_OPEN then
        assert !m.held "fast retransmission of a frame the responder had received";
        send_req(f);
      endif;
    endif;
  endif;
end;

-- The peer goes DOWN at the retry limit
procedure peer_down();
begin
  rq_up := false;
  for f: frame_t do
    if frame_epoch(f) = rq_epoch then
      if fst[f] = F_FORMED | fst[f] = F_OPEN |
         (fst[f] = F_ANSWERED & !RULE_LAND_AT_DOWN) then
        assert rq_outstanding > 0 "outstanding count underflows";
        rq_outstanding := rq_outstanding - 1;
        fst[f] := F_RETRY_EXCEEDED;
      elsif fst[f] = F_QUEUED then
        fst[f] := F_PEER_DOWN;
      endif;
    endif;
  endfor;
  rq_armed := false;
  rq_retry := 0;
end;

startstate
begin
  undefine to_resp;
  undefine to_req;
  for i: slot_t do
    to_resp_v[i] := false;
    to_req_v[i] := false;
  endfor;
  rq_up := true;
  rq_epoch := 0;
  for f: frame_t do
    fst[f] := F_QUEUED;
    result[f] := 0;
    exec_count[f] := 0;
    exec_value[f] := 0;
    land_pending[f] := false;
  endfor;
  rq_next := 0;
  rq_sent := 0;
  rq_base := 0;
  rq_retry := 0;
  rq_armed := false;
  rq_credit := WIN;
  rq_commit := 0;
  rq_outstanding := 0;
  other_done := false;
  rs_epoch := 0;
  rs_cum := 0;
  for p: psn_t do
    rs_recv[p] := false;
    rs_done[p] := false;
  endfor;
  undefine rs_queue;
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

ruleset f: frame_t do
  -- Requester: form the next frame of the session within the credit window
  rule "form frame"
    rq_up & fst[f] = F_QUEUED & frame_epoch(f) = rq_epoch &
    frame_psn(f) = rq_next & dist(rq_next, rq_base) < rq_credit &
    (!frame_fence(f) | retired(1))
  ==>
  begin
    fst[f] := F_FORMED;
    rq_outstanding := rq_outstanding + 1;
    rq_next := (rq_next + 1) % PSN_MOD;
    if !RULE_SENT_ONLY then
      if !rq_armed then rq_armed := true; endif;
    endif;
  end;

  -- Requester: send formed frames in PSN order once the fence is clear
  rule "send new frame"
    rq_up & fst[f] = F_FORMED & frame_epoch(f) = rq_epoch &
    frame_psn(f) = rq_sent & fence_clear(f)
  ==>
  begin
    if !any_timed() then rq_armed := true; endif;
    send_req(f);
    fst[f] := F_OPEN;
    rq_sent := (rq_sent + 1) % PSN_MOD;
  end;
endruleset;

-- Requester: the deadline expires
rule "timeout"
  rq_up & rq_armed
==>
var f: frame_t;
begin
  if LIMIT_RETRIES & rq_retry = RETRY_LIMIT then
    peer_down();
  else
    f := frame_of(rq_epoch, rq_base);
    assert timed(f) "deadline armed for a frame it does not cover";
    if fst[f] = F_OPEN | (!RULE_SENT_ONLY & fst[f] = F_FORMED) then
      send_req(f);
      if rq_retry < RETRY_LIMIT then rq_retry := rq_retry + 1; endif;
    endif;
  endif;
end;

-- Requester: receive
ruleset i: slot_t do
  rule "requester receives"
    to_req_v[i]
  ==>
  var m: msg_t; f: frame_t; acts: boolean;
  begin
    m := to_req[i];
    take_from_req(i);
    if rq_up & m.epoch = rq_epoch then
      take_ack(m);
      if m.kind = M_RESP then
        assert frame_exists(rq_epoch, m.psn) "RESP for a PSN never sent";
        f := frame_of(rq_epoch, m.psn);
        assert frame_op(f) = OP_FADD "RESP for a PUT-only frame";
        assert fst[f] != F_QUEUED & fst[f] != F_FORMED "RESP for an unsent frame";
        if RULE_FIRST_RESP then
          acts := fst[f] = F_OPEN;
        else
          acts := fst[f] = F_OPEN | fst[f] = F_OK;
        endif;
        if acts then
          result[f] := m.value;
          fst[f] := F_ANSWERED;
          land_pending[f] := true;
        endif;
      endif;
    endif;
  end;
endruleset;

-- Requester: the RESP data of an answered frame has landed
ruleset f: frame_t do
  rule "land"
    land_pending[f]
  ==>
  begin
    land_pending[f] := false;
    if fst[f] = F_ANSWERED then retire_ok(f); endif;
  end;
endruleset;

-- Requester: complete in ring order
rule "commit"
  rq_commit < NF & retired(rq_commit)
==>
begin
  if frame_op(rq_commit) = OP_FADD & fst[rq_commit] = F_OK then
    assert result[rq_commit] = exec_value[rq_commit] "FADD result differs from its execution";
  endif;
  rq_commit := rq_commit + 1;
end;

-- Requester: credit window halves on THROTTLE and grows at a tick
rule "throttle"
  rq_up & rq_credit > 1
==>
begin
  rq_credit := rq_credit / 2;
end;

rule "credit tick"
  rq_up & rq_credit < WIN
==>
begin
  rq_credit := rq_credit + 1;
end;

-- The frame ahead of the fence at the other destination retires
rule "other destination retires"
  !other_done
==>
begin
  other_done := true;
end;

-- Both ends reopen the link with a new epoch once the old session is quiet
rule "reopen session"
  rq_epoch = 0 & retired(0) & retired(1) & retired(2) & rs_count = 0
==>
begin
  rq_up := true;
  rq_epoch := 1;
  rq_next := 0;
  rq_sent := 0;
  rq_base := 0;
  rq_retry := 0;
  rq_armed := false;
  rq_credit := WIN;
  rs_epoch := 1;
  rs_cum := 0;
  for p: psn_t do
    rs_recv[p] := false;
    rs_done[p] := false;
  endfor;
  rs_ack_pending := false;
end;

-- Responder: receive a REQ
ruleset i: slot_t do
  rule "responder receives"
    to_resp_v[i]
  ==>
  var m: msg_t; f: frame_t; d: psn_t; back: psn_t; c: 0..CACHE-1; v: value_t;
  begin
    m := to_resp[i];
    take_from_resp(i);
    if m.epoch = rs_epoch | !RULE_EPOCH then
      f := frame_of(m.epoch, m.psn);
      d := dist(m.psn, rs_cum);
      back := dist(rs_cum, m.psn);
      if d < WIN & !rs_recv[m.psn] then
        assert rs_count < WIN "accepted beyond the window";
        rs_recv[m.psn] := true;
        rs_queue[rs_count] := f;
        rs_count := rs_count + 1;
      elsif d < WIN & !rs_done[m.psn] then
        -- still executing, dropped
      elsif (d < WIN & rs_done[m.psn]) | (RULE_DUP_BELOW & back >= 1 & back <= WIN) then
        if frame_op(f) = OP_PUT then
          rs_ack_pending := true;
        else
          c := frame_seq(f) % CACHE;
          if !RULE_REPLAY_CACHE then
            v := mem;
          elsif cache[c].valid & cache[c].seq = frame_seq(f) then
            v := cache[c].value;
          else
            v := 0;
          endif;
          send_to_req(ack_msg(M_RESP, m.psn, v));
        endif;
      endif;
    endif;
  end;
endruleset;

-- Responder: execute and complete any accepted frame, so that frames
-- complete out of order
ruleset q: 0..WIN-1 do
  rule "responder completes"
    q < rs_count
  ==>
  var f: frame_t; c: 0..CACHE-1; old: value_t;
  begin
    f := rs_queue[q];
    assert frame_epoch(f) = rs_epoch "a frame executes in another session";
    exec_count[f] := exec_count[f] + 1;
    assert exec_count[f] <= 1 "frame executed twice";
    old := 0;
    if frame_op(f) = OP_FADD then
      old := mem;
      exec_value[f] := old;
      mem := (mem + 1) % 4;
      c := frame_seq(f) % CACHE;
      cache[c].valid := true;
      cache[c].seq := frame_seq(f);
      cache[c].value := old;
    endif;
    rs_done[frame_psn(f)] := true;
    while rs_done[rs_cum] do
      rs_recv[rs_cum] := false;
      rs_done[rs_cum] := false;
      rs_cum := (rs_cum + 1) % PSN_MOD;
    endwhile;
    for j: 0..WIN-2 do
      if j >= q & j < rs_count - 1 then rs_queue[j] := rs_queue[j + 1]; endif;
    endfor;
    undefine rs_queue[rs_count - 1];
    rs_count := rs_count - 1;
    if frame_op(f) = OP_PUT then
      rs_ack_pending := true;
    else
      send_to_req(ack_msg(M_RESP, frame_psn(f), old));
    endif;
  end;
endruleset;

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

invariant "a frame that retired normally executed exactly once"
  forall f: frame_t do fst[f] = F_OK -> exec_count[f] = 1 endforall;

invariant "a frame completed with PEER_DOWN never executes"
  forall f: frame_t do fst[f] = F_PEER_DOWN -> exec_count[f] = 0 endforall;

invariant "commit follows ring order"
  forall f: frame_t do f < rq_commit -> retired(f) endforall;

invariant "no RESP data lands after its completion"
  forall f: frame_t do f < rq_commit -> !land_pending[f] endforall;

invariant "the PSNs stay ordered: base, sent, next"
  dist(rq_sent, rq_base) <= dist(rq_next, rq_base) & dist(rq_next, rq_base) <= WIN;

invariant "the responder acknowledges only sent frames"
  rs_epoch = rq_epoch & rq_up ->
    (dist(rs_cum, rq_base) <= dist(rq_sent, rq_base) &
     forall p: psn_t do rs_recv[p] -> dist(p, rq_base) < dist(rq_sent, rq_base) endforall);

invariant "no ACK names a PSN at or above the sent PSN"
  forall i: slot_t do
    (to_req_v[i] & to_req[i].epoch = rq_epoch & rq_up) ->
      (to_req[i].cum <= rq_sent & (to_req[i].sack -> to_req[i].cum + 1 < rq_sent))
  endforall;

liveness "the work can always complete"
  rq_commit = NF;
