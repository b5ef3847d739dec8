Constance-CC interface
======================

This document gives everything that can be seen at the ports and registers of
``cs_top``: the channels and their credit protocol, the structs, reset, the
register map, the commands and their status codes, the errors, and the outcome
of every case where two requests meet on one context, flow, port or register.
The inside of the block is described in :doc:`specification`.

Ports
-----

The block has one clock and one active-low asynchronous reset. The request and
response structs are type parameters of ``cs_top`` with the defaults from
``cs_pkg``. The configuration struct ``CFG`` (``cs_cfg_t``) sets the sizes.

=====================  =====  ====================  =========================================
Port                   Dir    Type                  Meaning
=====================  =====  ====================  =========================================
``clk_i``              in     logic                 clock, 400 MHz
``rst_ni``             in     logic                 asynchronous reset, active low
``init_done_o``        out    logic                 low in reset and during the init sweep
``send_valid_i``       in     logic                 send_req transfer
``send_req_i``         in     ``send_req_t``        ctx, flow, bytes, t_ns
``send_credit_o``      out    logic                 one queue entry freed
``fb_valid_i``         in     logic                 fb_in transfer
``fb_in_i``            in     ``fb_in_t``           ctx, ece, cap8, t_ns
``fb_credit_o``        out    logic                 one queue entry freed
``rx_valid_i``         in     logic                 rx_pkt transfer
``rx_pkt_i``           in     ``rx_pkt_t``          ctx, ecn, cap8, bytes, t_ns
``rx_credit_o``        out    logic                 one queue entry freed
``egr_valid_i``        in     logic                 egress_obs transfer
``egr_obs_i``          in     ``egress_obs_t``      port, queued, drained_bytes, pkt_ecn,
                                                    pkt_cap8, t_ns
``egr_credit_o``       out    logic                 one queue entry freed
``send_rsp_valid_o``   out    logic                 send_rsp
``send_rsp_o``         out    ``send_rsp_t``        status, ctx, flow, deadline_ns,
                                                    first_hop_mark
``fb_out_valid_o``     out    logic                 fb_out
``fb_out_o``           out    ``fb_out_t``          ctx, ece, cap8
``egr_rsp_valid_o``    out    logic                 egress_rsp
``egr_rsp_o``          out    ``egress_rsp_t``      port, mark, cap8, ecn_out, cap8_out
``s_axi_*``            both   AXI4-Lite             32-bit data, 12-bit address
``irq_o``              out    logic                 interrupt, active high, level
=====================  =====  ====================  =========================================

The AXI4-Lite slave has the usual channels, each signal with the ``s_axi_``
prefix and the direction suffix: ``awvalid_i``, ``awready_o``, ``awaddr_i``
(12 bits), ``wvalid_i``, ``wready_o``, ``wdata_i`` (32 bits), ``wstrb_i``,
``bvalid_o``, ``bready_i``, ``bresp_o``, ``arvalid_i``, ``arready_o``,
``araddr_i``, ``rvalid_o``, ``rready_i``, ``rdata_o``, ``rresp_o``. The
protection signals are not used and not present. Every register is 32 bits
wide and word aligned. Byte strobes are honoured on read-write registers. An
access to an unmapped address completes with ``SLVERR`` and has no effect. A
write of the staged parameters while PARAM_LOAD is busy also completes with
``SLVERR`` and has no effect. A write of a read-only register completes with
``OKAY`` and has no effect. A write of ``CMD`` starts a command only when
``wstrb[0]`` is set.

Structs
~~~~~~~

=================  ====================  ======  ==================================================
Struct             Field                 Bits    Meaning
=================  ====================  ======  ==================================================
``send_req_t``     ``ctx``               12      aggregate (context)
                   ``flow``              14      paced flow
                   ``bytes``             16      packet length
                   ``t_ns``              64      time of the request, ns
``send_rsp_t``     ``status``            3       ``cs_status_e`` (below)
                   ``ctx``               12      echo
                   ``flow``              14      echo
                   ``deadline_ns``       64      earliest transmit time
                   ``first_hop_mark``    8       mark of the aggregate's egress port as seen
``rx_pkt_t``       ``ctx``               12      receiver context
                   ``ecn``               8       congestion mark carried by the packet
                   ``cap8``              8       capacity code carried by the packet
                   ``bytes``             16      packet length
                   ``t_ns``              64      arrival time
``fb_out_t``       ``ctx``               12      receiver context
                   ``ece``               13      estimate, LSB = 1/32 ecn unit
                   ``cap8``              8       window MIN of the capacity code
``fb_in_t``        ``ctx``               12      aggregate
                   ``ece``               16      fed-back estimate, valid up to 8,160
                   ``cap8``              8       fed-back capacity code, 0 = unknown
                   ``t_ns``              64      arrival time of the feedback
``egress_obs_t``   ``port``              3       egress port
                   ``queued``            16      packets already queued when this one is
                                                 enqueued
                   ``drained_bytes``     48      free-running transmitted-byte counter of the
                                                 port, taken modulo 2^48
                   ``pkt_ecn``           8       mark the packet carries
                   ``pkt_cap8``          8       capacity code the packet carries
                   ``t_ns``              64      time of the observation
``egress_rsp_t``   ``port``              3       echo
                   ``mark``              8       this port's mark for the packet
                   ``cap8``              8       this port's published capacity code
                   ``ecn_out``           8       MAX(pkt_ecn, mark)
                   ``cap8_out``          8       MIN stamp of pkt_cap8 with cap8
=================  ====================  ======  ==================================================

Fields are packed in the order listed, the first field in the most significant
bits. ``send_rsp_t.status`` takes these values:

=====  ==============  ==============================================================
Code   Name            Meaning
=====  ==============  ==============================================================
0      ``ST_OK``       paced, or unpaced for a NOP aggregate
1      ``ST_CLOSED``   the aggregate is closed
2      ``ST_UNBOUND``  the flow is not bound to this aggregate
3      ``ST_REGRESS``  t_ns is below the last accepted send_req t_ns
4      ``ST_RANGE``    ctx or flow at or above the configured count
=====  ==============  ==============================================================

Every send_req gets exactly one send_rsp, in the order the requests were
accepted. A response with a status other than ``ST_OK`` carries
``deadline_ns = t_ns``. A response with ``ST_CLOSED``, ``ST_REGRESS`` or
``ST_RANGE`` changes no state. The binding of a flow is checked late in the
pipeline, so a send answered with ``ST_UNBOUND`` has still advanced its
aggregate's virtual clock and may have run a control step, like any send of
that aggregate. Only the flow row is left unchanged.

The deadlines returned to one flow never decrease while the flow sends
through paced aggregates (MBECN or FIXED), also across FLOW_JOIN. A NOP
aggregate answers ``deadline_ns = t_ns`` and neither reads nor updates the
flow's last deadline. A flow that is not bound to the aggregate still gets
``ST_UNBOUND`` and ``ERR_UNBOUND``.

``deadline_ns`` is a whole number of ns. The wait ``deadline_ns - t_ns`` of a
paced send is within ``2^-12 * w + 0.5`` ns of the exact wait ``w = (s - V) /
r'``, where the 0.5 ns is the rounding to whole ns. A deadline that would
pass 2^64 - 1 ns is answered as 2^64 - 1, and the accuracy bound does not
apply to it.

Channels and credits
--------------------

Each input channel is a valid bit and a struct, with a credit pulse going the
other way. A source may present a transfer (``*_valid_i`` high for one cycle)
only while it holds a credit, and it spends one credit per transfer. The block
returns a one-cycle credit pulse for each queue entry it frees. The outputs
are valid-only. They are never back-pressured, so the datapath must take one
result per cycle on each of them.

After reset the source holds zero credits and must keep its count at zero
while ``init_done_o`` is low. When ``init_done_o`` rises the block grants
``queue_depth`` (4) initial credits on every channel, as one pulse per cycle
on the following cycles.

Queue depth
~~~~~~~~~~~

The flow-control tutorial's credit rule ("The Flow Control Principle") asks
each buffer to hold at least bandwidth times round trip. The credit round trip
is four cycles at one event per cycle:

======  ==============================================================
Cycle   Event
======  ==============================================================
c       the block pops an entry and registers the credit
c+1     ``*_credit_o`` is high; the source adds one to its count
c+2     the source presents a transfer with that credit (registered)
c+3     the entry written at the end of c+2 can be popped again
======  ==============================================================

So an entry is reused after four cycles, and four entries (``queue_depth`` =
4) keep one transfer per cycle flowing on every channel. A larger depth only
adds slack.

Acceptance and checks
~~~~~~~~~~~~~~~~~~~~~

A transfer is accepted in the cycle it is presented. At acceptance the block
checks the index fields against ``CFG`` and the timestamp against the last
accepted one of the same channel. The last accepted timestamp is the largest
seen, so a regressed event does not lower it.

===============  ===============================  ==============================================
Channel          Failed check                     Outcome
===============  ===============================  ==============================================
send_req         ctx or flow out of range         send_rsp ``ST_RANGE``, logged ``ERR_RANGE``
send_req         timestamp regression             send_rsp ``ST_REGRESS``, logged ``ERR_REGRESS``
fb_in            ctx out of range                 discarded, logged ``ERR_RANGE``
fb_in            ece above 8,160                  discarded, logged ``ERR_ECE_RANGE``
fb_in            timestamp regression             discarded, logged ``ERR_REGRESS``
rx_pkt           ctx out of range or regression   discarded, logged
egress_obs       port out of range or regression  discarded, logged, no egress_rsp
===============  ===============================  ==============================================

A failed send_req still takes its place in the order and is answered like any
other send, so the datapath can match responses to requests by order. A
discarded event changes no state. Its entry is freed in the cycle after its
acceptance, when the checks are made, so its credit comes two cycles after
the transfer. The range check
comes first, so a send_req that fails both is answered ``ST_RANGE``. An event
that fails its range check still raises its channel's last timestamp.

At the default size every index field covers exactly the configured count, so
``ST_RANGE``, ``ERR_RANGE`` and ``CST_BAD_INDEX`` can only occur at smaller
sizes. Every size has 8 ports, so an egress port is never out of range.

Responses and their latency
~~~~~~~~~~~~~~~~~~~~~~~~~~~

=====================  =================================================================
Answer                 Cycle of the answer, for an event presented in cycle c
=====================  =================================================================
send_rsp               c + 19 when the send queue is empty and no hold applies,
                       later by the cycles it waits in the queue
fb_out                 c + 15 for the rx_pkt that closes or restarts a window when the
                       rx queue is empty and no hold applies, later by the cycles it
                       waits in the queue
egress_rsp             c + 10 (``E_LATENCY``) when the egress queue is empty and no hold
                       applies, later by the cycles it waits in the queue (c + 11 after
                       one hold)
=====================  =================================================================

Egress observations issue to the egress lane in acceptance order, at most
one per cycle. An observation whose port equals the port of the observation
that issued in the previous cycle is held one cycle, so two observations of
one port issue at least two cycles apart. Every cycle in which an observation
is held by this rule increments ``HOLD_E``. The answers stay in acceptance
order, and the hold changes no result (mark, capacity stamp or estimator
state). For example, four observations of port 1 presented in cycles 10 to 13
are answered in cycles 20, 22, 24 and 26, and ``HOLD_E`` grows by 3. Four
observations of ports 1, 2, 1, 2 in cycles 10 to 13 are answered in cycles 20
to 23, and two of one port presented two cycles apart are not held. A burst
of one port at full credit rate therefore runs at one observation per two
cycles, and its credits are returned at that rate.

Every accepted event is answered or logged within 64 cycles whatever the input
sequence.

Reset
-----

There is one clock domain, so a reset resets the whole block. While
``rst_ni`` is low and until ``init_done_o`` rises, no channel accepts a
transfer (no credits are outstanding) and AXI commands are held. Register
reads and writes are accepted once ``rst_ni`` is high. ``rst_ni`` may be
asserted at any time and must be released synchronously to ``clk_i``, for
example by the integrator's reset synchronizer, as AXI already asks of its
reset.

A reset does the following:

* Events queued or in flight are lost and get no answer. The datapath drops its
  own matching state on the same reset.
* Every context and flow is closed and unbound. The init sweep writes every RAM
  row with valid check bits. ``init_done_o`` rises at the max(``num_ctx``,
  ``num_flow``)-th rising edge of ``clk_i`` after ``rst_ni`` rises (the
  16,384th, 41 us later, at the default size), and the initial credits
  follow.
* The parameter sets (staged and active) return to their defaults, counters
  and the error log are cleared, the interrupt enables are cleared and the
  marking and stamping enables are set on every port.
* A command written before the reset is lost.

Register map
------------

=======  ===================  ====  ===========================================================
Offset   Name                 Acc   Contents
=======  ===================  ====  ===========================================================
0x000    ``ID``               RO    0x43430100
0x004    ``STATUS``           RO    [0] init done, [1] command busy, [2] parameter load
                                    pending, [3] log not empty, [4] an error was dropped since
                                    IRQ_STATUS[1] was last cleared, [5] double-bit error since
                                    IRQ_STATUS[2] was last cleared, [6] CMD write ignored since
                                    the last command started, [7] send lane scrub starved, [8]
                                    receive lane scrub starved
0x008    ``IRQ_STATUS``       W1C   [0] log not empty, [1] log dropped an entry, [2]
                                    double-bit error
0x00C    ``IRQ_ENABLE``       RW    enables of IRQ_STATUS bits, reset 0
0x010    ``MARK_EN``          RW    [7:0] marking enabled per port, reset 0xFF
0x014    ``STAMP_EN``         RW    [7:0] capacity stamping enabled per port, reset 0xFF
0x020    ``CMD_ARG0``         RW    [11:0] ctx, [18:16] port, [21:20] mode, reset 0
0x024    ``CMD_ARG1``         RW    [13:0] flow, reset 0
0x028    ``CMD_RATE_LO``      RW    rate [31:0], B/s, reset 0
0x02C    ``CMD_RATE_HI``      RW    [5:0] rate [37:32], reset 0
0x030    ``CMD``              WO    [3:0] command code; the write starts the command
0x034    ``CMD_STATUS``       RO    [3:0] status code, [8] busy, [31:16] PARAM_LOAD violations
0x040    ``RES_R_LO``         RO    CTX_READ: r [31:0] (38.16 B/s)
0x044    ``RES_R_HI``         RO    CTX_READ: [21:0] r [53:32]
0x048    ``RES_ECE``          RO    CTX_READ: [12:0] tx_ece, [28:16] rx_ece, [31:30] regime
0x04C    ``RES_AGE_FB_LO``    RO    CTX_READ: age of the last feedback, ns [31:0]
0x050    ``RES_AGE_FB_HI``    RO    [63:32]
0x054    ``RES_AGE_LOC_LO``   RO    CTX_READ: age of the last local mark
0x058    ``RES_AGE_LOC_HI``   RO
0x05C    ``RES_AGE_CAP_LO``   RO    CTX_READ: age of the last capacity code
0x060    ``RES_AGE_CAP_HI``   RO
0x064    ``RES_AGE_CTRL_LO``  RO    CTX_READ: age of the last control step
0x068    ``RES_AGE_CTRL_HI``  RO
0x070    ``ERR_INFO``         RO    ERR_POP: [3:0] cause, [6:4] source, [23:8] number of
                                    errors in the entry (1 to 65,535), [31] entry valid
0x074    ``ERR_INDEX``        RO    ERR_POP: [13:0] ctx, flow or port
0x078    ``ERR_T_LO``         RO    ERR_POP: t_ns [31:0] of the first event of the entry
0x07C    ``ERR_T_HI``         RO    [63:32]
0x080    ``LOG_DROPPED``      RO    errors dropped because their staging register held
                                    another entry
0x084    ``LOG_LEVEL``        RO    entries in the log FIFO
0x090    ``SBE_SEND``         RO    corrected single-bit errors, sender RAM
0x094    ``SBE_FLOW``         RO    flow RAM
0x098    ``SBE_RECV``         RO    receiver RAM
0x09C    ``DBE_SEND``         RO    double-bit errors, sender RAM
0x0A0    ``DBE_FLOW``         RO    flow RAM
0x0A4    ``DBE_RECV``         RO    receiver RAM
0x0A8    ``HOLD_S``           RO    cycles an S-lane candidate was held at issue
0x0AC    ``HOLD_R``           RO    cycles an R-lane candidate was held at issue
0x0B0    ``HOLD_E``           RO    cycles an E-lane observation was held at issue
0x200    staged parameters    RW    layout below
0x300    active parameters    RO    the same layout, the set in force
0x400    ``ERR_COUNT``        RO    counter of source s and cause c at 0x400 + 4 * (16 * s + c),
                                    sources 0 to 5 only (0x580 and up is unmapped); causes
                                    without a counter (0, 6, 9 to 15) read 0
=======  ===================  ====  ===========================================================

Every counter is 32 bits, saturates at 2^32 - 1 and is cleared only by reset.

Parameter registers
~~~~~~~~~~~~~~~~~~~

The staged set is written here and loaded by PARAM_LOAD. The active set reads
back at the same offset plus 0x100. A 64-bit value takes two registers, low
word first. Times are ns, rates B/s and slopes B/s^2.

======  ====================  ===============================  ====================
Offset  Name                  Field                            Reset
======  ====================  ===============================  ====================
0x200   ``P_SHIFTS``          [3:0] q_shift, [11:8] m_shift,   2, 9, 2
                              [18:16] gap_shift
0x204   ``P_B_TARGET``        [19:0] b_target, bytes           16,000
0x208   ``P_W_INIT``          w_init (33 bits, two words)      2^26
0x210   ``P_W_MIN``           w_min                            2^20
0x218   ``P_W_MAX``           w_max                            2^32
0x220   ``P_A_DEF``           a_def (38 bits)                  2^16
0x228   ``P_R_MIN_DEF``       r_min_def                        2^13
0x230   ``P_R_SEED``          r_seed                           2^16
0x238   ``P_R_MAX``           r_max                            2^37
0x240   ``P_R_MIN_CEIL``      r_min_ceil                       2^32
0x248   ``P_T_SS``            t_ss (36 bits)                   2 * 10^7
0x250   ``P_T_PROBE``         t_probe                          8 * 10^9
0x258   ``P_CTRL_INTERVAL``   ctrl_interval (32 bits)          10^6
0x25C   ``P_IDLE_CAP``        idle_cap                         5 * 10^7
0x260   ``P_FB_FLOOR``        fb_floor (36 bits)               2^28
0x268   ``P_BUCKET``          bucket (32 bits)                 31,250,000
0x26C   ``P_FOLD_SPACING``    fold_spacing                     10^6
0x270   ``P_EST_PKTS``        [7:0] est_pkts                   16
0x274   ``P_EST_STALE``       est_stale (36 bits)              2^27
0x27C   ``P_MTU``             [15:0] mtu, bytes                1,500
======  ====================  ===============================  ====================

Commands
--------

Software writes the arguments, then the command code to ``CMD``. The command
runs as an operation of the lanes, in order with the traffic, and
``CMD_STATUS`` shows busy until it completes. One command runs at a time. A
write to ``CMD`` while a command is busy is ignored and sets ``STATUS[6]``.
Commands are held while ``init_done_o`` is low.

=====  ================  =======================================================================
Code   Command           Effect
=====  ================  =======================================================================
1      ``CTX_OPEN``      Opens the sender and receiver rows of ctx with mode, port and rate.
                         MBECN starts at ``rate`` (``r_seed`` when 0), FIXED paces at ``rate``,
                         NOP does not pace. The rate is clamped to [r_min_def, r_max]. The
                         epoch is bumped so every flow's finish tag reads as V, the receiver
                         estimator starts fresh, and the first timed event seeds every
                         timestamp. Opening an open context reopens it.
2      ``CTX_CLOSE``     Closes both rows. Later events to it fail or are discarded and logged.
3      ``FLOW_JOIN``     Binds flow to ctx and sets its finish tag to V. The flow's last
                         deadline is kept, so its deadlines never decrease across a rejoin or
                         a move.
4      ``PARAM_LOAD``    Checks the staged set and, if every relation holds, makes it active
                         through the quiesce (below).
5      ``CTX_READ``      Returns r, tx_ece, rx_ece, the regime and the ages of feedback, local
                         mark, capacity and last control step in the ``RES_*`` registers. The
                         ages are taken against the newest t_ns issued to the send lane.
6      ``ERR_POP``       Moves the oldest log entry into the ``ERR_*`` registers with
                         ``ERR_INFO[31]`` set. On an empty log it clears them and
                         returns ``CST_EMPTY``.
=====  ================  =======================================================================

The status of a command that runs in both lanes is the send lane's unless
that is ``CST_OK``, else the receive lane's.

Modes in ``CMD_ARG0[21:20]``: 0 NOP, 1 MBECN, 2 FIXED. Regimes in
``RES_ECE[31:30]``: 1 slow start, 2 congestion avoidance, 3 unpaced (NOP or
FIXED). Code 0 (closed) is never returned, because a CTX_READ of a closed
aggregate answers ``CST_NOT_OPEN``.

=====  =================  ===========================================================
Code   Status             Meaning
=====  =================  ===========================================================
0      ``CST_OK``         done
1      ``CST_BAD_CMD``    unknown command code
2      ``CST_BAD_INDEX``  ctx, flow or port at or above the configured count
3      ``CST_BAD_MODE``   mode 3
4      ``CST_PARAM``      PARAM_LOAD refused; ``CMD_STATUS[31:16]`` says why
5      ``CST_EMPTY``      ERR_POP with an empty log
6      ``CST_NOT_OPEN``   FLOW_JOIN or CTX_READ of a closed aggregate
=====  =================  ===========================================================

PARAM_LOAD
~~~~~~~~~~

PARAM_LOAD checks the coupling relations of section 11 of "Congestion
avoidance" and the format limits of the hardware. Each violated relation sets
its bit in ``CMD_STATUS[31:16]``, and any violation leaves the active set
unchanged. The default set passes.

Section 11 names five couplings, which are bits 16 to 20 (bit 18 holds the
two inequalities of the time chain). Bits 21 and 22 come from the parameter
table of the same section, where ``r_min_def`` is the lower clamp of the
derived floor, whose upper clamp is ``r_min_ceil``, and the lower clamp of
the rate, whose upper clamp is ``r_max``. Either range must not be empty,
or every control step clamps the rate below its own floor. A set that breaks
bit 22 always breaks bit 20 or bit 21 too, so bit 22 is never the only one
set, and a set with ``r_min_def = r_max`` never loads.

====  ===========================================================================
Bit   Relation that must hold
====  ===========================================================================
16    gap horizon above one packet's service time at the floor:
      ``(w_init << gap_shift) * r_min_def > mtu * 10^9``
17    floor-rate target window under the ceiling: ``b_target * 10^9 <= w_max * r_min_def``
18    ``ctrl_interval < bucket < idle_cap``
19    ``r_min_def <= r_seed``
20    ``r_min_ceil < r_max``
21    ``r_min_def <= r_min_ceil``
22    ``r_min_def <= r_max``
24    ``q_shift <= 8``
25    ``ctrl_interval >= 10^6``
26    ``w_min <= w_init <= w_max <= 2^32`` and ``w_min >= 1``
27    ``1 <= r_min_def`` and ``r_max <= 2^37``
28    ``5 <= m_shift <= 13``
29    ``t_ss >= 2^18`` and ``t_probe >= 2^18``
30    ``est_pkts >= 1``, ``fold_spacing >= 1`` and ``b_target >= 1``
====  ===========================================================================

A load that passes quiesces the block. The block stops returning credits and
stops scrubbing, lets every accepted event finish under the old set, and
makes the staged set active at the end of the first cycle in which every
queue and lane is empty and no transfer arrives on any channel. It then
returns the held credits and completes the command. Every event is processed
entirely under one set: the old set for events accepted up to the swap
cycle, the new one for events accepted after it. No event is accepted in the
swap cycle itself.

A source may spend the credits it holds during the load, and each such
transfer delays the swap until the lanes have drained again. For example,
with ``fb_floor`` lowered from 2^28 to 2^27 ns and a port mark 1.5 * 2^27 ns
old, a send presented in the cycle in which the swap would have happened is
taken under the old set and carries the mark, and a send in the cycle after
the swap carries zero. With sources that spend their credits at once, the
load takes at most the time to drain four queues of four entries plus the
lane depth, about 100 cycles. Sources that spend their credits one at a time
can stretch it to about 320 cycles after the quiesce begins.

Errors and the interrupt
------------------------

Every error increments the counter of its source and cause and offers an
entry to the log. Sources are 0 send_req, 1 fb_in, 2 rx_pkt, 3 egress_obs,
4 send lane (memory and scrub), 5 receive lane. Causes:

=====  ==================  ==========================================================
Code   Cause               Raised by
=====  ==================  ==========================================================
1      ``ERR_REGRESS``     timestamp regression on a channel
2      ``ERR_CLOSED``      send_req or fb_in to a closed aggregate, rx_pkt to a closed
                           receiver context
3      ``ERR_UNBOUND``     send_req for a flow not bound to the aggregate
4      ``ERR_ECE_RANGE``   fb_in with ece above 8,160
5      ``ERR_RANGE``       index at or above the configured count
6      ``ERR_SBE``         (counted in ``SBE_*`` only, never logged)
7      ``ERR_DBE``         uncorrectable RAM error
=====  ==================  ==========================================================

The log is a FIFO of ``log_depth`` entries, fed from one staging register per
reporter (the four channel checks, the send lane and the receive lane), so up
to six errors can be taken in one cycle. An error that repeats the cause and
source of the entry waiting in its staging register is merged into it, and the
entry's count goes up (saturating at 65,535). An error that finds its staging
register holding another entry is dropped and counted in ``LOG_DROPPED``. Its
counter still counts it. One staged entry per cycle moves on to the FIFO,
round robin in reporter order. While the FIFO is full the staged entries wait
and go on merging. The interrupt ``irq_o`` is the OR of the ``IRQ_STATUS`` bits that are enabled.

Double-bit errors
~~~~~~~~~~~~~~~~~

==========================  ====================================================================
Where                       Outcome
==========================  ====================================================================
sender row                  The aggregate is poisoned. Its rate restarts at r_min_def, slow start
                            stays over, the signals are cleared, V restarts at 0 and the epoch is
                            bumped so every flow's finish tag reads as V. Mode, port and the open
                            state are kept from the second copy of the configuration word. The
                            next timed event seeds every timestamp with its own t_ns.
one configuration copy      Repaired from the other copy and counted in ``DBE_SEND``. Nothing
                            else changes and no log entry is made.
both configuration copies   The aggregate is closed.
flow row                    The flow's finish tag reads as V at its next send. If the binding was
                            lost, the next send_req takes the binding from its request. If the
                            last deadline was lost, it restarts at 0.
receiver row                The estimator restarts fresh, like after CTX_OPEN.
==========================  ====================================================================

A single-bit error is corrected, written back and counted. An error in a row
that an older operation in flight is about to overwrite is counted and has no
other effect. The scrubber finds errors in rows that traffic does not touch,
and its findings take the same outcome as an event's. It uses only lane
cycles in which no event or command could issue, so it never costs a
transfer. A lane that is busy in every cycle is not scrubbed meanwhile. Once
it has gone ``scrub_guard`` cycles (65,536 by default) without a scrub, with
scrubbing enabled, its ``STATUS`` bit (7 for the send lane, 8 for the receive
lane) is high until the lane's next scrub. The bit follows the lane one cycle
late, so it falls in the second cycle after that scrub.
Every CTX_OPEN also reads one flow row, in turn, to retire old finish tags
(:doc:`specification`, "Finish-tag validity"), so an error in that row is
found, logged and repaired by the open in the same way.

When requests meet
------------------

================================================  ===========================================
Case                                              Outcome
================================================  ===========================================
send_req and fb_in of one aggregate in one cycle  fb_in is applied first, then the send.
Two events of one aggregate, flow, receiver       Applied in acceptance order, each seeing the
context or port in consecutive cycles             full effect of the one before.
send_req and egress_obs to its port               The marks are sampled in the send's
                                                  acceptance cycle c. The send sees the mark
                                                  of every egress_obs to its port accepted in
                                                  a cycle a with a + w <= c - 2, where w is
                                                  the cycles that observation waited in the
                                                  egress queue (its egress_rsp latency minus
                                                  10), and of none other. Without waits this
                                                  is every egress_obs accepted at least
                                                  ``MARK_LAG`` = 2 cycles before the send. A
                                                  mark whose observation t_ns is more than
                                                  ``fb_floor`` below the send's t_ns reads as
                                                  0.
Two egress_obs of one port in consecutive cycles  The second is held one cycle and answered a
                                                  cycle later (see "Responses and their
                                                  latency").
A command and events of its context               Events accepted before the ``CMD`` write
                                                  completes come before the command, events
                                                  accepted after ``CMD_STATUS`` shows it done
                                                  come after it. For events in between the
                                                  order is free.
CTX_READ and events                               As above. The ages are taken against the
                                                  newest t_ns issued to the send lane before
                                                  the read.
PARAM_LOAD and traffic                            Each event runs under one set, as described
                                                  under PARAM_LOAD.
Writes of ``MARK_EN`` or ``STAMP_EN`` and         Observations accepted after the write's B
egress_obs                                        response use the new value; for those in
                                                  flight during the write the order is free.
ERR_POP and new errors                            Free. An entry is either in the popped
                                                  registers or still in the FIFO, never lost
                                                  or shown twice.
W1C of an ``IRQ_STATUS`` bit and its event in     The bit stays set.
one cycle
Staged parameter writes during PARAM_LOAD         ``SLVERR``, from the ``CMD`` write to the
                                                  end of the command.
Scrub and traffic                                 The scrubber never changes what the ports
                                                  see and never delays an event.
Reset and traffic                                 Events and commands in flight are lost.
================================================  ===========================================
