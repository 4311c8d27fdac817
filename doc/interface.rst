Meadowlark-RMA interface specification
======================================

Meadowlark-RMA takes work queue entries (WQEs) from one submission ring in
host memory and carries them as PUT, GET, fetch-and-add (FADD) and
compare-and-swap (CAS) requests to peer engines over Ethernet II, IPv4 and
UDP. The peer executes the requests against its own memory and answers with
acknowledgments and responses. Requests between two fences may execute in any
order, and completions are always written to the completion ring in
submission order, one completion queue entry (CQE) per WQE.

This document specifies what is seen at the ports and registers. It is the
reference for the testbench and the transaction-level model. Where two
requests can meet on one address or resource, the outcome is given, or the
document states that the order is free.

Builds
------

The block is one parameterized engine with two build tops.

================================  ===================  ====================
Parameter                         Small build          Large build
================================  ===================  ====================
Top module                        ``mr_engine_small``  ``mr_engine_large``
Ports (MAC stream pairs, AXI4     1                    2
masters)
Stream and memory data width      512 bits             1,024 bits
Destinations (peers)              32                   128
Ring slots, requests in flight    1,024                4,096
Outstanding payload reads a port  64                   256
Response credit (records a peer)  32                   16
================================  ===================  ====================

``mr_engine_small`` has one parameter, ``OPEN_PSN`` (24 bits, default 0).
Every session opens at this PSN in both directions: the first REQ frame to a
peer after it goes UP carries PSN OPEN_PSN, and the receive window of a source
opens there, so the first ACK PSN that the engine sends to it is OPEN_PSN. The
same value must be used at both ends. It is 0 in the shipped build. The
testbench sets it just below 2\ :sup:`24` so that a short test crosses the
PSN wrap.

Only the small build is available in this release. The large build's second
lane is described here so that its register and frame formats are fixed, but
``mr_engine_large`` is not delivered yet.

Clock and reset
---------------

Every port is synchronous to ``clk`` (575 MHz target). ``rst`` is a
synchronous, active-high reset of the whole engine. There is one clock domain,
so a reset always resets the whole block.

While ``rst`` is asserted and in the first cycle after it is released:

* ``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``,
  ``s_axil_bvalid`` and ``s_axil_rvalid`` are low.
* ``m_axi_awvalid``, ``m_axi_wvalid`` and ``m_axi_arvalid`` are low, and
  ``m_axi_bready`` and ``m_axi_rready`` are low.
* ``m_axis_tx_tvalid`` and ``s_axis_rx_tready`` are low.
* ``irq`` is low.

From the second cycle after reset ends, the AXI4-Lite port accepts accesses.
An access presented in the first cycle after reset is held by the master (as
AXI requires) and completes normally. A frame that arrives on
``s_axis_rx`` while ``tready`` is low waits at the MAC.

Reset returns every register to its reset value, every peer to DISABLED and
all rings, counters and in-flight state to empty. Requests in flight are
lost, and no CQE is written for them. Outstanding AXI4 transactions are
abandoned, so the memory model must also be reset with the engine. Because
MAC_HI and MAC_LO reset to zero, arriving frames are dropped as RX_BAD_ETH
until software writes the MAC address again. A frame
that was being sent when reset was asserted ends without ``tlast``, and the
MAC must discard it. Peers of a reset engine see their frames dropped (the
engine's peers are DISABLED) until software brings both ends UP again with a
new session epoch.

Ports
-----

Port-indexed buses are flattened, with port ``k`` in bits ``[k*W +: W]``.
``P`` is the number of ports and ``D`` the data width.

===========================  ====  =========  ==================================
Signal                       Dir   Width      Description
===========================  ====  =========  ==================================
``clk``                      in    1          clock
``rst``                      in    1          synchronous reset, active high
``s_axil_aw*``, ``w*``,      —     —          AXI4-Lite slave, 16-bit address,
``b*``, ``ar*``, ``r*``                       32-bit data
``m_axi_aw*`` to ``r*``      —     —          AXI4 master per port, 64-bit
                                              address, ``D``-bit data, 10-bit ID
``m_axis_tx_tdata``          out   P·D        TX frame data, byte 0 in bits 7:0
``m_axis_tx_tkeep``          out   P·D/8      byte enables, all ones but on the
                                              last beat
``m_axis_tx_tvalid``         out   P          TX valid
``m_axis_tx_tready``         in    P          TX ready
``m_axis_tx_tlast``          out   P          last beat of a frame
``s_axis_rx_tdata``          in    P·D        RX frame data
``s_axis_rx_tkeep``          in    P·D/8      byte enables
``s_axis_rx_tvalid``         in    P          RX valid
``s_axis_rx_tready``         out   P          RX ready
``s_axis_rx_tlast``          in    P          last beat of a frame
``s_axis_rx_tuser``          in    P          bad FCS, meaningful on the last
                                              beat only
``irq``                      out   1          level interrupt
===========================  ====  =========  ==================================

Streams carry whole Ethernet frames from the destination MAC address to the
last payload byte, without preamble or FCS. The MAC adds and checks those.
``tkeep`` is all ones on every beat but the last, where it has contiguous ones
from bit 0. TX frames stream without gaps once their first beat is presented,
unless ``tready`` stalls them.

The AXI4 masters issue INCR bursts of full-width beats (``awsize`` and
``arsize`` equal to log2 of D/8) that never cross a 4 KB boundary. Addresses
are aligned to the beat, and partial writes use ``wstrb``. Read data may
return out of order between IDs and in order within one ID. W beats follow AW
order. The data of a response other than OKAY is used as returned (see
MEM_ERRORS).

Registers
---------

All registers are 32 bits wide. Writes with partial ``wstrb`` update only the
enabled bytes. Bits outside a register's fields read as zero, and writes to
them are ignored. A read of an unmapped address returns zero, and a write to
it is ignored. Both return OKAY. Peer entries at or above the number of peers
in CAPS, and bytes 0x10 to 0x1F of a key entry, are unmapped.

=======  ==============  ====  ==========  ================================================
Offset   Name            Acc   Reset       Description
=======  ==============  ====  ==========  ================================================
0x0000   ID              RO    0x4D520001  block identifier and version
0x0004   CAPS            RO    build       [7:0] ports, [15:8] log2 of ring slots,
                                           [31:16] peers
0x0008   CTRL            RW    0           [0] ENABLE: fetch new WQEs
0x000C   STATUS          RO    1           [0] IDLE: no WQE fetched and not completed,
                                           none posted while CTRL.ENABLE is 1, and no
                                           frame or memory access of the requester or
                                           the responder in flight
0x0010   NODE_ID         RW    0           [7:0] this engine's node id
0x0014   MAC_LO          RW    0           MAC address bits 31:0
0x0018   MAC_HI          RW    0           [15:0] MAC address bits 47:32
0x001C   IP_ADDR         RW    0           IPv4 address
0x0020   UDP_PORT        RW    4791        [15:0] UDP source and destination port
0x0024   MTU             RW    4096        [12:0] data bytes a frame, 16 to 4096
0x0028   HOLD            RW    64          [15:0] hold time of a partial frame, cycles
0x002C   DRR_QUANTUM     RW    4096        [15:0] deficit round robin quantum, bytes,
                                           1 to 65535, 0 acts as 1
0x0030   RTO             RW    65536       [23:0] retransmit timeout, cycles
0x0034   RETRY_LIMIT     RW    7           [3:0] retransmissions before DOWN
0x0038   CREDIT_MAX      RW    256         [8:0] credit window maximum, frames
0x003C   CREDIT_PERIOD   RW    1024        [15:0] credit regrowth period, cycles
0x0040   RX_THROTTLE     RW    12288       [15:0] RX buffer bytes above which the
                                           throttle bit is sent
0x0044   IRQ_COUNT       RW    1           [15:0] CQEs per interrupt, 0 disables
0x0048   IRQ_TIME        RW    0           [15:0] cycles from the first unsignalled
                                           CQE to the interrupt, 0 disables
0x004C   IRQ_STATUS      W1C   0           [0] completion interrupt pending
0x0050   IRQ_ENABLE      RW    0           [0] drive ``irq`` from IRQ_STATUS[0]
0x0054   PROBE           RW    0           [23:0] probe time, cycles, 0 disables
0x0060   SQ_BASE_LO      RW    0           submission ring base, 4 KB aligned
0x0064   SQ_BASE_HI      RW    0
0x0068   SQ_SIZE         RW    10          [3:0] log2 of the ring size in blocks, 4 to
                                           log2 of ring slots; a write resets the SQ
                                           pointers
0x006C   SQ_TAIL         RW    0           [15:0] doorbell, blocks posted
0x0070   SQ_HEAD         RO    0           [15:0] blocks whose WQEs are completed
0x0080   CQ_BASE_LO      RW    0           completion ring base, 4 KB aligned
0x0084   CQ_BASE_HI      RW    0
0x0088   CQ_SIZE         RW    10          [3:0] log2 of the ring size in CQEs, 4 to
                                           log2 of ring slots; a write resets the CQ
                                           pointers
0x008C   CQ_HEAD         RW    0           [15:0] CQEs consumed by software
0x0090   CQ_TAIL         RO    0           [15:0] CQEs written
0x0100   COUNTERS        RC    0           64 counters, 4 bytes each (see below)
0x1000   PEERS           RW    see below   16 bytes a peer, peers 0 to 127
0x2000   KEYS            RW    0           32 bytes a window, windows 0 to 15
=======  ==============  ====  ==========  ================================================

SQ_SIZE and CQ_SIZE values outside 4 to log2 of the ring slots are clamped to
that range. Bits 11:0 of SQ_BASE_LO and CQ_BASE_LO read as zero, so the rings
are always 4 KB aligned. When a counter clear and an increment fall in the
same cycle, the clear wins. When the interrupt condition and a write of 1 to
IRQ_STATUS fall in the same cycle, the interrupt stays pending.

The ring pointers SQ_TAIL, SQ_HEAD, CQ_HEAD and CQ_TAIL are free-running
16-bit counts. A ring position is the count modulo the ring size. The ring is
empty when head equals tail and full when tail minus head equals the size.
SQ_SIZE and CQ_SIZE must only be written while CTRL.ENABLE is 0 and
STATUS.IDLE is 1. Writing SQ_SIZE sets SQ_TAIL and SQ_HEAD to 0, and writing
CQ_SIZE sets CQ_HEAD and CQ_TAIL to 0.

Counters are 32 bits wide and saturate at all ones, except the six byte
counters, which are 64 bits wide at two consecutive indexes (low word first)
and wrap. Reading the low word of a byte counter captures its high word, and
the next read of the high word returns the captured value, so software reads
the low word first. Writing any value to a counter clears it (RC in the
table), and writing either word of a byte counter clears the whole counter.
Indexes 62 and 63 read as zero.

=====  ====================  ======================================================
Index  Name                  Counts
=====  ====================  ======================================================
0      RX_BAD_FCS            frames with the bad-FCS flag
1      RX_BAD_ETH            wrong destination MAC or EtherType
2      RX_BAD_IP             wrong IP version, header length, protocol, destination
                             or total length
3      RX_BAD_IP_CSUM        IPv4 header checksum errors
4      RX_BAD_UDP            wrong UDP destination port or length
5      RX_BAD_TRANSPORT      wrong transport version, type or destination node
6      RX_BAD_SOURCE         source node out of range
7      RX_BAD_EPOCH          session epoch differs from the peer entry's
8      RX_BAD_RECORDS        records that do not match the record count, the bytes
                             carried or the frame type
9      RX_BAD_LENGTH         frame shorter than 64 bytes or longer than 5,184
10     RX_DUP_REQ            completed REQ frames received again, including those
                             then dropped as RX_DUP_NO_SPACE
11     RX_EXECUTING          REQ frames received again while still executing
12     RX_OUT_OF_WINDOW      REQ frames outside the receive window
13     RX_BAD_ACK            acknowledgments outside the sent range, and frames
                             with a SACK bit at or above the sent PSN
14     RX_DUP_RESP           RESP frames for a descriptor already answered or retired
15     RX_STRAY_RESP         RESP frames for a PSN that is not outstanding
16     RX_DUP_NO_SPACE       duplicates not answered for lack of response descriptors
17     RX_KEY_FAIL           new REQ frames refused by a key, bounds, rights or
                             alignment check
18     RX_NAK                NAK frames accepted
19     RX_WRONG_LANE         frames arriving on the other port (large build)
20     RX_PEER_DOWN          frames from a source that is not UP
21     RX_FRAMES             frames accepted
22     TX_REQ                REQ frames sent, frames sent again included
23     TX_RESP               RESP frames sent
24     TX_ACK                ACK frames sent, NAK frames included
25     WQE_ERRORS            WQEs failing validation, every status
26     RETRANSMITS           REQ frames sent again
27     TIMEOUTS              retransmit timer expiries
28     CQ_FULL_STALLS        cycles commit waits on a full completion ring
29     MEM_ERRORS            R beats and B responses other than OKAY
30     RX_ACK_UNSENT         the part of RX_BAD_ACK whose ACK PSN is at or above
                             the sent PSN and less than 2\ :sup:`23` above it
31     RX_ACK_RETIRED        the rest of RX_BAD_ACK's out-of-range ACK PSNs
                             (below the oldest unretired PSN)
32     WQE_BAD_OPCODE        WQEs completed with BAD_OPCODE
33     WQE_BAD_FLAGS         WQEs completed with BAD_FLAGS
34     WQE_BAD_BLOCKS        WQEs completed with BAD_BLOCKS
35     WQE_BAD_LENGTH        WQEs completed with BAD_LENGTH
36     WQE_BAD_ALIGN         WQEs completed with BAD_ALIGN
37     WQE_BAD_DEST          WQEs completed with BAD_DEST
38     WQE_DEST_NOT_UP       WQEs completed with DEST_NOT_UP
39     WQE_OVER_MTU          WQEs completed with OVER_MTU
40     WQE_BAD_LKEY          WQEs completed with BAD_LKEY
41     RETX_TIMEOUT          REQ frames sent again after a timer or probe expiry
42     RETX_SACK             REQ frames sent again by fast retransmission
43     RETRY_LIMIT           destinations taken DOWN at the retry limit
44     TX_NAK                NAK frames sent
45     TX_THROTTLE           frames sent with THROTTLE set
46     RX_THROTTLE           accepted frames with THROTTLE set
47     RX_REQ                REQ frames accepted by the receive checks
48     RX_RESP               RESP frames accepted by the receive checks
49     RX_ACK                ACK frames accepted by the receive checks, NAK
                             frames included
50–51  TX_REQ_BYTES          bytes of REQ frames sent (64 bits)
52–53  TX_RESP_BYTES         bytes of RESP frames sent (64 bits)
54–55  TX_ACK_BYTES          bytes of ACK and NAK frames sent (64 bits)
56–57  RX_REQ_BYTES          bytes of REQ frames accepted (64 bits)
58–59  RX_RESP_BYTES         bytes of RESP frames accepted (64 bits)
60–61  RX_ACK_BYTES          bytes of ACK and NAK frames accepted (64 bits)
=====  ====================  ======================================================

In this release every counter counts except 18, 19 and 44, which stay at
zero because NAKs and the second port are not built. RETRY_LIMIT counts
every destination that the hardware takes DOWN, which only the retry limit
does while NAKs are not built. A DOWN written by software within two cycles
of the expiry that finds the retry limit may leave RETRY_LIMIT uncounted,
while the WQEs complete with RETRY_EXCEEDED.

Frame bytes are counted as they cross the stream port, from the destination
MAC address to the last payload byte. A frame is counted as sent when the MAC
takes its last beat, and as accepted when it passes the receive checks
(RX_FRAMES), before the PSN window or any later step decides what to do with
it. TX_THROTTLE and RX_THROTTLE count frames of every type. RX_FRAMES equals
RX_REQ + RX_RESP + RX_ACK, and WQE_ERRORS equals the sum of counters 32 to
40. RX_BAD_ACK equals RX_ACK_UNSENT + RX_ACK_RETIRED plus the frames counted
for a SACK bit at or above the sent PSN.

RETX_TIMEOUT and RETX_SACK count a frame when the reliability engine hands
it on to be sent again, and RETRANSMITS counts it when the MAC takes its
first beat. Their sum therefore leads RETRANSMITS while such a frame waits,
and it stays above RETRANSMITS when the destination leaves UP before the
frame is sent, because the frame is then dropped. While the engine is idle
and no destination has left UP, RETRANSMITS equals RETX_TIMEOUT + RETX_SACK.

MEM_ERRORS counts every R beat and B response other than OKAY that the AXI4
master takes, ring reads and CQE writes included, so it rises by two in a
cycle that has both. In the large build every counter counts the events of
both ports, so it can rise by two in a cycle, and MEM_ERRORS by four.

Interrupt
~~~~~~~~~

IRQ_STATUS[0] is set when IRQ_COUNT CQEs have been written since it was last
set, or when IRQ_TIME cycles have passed since the first CQE written after it
was last set. A CQE counts as written when its write response returns, and
CQEs written together in one beat count together. A zero in either register
disables that condition. The count restarts from zero when IRQ_STATUS[0] is
set, so CQEs beyond IRQ_COUNT in the beat that sets it are not carried. A new
IRQ_COUNT or IRQ_TIME at or below the count or time already reached sets
IRQ_STATUS[0] at once. ``irq`` is IRQ_STATUS[0] and IRQ_ENABLE[0]. Software
clears IRQ_STATUS[0] by writing 1.

Peer table
~~~~~~~~~~

Each peer ``p`` has a 16-byte entry at 0x1000 + 16·p. The peer index is the
peer's node id.

======  =========  ==========================================================
Offset  Name       Description
======  =========  ==========================================================
0x0     STATE      [1:0] state (0 DISABLED, 1 UP, 2 DOWN), [15:8] session epoch
0x4     MAC_LO     peer MAC address bits 31:0
0x8     MAC_HI     [15:0] peer MAC address bits 47:32
0xC     IP         peer IPv4 address
======  =========  ==========================================================

A write to STATE is a request, and a read returns the current state and epoch.

================  ===============  ===============================================
Current state     Write            Effect
================  ===============  ===============================================
DISABLED          UP, epoch E      UP with epoch E at once; PSN state of the peer
                                   is cleared in both directions
DISABLED          other            ignored
UP                DOWN or          DOWN at once (see below). Write DISABLED
                  DISABLED         again to disable the peer.
UP                UP               ignored
DOWN              UP, epoch E      UP with epoch E once the peer is quiet; PSN
                                   state cleared
DOWN              DISABLED         DISABLED once the peer is quiet
DOWN              DOWN             ignored
================  ===============  ===============================================

A write of DOWN or DISABLED to an UP peer takes effect two cycles after the
W handshake of the STATE write, or three when the retry limit takes a peer
DOWN in the cycle after the handshake. From that cycle a WQE to the peer that
enters the decoder fails with DEST_NOT_UP, and an ACK or RESP frame from the
peer whose ACK fields or RESP check the RX path then offers to the requester
is dropped (RX_PEER_DOWN). An answer acts in full when the requester takes
its ACK fields or RESP check before that cycle. The RX path offers them six
cycles after the frame's last beat when no frame waits ahead of it, so such
an answer whose last beat is taken at least five cycles before the W
handshake acts.

A pending request takes effect at most one cycle per peer after the peer
becomes quiet. A write of DOWN to a DOWN peer leaves a pending request in
place. The MAC and IP words have no reset value and must be written before
the peer is brought UP. A peer is quiet when the requester has no frame
descriptor for it in the answered state, the responder holds no REQ frame
from it (accepted or duplicate) that has not completed, the RX path has no
step of a frame from it offered and not yet taken, no RESP job or RESP frame
to it is queued or being built, and TX holds no frame or payload read for
it. A WQE that passed the peer check before the DOWN and has not yet
reached the peer's queue also keeps the peer from being quiet, so that it
completes with PEER_DOWN and is never sent in the next session. A pending
request to leave DOWN is replaced by a later write, and software polls STATE
to see it take effect.

Effects of DOWN (a WQE that the decoder sees while its peer goes DOWN may
complete with DEST_NOT_UP or PEER_DOWN):

* New WQEs to the peer fail in the decoder with DEST_NOT_UP.
* WQEs queued for the peer and not yet in a frame complete with PEER_DOWN.
* Frames to the peer that are formed but not yet answered complete with
  PEER_DOWN for each of their WQEs. Frames still waiting in TX are discarded.
  A REQ frame whose first beat the MAC was already offered is sent whole. If
  the W handshake of the STATE write falls in cycle t, no REQ frame to the
  peer has its first beat presented on ``m_axis_tx_tvalid`` in cycle t + 3
  or later. The write takes effect a cycle later for each cycle in which
  the hardware takes a peer DOWN at the retry limit at the same time.
* ACK and RESP frames already queued for the peer may still be sent.
* Frames in the answered state (their RESP is being landed) finish their
  memory writes and complete normally.
* ACK and RESP frames from the peer are dropped (RX_PEER_DOWN), and so are
  REQ frames.

Going UP also ends the responder's error state for the peer (see
Protection).

Key table
~~~~~~~~~

Window ``k`` has a 32-byte entry at 0x2000 + 32·k: base address (0x00 low,
0x04 high), length in bytes (0x08) and an access word (0x0C) with [11:0] tag,
[16] local read, [17] local write, [18] remote read, [19] remote write, [20]
remote atomic and [31] valid. A key is 16 bits, with the window index in
bits 3:0 and the tag in bits 15:4. The window covers the bytes from its base
to base + length − 1, so a window of length 0 covers nothing.

An access of LENGTH bytes at address A with key K passes the key check when
window K[3:0] is valid, its tag equals K[15:4], A is at least the base,
A + LENGTH is at most base + length (both sums taken without wrapping past
2\ :sup:`64`, so a sum that would wrap fails) and the window grants the
access's right. A sum of exactly 2\ :sup:`64` does not wrap, so a window or
an access may end at the last byte of the address space. The decoder checks
local keys (see Validation), and the responder checks the remote key of
every record of a new REQ frame (see Protection).

Each word of an entry takes effect on its own, from the second cycle after
the write's B response, and a check that has passed is never repeated. So
software that changes a window in use first clears valid, then waits until no
request that uses the window is in flight (STATUS.IDLE for local keys, and
for remote keys every peer that may use it quiet or DOWN), writes the other
words and sets valid last. A WQE decoded or a record checked before the
write completes under the old entry.

Submission ring and WQE format
------------------------------

The submission ring holds 32-byte blocks at SQ_BASE + 32·(count mod size).
A WQE is one header block, followed by inline data blocks for an inline PUT.
The slot number of a WQE is the ring position of its header block. Software
writes WQEs, then writes SQ_TAIL with the count of blocks posted. The engine
fetches blocks up to SQ_TAIL, but never more than the ring size past SQ_HEAD.
SQ_HEAD moves past a WQE's blocks when its CQE is written, after which
software may reuse them. A WQE may wrap around the end of the ring.

Header block fields (multi-byte fields little-endian, as software writes
them):

=======  ====  ===========  ====================================================
Bytes    Bits  Field        Description
=======  ====  ===========  ====================================================
0        3:0   OPCODE       0 NOP, 1 PUT, 2 GET, 3 FADD, 4 CAS
0        7:4   —            reserved, 0
1        0     FENCE        wait for every earlier request to be acknowledged
1        1     INLINE       PUT data follows in the next blocks
1        7:2   —            reserved, 0
2        7:0   BLOCKS       blocks in this WQE, 1 to 4
3        7:0   DEST         destination peer (node id)
4–5            LENGTH       bytes, 1 to 4,096 (8 for FADD and CAS)
6–7            RKEY         remote key
8–15           RADDR        remote address
16–23          LADDR        local address (PUT source, GET destination)
16–23          OPERAND_A    FADD addend, CAS compare value
24–25          LKEY         local key (PUT, GET)
24–31          OPERAND_B    CAS swap value
=======  ====  ===========  ====================================================

Bytes 26 to 31 of a PUT or GET, bytes 24 to 31 of a FADD and bytes 3 to 31 of
a NOP are ignored. An inline PUT carries its LENGTH bytes (at most 96) from
byte 0 of the block after the header. Its BLOCKS is 1 + ceil(LENGTH / 32), so
it takes 2 to 4 slots, and a ring of inline PUTs holds fewer requests in
flight than a ring of single-block WQEs. Every other WQE has BLOCKS = 1.

Validation
~~~~~~~~~~

The decoder checks each WQE in the order below. The first failing check sets
the status, the WQE is never sent, and its CQE is written in its ring
position with that status. The rest of the ring proceeds normally. A FENCE
flag on a failing WQE still opens a new fence epoch.

==  ==============================================================  ============
#   Check                                                           Status
==  ==============================================================  ============
1   OPCODE is 0 to 4 and bits 7:4 of byte 0 are 0                   BAD_OPCODE
2   reserved flag bits are 0, and INLINE only with PUT              BAD_FLAGS
3   BLOCKS is 1 to 4                                                BAD_BLOCKS
4   BLOCKS is 1 + ceil(LENGTH/32) for an inline PUT (LENGTH ≤ 96)   BAD_BLOCKS
    and 1 otherwise
5   LENGTH is 1 to 4,096 for PUT and GET, at most 96 inline, and 8  BAD_LENGTH
    for FADD and CAS, and RADDR + LENGTH does not wrap past
    2\ :sup:`64`
6   RADDR is 8-byte aligned for FADD and CAS                        BAD_ALIGN
7   DEST is below the number of peers                               BAD_DEST
8   DEST is UP                                                      DEST_NOT_UP
9   the data (PUT) or response data (GET) padded to 16 bytes, or    OVER_MTU
    16 bytes for an atomic, is at most MTU
10  LKEY passes the key check (see Key table) for LENGTH bytes at     BAD_LKEY
    LADDR, with the local read right for a PUT and the local write
    right for a GET (not for an inline PUT, FADD or CAS)
==  ==============================================================  ============

NOPs are checked only against checks 1 to 4. Whatever the checks find, a WQE
occupies BLOCKS blocks when BLOCKS is 1 to 4 and one block otherwise, so a
malformed header never moves the position of the next WQE by more than its
own BLOCKS field says. When check 4 fails, check 5 onward are not applied. An inline PUT whose LENGTH exceeds 96 fails
check 4 when BLOCKS is not 1 + ceil(LENGTH/32) and check 5 otherwise.

A WQE that passed check 9 is sent even if MTU is later lowered below it, and
a new MTU bounds the frames formed after it.

Completion ring and CQE format
------------------------------

The engine writes one 16-byte CQE per WQE at CQ_BASE + 16·(CQ_TAIL mod size),
in slot order, and then advances CQ_TAIL. It waits while the ring is full
(CQ_TAIL − CQ_HEAD equals the size), and no completion is lost.

=======  ====  =========  ========================================================
Bytes    Bits  Field      Description
=======  ====  =========  ========================================================
0–7            RESULT     original memory value for FADD and CAS with status OK,
                          otherwise 0
8–9            SLOT       slot number of the WQE
10       3:0   OPCODE     the WQE's OPCODE field
10       7:4   —          0
11       7:0   STATUS     completion status
12       0     PHASE      1 on the first pass of the ring, then alternating
12–15          —          0
=======  ====  =========  ========================================================

PHASE is 1 when ⌊CQ_TAIL / size⌋ is even at the time of the write, and 0 when
it is odd.

====  ===============  ===========================================================
Code  Name             Meaning
====  ===============  ===========================================================
0x00  OK               completed
0x01  BAD_OPCODE       validation check 1
0x02  BAD_FLAGS        validation check 2
0x03  BAD_BLOCKS       validation checks 3 and 4
0x04  BAD_LENGTH       validation check 5
0x05  BAD_ALIGN        validation check 6
0x06  BAD_DEST         validation check 7
0x07  DEST_NOT_UP      validation check 8
0x08  OVER_MTU         validation check 9
0x09  BAD_LKEY         validation check 10
0x10  PEER_DOWN        the peer went DOWN before the request was answered
0x11  RETRY_EXCEEDED   the retry limit was reached
0x12  REMOTE_ACCESS    the peer refused the request with a NAK
====  ===============  ===========================================================

A NOP completes with OK once every earlier WQE has completed. It is never
sent.

Frame format
------------

Every frame starts with 64 bytes of headers. Multi-byte header and record
fields are big-endian (network order).

=======  =====  ======================================================================
Offset   Bytes  Field
=======  =====  ======================================================================
0        6      Ethernet destination: the peer's MAC from the peer table
6        6      Ethernet source: MAC_HI, MAC_LO
12       2      EtherType 0x0800
14       1      IPv4 version and header length, 0x45
15       1      DSCP and ECN, 0
16       2      IPv4 total length: frame length − 14
18       2      identification, 0
20       2      flags and fragment offset, 0x4000 (don't fragment)
22       1      TTL, 64
23       1      protocol, 17 (UDP)
24       2      IPv4 header checksum
26       4      source IPv4 address: IP_ADDR
30       4      destination IPv4 address: the peer's IP
34       2      UDP source port: UDP_PORT
36       2      UDP destination port: UDP_PORT
38       2      UDP length: frame length − 34
40       2      UDP checksum, 0
42       1      [7:4] transport version 1, [3:0] frame type (1 REQ, 2 RESP, 3 ACK)
43       1      flags: [0] THROTTLE, others 0
44       1      source node id
45       1      destination node id
46       1      session epoch of the sender's peer entry for the destination
47       1      NAK code: 0, or 1 (REMOTE_ACCESS) in a NAK frame
48       3      PSN: REQ, the frame's PSN; RESP, the PSN of the REQ it answers; ACK, 0;
                NAK, the refused PSN
51       3      ACK PSN: every REQ PSN from the destination below it is completed
54       8      SACK bitmap: bit i (bit 0 in byte 61) set when PSN ACK PSN + 1 + i
                is completed, the frame at the ACK PSN has not been received,
                and no PSN between the two has been received and not yet
                completed
62       1      record count, 0 to 64
63       1      NAK record index: in a NAK frame the first refused record, else 0
=======  =====  ======================================================================

Records follow from offset 64, each a 16-byte header and its data padded
with zeros to a multiple of 16 bytes.

=======  =====  ==========================================================
Offset   Bytes  Field
=======  =====  ==========================================================
0        2      [15:12] opcode, [11:0] LENGTH − 1
2        2      RKEY
4        2      requester's slot number (GET, FADD, CAS; 0 for PUT)
6        2      atomic sequence number (FADD, CAS; 0 otherwise)
8        8      RADDR
=======  =====  ==========================================================

================  ==========================================================
Record            Data
================  ==========================================================
REQ PUT           LENGTH bytes of payload
REQ GET           none
REQ FADD, CAS     16 bytes: OPERAND_A, then OPERAND_B (0 for FADD)
RESP GET          LENGTH bytes read at RADDR
RESP FADD, CAS    16 bytes: the original value, then 8 zero bytes
================  ==========================================================

A RESP frame carries one record for each GET, FADD and CAS record of the REQ
frame it answers, in the same order, each with the header of its request.
A requester does not check a RESP's records against its REQ frame. A RESP
that differs is outside the protocol.
An ACK frame has no records and is 64 bytes long. The padded data of a REQ
frame is at most MTU bytes, and so is the padded data of the RESP it will
cause. The exception is a first record that passed check 9 before MTU was
lowered. It may exceed MTU, and it is then the only REQ data (or response
data) of its frame. A frame holds at most 64 records, so no frame exceeds
5,184 bytes.

Every frame carries the ACK PSN and SACK bitmap of the sender's receive
window for the destination, and the THROTTLE flag of the sender's RX buffer.
While the destination stays open, the ACK PSN of a frame is never behind
that of an earlier frame to it, modulo 2\ :sup:`24`. Once a peer goes UP,
every frame for it whose first beat is offered after that cycle, including
one formed or queued earlier, carries the state of the new session's receive
window.

Operation
---------

Dispatch and packing
~~~~~~~~~~~~~~~~~~~~

Each valid WQE is appended to a queue for its destination. Several requests
for one destination are packed into one REQ frame, in ring order. A bounded
number of requests wait in the queues of open destinations before they are
formed into frames (see Dispatch bound below), and further WQEs wait in the ring until
formation takes some. This keeps the requests of a later doorbell out of the
frames of an earlier one, so that completions return in step with
submission. A frame is
formed for a destination when its queue holds 64 records or MTU bytes of
padded data (or response data), when the oldest queued request has waited
HOLD cycles, or when a fence is waiting. Destinations that are ready are
served by deficit round robin with a quantum of DRR_QUANTUM bytes (see
below). A frame never holds records of two fence epochs, and never more GET
and atomic records than the destination's remaining response credit. PUT
payload is read from LADDR as the frame forms. A frame is sent only when all
its data is present.

Each destination has a deficit in bytes, which is one quantum while its queue
is empty. A ready destination with a positive deficit takes a turn, in order
of destination number after the last one served, and keeps it while its
deficit stays positive and it stays ready, also while it waits for room in
the payload buffer. Every REQ frame takes its length less 64 bytes from the
deficit of its destination, so the deficit may end a turn below zero by less
than one frame. When no ready destination has a positive deficit, a round adds
the quantum to the deficit of every ready destination. A round that leaves
them all at or below zero is followed by one that adds twice as much, up to
64 bytes or the quantum if that is larger. A deficit therefore stays between
−5,119 bytes and the larger of DRR_QUANTUM and 64. Over any interval in which
two destinations stay ready and formation can serve both (neither waits for a
later fence epoch or for response credit), the bytes of their REQ frames, less
64 bytes a frame, differ by less than two frames of 5,184 bytes plus twice
DRR_QUANTUM.

A destination whose first queued request cannot join a frame yet, because it
belongs to a later fence epoch or needs response credit that the destination
does not have, ends its turn there and keeps its deficit. It is still offered
turns in its order, but it counts as not ready for rounds until a frame of it
is formed.

REQ frames take consecutive PSNs per destination, starting at OPEN_PSN when
the peer goes UP, modulo 2\ :sup:`24`. They leave in PSN order. A destination has at
most 256 frames from its oldest unretired PSN to the last PSN sent, counting
retired frames above the oldest unretired one, so a new PSN never reuses the
descriptor of an unretired frame and always falls in the peer's receive
window. Formation normally stops a destination at 255 and may send one more.

TX chooses the class of each frame when the frame before it ends: an ACK
frame if an ACK is waiting, otherwise a RESP frame if one is waiting,
otherwise a REQ frame. A frame that has started is never interrupted, and the
frames of one class leave in the order they were offered to TX.

The receive window raises the ACK request of a frame with only PUT records
a set number of cycles after the B handshake of the frame's last write,
counted from the cycle in which ``bvalid`` and ``bready`` are both high to
the cycle in which ``ack_req_valid`` of the TX arbiter is high:

=================================  =====================
Completion of the frame            Cycles
=================================  =====================
leaves the ACK PSN where it is     7
moves the ACK PSN by 1 to 4        10
moves the ACK PSN by n > 4         10 + 3 ⌊(n − 1) / 4⌋
=================================  =====================

These counts hold while the windows of other sources do not change. Frames
complete in the order they were accepted, so the count of a frame starts at
the latest B handshake of it and of the frames from its source accepted
before it. An atomic completes one cycle after the B handshake of its write.
The requests of one source merge when its frames complete close together. A
frame whose count starts before the count of the frame before it has ended
can take over that frame's request, which then comes when the later count
ends.

A frame can lie more than 64 PSNs past a PSN not yet received, or behind a
received frame that has not completed, where no ACK state can cover it. Its
request still reaches TX with the state that the window has. Once the ACK
state of a source has left a completed PSN out in this way, the next advance
of its ACK PSN raises one more request, whatever records the frame that
moves it carries. That request is counted as in the table from the last B
handshake of that frame.

An ACK request reaches TX once the ACK state that the receive window gives
TX covers the frame that completed at the responder (``ack_req_valid`` of
the TX arbiter). Count the cycles from that cycle to the cycle in which the
MAC takes the first beat of the next ACK frame, leaving out every cycle in
which ``tvalid`` is high and ``tready`` low. The count is at most R + 4,
where R is the number of beats of the frame in progress that the MAC had not
taken before that cycle, counting a first beat already presented (0 between
frames). A frame is at most
5,184 bytes, or 81 beats of 64 bytes, so the count never exceeds 85.

That ACK frame can be for another peer. Each ACK frame for another peer that
is sent first delays the ACK frame for the requesting peer by one cycle. An
ACK frame whose header was built before the request carries the older window
state, so the request is then carried by the next ACK frame to that peer, at
most four cycles after the first. A RESP frame waits at most for the frame in
progress and the ACK frames sent before it.

Acknowledgment and retirement
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A REQ frame with only PUT records retires when a frame from its destination
carries an ACK PSN above its PSN or its SACK bit. A REQ frame with a GET or
atomic record retires when its RESP frame has been received and every byte of
the RESP data has been written to memory with its B response. The first copy
of a RESP acts, and later copies are dropped and counted. A later copy counts
as RX_DUP_RESP while the frame's descriptor is still held and as
RX_STRAY_RESP once the base PSN has passed it, so only their sum is fixed. An
ACK PSN outside
the range from the oldest unretired PSN to the next PSN, in modular
arithmetic, is dropped and counted (RX_BAD_ACK), and so is its SACK bitmap.

When a frame retires, each of its WQEs is done. Done WQEs complete in ring
order as described above.

Retransmission
~~~~~~~~~~~~~~

A REQ frame is sent when the MAC takes its first beat. The sent PSN of a
destination is one past the PSN of the last new REQ frame sent to it. Only
frames below the sent PSN can be acknowledged, time out or be retransmitted.
A frame held behind a fence has not been sent, so it never times out, is
never retransmitted and uses up no retries. An ACK PSN outside the range
from the oldest unretired PSN to the sent PSN is dropped with its SACK
bitmap and counted in RX_BAD_ACK. A SACK bit for a PSN at or above the sent
PSN is ignored, and the frame that carries it is counted once in
RX_BAD_ACK. Its other bits and its ACK PSN still act.

Each destination has one retransmit deadline, for its oldest unretired sent
frame. It is set when a frame is sent while no sent frame of the destination
is unretired, when the oldest unretired frame retires and a later sent frame
remains, and after each expiry. It is cleared when no sent frame remains
unretired. A deadline set by a send or a retirement is a probe deadline,
PROBE cycles after it was set, when PROBE is not zero and is less than RTO.
Every other deadline is RTO cycles after it was set. The timer advances in
steps of 16 cycles, so an expiry is seen no earlier than PROBE or RTO cycles
and no later than 128 cycles after that. The expiry of an RTO deadline is a
timeout. Every expiry, a probe's included, is counted in TIMEOUTS.

At a timeout the oldest unretired frame is sent again when it is open (a
frame whose RESP has been received is landing and is not sent again). The
frame keeps its PSN, its WQEs and its records. It is built again from the
submission ring's WQEs, and PUT payload is read again from LADDR. Each
frame sent again in this way raises the destination's retry count by one,
and the count returns to zero when the oldest unretired frame retires. When
a timeout finds the retry count at or above RETRY_LIMIT, nothing is sent.
The destination goes DOWN instead, each WQE
of its open frames completes with RETRY_EXCEEDED in ring order, its queued
WQEs complete with PEER_DOWN, and its answered frames finish normally.

An ACK that passes the range check and has a non-zero SACK bitmap starts a
fast retransmission. Every open frame below the sent PSN, from the ACK PSN
up to the PSN of the highest set SACK bit, whose own bit is clear is sent
again at once, the frame at the ACK PSN included. By the rule of the SACK
field, the responder had not received any of these frames when it took the
ACK state that the frame carries, so a frame that completes late at the
responder is not sent again. A destination starts at most one fast
retransmission in any RTO cycles, and a fast retransmission does not change
the retry count. Every retransmitted frame is counted in RETRANSMITS when it
is sent.

The expiry of a probe deadline sends the oldest unretired frame again when
it is open, as a timeout does, and sets an RTO deadline. A probe leaves the
retry count alone and never takes the destination DOWN, and the frame it
sends is counted in RETX_TIMEOUT. It recovers, after PROBE cycles instead of RTO, a lost frame whose
SACK hole comes within RTO cycles of the destination's last fast
retransmission, a lost frame that no later frame to the destination reveals,
the lost ACK of the last frames, and a frame whose fast retransmission was
lost. PROBE must be longer than
the round trip under load, because a probe that expires before the ACK of
the oldest frame arrives sends that frame once more for nothing. A
destination that stops answering goes DOWN up to PROBE cycles later than
without probes. PROBE is 0 at reset, which turns probes off.

A frame chosen to be sent again, by a timeout, a probe or a fast
retransmission, is checked when its descriptor is read, just before the
engine starts to build the copy. If the frame has retired or its RESP has
been received by then, the copy is dropped. A dropped copy is not sent, is not counted in RETX_TIMEOUT
or RETX_SACK and does not raise the retry count. Once a copy is being built,
the frame's WQEs complete only after the copy has read every one of them and
received the data of every PUT payload read from LADDR. A copy therefore never carries the
records of other WQEs, and the engine never reads a buffer after its CQE has
been written. A copy whose frame retires or is answered while the copy is
built is still sent, unless the destination leaves UP first. Copies are
built one at a time, so timeouts that expire while an earlier copy waits for
TX each send a copy in turn, and the retry count can pass RETRY_LIMIT before
the next timeout finds it.

A retransmitted frame has priority over new REQ frames that the packer has
not yet offered to TX, and comes after ACK and RESP frames. Up to four new
REQ frames already offered to TX may leave before it. The payload buffer
keeps room for one frame of the largest size for retransmission, which new
REQ frames never use, so frames held behind a fence can never block a
retransmission. RESP frames are built in a buffer of their own.

Refused requests
~~~~~~~~~~~~~~~~

NAKs are not built in this release (see Protection), so no destination is
taken DOWN by a NAK yet.

A NAK from a destination that is UP, whose PSN is an unretired sent frame,
ends the session with that destination. Its ACK PSN and SACK bitmap act
first, as in any ACK. Then the record at the NAK record index of the refused
frame completes with REMOTE_ACCESS (the frame's first record when the index
is beyond its records), and the destination goes DOWN as if software had
written DOWN: every other WQE of the refused frame and of its other open
frames completes with PEER_DOWN, its queued WQEs complete with PEER_DOWN, and
its answered frames finish normally. These CQEs are written in ring order
among the completions of every other destination, as always. A NAK whose PSN
is not an unretired sent frame is counted in RX_NAK and has no other effect
beyond its ACK PSN and SACK bitmap. Software reopens the destination as for
any DOWN, with a new session epoch at both ends.

Credit window
~~~~~~~~~~~~~

The responder sets THROTTLE in every frame it sends while its RX buffer
holds more than RX_THROTTLE bytes. The requester keeps a credit window per
destination, counted in frames. It is CREDIT_MAX (1 to 256; 0 acts as 1)
when the destination goes UP. A credit tick comes every CREDIT_PERIOD
cycles, and the cycles from one tick to the next form a credit period. The
first accepted frame with THROTTLE set from a destination in a period halves
its window, rounding down, to no less than 1. Later THROTTLE frames from it
in the same period leave the window as it is. At a tick the window of each
destination that sent no THROTTLE frame in the period that the tick ends
grows by one, up to CREDIT_MAX. A THROTTLE frame accepted in the cycle of a
tick counts in the period that the tick ends, and a destination that goes UP
starts a new period of its own. CREDIT_PERIOD 0 stops the ticks, so a
window then halves at most once after its destination goes UP and never
grows. A change of CREDIT_MAX takes effect at the next tick, which also
lowers every larger window to it.

Formation to a destination stops while the frames from its oldest
unretired PSN to its last formed PSN fill its window, and resumes when
retirement or regrowth makes room. A frame formed before a halving is still
sent.

Dispatch bound
~~~~~~~~~~~~~~

Requests wait unformed in the queue of their destination. A dispatched
request passes through an append FIFO of two entries before the packer
takes it into the count of requests that wait unformed for destinations that
are open (UP, with room in their credit window and below the 256-frame
limit). The packer takes a request only while that count is below 128, and
dispatch takes the next WQE in ring order while the append FIFO has room.
Requests in the append FIFO are dispatched but not counted, so up to 130
dispatched requests wait unformed for open destinations. Requests queued for
a destination that is not open do not count, so a destination that stops
taking frames never stops dispatch and formation for the others while ring
slots remain.

A destination's open state is sampled by a scan of one destination a cycle,
and the count follows a change within 33 cycles. A destination that opens
brings its whole queue into the count, which can then pass 128. The packer
takes nothing more until formation brings the count below 128 again.

Responder
~~~~~~~~~

A REQ frame that passes the receive checks is classified against the
source's receive window. Let d be its PSN minus the window's ACK PSN, modulo
2\ :sup:`24`.

=============================================  ===================================
Frame                                          Action
=============================================  ===================================
d < 256, not received before                   accepted and executed
d < 256, received, not completed               dropped (RX_EXECUTING)
d < 256 and completed, or PSN within 256       counted (RX_DUP_REQ) and answered
below the ACK PSN                              again: PUTs are not written again,
                                               GETs are read again, atomics are
                                               answered from the replay cache
anything else                                  dropped (RX_OUT_OF_WINDOW)
=============================================  ===================================

An accepted frame's PUT data is written to RADDR and its atomics are
executed. Its GETs are read after every write of the frame has its B
response. A frame completes when every PUT write has its B response and every
atomic has executed, and frames of one port complete in the order they were
accepted. Completion marks the PSN completed and advances the window's
ACK PSN over the completed run. A frame with only PUT records is then
answered by an ACK, and ACKs for one source coalesce. A frame with GET or
atomic records is answered by a RESP frame.

Atomics
^^^^^^^

A FADD or CAS acts on the 64-bit little-endian word at RADDR, which is 8-byte
aligned. The operands and the original value travel big-endian in the
records, like every other multi-byte field. The atomic reads the word (the
original value) and then:

* FADD writes the original value plus OPERAND_A, modulo 2\ :sup:`64`.
* CAS writes OPERAND_B when the original value equals OPERAND_A. When it
  differs, nothing is written.

Atomics on one word execute one at a time, whichever source or frame they
come from, so the results on a word form one serialization. Atomics of one
frame on the same word execute in record order. Atomics on different words
execute in parallel. An atomic has executed when its write has its B
response, or once its word is read for a CAS that writes nothing.

The responder holds up to 8 atomics at once, executing or waiting. Each
word maps to one of 64 locks, whose index is the XOR of the 6-bit groups of
RADDR[63:3] (RADDR[8:3], RADDR[14:9] and so on, the last group padded with
zeros). Atomics that map to one lock execute one at a time, in the order in
which they reach the responder. An atomic that waits for its lock does not
hold back later atomics that map to other locks, as long as fewer than 8
atomics are held.

Each executed atomic stores its original value and its atomic sequence
number in the replay cache. The cache holds 32 entries per source, indexed
by the sequence number modulo 32. The atomics that a requester has
outstanding at one destination have sequence numbers that differ modulo 32,
so an entry is not overwritten before its RESP has landed. This engine
numbers its atomics in ring order and holds one while 32 earlier ones have
not completed. The RESP record of an atomic carries the original value from
the cache, then 8 zero bytes.

An atomic in a duplicate frame never executes again. Its RESP record
carries the cached original value when the entry holds the record's
sequence number. When the entry holds another sequence number (the
requester has moved 32 atomics on, or the session changed), the record
carries zero in place of the original value. Such a RESP can only answer a
frame that the requester has already retired, and it is dropped there. The
cache is not cleared when a peer is reopened, and reset leaves its contents
undefined.

The responder reserves response descriptors for each source equal to the
response credit, and a requester never has more GET and atomic records
unretired at a peer than that credit, so an original frame always fits. The
duplicate pool holds 64 records, shared by all sources. A duplicate whose
records do not fit it is not answered, and it is counted in RX_DUP_NO_SPACE
as well as in RX_DUP_REQ.

Protection
^^^^^^^^^^

The remote key of every record of a REQ frame that the window accepts as new
is checked before any record of the frame executes (see Key table): a PUT
needs the remote write right for LENGTH bytes at RADDR, a GET the remote read
right for LENGTH bytes, and a FADD or CAS the remote atomic right for 8 bytes
at an 8-byte aligned RADDR. A frame with one failing record is refused whole:
none of its records executes, no byte of it is written, and it is counted once
in RX_KEY_FAIL. It is not marked received or completed, so the ACK PSN stops
below it. The key checks apply only to a new frame. A completed duplicate is
answered again without a key check, and an out-of-window frame is dropped,
so a late copy of a frame can never raise a NAK. No write ever lands outside
a registered window.

In this release the record key checks are built, but the error state and
NAK frames below are not. A refused frame is counted and left unmarked, and
no NAK is sent or acted on. Its requester gets no answer, so it sends the
frame again at each timeout until the retry limit takes the destination DOWN,
and the frame's WQEs complete with RETRY_EXCEEDED. Later frames from the
source are still classified and executed as usual.

A refused frame puts its source in the error state, which keeps the refused
PSN and the index of its first failing record (records count from 0). While
a source is in the error state, every REQ frame from it that passes the
receive checks is dropped without any other effect and answered with a NAK,
and frames accepted before the refusal complete and are answered as usual.
The error state ends when the peer entry goes UP again (see Peer table).

A NAK frame is an ACK frame (type 3, no records) with NAK code 1, the refused
PSN in its PSN field and the record index in its NAK record index field. Its
ACK PSN, SACK bitmap and THROTTLE flag carry the receive window's state like
any other frame. NAK requests coalesce like ACK requests, so several refused
or later frames from one source may be answered by one NAK, and a NAK that is
lost is sent again when the next frame from the source arrives (for example
the refused frame sent again at its timeout). NAK frames count in TX_ACK and
TX_NAK, and a NAK has the priority of an ACK.

Receive checks
~~~~~~~~~~~~~~

The RX path stores a whole frame before anything acts on it. A frame is
dropped with no other effect, and its counter incremented, when any of the
following holds (the first in this order is counted):

#. the bad-FCS flag is set on the last beat (RX_BAD_FCS)
#. the frame is shorter than 64 bytes or longer than 5,184 bytes
   (RX_BAD_LENGTH)
#. the destination MAC is not MAC_HI, MAC_LO or the EtherType is not 0x0800
   (RX_BAD_ETH)
#. the IP version or header length is not 0x45, the protocol is not 17, the
   destination is not IP_ADDR or the total length is not the frame length − 14
   (RX_BAD_IP)
#. the IPv4 header checksum is wrong (RX_BAD_IP_CSUM). The checksum is
   verified as RFC 1071 does, so a field of 0xFFFF is accepted where 0x0000
   is computed.
#. the UDP destination port is not UDP_PORT or the UDP length is not the
   frame length − 34 (RX_BAD_UDP)
#. the transport version is not 1, the type is not 1 to 3, the destination
   node is not NODE_ID, or the NAK code is not 0, or 1 in an ACK frame
   (RX_BAD_TRANSPORT)
#. the source node is not below the number of peers (RX_BAD_SOURCE)
#. in the large build, the frame arrived on a port other than
   (source ^ NODE_ID) & 1 (RX_WRONG_LANE)
#. the source is not UP (RX_PEER_DOWN)
#. the session epoch differs from the source's peer entry (RX_BAD_EPOCH)
#. the records, walked by their opcodes and lengths, do not end exactly at
   the end of the frame (the record count claims more or fewer bytes than
   the frame carries), or their number differs from the record count, or
   the record count is over 64, or a record is not valid for the frame
   type: a REQ frame carries PUT, GET, FADD and CAS records, a RESP frame
   GET, FADD and CAS records, and an ACK frame none; a FADD or CAS record
   has LENGTH 8 (RX_BAD_RECORDS)

A frame that passes is counted in RX_FRAMES, and its ACK PSN and SACK bitmap
are processed. A RESP frame whose PSN is not an outstanding frame with GET or
atomic records is dropped (RX_STRAY_RESP, or RX_DUP_RESP when it was already
answered). The frame buffer holds at least two frames of the largest size.
When it is full, ``s_axis_rx_tready`` is held low. It drains into memory
writes alone and never waits on TX.

A frame that passed can wait in the frame buffer while its source goes DOWN
and UP again, because a stored frame keeps its peer busy only once a step
has been offered (see Peer table). The source is therefore checked again
before each step that acts on the frame (sending its ACK fields, and the
window check of a REQ or the RESP check of a RESP). The
source must still be UP, and the frame's epoch must equal the peer entry's
current epoch, or the step is skipped. A frame whose window or RESP check is
skipped, or an ACK frame whose ACK fields are skipped, is dropped with no
other effect and counted in RX_PEER_DOWN or RX_BAD_EPOCH. Such a frame is
counted both there and in RX_FRAMES (and in RX_REQ, RX_RESP or RX_ACK). A
step that has been offered is completed, and a frame whose window or RESP
check has been asked goes on to the end. A REQ frame keeps its source busy
from its window check until it completes or is dropped, and any frame keeps
it busy while an offered step waits to be taken, so no step of a frame acts
after its peer has reopened.

Two ports
~~~~~~~~~

The large build has two MAC ports and two AXI4 masters. Every frame between
this engine and peer p, in both directions, uses port (p ^ NODE_ID) & 1, and
both ends compute the same port. NODE_ID must only be written while every
peer is DISABLED and STATUS.IDLE is 1, because it moves peers between the
ports.

Each port has its own RX buffer, and a frame's THROTTLE flag reports the
buffer of the port it leaves on, which is the port its destination sends
on. A destination has one credit window, one PSN space and one queue, all
served through its port. Each port chooses ACK, RESP and REQ frames at its
own frame boundaries under the rules of Dispatch and packing. A frame is at
most 41 beats of 128 bytes, so the ACK wait count of a port never exceeds
45. The dispatch bound holds per port. Each port has its own count of
requests that wait unformed for its open destinations and its own append
FIFO of four entries, so up to 132 dispatched requests of a port wait
unformed for its open destinations. The count of a port follows a change of open state within 65
cycles. A WQE whose port's append FIFO is full waits, and so does every later
WQE, even when the other port has room.

The large build reaches its rate only when the destinations in use are split
between the ports. A destination's port is fixed by its node id, so a set of
destinations that all have the same parity of p ^ NODE_ID is served by
one port, and the other port carries nothing. For example, node 0 sending
to nodes 2, 4, ..., 32 uses port 0 alone and can reach at most half the wire
rate of both ports. The rate target counts both ports and is measured with
the destinations split evenly.

The masters carry this traffic:

================================================  =========================
Traffic                                           Master
================================================  =========================
submission ring reads, one beat (128 bytes) a     k for the lines whose
read, ID 0                                        address bit 7 is k
CQE writes                                        0
PUT payload reads, PUT writes and GET reads of    the port of the peer
the responder, RESP data writes, atomics
================================================  =========================

Both masters address one memory. A write must be visible to reads on both
masters once its B response has returned. The serialization of atomics on
one word from peers of both ports relies on this, and so does a CQE on master
0 that follows GET data written through master 1.

Up to two WQEs complete in one cycle. Their CQEs still take consecutive CQ
positions in ring order and may share a beat. When the ring has room for one
CQE only, the second waits, and CQ_FULL_STALLS counts the cycles in which
the oldest WQE not yet completed is done and waits for room.

The responder holds up to 8 atomics for each port. Atomics that map to one
lock still execute one at a time, whichever port they come from, so the
results on a word form one serialization. Atomics of one lock that arrive on
the same port execute in the order in which they reach that port's
responder. Between atomics of the two ports the order is free. An atomic
from one port can execute before an atomic of the same lock that reached the
other port earlier, for example while the other port's 8 atomics are all
held. There is one replay cache for both ports, with 32 entries for each of
the 128 sources.

Ordering
--------

Submission order is ring order. A fence epoch is the run of WQEs from one
FENCE WQE to the next. The rules are:

* CQEs are written in ring order, exactly one per WQE.
* No request of a fence epoch is sent before every request of earlier epochs
  has retired (been acknowledged or answered). Its frames may already be
  formed and their payload read, but only once every GET of the epochs
  before it has landed, so a PUT after a fence reads a local buffer after an
  earlier GET has written it. A GET that completes with PEER_DOWN or
  RETRY_EXCEEDED writes nothing and counts as landed from its peer's DOWN.
* Requests to one destination leave in ring order, but the responder may
  execute the records of several frames in any order.

The outcome where two requests meet on one address or resource:

================================================  ============================================
Requests                                          Outcome
================================================  ============================================
two PUTs to overlapping remote bytes, same epoch  order free; each byte ends with the value of
                                                  one of the two PUTs
two PUTs to overlapping remote bytes, separated   the later PUT's bytes are in memory
by a fence
PUT and GET on overlapping remote bytes, same     order free; each byte the GET returns is the
epoch                                             value before or after the PUT
PUT then GET, separated by a fence                the GET returns the PUT's bytes
GET landing and a PUT reading the same local      order free, unless a fence separates them
bytes, same epoch
two GETs landing on overlapping local bytes,      order free; each byte ends with one of the
same epoch                                        returned values
FADD and CAS on one remote word, from any         executed one at a time in some order; the
sources                                           results form one valid serialization
atomic and PUT on the same remote word, same      order free; the atomic's original value is the
epoch                                             word before or after the PUT, and each byte of
                                                  the word ends with the PUT's value or the
                                                  atomic's written value
atomic and GET on the same remote word, same      order free; each byte the GET returns is the
epoch                                             value before or after the atomic
atomic and PUT or GET on one word, separated by   executed in ring order
a fence
requests from two engines to one remote address   order free between engines
WQEs to a peer that goes DOWN                     those answered complete normally, the rest
                                                  with PEER_DOWN
CQE writes and software reuse of a slot           a slot is reused only after SQ_HEAD passes it
================================================  ============================================

Software that needs an order inside an epoch must use a fence or wait for
the CQE.

Protocol model
--------------

The PSN, selective acknowledgment, duplicate window, replay cache, session
epoch and retransmission rules are checked by a Murphi model
(``model/mr_protocol.m``, ``make model``) at the smallest size at which
requests collide: a 3-bit PSN space, a receive window of two frames, a credit
window that halves to one frame and grows back, a one-bit selective bitmap,
a two-entry replay cache, a retry limit of one and channels of two messages
each way that lose, duplicate and reorder. The requester forms a PUT, a FADD
and a fenced PUT, and after both ends reopen the link with a new epoch a
second FADD. The fence also waits for a frame of the earlier fence epoch at
another destination, which retires at any time, so a formed frame can wait
at the base PSN without being sent. The responder completes the frames it
has accepted in any order, and sets the SACK bit by the rule of the SACK
field in Frame format.

The requester follows the rules of Retransmission and Credit window above.
A frame takes its PSN when it is formed and is sent later, in PSN order, so
the model keeps the next, sent and base PSNs. The deadline covers the sent
frames, and an expiry, which may come at any time while it is set, sends the
oldest unretired frame again when it is open, or takes the destination DOWN
at the retry limit. As in the reliability engine, only an expiry that sends
a frame raises the retry count. A probe sends the same frame as such an
expiry and leaves the retry count alone, which the run without the retry
limit already covers, so probes need no change to the model. An ACK whose SACK bit is set sends the open
frame at its ACK PSN again. The model checks that:

* every frame executes at most once, and a frame that retires normally has
  executed exactly once,
* a frame completed with PEER_DOWN never executes, and no frame executes in
  a session other than its own,
* FADD results are those of their execution,
* completions follow ring order, and no RESP data lands after its
  completion,
* a fenced frame leaves only after the frames ahead of it retired,
* the outstanding count never underflows and the base, sent and next PSNs
  stay in order,
* the responder's received bits and ACK PSN, and every ACK PSN and SACK bit
  in flight, name only sent PSNs,
* a fast retransmission sends only a frame that the responder had not
  received when it built the ACK,
* the work can always complete.

It explores 584,212 states in one to two minutes and found no error. With the
retry limit taken out, a destination never goes DOWN, and every frame can
still complete normally. Variants with one rule removed each fail, which
shows that the rules above are needed (``model/variants.sh`` runs them):

* answering duplicates only inside the window (no range below the ACK PSN)
  leaves a requester retransmitting forever after a lost ACK when there is
  no retry limit,
* taking an ACK PSN outside the range from the base PSN retires a frame that
  never executed,
* ignoring the session epoch accepts a frame of the old session in the new
  one,
* letting the deadline cover formed frames sends a frame before its first
  transmission, so the responder holds a PSN beyond the sent PSN,
* answering a duplicate FADD from memory instead of the replay cache returns
  a wrong result,
* acting on a second copy of a RESP underflows the outstanding count,
* clearing the deadline when the oldest frame retires, while a later sent
  frame is unretired, leaves a lost frame unsent forever,
* completing answered frames when the destination goes DOWN lands RESP data
  after its completion,
* setting the SACK bit of a completed frame while the frame at the ACK PSN
  still executes sends that frame again, although the responder holds it.

Bounding ACK PSNs and SACK bits by the sent PSN, instead of the next PSN,
changes nothing in the model. A responder acknowledges only frames it has
received, so an ACK can name a PSN past the sent PSN only when it is
corrupt or comes from a PSN space that has wrapped, which the model leaves
out.

Writing the model settled these rules:

* only frames that have been sent are retransmitted, time out or use
  retries,
* a RESP or ACK of another epoch is dropped,
* a RESP for a frame that has no response records is unexpected and dropped,
* a duplicate atomic whose cache entry holds another sequence number is
  answered with zero, and the requester drops that RESP,
* both ends reopen a session only when the old one is quiet.

The model leaves out several records per frame, the response credit, the
key checks and NAKs, DOWN requested by software in mid-operation, the order
of retransmissions behind new frames in TX, and all timing (RTO, PROBE, the
timer resolution and the spacing of fast retransmissions). It needs one to two
minutes with channels of two messages. With three messages
each way it had not finished after five minutes.

A second model (``model/mr_rx_pipeline.m``) follows one source's receive
window cycle by cycle: classification reads the table in one cycle and
decides and writes the received bit in the next, frames execute in acceptance
order with a write latency of one or two cycles, completion sets the
completed bit, and a walker advances the ACK PSN one PSN a cycle, clearing
the bits it passes. Ten frames cross the 3-bit PSN wrap. It checks that no
frame executes twice, that the ACK PSN passes only completed frames and that
every frame can complete, and it found no error. Without a bypass from the
previous decision to the next, the same PSN arriving in two consecutive
cycles is accepted twice, so the receive window must forward a decision to
the classification that follows it. The model assumes that no copy of a frame
more than the duplicate range below the ACK PSN is still in the network,
which the 24-bit PSN space makes true of the design.
