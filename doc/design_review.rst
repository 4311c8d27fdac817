Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and who worked concrete cases through it. A second review added six cases.
Each finding of these two has its failing case, its severity, the fix that is
now in the design and the test or run that covers it. A third review, of the
TX arbiter, atomic execution and the RAM input registers, worked from the
documents alone and added four cases. Checked against the design, three
are not faults, and the fourth belongs to the large build. A test name refers to
``dv/tests.list``. Where the feature comes in a later release, the row says
so.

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
