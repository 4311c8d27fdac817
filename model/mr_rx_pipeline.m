-- Meadowlark-RMA responder pipeline, cycle by cycle
--
-- One source's receive window as the RX path updates it every clock:
-- classification reads the table in one cycle and decides and writes the
-- received bit in the next, with a bypass from the previous decision, frames
-- execute in acceptance order with a memory write latency of
-- one or two cycles, completion sets the completed bit, and a walker advances
-- the ACK PSN one PSN a cycle over completed frames, clearing their bits.
-- The requester sends frames 0 to NF-1 with a window of WIN beyond the ACK
-- PSN it has seen. Any sent frame up to WIN below that ACK PSN can arrive
-- again at any time, as a retransmission or a late copy. Older copies are
-- taken to be gone from the network, which the 24-bit PSN space of the design
-- guarantees. PSNs are 3 bits, so frames 8 apart share a PSN.

const
  PSN_MOD: 8;
  WIN: 2;
  NF: 10;
  QUEUE: 2;
  BYPASS: true;

type
  psn_t: 0..PSN_MOD-1;
  frame_t: 0..NF-1;
  count_t: 0..NF;
  verdict_t: enum { V_ACCEPT, V_EXECUTING, V_DUPLICATE, V_OUT };

var
  -- requester
  sent: count_t;
  acked: count_t;

  -- classification stage 1 (table read) and stage 2 (decide, write)
  s1_valid: boolean;
  s1_frame: frame_t;
  s1_cum: psn_t;
  s1_recv: boolean;
  s1_done: boolean;
  s2_valid: boolean;
  s2_frame: frame_t;
  s2_accept: boolean;

  -- window table
  cum: psn_t;
  cum_frame: count_t;
  recv: array [psn_t] of boolean;
  done: array [psn_t] of boolean;

  -- execution queue in acceptance order
  queue: array [0..QUEUE-1] of frame_t;
  queue_age: array [0..QUEUE-1] of 0..1;
  queue_count: 0..QUEUE;

  -- observers
  executed: array [frame_t] of 0..2;
  completed: array [frame_t] of boolean;

function psn_of(f: frame_t): psn_t;
begin
  return f % PSN_MOD;
end;

function dist(a: psn_t; b: psn_t): psn_t;
begin
  return (a + PSN_MOD - b) % PSN_MOD;
end;

-- Classification from the values read in stage 1
function classify(p: psn_t; c: psn_t; r: boolean; d: boolean): verdict_t;
var fwd: psn_t; back: psn_t;
begin
  fwd := dist(p, c);
  back := dist(c, p);
  if fwd < WIN & !r then return V_ACCEPT; endif;
  if fwd < WIN & !d then return V_EXECUTING; endif;
  if fwd < WIN | (back >= 1 & back <= WIN) then return V_DUPLICATE; endif;
  return V_OUT;
end;

startstate
begin
  sent := 0;
  acked := 0;
  s1_valid := false;
  undefine s1_frame;
  undefine s1_cum;
  undefine s1_recv;
  undefine s1_done;
  s2_valid := false;
  undefine s2_frame;
  undefine s2_accept;
  cum := 0;
  cum_frame := 0;
  for p: psn_t do
    recv[p] := false;
    done[p] := false;
  endfor;
  undefine queue;
  undefine queue_age;
  queue_count := 0;
  for f: frame_t do
    executed[f] := 0;
    completed[f] := false;
  endfor;
end;

-- One clock. The arriving frame is chosen by the requester; arrival = NF
-- means no frame this cycle. finish chooses whether the queue head's write
-- response returns this cycle.
ruleset arrival: 0..NF do
  ruleset finish: boolean do
    rule "clock"
      (arrival = NF | (arrival < sent & arrival + WIN >= acked) |
       (arrival = sent & sent < NF & sent < acked + WIN)) &
      (!finish | (queue_count > 0 & queue_age[0] = 1) | queue_count = 0)
    ==>
    var
      v: verdict_t;
      r: boolean;
      n_recv: array [psn_t] of boolean;
      n_done: array [psn_t] of boolean;
      n_cum: psn_t;
      n_cum_frame: count_t;
      head: frame_t;
      p: psn_t;
    begin
      n_recv := recv;
      n_done := done;
      n_cum := cum;
      n_cum_frame := cum_frame;

      -- Completion of the queue head
      if queue_count > 0 & finish then
        head := queue[0];
        n_done[psn_of(head)] := true;
        completed[head] := true;
        if queue_count = 2 then
          queue[0] := queue[1];
          queue_age[0] := queue_age[1];
        endif;
        undefine queue[queue_count - 1];
        undefine queue_age[queue_count - 1];
        queue_count := queue_count - 1;
      endif;
      for i: 0..QUEUE-1 do
        if i < queue_count then queue_age[i] := 1; endif;
      endfor;

      -- Walker: one PSN a cycle over completed frames
      if done[cum] then
        n_recv[cum] := false;
        n_done[cum] := false;
        n_cum := (cum + 1) % PSN_MOD;
        n_cum_frame := cum_frame + 1;
      endif;

      -- Stage 1 result moves to stage 2
      if s1_valid then
        r := s1_recv;
        if BYPASS & s2_valid & s2_accept & psn_of(s2_frame) = psn_of(s1_frame) then
          r := true;
        endif;
        v := classify(psn_of(s1_frame), s1_cum, r, s1_done);
        if v = V_ACCEPT then
          assert executed[s1_frame] = 0 & !completed[s1_frame] "a frame accepted again";
          assert queue_count < QUEUE "execution queue overflows";
          queue[queue_count] := s1_frame;
          queue_age[queue_count] := 0;
          queue_count := queue_count + 1;
          executed[s1_frame] := executed[s1_frame] + 1;
          n_recv[psn_of(s1_frame)] := true;
        elsif v = V_DUPLICATE then
          assert completed[s1_frame] "a frame answered as a duplicate before it completed";
        elsif v = V_OUT then
          assert s1_frame < cum_frame "a new frame dropped as out of window";
        endif;
        s2_valid := true;
        s2_frame := s1_frame;
        s2_accept := (v = V_ACCEPT);
      else
        s2_valid := false;
        undefine s2_frame;
        undefine s2_accept;
      endif;

      -- Stage 1: read the table as it stands this cycle
      if arrival < NF then
        if arrival = sent then sent := sent + 1; endif;
        s1_valid := true;
        s1_frame := arrival;
        s1_cum := cum;
        p := psn_of(arrival);
        s1_recv := recv[p];
        s1_done := done[p];
      else
        s1_valid := false;
        undefine s1_frame;
        undefine s1_cum;
        undefine s1_recv;
        undefine s1_done;
      endif;

      recv := n_recv;
      done := n_done;
      cum := n_cum;
      cum_frame := n_cum_frame;

      -- The requester sees the ACK PSN at once
      acked := cum_frame;
    end;
  endruleset;
endruleset;

invariant "a frame executes at most once"
  forall f: frame_t do executed[f] <= 1 endforall;

invariant "the ACK PSN passes only completed frames"
  forall f: frame_t do f < cum_frame -> completed[f] endforall;

invariant "the ACK PSN follows the frame count"
  cum = cum_frame % PSN_MOD;

liveness "every frame can complete"
  cum_frame = NF;
