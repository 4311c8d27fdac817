Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and who worked concrete cases through it. A second review added six cases.
Each finding of these two has its failing case, its severity, the fix that is
now in the design and the test or run that covers it. A third review, of the
TX arbiter, atomic execution and the RAM input registers, worked from the
documents alone and added four cases. Checked against the design, three
are not faults, and the fourth belongs to the large build. A fourth review
worked through the large build's design, with the small build's RTL to settle
its facts, and added five cases. A test name refers to ``dv/tests.list``.
Where the feature comes in a later release, the row says so, and the rows of
the fourth review name the test that will cover them.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - 32 FADDs retire behind a stalled PUT, and the 33rd reuses result
       index 0 before slot 1's CQE is written.
     - corruption
     - Atomics take a sequence in ring order and wait while 32 are issued
       and not committed.
     - Atomics come in a later release. The gate is in the issue window
       (``unit_issue_window_s1``).
   * - DR2
     - A duplicated RESP or a repeated SACK bit retires a frame twice, the
       fence counter drops early and later underflows.
     - fence violation, hang
     - Descriptors are open, answered or retired, and only a move out of
       open acts. Later copies are dropped and counted.
     - ``top_duplicate_answers_s1``, ``unit_reliability_s1``, protocol model
   * - DR3
     - After a reset, a peer's old PSNs are taken for a new session's.
     - double atomic, lost PUT
     - A session epoch in each peer entry, carried in every frame. Frames
       of another epoch are dropped.
     - ``top_session_epoch_s1``, protocol model
   * - DR4
     - A peer re-enabled while the responder still executes its old frame
       sets a bit of the new session.
     - lost PUT
     - Leaving DOWN waits until the peer is quiet.
     - ``top_reenable_during_write_s1``, ``unit_regs_s1``
   * - DR5
     - DOWN while a RESP is being landed completes the GET early, and the
       late data lands in a reused buffer.
     - write after CQE
     - Answered frames finish their writes and retire normally. Only queued
       and open requests complete with PEER_DOWN.
     - ``top_down_during_landing_s1``
   * - DR6
     - A GET flood fills the responder's descriptor queue and a valid frame
       is dropped.
     - hang
     - A response credit per peer, and descriptor partitions per source to
       match.
     - ``top_get_flood_s1``
   * - DR7
     - A request longer than the MTU register never fits a frame.
     - livelock
     - The decoder fails it with OVER_MTU.
     - ``top_mtu_edges_s1``, ``unit_wqe_decode_s1``
   * - DR8
     - A fence per episode makes both rate targets unreachable.
     - target
     - Dispatch runs one fence epoch ahead, and the rate test runs without
       fences and reports the fenced figure.
     - ``top_fence_per_episode_s1``, ``top_rate_small_s1``
   * - DR9
     - The large build's image and tracking RAM cannot take the fetch rate.
     - target
     - Eight banks by slot in the large build.
     - Large build comes in a later release.
   * - DR10
     - The next-slot RAM needs two hops and two appends per cycle.
     - target
     - Two copies of the next-slot RAM written through an append FIFO.
     - ``unit_packer_s1``
   * - DR11
     - Inline WQEs take several slots, so fewer requests fit the ring.
     - capacity
     - No fix. The specification states the slot cost of inline data.
     - ``top_ring_in_flight_s1``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A fence-held frame in the reliability ring times out and leaves as a
       retransmission before the fence is released.
     - fence violation
     - Deadlines, retransmission and ACKs apply only to frames that have
       left TX. The protocol model retransmits only sent frames.
     - Retransmission comes in a later release. ``top_fence_two_peers_s1``
       holds one peer's ACKs and checks that a fenced frame to another peer
       waits. Protocol model (a variant that retransmits unsent frames fails
       the fence invariant).
   * - 2
     - Counting unretired frames lets PSN 256 overwrite the descriptor of an
       unretired PSN 0.
     - hang
     - A peer is eligible only while its next PSN minus its base PSN is
       below 255, and reliability refuses a frame that would be the 257th
       outstanding one. The eligibility flag is registered, so it can let
       one frame past 255, which the specification allows.
     - ``top_psn_span_s1``, ``unit_reliability_s1``
   * - 3
     - Fence-held frames fill the payload buffer and block a retransmission
       or a RESP.
     - deadlock
     - RESP frames are built in their own buffer. Next-epoch REQ frames may
       take at most half of the payload buffer.
     - ``top_fence_resp_buffer_s1``, ``top_get_flood_s1``; the
       retransmission reserve comes with retransmission.
   * - 4
     - A frame of an old session waits in TX while the peer is taken DOWN and
       UP again, then leaves with the new epoch.
     - lost PUT
     - On DOWN, unsent frames of the peer are discarded, and the peer is
       quiet only when TX holds no frame or payload read for it.
     - ``top_old_session_tx_s1``, ``top_reenable_during_write_s1``
   * - 5
     - Duplicate GETs take the descriptors that an original frame needs.
     - deadlock
     - Duplicates use a separate pool, and a duplicate that does not fit is
       dropped and counted. The test also found that the completion of a
       duplicate was written into the receive window, where its PSN could
       stand for a frame one wrap later. Duplicates no longer touch the
       window.
     - ``top_dup_get_credit_s1``, ``unit_resp_build_s1``
   * - 6
     - A late duplicate to a closed window fails the key check and takes the
       link down.
     - spurious DOWN
     - The PSN is classified first. Only a new, in-window frame can raise a
       NAK, and a completed duplicate is answered without a key check.
     - Key checks come in a later release. The rule is in the
       specification. ``top_late_dup_put_s1`` and ``top_late_dup_wrap_s1``
       check that a late duplicate of a completed PUT is answered again and
       leaves a later frame of the same PSN slot intact.

Third review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR21
     - Slot 0 is a FADD with an unaligned RADDR (BAD_ALIGN), and slots 1 to
       33 are FADDs, slots 1 and 33 to peer A and the rest to peer B. Slots 1
       to 32 are dispatched and slot 33 waits. The CQE of slot 0 pulses
       ``atomic_commit``, so slot 33 is dispatched while 32 atomics are
       uncommitted, with the sequence number of slot 1 plus 32. At A the
       memory model holds the B responses of an earlier frame from another
       source, so the frame of slot 1 cannot complete. Slot 33 executes
       meanwhile and overwrites the cache entry, and slot 1 gets a RESP
       with zero and a CQE with RESULT 0.
     - corruption
     - No fault in the design. Commit counts an atomic only when its WQE
       passed validation, as the issue window does, so the CQE of slot 0
       pulses nothing. The architecture guide now says so.
     - ``top_review_invalid_atomic_s1`` posts this case with A's B
       responses held and checks that slot 33 waits until they return
   * - DR22
     - An 81-beat REQ frame loads its last beat, and the arbiter takes
       another 81-beat REQ frame for the boundary. The MAC holds ``tready``
       low for one cycle on that last beat, and an ACK request arrives in
       the cycle the MAC takes it, so R is 1. The ACK waits for the whole
       second frame and leaves 82 cycles after the request, against a
       bound of 5.
     - ACK bound
     - No fault in the design. A request claims the boundary in its own
       cycle, before its header is built, so no lower class can load a
       first beat in that cycle, as the architecture guide states.
     - ``a_ack_wait`` in every test. ``top_review_ack_boundary_s1`` sends
       81-beat REQ frames against single-PUT frames the other way until
       ACK requests have met a held last beat, and checks that an ACK frame
       follows each within the bound
   * - DR23
     - In the large build at node 0, sources 2 and 3 arrive on different
       lanes. Both send a FADD of 1 to word W at once. Each lane's atomic
       unit takes the lock in its own table, both read V and both write
       V + 1, so both results are V and one add is lost.
     - corruption
     - One lock table shared by the atomic units of both lanes, granting
       a hash to one unit at a time.
     - Large build comes in a later release.
   * - DR24
     - An empty RAM-backed FIFO takes a push in cycle t and another in
       t + 1, and the consumer is always ready. The first word goes to the
       output queue. The FIFO is not empty in t + 1, and the push cannot
       depend on the pop of that cycle, so the second word is written to
       the RAM, fetched in t + 2 and loaded into the output register at the
       end of t + 3. ``m_valid`` is low for two cycles while the FIFO holds
       a word, against the stated rule.
     - latency
     - No fault in the design. A word pushed while the RAM holds none and
       no fetch is in flight goes to the output queue, so ``m_valid`` is
       high whenever the FIFO holds a word.
     - ``make formal`` (``mr_fifo_ram``, which proves ``m_valid`` equal to
       a non-empty FIFO). ``top_review_fifo_bypass_s1`` pushes bursts into
       an empty RAM-form FIFO with the consumer ready and compares
       ``m_valid`` with a queue every cycle

These cases were also worked through and found sound: the late ACK fields
(the IPv4 checksum is unchanged and the fields never go back while the peer
is open), an ACK request for a peer whose ACK is already queued, two atomics
on one word through the lock hash, a failed CAS, a duplicate answered from
the cache after 32 later atomics or a new epoch, atomics against PUTs and
GETs across a fence, a read and a write through ``IN_REG``, the WQE image
read after the last block of its WQE is written, and the three-entry queue
at one word a cycle.

Fourth review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR25
     - The large build's rate is measured with 64-byte PUTs that are not
       inline, as in the small build. Each costs 1.25 read beats (its
       payload beat and a quarter of a ring line), so the two R channels
       carry at most 1.6 a cycle, which is 78.7% of both ports at 16
       records a frame and 74.9% at 64. The budget also counted 1,365
       inline PUTs in flight, where posting whole episodes keeps 853 to
       1,365.
     - target
     - No change to the target. The rate test uses inline PUTs and reports
       the non-inline figure beside it, as the plan sets. The architecture
       guide gives the arithmetic, the in-flight range (about 1,109 on
       average against about 900 needed) and the reason merged payload
       reads are not built.
     - Large build comes in a later release. The rate test of the large
       bench (``top_large_rate_s1``) measures inline PUTs against 80%
       and reports the non-inline figure and the lowest and mean ring
       occupancy.
   * - DR26
     - Node 0 sends 64-byte PUTs to nodes 2, 4, ..., 32. Every destination
       has (p ^ NODE_ID) & 1 equal to 0, so port 1 carries nothing and the
       rate peaks at 50% of both ports.
     - capacity
     - No change to the port map. The specification states that the large
       build reaches its rate only with the destinations split between the
       ports, with this example. No per-peer port bit is added.
     - Large build comes in a later release. ``top_large_rate_s1`` splits
       its 16 destinations eight to a port. A directed top test of the
       large bench (``top_large_one_port_s1``) sends to this set and checks
       that every frame leaves on port 0.
   * - DR27
     - At node 0, eight FADDs of one lock from source 2 hold lane 0's
       contexts. A FADD to word W from source 4 waits in lane 0, and a FADD
       to W from source 3 that arrives later on lane 1 takes a free context
       and executes first. The specification ordered atomics of one lock by
       arrival at the responder, across both ports.
     - specification
     - Atomics of one lock from one port execute in arrival order, and the
       order between ports is free. The results on a word still form one
       serialization, so no value is wrong.
     - Large build comes in a later release. A directed top test of the
       large bench (``top_large_atomic_ports_s1``) runs this case and
       checks the order within each port and one serialization of the
       results on W.
   * - DR28
     - At node 0, lane 0 is at its bound. Slot 100 is a PUT to peer 2 (lane
       0) and slot 101 a PUT to peer 3 (lane 1). Both pass the UP check, and
       slot 101 waits behind slot 100. Peer 3 goes DOWN, is quiet at once
       because no lane holds a request for it, and is brought UP with a new
       epoch. Slot 101 is then sent in the new session and completes OK
       instead of PEER_DOWN.
     - corruption
     - A WQE that passed its UP check keeps its peer busy (``peer_held``)
       until it reaches its lane's queue, which it then does while the peer
       is DOWN, and the packer flushes it with PEER_DOWN. The small build
       has the same window in the decoder's output register and the issue
       window's two-entry append FIFO, where it opens while other peers fill
       the bound.
     - Large build comes in a later release. A directed top test of the
       large bench (``top_large_down_held_s1``) posts this sequence and
       checks that slot 101 completes with PEER_DOWN and that peer 3
       receives nothing of it. In the small build, a directed top test of
       the same sequence with the bound filled by other peers.
   * - DR29
     - The specification counted a change of open state within 32 cycles
       (64 in the large build), but the scan applies a change in the cycle
       after its visit, so the count moves up to 33 (65) cycles later.
       Requests in the issue window's append FIFO are dispatched but not
       counted, so 130 dispatched requests can wait unformed for open
       destinations against a stated 128.
     - specification
     - The specification gives 33 and 65 cycles and a bound of 128 plus the
       append FIFO's depth, which is 130 in the small build and 132 a port
       in the large build, whose lane FIFOs hold four entries.
     - ``a_open_wait`` and ``a_dispatch_bound`` in every test that binds
       the queue checker, ``unit_packer_bound_s6``, ``top_stall_peer_s1``.
       The 33-cycle figure has no check of its own yet. Large build: a
       directed top test of the large bench (``top_large_bound_s1``).

Protocol models
---------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Covered by
   * - The same PSN arriving in two consecutive cycles is accepted twice
       unless the receive window forwards its last decision.
     - ``unit_rx_window_s1``, ``top_dup_back_to_back_s1``
