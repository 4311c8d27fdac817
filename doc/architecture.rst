Meadowlark-RMA microarchitecture
================================

The engine runs on one clock with one synchronous reset. Only slot numbers
move between the ring front end, the issue window, the packer and the commit
unit. A WQE is held once, in an on-chip image of the submission ring indexed
by slot, with one copy per lane.

Block diagram
-------------

.. code-block:: text

                 AXI4-Lite
                     |
                 +---v----+   cfg, peer table, counters
                 | regs   |-----------------------------------------+
                 +---+----+                                         |
                     | SQ tail                                      |
   +---------+   +---v------+   +--------+   +--------------+       |
   | memory  |<--| sq_fetch |-->| decode |-->| issue_window |       |
   | port    |   +---+------+   +--------+   +--+-------+---+       |
   | (axi)   |       | image writes              | append| trk      |
   |         |   +---v------+                +---v----+  |          |
   |         |   | wqe_store|<---------------| packer |  |          |
   |         |<--+----------+  payload reads | queues |  |          |
   |         |<------------------------------| sched  |  |          |
   |         |                               | form   |  |          |
   |         |                  frame descr. +-+----+-+  |          |
   |         |          +-------------+        |    |    |          |
   |         |          | reliability |<-------+    |REQ v          |
   |         |          +--+-------+--+ walks       |  +--------+   |
   |         |   done      |       ^                |  | commit |---+
   |         |   +---------+       | ACK fields     |  +---+----+
   |         |   |  (to commit)    |                v      | CQEs
   |         |   |          +------+-----+      +--------+ |
   |  RX  ---+---+--------->| rx_parser  |      | tx_arb |-+--> TX
   |         |              +--+------+--+      +--------+
   |         |   PUT writes    |      | RESP     ^   ^ RESP
   |         |<----------------+      v          |   |
   |         |            +---------+ +---------+|  ++----------+
   |         |            |responder| |resp_land||  |resp_build |
   |         |<-----------+---------+ +---------+|  +-----------+
   +---------+   GET data, CQEs        ACK requests

Lanes
-----

Each port has a lane (``mr_lane``): its WQE image copy, packer and TX
scheduler, reliability engine, RX parser, receive window, responder, RESP
builder, RESP landing, TX arbiter and memory port. The register file, the
fetcher, the decoder, the issue window and the commit unit are shared. In
the large build, all traffic between this node and peer p uses lane
``(p ^ node_id) & 1``, in both directions, and the credit windows, the
atomic lock table and the replay cache are shared as well (see Large
build). This release builds one lane.

Units and their contracts
-------------------------

Every valid/ready pair follows the AXI rule: a transfer happens in a cycle
where both are high, and once valid is high the payload and valid hold until
the transfer. Ports without a ready signal are pulses that the receiver must
take in the cycle they are high.

Register file (``mr_regs``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Decodes the AXI4-Lite port and holds the configuration. The counters, the
key table and the peer table are blocks of their own, each written from the
applied write and read through the shared two-stage read channel:

=====================  ========================================================
Block                  Holds
=====================  ========================================================
``mr_reg_counters``    50 saturating event counters and six 64-bit byte
                       counters
``mr_reg_keys``        the 16 key windows, exported whole on ``key_*``
``mr_reg_peers``       peer states, pending requests, their scan, and the two
                       copies of the peer MAC and IP RAM
=====================  ========================================================

``sq_ring_reset`` and ``cq_ring_reset`` pulse for one cycle on a write of
SQ_SIZE and CQ_SIZE. ``cnt_inc`` has one bit per counter index, and each bit
of an event counter adds one in that cycle. MEM_ERRORS ignores its bit and
adds ``cnt_mem_errors`` (0 to 2) instead. Because a count of two could carry
past all ones, MEM_ERRORS is set to all ones on a count when its top 31 bits
are ones, which keeps the saturation test to one AND beside the add.
``cnt_bytes`` adds up to 8,191 bytes a cycle to each byte counter. A byte
counter adds into its low word and carries into the high word a cycle later,
so a read of the low word captures the high word with that carry added, and
the pair read is always one value. ``irq_event`` from commit sets
IRQ_STATUS[0].

Each lane gathers its events into a 64-bit ``cnt_inc``, the 2-bit
``cnt_mem_errors`` and six 13-bit ``cnt_bytes`` lanes, and every event leaves
its unit from a register:

=========================  ====================================================
Unit                       Events
=========================  ====================================================
``mr_rx_check``            receive drops and RX_FRAMES, from stage e5
``mr_rx_deliver``          window results, and RX_PEER_DOWN or RX_BAD_EPOCH of
                           a stored frame dropped by the second source check,
                           both registered in ``mr_rx_parser``
``mr_rx_parser``           RX_REQ, RX_RESP, RX_ACK, RX_THROTTLE and the length
                           of each accepted frame, a cycle after the verdict,
                           in the same cycle as RX_FRAMES
``mr_tx_arb_beat``         TX_REQ, TX_RESP, TX_ACK, TX_THROTTLE and the frame
                           length (IPv4 total length + 14, taken with the
                           first beat), a cycle after the last beat
``mr_rel_ack``             RX_BAD_ACK, and RX_ACK_UNSENT or RX_ACK_RETIRED from
                           bit 23 of the ACK PSN minus the sent PSN
``mr_rel_retx``            RETX_TIMEOUT or RETX_SACK as the packer takes a
                           frame, the cause kept with the offer
``mr_reliability``         RETRANSMITS as the first beat of a frame sent again
                           is reported
``mr_axi_port``            the MEM_ERRORS count on ``cnt_mem_errors``, one for
                           each R beat and B response other than OKAY that
                           the master takes, a cycle after the handshake
=========================  ====================================================

The lane routes the frame length to the byte lane of the frame's type, and
the byte counter adds it to its low word, so no stage holds more than one
32-bit add. ``mr_lane_counters_chk`` checks that every accepted frame has
one type, that bytes come only with their frame, that each bad ACK PSN lies
on one side, that no more frames are sent again than were handed on, and
that the MEM_ERRORS count equals the errors of the master's previous cycle.

A key word is written in the cycle that ``bvalid`` rises, so a WQE that the
decoder takes in the cycle of the B handshake or later is checked against
it, two cycles ahead of the specification's limit.

Peer state changes are reported as one-cycle pulses: ``peer_open_*`` when a
peer enters UP (units clear their per-peer state for it: PSNs, windows,
credits), and ``peer_down_*`` when a peer enters DOWN from UP (the packer
flushes its queue, reliability completes its open frames). Two changes never
pulse in the same cycle. ``hw_down_*`` requests DOWN from the hardware.
``peer_busy`` is the OR of every lane's per-peer activity and of the issue
window's ``peer_held``. A request to leave DOWN waits until the peer's bit
is low. ``peer_addr_index`` selects
the peer whose MAC and IP appear on ``peer_addr_mac`` and ``peer_addr_ip``
in the next cycle.

Fetcher (``mr_sq_fetch``)
~~~~~~~~~~~~~~~~~~~~~~~~~

Keeps a fetch count between SQ_HEAD and SQ_TAIL and reads whole beats with
read ID 0 (so they return in order), in bursts that stop at a 4 KB boundary
and at the ring's end. It writes every returned beat to the WQE images:
``img_wr_slot`` is the slot of the first block in the beat and
``img_wr_block_en`` marks the blocks that belong to the ring window (below
the tail). It walks the BLOCKS fields to find header blocks, taking an
invalid BLOCKS (0 or above 4) as 1, and hands a header to the decoder on
``m_wqe_*`` only after every block of that WQE is in the image. One header a
cycle. It never fetches a block beyond SQ_HEAD + size, and it restarts from
SQ_HEAD when ``sq_ring_reset`` pulses.

WQE image (``mr_wqe_store``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Four banks by slot modulo 4 (eight in the large build), each 1R1W, so a beat
of consecutive blocks writes disjoint banks and a WQE of four blocks reads in
one access. Read port 0 returns the four blocks from the slot, block k of the
WQE in ``rd0_rdata[k*256 +: 256]``, with slots taken modulo the ring size.
Port 1 returns the header block only. Each port accepts one read a cycle when
ready, and ``rdN_rvalid`` rises exactly two cycles after the accepted
request, in request order. Port 1 has priority when both want the same bank.

Decoder (``mr_wqe_decode``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Applies the validation of doc/interface.rst, one WQE a cycle. Checks 1 to 9
are decided as the header is taken, except the wrap of RADDR + LENGTH, whose
carry is added in the next cycle. Check 10 runs in ``mr_key_check``, which
samples the key table as the header is taken and gives its verdict
``MR_KEY_CHECK_LATENCY`` (2) cycles later, with no backpressure:

=====  ==============================================================
Stage  Key check step
=====  ==============================================================
1      select the window by LKEY[3:0], compare tag and rights, and
       take LADDR − base (low word), length − LENGTH and base + length
       (low word)
2      the high words of LADDR and base are equal, or one apart when
       the low word borrowed, the offset is at most length − LENGTH,
       and the window does not end past 2\ :sup:`64`
=====  ==============================================================

The decoded WQE and its status go straight to ``m_dec_*`` when the result
FIFO (four entries) is empty, and wait in it otherwise. A header is taken
only while fewer than four WQEs are accepted and not yet handed on, so the
key check never meets a full FIFO. ``m_dec_blocks`` is the number of blocks
the WQE occupies, as the fetcher took it. ``m_dec_status`` is OK or the
first failing check. ``cnt_wqe_error`` pulses once per failing WQE, and
``cnt_wqe_bad`` has one bit per status, BAD_OPCODE to BAD_LKEY, for
counters 32 to 40.

The RX walk reuses ``mr_key_check`` for the record key checks (see RX
parser).

Issue window (``mr_issue_window``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Takes decoded WQEs in ring order. Every accepted WQE is reported once on
``trk_*`` to commit. A NOP or failed WQE has ``trk_done`` set with its
status and is not dispatched. Every other WQE is appended to the lane queues
on ``m_app_*`` in ring order.

Fence epochs are tagged modulo 4. A WQE with FENCE set starts epoch e + 1,
where e is the epoch of the WQE before it. ``epoch_cur`` is the released
epoch: frames of that epoch may be sent. Dispatch runs one epoch ahead: WQEs
of ``epoch_cur + 1`` are appended, and a WQE of ``epoch_cur + 2`` stalls the
decoder. ``fence_waiting`` is high while a WQE of ``epoch_cur + 1`` has been
accepted. ``form_next_ok`` is high when every dispatched request of
``epoch_cur`` has been formed into a frame, so formation may take records of
the next epoch. The window counts, per epoch, requests dispatched and not
formed (decremented by ``formed_*``) and requests dispatched and not retired
(decremented by ``retired_*``). ``epoch_cur`` advances when the next epoch
has started and the current epoch has nothing unretired. Counters never
underflow.

A dispatched WQE is offered on ``m_app_*`` in the cycle it is taken while
the 2-entry append FIFO is empty, and waits in the FIFO otherwise.
``s_dec_ready`` depends on the FIFO's own room only, so the bypass adds no
path from ``m_app_ready`` back to the decoder.

A WQE that passed the decoder's peer check can still wait in the decoder
(up to four) or in the append FIFO when its peer goes DOWN. The lanes do not
see it yet, so the window keeps a 4-bit count for each peer of the WQEs that
passed the check and have not left, either to the lane queues, where the
flush completes them with PEER_DOWN, or as failed WQEs. The decoder reports
each such WQE a cycle after it takes it (``peer_hold_*``) and marks it with
``s_dec_held``, which travels with it through the FIFO. The leaving WQEs are
registered before they are counted, and ``peer_held`` is the count's nonzero
flag ORed with the decoder's report, so a peer stays busy from the cycle
after its WQE passed the check until the cycle after the WQE reaches the
lane queue, where the queue's own flag has taken over. A WQE taken after
the DOWN sees the peer DOWN and is not counted, and traffic to other peers
never holds a request to leave DOWN back.

Atomics take a 16-bit sequence number in ring order (``m_app_aseq``). An
atomic waits while 32 atomics are dispatched and not committed;
``atomic_commit`` pulses once for each CQE of an atomic that passed
validation. A failed atomic was never dispatched and pulses nothing.

Packer (``mr_packer``)
~~~~~~~~~~~~~~~~~~~~~~

Contains the per-peer queues, the scheduler, formation, payload fetch and
the REQ frame stream.

* Queues are linked lists of slots in a next-slot RAM with two copies: one
  for formation, one for walks by reliability. Both are written from an
  append FIFO, one append a cycle. Each slot's opcode, length, epoch and
  atomic sequence are kept beside the next pointer. ``s_app_ready`` is held
  low while 128 slots (``QUEUE_LIMIT``) wait unformed for open destinations
  (``peer_up`` and ``rel_window_open`` set), counting the append FIFO as
  open. With unbounded queues, the 64-record frames of a 16-peer load mixed
  the requests of two doorbells, both episodes completed together and the
  ring ran dry while the host refilled it (74.5% of the wire rate against
  92.0% with the bound, ``top_rate_steady_s1``).
* The open count is a register that appends and pops move by one. A scan
  visits one destination a cycle, samples its open state into a register of
  its own and, when the sampled state changes, adds or takes away that
  destination's queue count. Appends and pops of a destination whose
  sampled state is closed leave the count alone. Slots queued for a closed
  destination therefore never hold up dispatch to the others, and a change
  of state is counted within 33 cycles.
* The scheduler finds eligible peers: queue non-empty, peer UP,
  ``rel_window_open`` set, no frame of the peer in formation or waiting to
  be pushed to reliability, and a full frame queued, the hold timer expired
  or ``fence_waiting`` high. DRR with quantum ``cfg_drr_quantum`` picks one.
  ``rel_window_open`` counts a frame from the cycle after its push, so a
  peer is held until then, and a peer never gets more frames than its
  window allows. The peer whose turn it is keeps it across that wait and
  across picks that formation aborts for payload buffer room
  (``abort_room``), so the scheduler picks no other peer meanwhile. Any
  other abort ends the turn and marks the peer blocked (``blocked_reg``)
  until it forms a frame, its queue empties or it opens. A blocked peer
  keeps its deficit and is still picked in its order, but rounds leave it
  out, so its credit never holds off a round that the other peers need. A
  round adds to every ready peer's deficit in one cycle, which keeps small
  quanta from costing a cycle per peer and round.
* Formation pops the chosen peer's queue one slot a cycle, reads the WQE
  image, and stops before a record that would exceed 64 records, the MTU
  budget of REQ data or of response data, the peer's response credit, or
  that belongs to another epoch. The first record of a frame is exempt from
  the MTU budget, which then saturates at zero, so a record validated
  before MTU was lowered still leaves. Records of ``epoch_cur + 1`` are taken only
  while ``form_next_ok`` is high. Each frame is reported on ``formed_*``
  (its epoch and record count) and pushed to reliability on ``m_frm_*``. The
  frame's PSN is ``m_frm_psn`` in the cycle of the push.
* PUT payload is read with IDs from a pool of ``RD_TAGS`` tags and realigned
  into the payload buffer, which holds each frame body as it will be sent:
  record headers and padded data. Inline data comes from the WQE image.
* A frame is offered to the TX arbiter on ``m_frame_*`` when all its data is
  present and its epoch equals ``epoch_cur``. Frames are offered in
  formation order. ``m_frame_bytes`` is the body length (records only).
  The body follows on ``m_body_*``, from body byte 0 in bits 7:0 of the
  first beat, ``m_body_last`` on its last beat.
* Response credit: a per-peer count of GET and atomic records formed and not
  retired, at most ``RESP_CREDIT``. The count is taken when a frame closes
  and ``credit_ret_*`` gives it back when the frame retires. Returns of
  frames formed before ``peer_open_*`` are ignored after it: the open moves
  the peer's count into a stale count and clears it, and each later return
  is taken from the stale count while that is non-zero. This is exact
  because a peer opens only when every frame of its old session has reached
  the retire queue of reliability, which returns credit in retire order, so
  the returns of one session all arrive before those of the next.
* On ``peer_down_*`` the peer's queued slots are formed into flush frames
  (``m_frm_flush`` set) that carry no data, take no PSN and are never sent.
  Reliability completes their slots with PEER_DOWN. Unsent frames of the
  peer are dropped from the payload buffer, and their descriptors are
  completed by reliability.
* The walk port returns ``s_walk_count`` slots from ``s_walk_slot`` along
  the queue's links, one a cycle, the last with ``m_walk_last``.
* ``peer_tx_busy`` marks peers with a queued slot, an unsent frame, an
  outstanding payload read or a frame waiting to be sent again.

Frames sent again (``mr_tx_retx``) are rebuilt from their slots and the WQE
image through the same record writer and payload fetch as new frames. The
packer takes one ``s_retx_*`` request at a time, while the spare region is
free. The walk port of the queues serves retire walks and retransmit walks
in turn, one walk at a time, and reads a copy of the side RAM at the walk
address, so each walked slot comes with its opcode, length, epoch, atomic
sequence and REQ units. Records are laid out from unit 0 of the spare
region and carry frame number 32, one past the frame table, which sends
their header writes and payload reads to two spare banks. A marker closes
the frame as for a new one. New records can be split around the records of
a frame sent again, because each record names its frame. The frame stream
(``mr_tx_out``) pulses ``retx_fetched`` in the first cycle in which the spare
frame has every record and every payload beat in the buffer, which ends the
build hold in reliability.

=====================  =========  ============================================
Spare region           Value      Reason
=====================  =========  ============================================
Size                   80 rows    one body of 5,120 bytes (64 records of
                                  16 bytes and 4,096 bytes of data)
Banks                  2 x 40     ``fakeregfile_64x64`` tiles, 8 macros each
Read address copies    2          one a spare bank, beside the two of the
                                  main banks
=====================  =========  ============================================

At each frame boundary the REQ stream offers a complete spare frame before
the head of the frame table, with ``m_frame_retx`` set and the PSN, record
count and length of the request. Its epoch is not checked, because the frame
was sent once. It takes no PSN, pushes no descriptor and changes neither the
formed counts nor the response credit. If its peer is seen DOWN in any cycle
between the request and the offer, it is dropped at the boundary instead,
even if the peer is UP again by then. The region is free again once the
frame's last body row is read or the frame is dropped.

Reliability (``mr_reliability``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Holds per peer the next PSN, the sent PSN, the base PSN (oldest unretired)
and a ring of 256 frame descriptors indexed by PSN mod 256: state (free,
open, answered, retired), head slot, record count, response records,
response flag, epoch. ``rel_window_open[p]`` is high when next PSN − base
PSN is below 255 and below the peer's credit window.

* ``s_frm_*``: a formed frame takes ``next_psn[peer]`` (shown on
  ``s_frm_psn``) and is stored open. A flush frame takes no PSN and is
  retired at once with PEER_DOWN.
* ``s_sent_*`` from the TX arbiter: the MAC has taken the first beat of a
  REQ frame (``s_sent_retx`` set for a frame sent again). A new frame moves
  the peer's sent PSN to ``s_sent_psn`` + 1, and a frame sent again pulses
  ``cnt_retransmit``. Only frames below the sent PSN are acknowledged,
  answered, timed out or sent again, so a frame held behind a fence is none
  of these.
* ``s_ack_*``: the ACK PSN and SACK bitmap of every accepted frame. An ACK
  PSN outside [base, sent] is counted (``cnt_bad_ack``) and ignored. SACK
  bits at or above the sent PSN are cleared and the ACK is counted once,
  while the rest of it still acts. Open PUT-only frames below the ACK PSN or
  with a SACK bit retire. Only a move out of open acts. ``s_ack_throttle``
  on an accepted ACK halves the peer's credit window, at most once a
  credit period.
* ``s_rchk_*``: a RESP for an open sent frame with response records moves it
  to answered and ``rchk_ok`` is 1; otherwise ``rchk_ok`` is 0 and
  ``cnt_dup_resp`` or ``cnt_stray_resp`` pulses. ``rchk_rvalid`` rises with
  the result, in request order.
* ``land_done_*``: the RESP of an answered frame has landed; it retires.
* Retiring a frame walks its slots through the packer's walk port and sends
  each on ``m_done_*`` with OK, PEER_DOWN or RETRY_EXCEEDED, then reports
  the frame's epoch and count on ``retired_*`` and its response records on
  ``credit_ret_*``. The base PSN advances over retired descriptors.
* On ``peer_down_*`` every open frame of the peer retires with PEER_DOWN, or
  with RETRY_EXCEEDED when the engine itself asked for the DOWN. Answered
  frames finish normally. ``peer_open_*`` clears the peer's PSNs, ring,
  retry count, deadline and credit window.
* ``m_retx_*`` to the packer: send again the frame ``m_retx_psn`` of
  ``m_retx_peer``, whose slots are ``m_retx_count`` slots from
  ``m_retx_head_slot`` along the walk copy of the next-slot RAM.
  ``retx_fetched`` from the packer ends the build hold of the frame taken
  last (see Retransmission).
* ``hw_down_*``: a one-cycle request to put a peer DOWN at its retry limit.
  The register file makes the peer DOWN and answers with ``peer_down_*``.
* ``peer_answered_busy`` marks peers with an answered frame, a pending or
  running down scan, or a down-scan read in flight. It also marks every
  DOWN peer while the retransmit unit holds a round, a read, an offer or a
  build hold, so that a frame of the old session is never offered or built
  after the peer reopens.
* ``resp_held`` is high while frames with responses of ``epoch_cur`` are
  outstanding. The lane holds ``form_next_ok`` low meanwhile, so that a PUT
  after a fence never reads its payload before an earlier GET has landed in
  the same buffer.

``mr_reliability`` connects these modules:

===================  =========================================================
Module               Contents
===================  =========================================================
``mr_rel_ring``      descriptor RAM, per-peer PSNs and counts, landing FIFO,
                     and the read pipeline that RESP checks, landings, ACKs,
                     retransmit reads, down scans and base advances share
``mr_rel_ack``       ACK engine (range check, cumulative walk, SACK bits, fast
                     retransmission rounds) and the cumulative pointer of
                     each peer
``mr_rel_retx``      expiries, retry counts, deadline requests, the fast
                     retransmission rate, the round queue, ``m_retx_*``
                     and the build hold
``mr_timer_wheel``   one deadline per peer
``mr_rel_credit``    the credit window of each peer
``mr_rel_retire``    retire queue, slot walks, ``retired_*``, ``credit_ret_*``
                     and ``resp_held``
===================  =========================================================

Read pipeline
^^^^^^^^^^^^^

Every descriptor access goes through one read pipeline of four stages:
request, read, wait and decision. Requests are granted in this order: RESP
checks, landings, ACK reads, retransmit reads, down scans and base advances.
A formed frame writes its descriptor while the decision stage is empty. The
descriptor RAM registers its inputs, so read data returns two cycles after
the request and a write lands a cycle after it is made. The pipeline keeps
the writes made in the read cycle and in the cycle after, and the decision
stage takes the newer of them over the RAM data. The distance from the base
and the outstanding and sent counts are taken in the wait stage, from the
state of that cycle. A retire queue entry is reserved for every read in
flight.

An ACK is checked in the cycle after its handshake. The first frame of its
cumulative walk is read in that cycle, so that a lone frame completes 16
cycles after the ACK's last beat. The walk then reads one frame a cycle, and
the SACK bits one a cycle after it.

Retransmission
^^^^^^^^^^^^^^

``mr_rel_retx`` asks the timer wheel to arm a peer's deadline when a new
frame is sent while the base equals the sent PSN, when the base advances and
sent frames remain, and after each timeout. It disarms the deadline when the
base advances onto the sent PSN, and at peer open and down. Requests wait in
a pending arm bit and a pending disarm bit per peer, and a later request
replaces an earlier one of the same peer. In one cycle, open and down win
over an arm, and an arm wins over the disarm of a base advance. One arm and
one disarm go to the wheel a cycle.

An arm from a send or a base advance is a probe when ``cfg_probe`` is not
zero and is less than ``cfg_rto`` (a registered comparison). A pending probe
bit per peer goes with the pending arm bit, and the arm carries
``cfg_probe`` instead of ``cfg_rto`` to the wheel on ``arm_time``. A second
bit per peer records that the deadline in the wheel is a probe, and the
expiry stage takes it with the expiry.

At an expiry the unit pulses ``cnt_timeout`` and compares the peer's retry
count with ``cfg_retry_limit``. At or above the limit it pulses
``hw_down_*`` and marks the peer, so that the down scan retires its open
frames with RETRY_EXCEEDED. Below the limit it rearms the deadline and queues a read of
the base frame. The read sends the frame again only when it is still open
and below the sent PSN, and only then does the retry count rise. Every base
advance clears the count. The expiry of a probe pulses ``cnt_timeout`` but
skips the limit, rearms with ``cfg_rto`` and queues its read with a probe
flag. The flag of the read in flight is kept until its result returns, and
a result with the flag leaves the retry count alone.

An ACK that passes the range check with SACK bits left after the mask
starts a fast round unless its peer is blocked. The round marks the frame at
the ACK PSN and every frame below the highest SACK bit whose own bit is
clear, and blocks the peer. A sweep visits one peer a cycle and unblocks it
once ``cfg_rto`` cycles have passed since its round, in two stages of one
subtraction and one comparison each, so a peer of the small build is
unblocked at most 34 cycles late. A fast round leaves the retry count alone.

Timeout reads and fast rounds share a queue of four rounds. The head round
steps one PSN a cycle and issues a descriptor read for each marked PSN. The
read is issued only while the packer can take a frame (``m_retx_ready``,
registered) and no read, offer or build hold is outstanding, so there is one
read at a time. Its decision is the check of the copy. A frame that is
open, below the sent PSN and of a peer that is UP is offered on
``m_retx_*`` in the next cycle, which also raises the retry count of a
timeout. Every other result is dropped and counts nothing. The packer takes
the offer at once, because nothing but a retransmission makes it busy, and
a frame once offered stays until it is taken.

The decision that offers a frame also sets the build hold with the frame's
head slot. When ``mr_rel_retire`` takes a retired frame with that head slot
while the hold is set, it parks the frame in a register of its own and walks
the retires behind it, so none of the frame's done slots reaches the commit
unit and its WQEs cannot complete, while the retire queue still drains for
the ring's landings, which have no ready and need room in it. The parked
frame is walked first once the hold no longer names it. A head slot names
one frame, because a slot is reused only after its WQE completes, and one
copy is held at a time, so one parked frame is enough. The
packer pulses ``retx_fetched`` once the spare frame is complete in the payload
buffer. By then every WQE image of the copy has been read and every payload
read has returned its data, and the pulse clears the hold. The pulse does not
come when the payload fetch passes the last read on, because the memory
port may still hold that read address while the bus is not ready, and a CQE
write could then overtake it. A
retirement of the frame is decided in the same decision stage, one cycle
after the check at the earliest, and it reaches the retire walker in that
cycle at the earliest, while the hold is visible from the cycle after the
check. A copy whose
frame retires, is answered or goes DOWN under the hold is still built, and
its frame completes when the hold ends.

Timer wheel and credit window
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``mr_timer_wheel`` holds one deadline per peer in two levels of 64 slots,
the first of 16 cycles a slot and the second of 1,024. ``arm_*`` sets the
peer's deadline to ``cfg_rto`` cycles from now and replaces an earlier one,
``disarm_*`` clears it (an arm of the same peer in that cycle wins). A
deadline is presented once on ``m_exp_*``, no earlier than ``cfg_rto`` and
no later than ``cfg_rto`` + 128 cycles after the arm while ``m_exp_ready``
is high. Each slot holds a bit per peer, a level-two slot moves its peers
into the first level when it comes round, and due peers wait in a pending
vector that is served one a cycle.

=================  ===  ============================================
Port               Dir  Meaning
=================  ===  ============================================
``cfg_rto``        in   [23:0] time to the deadline, taken with the arm
``arm_valid``      in   set the deadline of ``arm_peer``
``arm_peer``       in   [PEER_W-1:0]
``disarm_valid``   in   clear the deadline of ``disarm_peer``
``disarm_peer``    in   [PEER_W-1:0]
``m_exp_valid``    out  ``m_exp_peer``'s deadline has passed
``m_exp_ready``    in   expiry taken
``m_exp_peer``     out  [PEER_W-1:0]
``wheel_idle``     out  no deadline armed or pending
=================  ===  ============================================

``mr_rel_credit`` keeps the credit window of each peer (9 bits, 1 to 256)
on ``credit_window`` (peer p in bits ``[9p +: 9]``). ``peer_open_*`` sets it
to ``cfg_credit_max`` (0 acts as 1, above 256 as 256). A quiet bit per
peer is set at every tick and at ``peer_open_*``, and cleared by
``throttle_valid``. A throttle halves ``throttle_peer``'s window (at least
1) only while its quiet bit is set, so the window halves at most once per
period. A tick every ``cfg_credit_period`` cycles grows by one every window
whose quiet bit is still set, up to ``cfg_credit_max``.

=====================  ===  ============================================
Port                   Dir  Meaning
=====================  ===  ============================================
``cfg_credit_max``     in   [8:0]
``cfg_credit_period``  in   [15:0] cycles a tick
``peer_open_valid``    in   reset ``peer_open_index``'s window
``peer_open_index``    in   [PEER_W-1:0]
``throttle_valid``     in   an accepted frame with THROTTLE set
``throttle_peer``      in   [PEER_W-1:0]
``credit_window``      out  [9*NUM_PEERS-1:0]
=====================  ===  ============================================

RX parser (``mr_rx_parser``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Writes each frame into a buffer of ``RX_BUF_BYTES`` while checking it, and
after the last beat commits or drops it as doc/interface.rst describes, with
one ``cnt_inc`` bit per reason. For a committed frame it then:

* checks again, before each of the steps below, that the source is UP and
  that the frame's epoch equals the peer entry's, and otherwise skips the
  step and drops the frame (RX_PEER_DOWN or RX_BAD_EPOCH),
* sends the ACK fields to reliability on ``m_ack_*`` (every frame type),
* for a REQ, asks the receive window on ``m_cls_*`` and keeps the frame if
  the result is accept (``m_req_dup`` = 0) or duplicate (``m_req_dup`` = 1),
* for a RESP, asks reliability on ``m_rchk_*`` and keeps the frame if
  ``rchk_ok``,
* drops ACK frames after their fields are sent.

Kept frames leave in arrival order: REQ frames on ``m_req_*`` to the
responder, RESP frames on ``m_resp_*`` to the landing unit. The descriptor
handshake comes first, then the body from body byte 0 (frame offset 64) in
bits 7:0, ``*_body_last`` on the last beat. ``throttle`` is high while the
committed frames in the buffer hold more than ``cfg_rx_throttle`` bytes. A
frame that is still arriving does not count, so a dropped frame never sets
THROTTLE in a frame that the engine sends.

The parser is made of four modules:

=====================  =====================================================
Module                 Contents
=====================  =====================================================
``mr_rx_parser``       beat count, body delay line, frame buffer and its
                       pointers, ``tready``, the THROTTLE level and the
                       counter events
``mr_rx_check``        header beat, IPv4 checksum, field and length checks,
                       and the verdict of each frame
``mr_rx_walk``         record walk of the body and the record key checks
``mr_rx_deliver``      committed frame queue, second source check, window
                       and RESP checks, and the output of descriptors and
                       bodies
=====================  =====================================================

The header beat is held in ``mr_rx_check`` as it arrives, and its ten IPv4
header words are reduced by carry-save adders to two 20-bit words in the
same cycle. In the next stage (h2) every field check has its flag. Each
stage holds at most one add or compare of up to 48 bits on its path:

=====  ===================================================================
Stage  Work
=====  ===================================================================
h2     destination MAC and EtherType, IP version, protocol and destination,
       UDP port, transport version, type, destination node and NAK code,
       source range, lane, UP and epoch of the source, IP total length +
       14, UDP length + 34, sum of the checksum words
h3     checksum carry fold
e1     bad-FCS flag, beat index and byte count of the last beat
e2     frame and body length, too short or too long
e3     header flags taken beside the lengths
e4     IP and UDP lengths against the frame length, checksum against
       0xFFFF, record walk against the record count, count of at most 64
e5     first failing check in the specified order, verdict and counter bits
=====  ===================================================================

The h stages count from the header beat, the e stages from the last beat.
For a one-beat frame, whose header beat is its last, e3 takes the h2 flags
and e4 the h3 fold at the clock edge at which the next frame's header can
first replace them. The walk takes the frame type from the held header with
the same margin, so none of these stages can move by a cycle alone.

Body beats pass a delay line of four cycles before their buffer write, so
that the verdict of a frame (e5) lands before the first row of the next frame
is written. A drop moves the write pointer back to the commit pointer, which
frees the frame's rows, and a commit moves the commit pointer over them and
queues the frame's descriptor for ``mr_rx_deliver``. Nothing else sees a
frame before its commit.

The descriptor of a committed frame carries its epoch. ``mr_rx_deliver``
compares it with the source's entry at the head of the committed frame
queue, whose output is a register, so the check adds one 8-bit compare
behind the peer select and no cycle. A step whose valid is already high
stays offered until its ready, even when the source changes meanwhile. So
that the source cannot reopen under it, ``src_busy`` marks the source while
such a step waits, and counts each source's REQ frames from the window check
until they are offered to the responder, whose ``peer_req_busy`` takes over
in the cycle the count lets go. The vector is registered and joins the
lane's ``peer_busy``. A frame whose window or RESP check has been asked goes
on, so that its result keeps its frame. Otherwise a stale frame passes the
result queue as an ACK, which skips its rows. It leaves only in a cycle in
which ``mr_rx_check`` gives no verdict, so that the counters see at most one
frame outcome a cycle.

``mr_rx_walk`` reads the body from the first stage of the delay line. It
sizes every 16-byte granule as if it held a record header (the header and
the padded data), marks an opcode that the frame type does not carry and a
FADD or CAS whose LENGTH is not 8, and then follows the chain of headers
through the beat. At the last beat the chain must end exactly at the last
byte, on a whole granule. The walk's record count and error flag are ready
at e3.

The record key checks run beside the walk, so a frame of 64 GETs costs no
more cycles than its beats. Each of the four granules of a beat has its own
``mr_key_check``, fed from a register stage that holds the granule's RKEY,
RADDR, LENGTH (8 for an atomic), right and alignment flag as if it were a
header. The key table from the register file drives all four checks, and
its path into the first check stage is the parser's worst in layout. The chain marks which granules are headers and the index of each,
and these marks are delayed by the check latency to meet the results. In a
REQ frame, a header that fails its check or is a misaligned FADD or CAS sets
the frame's key-fail flag, and the first such header sets its record index.
The flag and index of a frame are ready when its verdict is valid at e5, and
they hold until the first body beat of the next frame is checked, so the
parser appends them to the committed descriptor at that edge. A frame
without a body would see the previous frame's flag, so its flag is cleared.

``mr_rx_deliver`` passes the flag and index with the classification request.
The window classifies a flagged frame as usual but does not mark a new one
received. Delivery then skips a new flagged frame like a dropped one and
counts it in RX_KEY_FAIL, while an executing, duplicate or out-of-window
frame is handled without regard to the flag. The record index is unused
until NAKs are built.

An ACK frame with NAK code 1 passes the checks and is processed as an ACK.
``m_ack_nak`` stays 0, because NAKs are not acted on in this release.

Receive window (``mr_rx_window``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Per source: ACK PSN, received and completed bitmaps of 256 frames, and a
count of accepted, uncompleted frames. ``s_cls_*`` classifies as
doc/interface.rst states (0 accept, 1 executing, 2 duplicate, 3 out of
window) and sets the received bit on accept, unless ``s_cls_key_fail`` is
set; ``cls_rvalid`` rises with the
result, in request order. ``cmp_*`` marks a frame completed and advances the
ACK PSN over the completed run, clearing the bits it passes. ``src_busy``
marks sources with an accepted, uncompleted frame.

TX does not read the bitmaps. Each source has a report register that holds
an ACK PSN and a SACK bitmap, and ``ack_rd_peer`` selects the source whose
report appears on ``ack_rd_*`` in the next cycle. An accept, a completion or
an advance marks its source stale, and a refresh pipeline takes one stale
source a cycle, round robin, so a stale source waits at most one cycle for
each source:

==========  ==============================================================
Stage       Work
==========  ==============================================================
pick        chooses the stale source after the last one taken
copy        registers the source's ACK PSN and its received and completed
            bitmaps
shift       rotates both bitmaps to start at the ACK PSN with a log
            shifter, and keeps the completed bits of ACK PSN + 1 to + 64
            and the received bits of ACK PSN to + 63
mask        marks the received, uncompleted bits (the received bit alone at
            the ACK PSN), clears every completed bit at or above the first
            of them by a 64-bit prefix OR, and writes the report
==========  ==============================================================

A report is the state of one cycle, so its ACK PSN and bitmap agree, and
the reports of a source are written in order and only move forward. A
change reaches the report four cycles after it reaches the window, at the
earliest. An open clears the report with the window and drops a refresh of
that source in flight. The copy is registered before the shift because
selecting and rotating the bitmaps in one cycle became the unit's worst
path in synthesis.

The ACK PSN advances a few cycles after a completion, and the report a few
cycles after that. ACK requests from the responder therefore pass through
the window (``s_ackreq_*``), which holds each one until the report of its
source covers every completion and advance and then passes it to the TX
arbiter (``m_ackreq_*``). An ACK built earlier would carry a stale ACK PSN,
and nothing would send a later one. Accepts do not hold a request, so that
a source that keeps sending still gets its ACKs. Such an ACK may carry a
report taken before the latest accepts.

A report can leave a completed PSN out, past the 64 SACK bits or behind a
received frame that has not completed, and the ACK then released cannot
cover that frame. The mask stage flags such a report (``ack_owed_reg``), and
the next advance of its source raises a request of its own. The frame that
fills the hole may carry GET or atomic records and raise no request, and the
header of its RESP can be bound before the advance over the run behind it
ends. A report whose frame at the ACK PSN has completed is not flagged,
because the advance that follows writes a newer one, so frames that complete
in order raise no extra requests.

Responder (``mr_responder``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Takes REQ frames from the parser and walks their records. PUT data is
written to RADDR with realignment and WSTRB, split at 4 KB boundaries (write
client 0). Each GET record becomes a response descriptor on ``m_desc_*``
(``m_desc_dup`` for a duplicate frame). A frame completes when every write
has its B response, in acceptance order. Each FADD and CAS record of an
original frame goes to the atomic unit on ``m_atom_*`` and becomes a
response descriptor as well, so the response record count covers GETs and
atomics. A frame completes when every write has its B response and the
atomic unit reports none of the frame's atomics outstanding. Completion
pulses ``cmp_*`` to the receive window, then either ``ack_req_*`` (frame
without response records) or a job on ``m_job_*`` naming the frame's source,
PSN and response record count. A duplicate frame writes nothing, executes no
atomic and completes at once in order.

``peer_req_busy`` marks a peer while its frame is offered on ``s_req_*``
and from then until the frame's ACK request is pulsed or its job is taken
on ``m_job_*``. It is a count per peer, registered before it leaves the
unit. A duplicate holds no entry of the receive window, and nothing in the
RESP builder before its descriptors are stored, so without this bit its
peer could reopen under it. Its descriptors would then be stored in the new
session and its RESP, with the old PSN, sent with the new epoch. A
duplicate job whose records all found the pool full would only be dropped
by the builder, but it too waited in the 4-entry job queue unmarked.

The responder is made of four modules:

=====================  =====================================================
Module                 Contents
=====================  =====================================================
``mr_req_walk``        body window of three beats and the record walker
``mr_put_write``       PUT write bursts with the 4 KB split, data
                       realignment and the B count of each frame
``mr_get_desc``        response descriptor queue, with the counts that show
                       when every descriptor of a frame has left
``mr_req_complete``    frame queue, in-order completion and the job queue
=====================  =====================================================

Atomic unit (``mr_atomic``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Executes FADD and CAS for the lane through read client 3 and write client 3.
Atomics arrive in walk order in a 4-entry queue. The head is taken into any
free one of eight contexts in the cycle it arrives there, whatever the state
of its lock, so a full set of eight contexts is the only thing that holds it
back. A context then waits for its lock, holds it while it executes and
releases it when it finishes.

The lock of an atomic is the hash of its word, RADDR bits 63:3 folded by XOR
into 6 bits (bit i is the XOR of address bits 3 + i + 6k). Two atomics on one
word always share a lock, and atomics on different words that share a hash
are serialized too. There is no lock table. When the head is taken, it
compares its hash with the hash of every other context and stores the
matches as its mask of older contexts of its lock. A finishing context
clears its bit in every mask. A context is granted its lock in the cycle
after its mask becomes empty, or at once when the mask is empty on arrival.
Atomics of one lock are therefore granted one at a time and in arrival
order, and the grant costs one 6-bit compare per context and an 8-input NOR.

===========  ==============================================================
State        Meaning
===========  ==============================================================
``FREE``     no atomic
``WAIT``     an older context of the same lock is held, mask not empty
``LOCKED``   lock granted, read not yet started
``READ``     read issued, value being formed
``WRITE``    new value ready for the write registers
``BRESP``    write issued, waiting for the B response
``DONE``     executed, waiting to write the replay cache and release
===========  ==============================================================

Locked contexts start their reads in round-robin order. Reads and writes
start only from empty AR, AW and W registers, which keeps the memory port's
ready signals off the issue paths, so at most one read starts every two
cycles.

The read returns a beat, from which the word at RADDR bits 5:3 is taken. The
new value is formed in two stages, the low 32 bits of the add and compare in
the first and the high 32 bits in the second. A FADD, or a CAS whose compare
holds, then writes one beat with an 8-byte strobe and waits for its B
response. A failed CAS writes nothing. A finished context writes the
original value and the sequence number to the replay cache, releases its
lock and reports its frame tag, one context a cycle.

The replay cache is a RAM of 32 entries for each of
the 32 sources, indexed by source and sequence number modulo 32, with 80
bits an entry (sequence and original value). Its read port serves the RESP
builder. ``frame_busy`` has one bit per responder frame tag, set while an
atomic of that frame is queued, waiting or executing. ``atomic_idle`` is
high when no atomic is queued, waiting or executing and nothing is on the
memory bus.

RESP builder (``mr_resp_build``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Stores descriptors, partitioned by source for originals (``RESP_CREDIT``
each) and in a small shared pool for duplicates. A descriptor of a duplicate
that finds the pool full is not stored, and the job of that frame then has
fewer records; the builder drops such a job and counts it. For each job, in
order, it reads the GET data (read client 2), builds the records and offers
a RESP frame on ``m_frame_*`` once all its data is present. The data chunk
of an atomic record is read from the replay cache while the record is set
up and is written with the record's pad chunk. It is zero when the entry
holds another sequence number. The record then passes the read engine
without a memory read. Descriptors are
freed when the frame has been sent.

``peer_resp_busy`` marks a peer while the store holds descriptors of it,
while the setup works on one of its jobs, and while one of its duplicate
jobs waits in the job queue or the queue of built frames. The last term is
needed because a duplicate whose records were all dropped holds no
descriptor. The setup's part is registered before it leaves the builder.

``mr_resp_build`` connects these modules and holds the RESP buffer banks and
the frame offer and body stream:

===================  =========================================================
Module               Contents
===================  =========================================================
``mr_resp_store``    descriptor RAMs of the partitions and the duplicate pool,
                     with their counts and pointers
``mr_resp_setup``    job queue, pool scan, record headers and pad chunks,
                     read commands and the queue of built frames
``mr_resp_read``     GET data reads and their realignment into the buffer
===================  =========================================================

RESP landing (``mr_resp_land``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Takes RESP frames from the parser, reads the WQE header of each record's
slot (image port 1) for LADDR, and writes the GET data there with
realignment (write client 1). When every write of the frame has its B
response it pulses ``land_done_*``. Atomic results go to commit on
``result_*``.

The record parser (``mr_land_parse``) reads the headers, issues the image
reads and fills the command, data and LADDR queues. The writer
(``mr_land_write``) prepares each record from these queues and streams its
data to memory. ``mr_resp_land`` itself keeps the frame queue, the AW queue,
the B count of each frame, the atomic results and in-order retirement.

TX arbiter (``mr_tx_arb``)
~~~~~~~~~~~~~~~~~~~~~~~~~~

Builds frame headers in a shared two-stage pipeline and chooses the class of
each frame at the frame boundary. ACK requests set a pending bit per peer.
The build stage takes one header a cycle, an ACK for a pending peer first,
then a RESP, then a REQ, each while its class holds fewer than four headers.
For each header it reads the peer's MAC and IP and computes the IPv4
checksum. Finished headers wait in one
four-entry queue per class, and a class whose queue is empty sends straight
from the build stage, so a lone frame's first beat leaves three cycles after
its descriptor is offered.

When the frame on the wire has loaded its last beat, the next frame is taken
from the highest class that claims the boundary. ACK claims it while a
request arrives, a peer is pending or an ACK header is in build or queued,
and RESP while a descriptor is offered or a RESP header is in build or
queued. A claiming class whose header is not yet built holds the stream
idle, which costs at most three cycles and keeps a long lower-class frame
from starting ahead of it. An ACK request therefore waits for the beats left
of the frame on the wire and at most four cycles, as ``doc/interface.rst``
states. Headers and bodies of one class leave in order, and the header and
body stream with no gap.

The ACK PSN and SACK bitmap are not kept with a header. They are written
into the first beat as it loads, from a register per peer that holds the
last ACK state read from the receive window (88 bits for each of 32
peers). The window is read for the header in the second build stage, and
in every other cycle for the peer of the next frame, so that a queued
header picks up later state. The value returns a cycle after the read and
is written to the peer's register, and a frame to the peer read in the
cycle before takes the returned value directly. Reads come in time order,
and the window's ACK state only moves forward while the peer is open, so
every frame carries ACK fields at least as new as those of any earlier
frame to its peer, even when it leaves after a newer ACK frame. The fields
follow the IPv4 header and the UDP checksum is zero, so the late write
changes no checksum.

An open (``peer_open_*``) writes ``OPEN_PSN`` and an empty SACK bitmap to
the peer's register, the state in which the receive window opens at the end
of the same cycle. A read issued in the open cycle, or landing in it, still
returns the old session's state, so it is neither written to the register
nor passed straight to a header. A frame to the opening peer does not load
its first beat in the open cycle, which costs that cycle. Every first beat
offered to the MAC after the open cycle therefore carries the new session's
state, including frames built or queued before the open. A first beat that
was already offered in the open cycle stays unchanged until the MAC takes
it, as the stream requires.

Each REQ descriptor carries ``s_req_retx`` through the build stages and
the queue. When the MAC takes the first beat of a REQ frame, ``m_sent_*``
reports its peer, PSN and retransmit flag in that cycle. The beat waits in
the output register, so the report follows ``m_axis_tx_tready`` with no
register between them. A frame cut by reset before its first beat was taken
is never reported.

A REQ frame whose peer is not UP (``peer_up``) when it reaches the frame
boundary is dropped instead of started. Its header leaves the class queue
and its body beats are taken from ``s_req_body_*`` and thrown away. The drop
needs no output slot, so it goes on while the MAC stalls, and ACK and RESP
frames can start while the body drains. The next REQ frame waits until the
body is gone. A frame whose first beat has loaded is sent whole, and a
dropped frame is never reported on ``m_sent_*``. ACK and RESP frames are
sent whatever the state of their peer.

``peer_busy`` marks each peer with a pending ACK, a header in build or
queued, or a frame in progress until the MAC takes its last beat. The lane
ORs it into its own ``peer_busy``, so a peer that went DOWN is not opened
again while TX still holds a frame of its old session. Such a REQ frame
reaches the boundary while its peer is still DOWN, and it is dropped.

Picking an ACK clears the peer's pending bit and marks the peer busy until
that ACK's first beat leaves. A busy peer is not picked again, so requests
that arrive while its ACK waits gather into one later ACK, which reads the
window after them. A request in the cycle its peer is picked keeps its bit.
Data frames carry the ACK fields of their peer but do not clear the bit,
because the state they carry can have been read before the request. In
the 512-bit build the header is exactly the first beat.

``mr_tx_arb`` connects two modules. The header of the next frame passes
between them as separate fields, together with ``next_valid`` and
``next_type``, and the output part answers with ``take_head`` when the
first beat loads, or with ``drop_head`` when it drops a REQ frame.

====================  ========================================================
Module                Contents
====================  ========================================================
``mr_tx_arb_head``    pending ACKs and the ACK pick, the class counts, the
                      build stages with the peer lookup and checksum, the
                      class queues, the class choice at the boundary and
                      the header count of each peer
``mr_tx_arb_beat``    the kept ACK state and its window reads, the header
                      patch, the beat and body stream, the REQ drop, the
                      sent reports and the frame counters
====================  ========================================================

Memory port (``mr_axi_port``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Read clients 0 to 3 (fetch, payload, RESP data, atomics) and write clients
0 to 3 (PUT, landing, CQE, atomics). A client's 8-bit ID goes out as
``{client, id}`` in the 10-bit AXI ID, and R and B return to the client
named by the top bits. Read data is passed with ``s_rd_rvalid[client]``;
``s_rd_rdata``, ``s_rd_rid``, ``s_rd_rlast`` and ``s_rd_rresp`` are shared.
Write bursts are granted whole on AW, and W beats follow AW order, so a
client presents W beats in the order of its AWs.

The port counts the memory errors of all clients. It registers the number
of R and B handshakes of the cycle whose response is not OKAY (0 to 2,
because an R beat and a B response can fall in one cycle) and drives it on
``cnt_mem_errors``. The clients use the data as returned and leave
``rresp`` and ``bresp`` unread.

Commit (``mr_commit``)
~~~~~~~~~~~~~~~~~~~~~~

Keeps a done flag, status and opcode per slot. ``trk_*`` registers each WQE
(and marks it done at once when ``trk_done``), ``s_done_*`` marks slots
done. It retires done slots in ring order, writes their CQEs through write
client 2 (several CQEs in one beat where they are ready together), moves
SQ_HEAD by each WQE's block count and CQ_TAIL by one per CQE after the CQE's
B response, pulses ``atomic_commit`` for atomics and ``irq_event`` per the
moderation rule. A full completion ring stalls it.

Pipelines and latency
---------------------

A lone PUT with HOLD at zero crosses the engine in the steps below. The
cycles are the ones ``top_latency_s1`` observes at the ports, counted from
the W handshake of the doorbell write, with a memory latency of 115 cycles.
A memory latency of L cycles presents the first R beat L + 1 cycles after
the AR handshake, and the B response L + 1 cycles after the last W beat.

=====  ================================================================
Cycle  Step
=====  ================================================================
0      the register file takes SQ_TAIL, and the fetcher sees it at once
4      the fetcher issues the ring read
120    the last ring beat returns and is written to the WQE image
132    the payload read is issued
248    the last payload beat returns
254    the first TX beat (the header) is sent
=====  ================================================================

The 12 cycles between the ring beat and the payload read are spent as
follows, counted in the units from the cycle the beat returns.

=======  ==========================================================
Cycles   Step
=======  ==========================================================
1        the beat is written to the WQE image and the header queue
2        the header leaves the fetcher's queue (bypassed while empty)
         and enters the decoder
3 to 4   the two stages of the key check, the issue window takes the
         decoded WQE in cycle 4 and passes it to the lane queues at
         once (its append FIFO is bypassed while empty)
5        the lane queue marks the peer non-empty from its append FIFO
6 to 7   the scheduler picks the peer and formation pops the slot
8 to 10  the record is written and the WQE image is read in two cycles
11       the payload read is issued from the image data and reaches
         the memory port a cycle later
=======  ==========================================================

Between cycles 248 and 254 the data is realigned
into the payload buffer, the frame is offered, its first row is read from
the buffer in one cycle, and the TX arbiter builds the header with its
checksum.

On the way back, the last beat of the ACK commits the frame in the RX parser,
whose ACK fields reach reliability in the handshake cycle. The ACK engine
checks the range and finds the frame, the retire walk reads its slot, and
commit retires the head slot in the cycle its done mark arrives. The CQE's W
handshake follows 16 cycles after the ACK's last beat.

The units are written to hold at most one 32-bit add or compare in a stage,
and wider arithmetic (the 64-bit address compares and the IPv4 checksum)
spans several stages. ``make synth`` meets the 1,739 ps clock by its layout
estimate, and ``make pnr`` lays out each unit at that clock (see
``syn/pnr/README.rst``).

RAMs
----

Every array sits behind ``mr_ram_1r1w`` or ``mr_ram_1r1w_be`` (registered
read, one cycle) or ``mr_fifo``. In synthesis, arrays over 4,096 bits are
built from the ASAP7 register-file macros (``fakeregfile_128x64`` and
``fakeregfile_64x64``, which have separate read and write ports and a write
mask) by ``mr_ram_tile_array``. The single-port fakeram macros cannot serve a
1R1W array.

A wide array spreads over many macros, and one register driving all their
address pins cannot meet the clock. The wrappers therefore take ``IN_REG``:
when it is 1, the address, data, mask and enable of both ports are
registered inside the wrapper, so every write and every read lands one cycle
later and read data returns two cycles after the request. The tiles keep one
copy of the address and enable registers for every four macros, so no
register drives the pins of more than four. Because both ports move by the
same cycle, a read and a write keep the order they had at the wrapper's pins,
and the flop model gives the same latency as the tiles.

``RD_IN_REG`` (equal to ``IN_REG`` unless set) takes the read port out of
the input registers. Read data then returns one cycle after the request, but
a write lands one cycle later than a read of the same cycle, so a read must
come at least two cycles after the write of its word. Where the request path
cannot spare a cycle, the user instead keeps a copy of its address register
for each group of macros. The arrays below use these options.

========================  ===========  ========  ==================================
Array                     Shape        Macros    Inputs and reader
========================  ===========  ========  ==================================
RX frame buffer           256 x 512    16        both ports registered,
                                                 ``mr_rx_deliver``, two-stage read
                                                 pipe
Payload banks (two)       128 x 512    8 each    none, ``mr_tx_out`` keeps a copy
                                                 of the row register for each bank,
                                                 one-stage read pipe
WQE image banks (four)    256 x 256    8 each    write port registered,
                                                 ``mr_wqe_store``, data two cycles
                                                 after the request
RESP buffer banks (four)  64 x 512     8 each    both ports registered,
                                                 ``mr_resp_build``, two-stage read
                                                 pipe
RESP descriptor RAM       1,024 x 123  16        both ports registered,
                                                 ``mr_resp_setup`` reads one record
                                                 ahead
RESP job RAM              2,048 x 40   16        both ports registered,
                                                 ``mr_resp_setup`` reads the next
                                                 job as a frame is queued
Replay cache              1,024 x 80   16        both ports registered,
                                                 ``mr_resp_setup``, data two cycles
                                                 after the request
========================  ===========  ========  ==================================

The fetcher offers a header only after every block of its WQE was written in
an earlier cycle, and every reader of the image takes the header at least a
cycle later, so no image read meets a write still in the input register. The
bound checks of the fetcher and the WQE image assert this.

The RESP builder reads the body of a frame from the cycle the frame is
offered, before the TX arbiter takes it, so the first body beat still comes
three cycles after the offer. The beats wait in the four-entry body FIFO
until the frame is taken, and a read is issued only while the FIFO has room
for it and for the two reads in flight. The setup reads the first descriptor
of a frame as the frame starts and each further one while the previous one
is latched, so a record without a pad chunk still takes two cycles. The next
job is read in the cycle the current frame or drop is queued. An atomic
record waits one cycle more for its replay cache entry.

The packer queues copy the slot at the head of their append FIFO into
registers of their own: one for the read address of the formation copy of the
next-slot RAM, one for the RAM writes, and one for the heads and one for the
tails of every eight peers. The FIFO is popped in every cycle it holds a
slot, so each copy equals its head.

A FIFO of more than 4,096 bits keeps its entries in an ``mr_ram_1r1w`` and
prefetches them into a three-entry output queue, whose head is the output
register. The fetch is decided from the queue level and the fetch in
flight, never from ``m_ready``, so a consumer's ready reaches no RAM pin.
Three entries cover the word in flight, so the FIFO passes one word a cycle.
A push into an empty FIFO goes straight to the queue. ``m_valid`` is high
whenever the FIFO holds a word, as in the flop FIFO.

The image queue of the TX build (four words of 1,083 bits) would take 17
macros for four rows. It is split into two FIFOs that move together, each
under the limit, so it is built from flip-flops.

Large build
-----------

The large build (``mr_engine_large``) is ``mr_engine`` with two lanes, one
for each 400GbE port, and with a front end and a commit unit that move two
WQEs a cycle. Its RTL is not written yet, and this section is the design it
follows. Every feature of the small build works in it, and the small build
keeps its behaviour and timing.

Parameters
~~~~~~~~~~

``mr_engine_large`` has the one parameter ``OPEN_PSN`` and sets the others.

=================  =========  =========  ==========================================
Parameter          Small      Large      Meaning
=================  =========  =========  ==========================================
``NUM_PORTS``      1          2          lanes, MAC stream pairs and AXI4 masters
``DATA_W``         512        1,024      stream and memory data width
``NUM_PEERS``      32         128        destinations and sources
``SLOT_W``         10         12         ring slots and tracking entries
``RD_TAGS``        64         256        payload read IDs of a lane
``RESP_CREDIT``    32         16         GET and atomic records a peer
``PAYLOAD_BYTES``  16,384     32,768     payload buffer of a lane
``RX_BUF_BYTES``   16,384     16,384     RX frame buffer of a lane
=================  =========  =========  ==========================================

``mr_engine`` derives two local parameters. ``WAYS`` is the number of WQEs
fetched, decoded, recorded and committed in a cycle, equal to ``NUM_PORTS``.
``LANE_PEERS`` is the number of peers of one lane, equal to
``NUM_PEERS / NUM_PORTS`` (64 in the large build). The check that stops
elaboration with more than one port goes when the two-lane RTL lands. CAPS
reads 0x00800C02.

Peers and lanes
~~~~~~~~~~~~~~~

Peer p belongs to lane ``(p ^ NODE_ID) & 1``. Its REQ, RESP and ACK frames
use that lane's port in both directions, and every piece of state that is
kept per peer or per source lives in that lane. Both ends XOR the same two
node ids, so they agree on the port. Inside a lane a peer is known by its
lane index ``p >> 1`` (0 to 63), and each per-peer table of a lane has 64
entries. Ports between a lane and the shared units carry the 8-bit peer id,
and the lane converts it at its edge. Vectors with an entry per peer
(``peer_up``, ``peer_epoch``, ``credit_window``) reach both lanes whole, and
each lane selects its 64 entries with NODE_ID bit 0. The per-peer outputs of
a lane (``peer_busy``) have 64 bits, and ``mr_engine`` places bit i of lane
k at peer ``2i + (k ^ NODE_ID[0])``.

Because NODE_ID decides where a peer's state is kept, software must write it
only while every peer is DISABLED and STATUS.IDLE is 1, as doc/interface.rst
states. ``peer_open_*`` and ``peer_down_*`` go to both lanes, and a lane
acts only on its own peers.

The RX parser already drops a frame whose source belongs to the other lane
(``RX_WRONG_LANE``), after the source range check and before the peer state
check. The frame has no other effect, so its ACK fields and THROTTLE flag
are ignored.

=================================  ========  ======================================
State                              Kept      Notes
=================================  ========  ======================================
Configuration, peer table, keys    shared    register file, peer MAC and IP in one
                                             RAM copy per lane
Fetcher, decoder, issue window     shared    two WQEs a cycle
Fence epoch counts, atomic gate    shared    issue window
WQE image                          per lane  one copy per lane, each written by
                                             every fetched line
Queues, DRR, formation, payload    per lane  64 peers, 256 read tags
PSNs, descriptors, retries,        per lane  64 peers
timer wheel
Credit windows                     shared    one ``mr_rel_credit`` of 128 peers
RX parser, frame buffer            per lane  16 KB
Receive window                     per lane  64 sources
Responder, RESP builder, landing   per lane
Atomic contexts                    per lane  8 each
Atomic lock table                  shared    ``mr_atomic_lock``, 16 contexts
Replay cache                       shared    ``mr_replay_cache``, 128 sources
TX arbiter, ACK state registers    per lane  64 peers
Memory port                        per lane  one AXI4 master each
Commit, atomic results             shared    two slots a cycle
Counters                           shared    one set for both ports
=================================  ========  ======================================

Pair interfaces
~~~~~~~~~~~~~~~

From the fetcher to commit, WQEs move as pairs. A pair interface has
``WAYS`` entries, and entry 0 is the older in ring order. ``valid`` and
``ready`` are thermometer codes, so entry 1 is valid only with entry 0 and
is taken only with it. Entry i transfers in a cycle where ``valid[i]`` and
``ready[i]`` are both high. An entry that is not taken is offered again in
the next cycle, at position 0 if entry 0 was taken. A WQE therefore holds
its payload until it is taken, but it can move from position 1 to position
0. This is the only departure from the valid/ready rule above, and the
bound checkers of these interfaces follow the WQE, not the position.

Fetcher
~~~~~~~

The ring is read in lines of 128 bytes (four blocks, one beat). Master k
reads the lines of parity k (SQ address bit 7, because SQ_BASE is 4 KB
aligned), each with a single-beat read on ID 0, so each master returns its
lines in order. Bursts are not used, because consecutive lines alternate
between the masters. A returned line is written at once into both image
copies. The image has eight banks by slot modulo 8, and a line of parity k
covers banks 4k to 4k + 3, so the two lines that land in one cycle never
share a bank. The write port of the image is widened to one port per
master.

Each returned line is also pushed into a line queue of its master, with the
range of blocks it carries. A line cut at SQ_TAIL carries fewer blocks.
Its other blocks are read again after the next doorbell, as in the small
build, and the walk keeps the cut line in its window and fills in the
missing blocks from the next entry of the same queue. Each line queue is a
RAM-backed ``mr_fifo`` of 128 lines. A read is issued only when its queue
has room for it and for every line in flight on that master, so a queue is
never full when a line returns. The limits of the small build still hold.
Nothing is fetched beyond SQ_HEAD + size, and ``sq_ring_reset`` restarts
from SQ_HEAD.

The header walk takes lines from the two queues alternately, which is ring
order. A ring has an even number of lines (at least four), so the
alternation holds across the end of the ring. The walk sees a window of the
next four lines (16 blocks). It keeps a position p below 8. In each cycle:

#. h0 is p, and b0 is the BLOCKS field of block h0 (0 or above 4 counts
   as 1).
#. h1 is p + b0, and b1 is the BLOCKS field of block h1.
#. The header at h0 is offered when every block of its WQE is present, and
   the header at h1 when h0's is offered and every block of h1's WQE is
   present.
#. p moves past the WQEs taken. When p reaches 8, the first two lines leave
   the window and p drops by 8.

Since h0 is below 8 and a WQE has at most four blocks, both WQEs end at
block 14 at the latest, inside the window. The walk therefore offers two
headers in every cycle in which the decoder takes them and the window is
full. Its loop is two 16-to-1 multiplexers of a 3-bit field and two 4-bit
adds. A line reaches the walk at least one cycle after its image write, so
no reader of the image meets a write still in the input register, as in the
small build. The walk replaces the header queues of the small fetcher.

Decoder and issue window
~~~~~~~~~~~~~~~~~~~~~~~~

``mr_wqe_decode`` has one copy of its checks per way. The copies move
together, so a pair enters and leaves the decoder as a pair. ``cnt_wqe_error``
has one bit per way, and WQE_ERRORS can rise by two in a cycle.

The issue window accepts entry 0 and then entry 1 of the offered pair, each
under the rules below, applied to entry 1 with the effect of entry 0
included. An entry that is not accepted stops the pair there.

* Epochs. Entry 0 takes epoch e + F0, where e is the epoch of the last
  accepted WQE and F0 is its FENCE flag. Entry 1 takes the epoch of entry 0
  plus F1. An entry whose epoch would be ``epoch_cur + 2`` waits, as the
  second pending fence does in the small build.
* Atomics. An atomic is dispatched only while fewer than 32 atomics are
  dispatched and not committed, counting entry 0. Sequence numbers follow
  ring order, entry 0 first.
* Failed WQEs and NOPs. They are accepted without lane room, reported on
  ``trk_*`` with ``trk_done`` and never dispatched. A FENCE flag on a failed
  WQE still starts an epoch, and a failed atomic takes no sequence number.
* Lane room. A dispatched WQE goes to lane ``(DEST ^ NODE_ID) & 1``. Each
  lane has an append FIFO of four entries in the issue window that takes two
  entries a cycle, and its ``ready[1]`` means room for two. Two WQEs for the
  same lane are accepted in one cycle when that lane has room for both. Four
  entries let ``ready[1]`` come from the registered count alone and still
  take a pair in every cycle in which the packer takes two. With two
  entries, a lane would take a pair only every other cycle.

Each lane's packer takes up to two appends a cycle on ``s_app_*`` into its
own append FIFO, which writes the two copies of the next-slot RAM one slot a
cycle. A lane needs 0.86 appends a cycle at the rate target (see Rate
budget), so one write a cycle is enough, and the two-entry input only
absorbs pairs.

The dispatch bound (``QUEUE_LIMIT``, 128) holds per lane. A lane's
``s_app_ready[0]`` is low while 128 of its slots wait unformed for open
destinations, and ``s_app_ready[1]`` while 127 do, counting the packer's
append FIFO. The issue window's append FIFO of the lane is not counted, so
up to 132 dispatched slots of a lane wait unformed for open destinations,
as doc/interface.rst states. The open-count scan of a lane visits one of its
64 peers a cycle and applies a change to the count in the cycle after the
visit, so a change of state is counted within 65 cycles. A WQE whose lane
FIFO is full stops the pair, even when the other lane has room, because
dispatch keeps ring order.

The per-epoch counts take the dispatch of up to two WQEs and the
``formed_*`` and ``retired_*`` reports of both lanes. The two lanes can
report different epochs in one cycle, so the reports are summed for each
epoch tag in a register stage and applied in the next cycle. Each count then
sees one add and one subtract in a stage. A late subtract only delays
``form_next_ok`` and the epoch advance, which is safe. ``epoch_cur``,
``form_next_ok`` and ``fence_waiting`` go to both lanes. A lane forms
records of the next epoch only while ``form_next_ok`` is high and neither
lane has ``resp_held``, because a GET of the current epoch in one lane can
land in the buffer that a PUT of the next epoch in the other lane reads.

WQEs held across a DOWN
~~~~~~~~~~~~~~~~~~~~~~~

The decoder checks that the destination is UP as it takes the header. A WQE
that passes can then wait before it reaches its lane's queue: in the key
check stages, in the decoder's result FIFO, as the pair offered to the issue
window, and in the issue window's lane FIFO. It waits longest when the pair
is stopped by a full lane FIFO of the other lane. If its peer goes DOWN
meanwhile, ``peer_down_*`` flushes a queue that does not hold the WQE yet,
and the peer can be quiet at once. Software could then bring the peer UP
with a new epoch, and the WQE would be sent in the new session and complete
OK where doc/interface.rst requires PEER_DOWN.

The large build counts these WQEs in ``peer_busy``. The decoder and the
issue window drive ``peer_held`` with one bit a peer, set for every peer
that has a WQE that passed its UP check, from the decoder's take to the
output of its lane FIFO. The bit must cover a WQE from the cycle after its
UP check until the packer's ``peer_tx_busy`` covers it, with no cycle
between. Because the peer cannot leave DOWN while the bit is set, the WQE
reaches the packer queue while the peer is still DOWN. The scheduler forms
every queued slot of a peer that is not UP into a flush frame, so
reliability completes the WQE with PEER_DOWN.

Marking the held WQEs at the DOWN is not used. Every held entry would need a
mark bit and a compare with each ``peer_down_*``, and a marked slot could
reach the packer after its peer is UP again, where no path flushes the slot
of a peer that is UP. Counting adds only the decode of the 16 held entries
(four in the decoder and four in a lane FIFO, for each way and lane) and
reuses the flush. In exchange, a reopen waits until the held WQEs of the
peer reach the packer. That needs formation to other open destinations and,
for a WQE that waits behind a fence, the retirement of the current epoch.

Commit
~~~~~~

``trk_*`` carries a pair. Commit writes it into the order RAM, which has
two banks by order position, and reads the two oldest entries a cycle into
a head queue that presents two heads. Each entry also records its lane.

Each lane reports its done slots on its own ``s_done_*`` port, one a cycle.
A slot is marked done only by its own lane, so the two marks of a cycle
never name the same slot. The done flags stay in 4,096 flip-flops with two
set ports and two clear ports. The status goes into one RAM per lane,
written by that lane's marks, with a copy for each head (four RAMs of 4,096
by 8 bits). A head reads the status from the RAM of its lane. The bypass
that retires a head in the cycle its mark arrives compares each head with
both lanes' marks.

Head 0 retires as in the small build. Head 1 retires in the same cycle when
head 0 retires, head 1 is done and the completion ring has room for two
CQEs. A register ``cq_room_reg`` holds 0, 1 or 2 (two or more). It is
computed from ``used = cq_alloc - CQ_HEAD``, where n CQEs retire in the
cycle. It is 0 when ``used`` equals ``size - n``, 1 when ``used`` equals
``size - n - 1``, and 2 otherwise. The values ``size`` to ``size - 3`` are
registered, so each compare is a 16-bit equality.

For example, with a ring of 16 CQEs, 15 in use and both heads done, head 0
takes the last entry and head 1 waits. It retires once a write of CQ_HEAD
has been seen by ``cq_room_reg``, a cycle after the write at the earliest.
CQ_FULL_STALLS counts the cycles in which the oldest WQE not yet retired is
done and waits for room. The cycle in which head 0 takes the last entry is
not counted, and every cycle that head 1 then waits is.

A beat holds eight CQEs. The CQEs of one cycle take consecutive positions.
When head 0 takes the last position of a beat (position modulo 8 is 7), its
CQE closes the beat and head 1 starts the next. The end of the ring is
always the end of a beat (at least 16 CQEs from a 4 KB aligned base), so the
wrap needs nothing more. A beat leaves when it is full or nothing retires
behind it, as in the small build, and after its B response SQ_HEAD moves by
the blocks of its CQEs and CQ_TAIL by their number (up to 8).

The atomic result buffer (32 results of 64 bits in flip-flops) has a write
port per lane for the landing units and two read ports for the heads.
Results are indexed by sequence number modulo 32 and at most 32 atomics are
outstanding, so the two writes of a cycle never meet. ``atomic_commit``
becomes a count of 0 to 2 each cycle, and the issue window adds the
dispatched atomics and subtracts this count in one 6-bit stage.

Atomic lock table
~~~~~~~~~~~~~~~~~

The lock masks of the small atomic unit move into ``mr_atomic_lock`` in
``mr_engine`` and cover the contexts of both lanes, where context c of lane
k is entry 8k + c. Each entry holds a valid bit, its 6-bit hash and a 16-bit
mask of the older contexts of the same hash.

* When a lane's queue head takes a free context, its hash is compared with
  the hash of every valid entry. A lane 1 head taken in the same cycle as a
  lane 0 head is also compared with lane 0's arriving hash, and a match
  counts as older. Lane 1's arrival path therefore has 17 compares of 6
  bits. A context that finishes in the cycle of an arrival is left out of
  the new mask, because its bit would never be cleared.
* A finishing context clears its bit in every mask, at most one context of
  each lane a cycle.
* An entry is granted in the cycle after its mask becomes empty, or at once
  when the mask is empty on arrival, as in the small build. Grants go back
  to the owning lane on ``lock_grant``.

Atomics of one lock are therefore granted one at a time, in the order in
which they took contexts, and in lane order within a cycle. A lane's queue
head takes contexts in arrival order, so atomics of one lock from one lane
are granted in the order they reached that lane. Between the lanes the order
is that of taking contexts, which depends on the free contexts of each lane
and not on arrival. At node 0, a FADD from source 4 can wait in lane 0's
queue while eight FADDs of another lock fill lane 0's contexts, and a FADD
to the same word from source 3 that arrives later on lane 1 takes a free
context and is granted first. doc/interface.rst therefore leaves the order
between ports free. A context releases its lock after its write has its B
response, or after its read for a CAS that writes nothing. The next atomic
of the lock reads on its own lane's master after that, which needs the
memory to show a write to reads of both masters once its B response has
returned. doc/interface.rst states this requirement.

The DR23 case runs as follows. At node 0, sources 2 and 3 belong to lanes 0
and 1. Both send a FADD of 1 to word W, and both heads take contexts in cycle
t. Lane 1's mask holds lane 0's context. Lane 0 reads V, writes V + 1 and
releases after the B response, and lane 1 is granted in the next cycle,
reads V + 1 and writes V + 2. The results are V and V + 1.

A mask names only older contexts, so the oldest waiting context always has
an empty mask and the table cannot deadlock. A context finishes with its
own lane's memory port and the replay cache alone, so RX still never waits
on TX, and never on the other lane's TX.

===================  ===  =====================================================
Port                 Dir  Meaning
===================  ===  =====================================================
``take_valid``       in   [NUM_PORTS-1:0] a lane's queue head takes a context
``take_ctx``         in   [NUM_PORTS*3-1:0] the context taken
``take_hash``        in   [NUM_PORTS*6-1:0] its lock hash
``finish_valid``     in   [NUM_PORTS-1:0] a context finishes and releases
``finish_ctx``       in   [NUM_PORTS*3-1:0] the context finishing
``lock_grant``       out  [NUM_PORTS*8-1:0] the context holds its lock
===================  ===  =====================================================

Replay cache
~~~~~~~~~~~~

``mr_replay_cache`` moves the replay cache out of the atomic unit into
``mr_engine``. It holds 32 entries for each of the 128 sources, indexed by
source and sequence number modulo 32, with 80 bits an entry (sequence and
original value), in two banks by source bit 0. The sources of lane k all
have bit 0 equal to ``k ^ NODE_ID[0]``, so each bank is used by one lane
only, and a two-by-two switch set by NODE_ID bit 0 connects each lane's
write port and read port to its bank. No access waits for another.

Each lane writes the results of its finishing contexts (one a cycle) and
reads for its RESP builder, with data two cycles after the read, as in the
small build. The entry is written before the context releases its lock and
before its frame can complete, so the RESP of the original frame always
reads it. A duplicate reads the entry of its source, which the cache keeps
across a reopen. A source whose lane changes with NODE_ID (only while every
peer is DISABLED) still finds its entries, because they are kept by source
and not by lane.

Key table
~~~~~~~~~

The 16 windows stay in flip-flops in the register file, broadcast on
``key_*``. Both decoder ways and the key checks of both lanes read the
broadcast vectors through multiplexers of their own, so there is no port to
share. A register write changes a window for every reader in the same
cycle.

Credit windows
~~~~~~~~~~~~~~

One ``mr_rel_credit`` of 128 peers sits in ``mr_engine``, with one tick and
one CREDIT_MAX for all peers and a throttle port per lane. Each lane's
reliability takes ``credit_window`` from it and computes ``rel_window_open``
for its 64 peers as before. A peer's queue, PSNs and descriptors belong to
its lane alone, so only that lane ever forms a frame for the peer, and a
window cannot close while the other lane forms a frame for that peer's
queue. In the owning lane, a halving that comes while a frame for the peer
is in formation lets that frame finish and be sent (a frame formed before a
halving is still sent), and the registered ``rel_window_open`` holds the
next pick. A THROTTLE bit from a peer arrives only on its own lane, because
a frame on the other port is dropped before its fields act. The THROTTLE
flag that a lane sends reports that lane's RX buffer, which is the buffer
the peer's frames arrive in.

Memory masters
~~~~~~~~~~~~~~

Each lane's ``mr_axi_port`` keeps its four read and four write clients.

===================  ============  ==========================================
Traffic              Master        Reason
===================  ============  ==========================================
SQ fetch             k for lines   1.28 beats a cycle at the rate target, more
                     of parity k   than one R channel, and disjoint image banks
                                   for the two lines of a cycle
CQE writes           0             one write ID and in-order B responses move
                                   CQ_TAIL in ring order, at 0.21 beats a
                                   cycle
PUT payload reads    own lane      data goes to the lane's payload buffer
Responder PUT        own lane      the frame arrived on the lane
writes
GET data reads       own lane      data goes to the lane's RESP buffer
RESP landing writes  own lane      the RESP arrived on the lane
Atomics              own lane      serialized by the shared lock table
===================  ============  ==========================================

A CQE is written only after every write of its WQE has its B response, so
it can leave on master 0 after a GET landed through master 1. On lane 1,
write client 2 has no user and its valid is held low.

Registers and counters
~~~~~~~~~~~~~~~~~~~~~~

The register map is the same. The peer table has 128 entries (0x1000 to
0x17FF) and the counters are one set, each counting the events of both
ports. ``cnt_inc`` becomes ``cnt_add`` with two bits a counter (0 to 2 a
cycle), the sum of both lanes' bits and the shared units' bits. WQE_ERRORS
takes both decoder ways. A counter adds ``cnt_add`` in one 32-bit add and
saturates at all ones. MEM_ERRORS adds the sum of both lanes'
``cnt_mem_errors`` (0 to 4) and takes all ones when the carry out of its
add is set, because a test of its top bits alone would saturate up to two
counts early.
STATUS.IDLE needs both lanes idle.

Each lane pulses ``hw_down_*`` on its own port. Both set a pending bit per
peer in the register file, and one pending bit a cycle is served, found by
a two-stage priority pick, ahead of register writes. A lane may pulse
again in the next cycle, and no request is lost. ``peer_open_*`` and
``peer_down_*`` still never pulse together. The peer MAC and IP RAM has one
copy per lane, both written by the register port, so each TX arbiter has
its own ``peer_addr_*`` read.

Wide datapaths
~~~~~~~~~~~~~~

At 1,024 bits the 64-byte header fills half of the first beat. The TX
arbiter's output stage shifts the body by half a beat, so each TX beat after
the first holds the second half of one body beat and the first half of the
next. The RX parser's delivery stage (``mr_rx_deliver``) shifts the body
back before ``m_req_*`` and ``m_resp_*``. An ACK frame is half a beat. A frame has at most 41 beats, so
the ACK bound of doc/interface.rst is R + 4 with R at most 41. The payload
buffer has rows of 128 bytes, and the spare region for frames sent again is
40 rows. The ACK fields are still written into the first beat as it loads.

Receive window in RAM
~~~~~~~~~~~~~~~~~~~~~

In the small build the receive window holds 22.2% of the cells with 32
sources, and the worst path of synthesis runs inside it. A lane of the large
build has 64 sources, which doubles its bitmaps to 32,768 flip-flops and its
read multiplexers with them. If synthesis of the large build puts the
window of a lane above a quarter of the cells, which no unit may exceed, the
bitmaps move into RAM as follows.

* Each map (received and completed) keeps one bit per PSN slot in rows of
  64 slots, addressed by ``{source, PSN[7:6]}`` (256 rows of 64 bits), in
  two banks by PSN bit 6. Each bank is one ``fakeregfile_128x64``.
* A slot is set when its bit equals bit 8 of the PSN it is asked about. An
  accept writes PSN bit 8 into the received slot, and a completion writes it
  into the completed slot. The ACK PSN only passes completed PSNs, so every
  slot is written once in each pass of 256 PSNs before it is asked about
  again, and an advance clears nothing. Because 2\ :sup:`24` is a multiple
  of 512, the rule holds across the PSN wrap.
* An open clears the source's row-valid flags (two maps, four rows, in
  flip-flops). A row whose flag is clear reads as the open pattern, in which
  every slot is unset for the window that starts at ``OPEN_PSN``, and the
  first write to such a row writes the whole row and sets its flag.
* Classification is a read-modify-write pipeline on the received map:
  request, read (two cycles through the input registers), decide, write.
  A request to a row that an earlier request still holds in the pipeline
  takes the newest in-flight row instead of the RAM data. This is the
  bypass that ``model/mr_rx_pipeline.m`` requires, so the same PSN in two
  consecutive cycles is accepted once.
* Completions are a second read-modify-write pipeline with the same bypass
  on the completed map. Its writes also go to two read copies of that map,
  one for the advance, which reads the rows of ``ACK PSN`` to ``ACK PSN + 3``,
  and one for the TX arbiter's ACK read, which reads the two rows that hold
  ``ACK PSN + 1`` to ``ACK PSN + 64`` and takes the 64 bits with a funnel
  shift.
* An open cancels the writes of its source still in the two pipelines, as
  it cancels the classification stage of the small build.
* A source counts as unsettled for ACK requests while a completion of it is
  in the pipeline, so no ACK is built before its completed bit is written.
  An advance or an ACK read that misses a write still in flight sees less,
  never more, and the source stays dirty until the advance sees the bit.

The two maps then take eight macros a lane (received, completed and its two
read copies), and the flip-flops left are the ACK PSNs, the counts and the
flags. The ACK read returns its value three cycles after the request instead
of one (two through the input registers and one for the funnel shift), so
the TX arbiter must issue its window reads two cycles earlier in the build
stages to keep a lone frame's first beat three cycles after its descriptor
and the ACK bound of R + 4.

Rate budget
~~~~~~~~~~~

The target is 80% of the wire byte rate of both ports, 64-byte PUTs to 16
peers (eight a lane), 512-request episodes, MTU 4,096 and a memory latency
of 115 cycles. A 400GbE port carries 86.96 bytes a cycle at 575 MHz, so the
target is 69.57 bytes a cycle a port and 139.1 for both. The rate bench
counts a frame as its stream bytes plus 24, so a frame of n 64-byte PUT
records costs 80n + 88 wire bytes. The small build forms 16.2 records a
frame on average in ``top_rate_steady_s1`` (``make test``), under a
dispatch bound of 128 over 16 peers. A lane of the large build has the same
bound over eight peers, so its frames should be longer, and a frame holds at
most 64 records. The table gives both ends.

==========================================  ============  ============  ========
Budget                                      16 a frame    64 a frame    Capacity
==========================================  ============  ============  ========
PUT records a cycle, both ports             1.627         1.710
Frames a cycle in a lane                    0.051         0.0134
Cycles a lane may spend forming a frame,    19.7          74.9          n + c
and walking it when it retires
Ring read beats a cycle, inline PUTs        1.220         1.282         2
(three blocks each)
Ring and payload read beats a cycle,        2.034         2.137         2
non-inline PUTs (1.25 beats each)
Image writes, blocks a cycle per copy       4.88          5.13          8
Headers walked and decoded a cycle          1.627         1.710         2
Appends a cycle in a lane                   0.814         0.855         1
Slots committed a cycle                     1.627         1.710         2
CQE write beats a cycle on master 0         0.203         0.214         1
Payload read tags in use, non-inline        102           107           256
==========================================  ============  ============  ========

Formation and the retire walk each move one slot a cycle, so a frame of n
records takes them n + c cycles, where c is the number of cycles a lane
spends between two frames or two walks. They keep up when c is at most 3.7
at 16 records a frame and 10.9 at 64. The packer and the retire walk of a
lane must therefore start the next frame or walk within one cycle of the
last, which meets the budget down to one record a frame. This is the
tightest figure of the build, and the lane's unit rate test must measure it.

The payload tags come from 0.81 to 0.85 reads a cycle over a round trip of
about 125 cycles. Requests in flight follow from Little's law. A non-inline
PUT lives about 640 cycles from the doorbell to its CQE's B response (two
memory latencies before its first beat, the HOLD time, the peer's write and
the CQE write). An inline PUT needs no payload read and lives about 525
cycles, so 1.710 a cycle need about 900 in flight.

An inline PUT takes three blocks, so a 4,096-block ring holds 1,365 and an
episode takes 1,536 blocks. The rate bench posts an episode only when all of
it fits, which is when at most 2,560 blocks (853 PUTs) are outstanding.
Inline PUTs in flight therefore run from 853 just before a doorbell to
1,365 just after it, about 1,109 on average. The average is about 23% above
the 900 needed, and would still carry 1.73 PUTs a cycle at the non-inline
life of 640 cycles. Just before a doorbell the count is 5% below the need,
so the lane queues can run short for a while in each episode, and the rate
test must report its lowest and mean ring occupancy beside the rate.

The rate test uses inline PUTs, as the plan of the project sets
(Meadowlark-RMA architecture, Budgets), and reports the non-inline figure
beside it without a target. A non-inline 64-byte PUT with a 64-byte aligned
LADDR costs 1.25 read beats, a whole 1,024-bit beat for its payload and a
quarter of a ring line for its WQE. The two R channels carry 2 beats a
cycle, so at most 1.6 non-inline PUTs a cycle. A frame of n records costs
80 + 88/n wire bytes a PUT, so 1.6 PUTs a cycle give 136.8 bytes a cycle at
16 records a frame (78.7% of 173.9) and 74.9% at 64. The target is reached
only with frames of 12 records or fewer. Each master is also overloaded on
its own, with 0.81 to 0.85 beats a cycle of its lane's payload reads and
0.20 to 0.21 of ring reads, 1.02 to 1.07 in all. An inline PUT brings its
data with the ring read, 0.75 beats for each PUT, so the R channels run at
61% to 64% and the payload pipeline is not needed.

Merging the payload reads of PUTs whose LADDRs share a 128-byte line would
raise the non-inline figure, and it is not built. It helps only when
software places neighbouring payloads in one line, and in the rate bench
consecutive slots go to different lanes, so a merged beat would have to be
written into the payload buffers of both lanes.

Modules and ports
~~~~~~~~~~~~~~~~~

The table lists the modules that change or are added, with the parameters
and widened ports that a designer starts from. A port widened by ``WAYS``
or ``NUM_PORTS`` keeps its name and takes entry or lane k in field k.

==========================  ==================================================
Module                      Change
==========================  ==================================================
``mr_engine_large``         new build top, parameter ``OPEN_PSN``, ports of
                            doc/interface.rst with P = 2 and D = 1,024
``mr_engine``               derives ``WAYS`` and ``LANE_PEERS``, holds
                            ``mr_rel_credit``, ``mr_atomic_lock`` and
                            ``mr_replay_cache``, sums the counters, ORs
                            ``peer_held`` into ``peer_busy``
``mr_regs``                 ``cnt_add`` [63:0], ``hw_down_*`` and
                            ``peer_addr_*`` per lane
``mr_sq_fetch``             ``NUM_PORTS``, ``WAYS``, read client and
                            ``img_wr_*`` per master, line queues and pair
                            walk, ``m_wqe_*`` pair
``mr_wqe_store``            eight banks, ``img_wr_*`` per master
``mr_wqe_decode``           ``WAYS``, ``s_wqe_*`` and ``m_dec_*`` pairs,
                            ``cnt_wqe_error`` [WAYS-1:0], ``peer_held``
                            out
``mr_issue_window``         ``WAYS``, ``NUM_PORTS``, ``cfg_node_id``, pair
                            inputs, ``trk_*`` pair, an ``m_app_*`` pair per
                            lane, ``formed_*`` and ``retired_*`` per lane,
                            ``atomic_commit`` [1:0], ``peer_held`` out
``mr_commit``               ``WAYS``, ``NUM_PORTS``, ``trk_*`` pair,
                            ``s_done_*`` and ``result_*`` per lane,
                            ``atomic_commit`` [1:0]
``mr_lane``                 ``LANE_PEERS``, ``s_app_*`` pair,
                            ``credit_window`` in, throttle out, lock and
                            replay cache ports, fetch client on both lanes
                            and CQE client on lane 0
``mr_packer``, queues       ``s_app_*`` pair into the append FIFO, tables of
                            ``LANE_PEERS``
``mr_reliability``          ``credit_window`` in, ``throttle_*`` out,
                            ``mr_rel_credit`` removed from it
``mr_rel_credit``           one throttle port per lane
``mr_atomic``               ``take_*``, ``finish_*`` and ``lock_grant`` to the
                            lock table, ``cache_wr_*`` out, cache read port
                            removed
``mr_atomic_lock``          new, 8 · ``NUM_PORTS`` contexts (table above)
``mr_replay_cache``         new, ``NUM_PEERS`` sources, write and read port
                            per lane
``mr_rx_window``            ``LANE_PEERS`` sources, maps in RAM when
                            synthesis needs it (see above)
``mr_tx_arb``               half-beat body shift at 1,024 bits
``mr_rx_deliver``           half-beat body shift at 1,024 bits
==========================  ==================================================
