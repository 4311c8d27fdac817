Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and who worked concrete cases through it. A second review added six cases.
Each finding below has its failing case, its severity, the fix that is now in
the design and the test or run that covers it. A test name refers to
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
