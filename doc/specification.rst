Constance-CC specification
==========================

Constance-CC runs the mb-ecn congestion-avoidance law ("Congestion avoidance",
Ouroboros, sections 2 to 7 and 11) for a 200 Gb/s DPU. It keeps sender state
and a virtual clock per aggregate (context), a finish tag per paced flow, a
receiver estimator per context and a capacity estimator per egress port. One
send event and one receive event are taken every cycle on one clock
(``clk_i``, 400 MHz) with one active-low asynchronous reset (``rst_ni``).

The ports, registers, codes and the outcome of every collision seen at the
ports are in :doc:`interface`. This document describes the inside: lanes,
pipelines, row layouts, number formats, hazards and arithmetic. The unit
chapters give each unit's exact arithmetic:

* :doc:`event_queues` (cs_evq)
* :doc:`context_memory` (cs_ctxmem)
* :doc:`rate_law` (cs_rate)
* :doc:`pacer` (cs_pacer)
* :doc:`reciprocal` (cs_recip)
* :doc:`receive_lane` (cs_rxest)
* :doc:`egress_lane` (cs_egress)
* :doc:`control` (cs_csr)

Lanes and units
---------------

The engine is three lanes behind one event queue unit. A lane is an in-order
pipeline of fixed depth that owns its state, so two lanes never touch the same
memory.

========  =========================================  ==============================
Lane      Operations                                 State
========  =========================================  ==============================
S         send_req, fb_in, context commands, scrub   sender RAM, flow RAM
R         rx_pkt, context commands, scrub            receiver RAM
E         egress_obs                                 port estimators in flops
========  =========================================  ==============================

=========  ===================================================================
Unit       Job
=========  ===================================================================
cs_evq     Arrival registers, credit queues, timestamp regression check,
           first-hop mark sampling, lane issue in acceptance order, the
           same-context issue hold, the same-port hold of the E lane, command
           and scrub slots, quiesce for PARAM_LOAD.
cs_ctxmem  Sender, flow and receiver RAMs, SECDED, init sweep, scrubber, read
           bypass of retired writes, match flags, retired-row history.
cs_rate    Signal recording and the control step of the rate law.
cs_pacer   Virtual clock, finish tags, idle credit, wait and deadline,
           send_rsp, command completion of the S lane.
cs_rxest   Receiver estimator, fb_out, command completion of the R lane.
cs_egress  Port mark, capacity estimator, quarter-log2 codec, egress_rsp.
cs_csr     AXI4-Lite registers, commands, parameter sets, error counters and
           log, interrupt.
cs_top     Wiring.
=========  ===================================================================

Shared pieces are ``cs_pkg`` (configuration struct ``cs_cfg_t``, port
structs, row layouts, parameter set, codes, stage numbers), ``cs_ram_1r1w``
(the RAM wrapper), ``cs_secded_enc`` and ``cs_secded_dec``, ``cs_recip`` and
``cs_credit_fifo``.

Sizes
~~~~~

``cs_cfg_t`` carries every size. The index fields of the port structs always
have their full widths (12-bit context, 14-bit flow, 3-bit port), and an index
at or above the configured count is an error (``ST_RANGE`` or ``ERR_RANGE``).

=================  =========  ========  ========
Field              Default    Formal    Layout
=================  =========  ========  ========
``num_ctx``        4,096      8         512
``num_flow``       16,384     16        2,048
``num_port``       8          8         8
``queue_depth``    4          4         4
``scrub_guard``    65,536     64        65,536
``log_depth``      32         4         32
``stamp_w``        24         7         24
=================  =========  ========  ========

Number formats
--------------

==================  =====================================  ==================
Quantity            Format                                 Field
==================  =====================================  ==================
Time                64-bit unsigned ns                     ``t_ns``
Rate r, r_min,      unsigned 38.16 B/s (54 bits)           ``RATE_W``
r_bkt
Virtual time V, F   unsigned 74.8 bytes (82 bits), the     ``VT_W``,
                    top 18 bits kept apart                 ``VT_HIGH_W``
ece                 13 bits, LSB = 1/32 ecn unit           ``ECE_W``
Receiver window W   33-bit ns, 2^20 to 2^32                ``WIN_W``
Integral A          64-bit, ecn times ns                   ``INTEG_W``
Window bytes B      24 bits                                ``RX_BYTES_W``
==================  =====================================  ==================

Every elapsed time inside a lane is a saturating difference,
``elapsed(t1, t0) = t1 >= t0 ? t1 - t0 : 0``, because two streams interleave
in the S lane and their timestamps need not be ordered against each other.

V and F are 82-bit values. The low 64 bits go through the pacer's datapath
as before, and the top 18 bits (``vt_high``, ``finish_high``) are stored in
spare bits of the rows. ``F`` is ahead of ``V`` when ``0 <= F - V < 2^63`` on
the 82-bit values, and the wait only ever sees that 64-bit lead. V starts at
0 at every open and grows by at most ``r * dt``, below 2^46 LSB per second at
the largest rate of the format, so within the 2^64 ns range of ``t_ns`` it
stays below 2^80.2. The 82-bit values therefore never wrap, and no idle time
can make an F behind V read as ahead (see "Finish-tag validity").

The capacity code decodes as
``decode(c) = (CAP_MANT[c mod 4] << (c >> 2)) >> 14`` with
``CAP_MANT = {16384, 19484, 23170, 27554}`` (``round(2^14 * 2^(k/4))``), an
integer in B/s, and 0 means unknown.

Parameter set and derived constants
-----------------------------------

The parameter set is ``cs_param_t``. Its reset value ``CS_PARAM_DEFAULT`` is
the table of section 11 of the algorithm document, with its approximate figures
made exact: window bounds 2^20 and 2^32 ns, initial window 2^26 ns, feedback
staleness floor 2^28 ns, estimator window staleness 2^27 ns, damping bucket
10^9/32 ns, control interval 10^6 ns, idle credit cap 5*10^7 ns and target
16,000 bytes. The coupling check needs a largest packet size, so the set also
holds ``mtu`` (1,500 bytes by default). With 9,000 bytes the default set would
fail its own check, because a 9,000-byte packet at the 2^13 B/s floor takes
longer than the 2^28 ns gap horizon.

PARAM_LOAD derives these constants with a sequential divider in cs_csr, so no
lane divides:

=============  ==========================  =====================================
Constant       Value                       Use
=============  ==========================  =====================================
``inv_ss``     min(floor(2^50 / t_ss),     slow-start growth per ns
               2^32 - 1)
``inv_probe``  min(floor(2^50 /            probe growth per ns
               t_probe), 2^32 - 1)
``k_stale``    4 * b_target * 10^9         staleness threshold on r * age
``INV_NS``     floor(2^60 / 10^9)          fixed, ns to s
=============  ==========================  =====================================

Pipelines
---------

Stage 0 is the issue cycle in which cs_evq presents an operation to a lane.
The RAMs have a read latency of two cycles, SECDED correction and the merge
take the third, and the corrected row leaves cs_ctxmem at the end of stage 3.
There are no stalls after issue, so every operation reaches stage *s* exactly
*s* cycles after issue, and the distance between two operations in a lane
never changes.

S lane
~~~~~~

=====  ==========  =================================================================
Stage  Unit        Work
=====  ==========  =================================================================
acc.   cs_evq      transfer and port marks registered (the acceptance cycle)
0      cs_evq,     checks, first-hop marks and hold of an event that issues from
       cs_ctxmem   its arrival register; read address of the sender and flow rows
1-2    cs_ctxmem   RAM
3      cs_ctxmem   SECDED correct, bypass of retired writes, match flags
4      cs_rate     record signals and capacity, seed, step decision, ages
5      cs_rate     elapsed times in seconds, growth p, additive terms
6-9    cs_rate     rate loop: cut coefficients (6), products and staleness
                   (7), sum (8), washout and clamp (9); r' leaves stage 9.
                   Beside it r_in is scaled to bytes per ns (7 and 8, or at
                   9 for an older operation at positions 10 to 12)
10     cs_pacer    the V increment r_in * dt and the idle burst as carry-save
                   pairs, reciprocal of r' started
11     cs_pacer    increment and burst summed
12     cs_pacer    V home stage (plain, idle-credit or seed)
13     cs_pacer    s, F and lead; sender row written back
14     cs_pacer    normalize lead
15     cs_pacer    wait multiply
16     cs_pacer    add t
17     cs_pacer    per-flow deadline clamp
18     cs_pacer    send_rsp register, flow row written back
=====  ==========  =================================================================

A send_req presented on the port in cycle c is registered at the end of cycle
c and checked in c+1. With nothing of the S lane queued ahead of it, it issues
in c+1 from that register, and otherwise it is written into its queue. Its
send_rsp is valid in cycle c+1+18 = c+19 when the queue is empty, inside the
20-cycle budget. The R lane takes an rx_pkt the same way.

R lane and E lane
~~~~~~~~~~~~~~~~~

The R lane follows the same front end (stages 0 to 3) and cs_rxest owns
stages 4 to ``R_WB``. :doc:`receive_lane` gives its stage table.

The E lane is wholly inside cs_egress, and its state is in flops. Every
egress_obs is answered exactly ``E_LATENCY`` - 1 cycles after its issue,
which is ``E_LATENCY`` cycles after its acceptance when it issues in the
cycle after acceptance. One that waits behind a held observation is answered
later even though it is not held itself. Each per-port state has a home stage and is read one stage ahead:

=====  ===================================================================
Stage  Work
=====  ===================================================================
0      mark, port mark written, window read at the issued port, window
       tests from that read
1      window home, drain rate started (stages 1 to 6)
6      estimate read, bypass of the stage-8 write
7      estimate home
8      code home, response formed
9      egress_rsp register
=====  ===================================================================

cs_evq issues egress observations in acceptance order, at most one per cycle,
and holds one for a cycle when its port equals the port of the observation
issued in the cycle before. Two observations of one port therefore reach the
lane at least two cycles apart. The window written at the end of stage 1 is
then in its registers before the next observation of that port reads it, and
the estimate read needs only the bypass of the stage-8 write
(:doc:`egress_lane`).

Row layouts
-----------

Rows are split into 64-bit words, each with its own (72,64) SECDED code.
``cs_pkg`` gives the packed structs, word 0 in the low bits.

Sender row (13 words)
~~~~~~~~~~~~~~~~~~~~~

====  ==============  =======================================================
Word  Struct field    Contents
====  ==============  =======================================================
0     ``cfg``         open, mode, port, epoch (stamp and poisons), seeded
1     ``cfg_copy``    the same word again
2     ``sig``         tx_cap, tx_loc, m_prev, tx_ece, ss_done, vt_high
3     ``r``           rate, 38.16 B/s
4     ``r_min``       floor and additive slope base, 38.16 B/s
5     ``r_bkt``       rate at the start of the damping bucket
6     ``vt``          virtual time V, 56.8 bytes
7     ``t_send``      time of the last V advance
8     ``t_ctrl``      time of the last control step
9     ``t_fb``        time of the last feedback
10    ``t_loc``       time of the last nonzero local mark
11    ``t_cap``       time of the last capacity code
12    ``t_bkt``       start of the damping bucket
====  ==============  =======================================================

The configuration word is stored twice so that a double-bit error in one copy
loses neither the open state nor the epoch. A reader takes word 0 unless word 0
has a double-bit error, then word 1.

Flow row (3 words)
~~~~~~~~~~~~~~~~~~

====  ===================  ================================================
Word  Struct field         Contents
====  ===================  ================================================
0     ``binding``          bound, lost, ctx, epoch, finish_high
1     ``finish``           finish tag F, low 64 bits
2     ``last_deadline``    last deadline returned to this flow, ns
====  ===================  ================================================

Receiver row (5 words)
~~~~~~~~~~~~~~~~~~~~~~

====  ===============  =================================================
Word  Struct field     Contents
====  ===============  =================================================
0     ``state``        open, window MIN of cap8, rx_ece, seeded
1     ``integ``        integral A
2     ``win``, bytes   window W and byte count B
3     ``t_start``      window start
4     ``t_last``       last arrival
====  ===============  =================================================

Finish-tag validity
-------------------

A send trusts its flow's finish tag when the flow row is bound to the send's
aggregate, its lost bit is clear and its epoch equals the aggregate's epoch.
Otherwise the send behaves as one with F = V. So an aggregate must never get
back an epoch that an old flow row of it still holds, and a tag far behind V
must never read as ahead. The second is settled by the 82-bit V and F of
"Number formats". The first works as follows.

An epoch is a stamp (``stamp_w`` bits, in a 24-bit field) and a poison count
(8 bits). One stamp counter S serves the whole engine. It sits in flops in
cs_rate and is reset to 0, so no RAM error can reach it. At stage 4 an
operation takes the fresh epoch {S + 1 mod 2^stamp_w, 0}, and S advances,
when

* it is a CTX_OPEN, or
* it is any other operation except ``SOP_SKIP``, its aggregate is open, and
  either the aggregate's stamp is old (not checked by a scrub, which writes
  an intact row back unchanged) or the operation found the row poisoned with
  a poison count that wrapped to 0. This is a renewal.

A stamp is old when ``(S - stamp) mod 2^stamp_w >= 2^(stamp_w - 1)``. A
poison adds one to the poison count and keeps the stamp. Both configuration
copies lost close the aggregate, and its next open takes a fresh stamp, so a
reopen after a lost configuration word never hands out an epoch that an old
flow row holds. A renewal makes the aggregate's flows read F as V once, as a
poison does.

Stamps come back after 2^stamp_w steps of S, so old flow rows are swept.
Every CTX_OPEN also reads and writes back one flow row, the next in turn
("Visited row" below), because its flow RAM port is otherwise idle. If the row is bound, not lost and its stamp is old against the open's
own stamp, the open sets its lost bit, and nothing else changes. Scrubs do
not retire tags.

The bound follows from three facts. A tag is written only with a stamp that
was young at the writer's stage 4, and at most 9 further steps happen before
its stage 13, so from the write to the step that hands the stamp out again
there are at least ``L = 2^(stamp_w - 1) - 9`` steps in which the row reads
as old. ``num_flow`` opens in that run visit every row. The other steps are
renewals, at most one per aggregate in a run shorter than 2^(stamp_w - 1),
plus one per 256 poisons of an aggregate. A stale tag can therefore come back
only with more than ``256 * (L - num_ctx - num_flow)`` poisons in one run of
L steps:

=======  ===========  ==========  ==============================
Size     ``stamp_w``  L           Poisons needed in one run of L
=======  ===========  ==========  ==============================
default  24           8,388,599   more than 2.14 * 10^9
layout   24           8,388,599   more than 2.14 * 10^9
formal   7            55          more than 7,936
=======  ===========  ==========  ==============================

Every widened field lives in spare bits of words that were already stored,
so the RAMs keep their widths (13, 3 and 5 words). The epoch grew from 8 to
32 bits in both configuration copies and in the binding word, which now also
holds ``finish_high``, and ``vt_high`` fills the signal word's spare bits. The
flops added are S (24 bits), the visit pointer (14 bits) and one 64-bit
register of V in cs_pacer.

Visited row
~~~~~~~~~~~

The visit pointer lives in cs_ctxmem and has ``log2(num_flow)`` bits.
``rst_ni`` clears it to 0, and nothing else sets it, so a PARAM_LOAD, a
CTX_CLOSE or a RAM error leaves it where it is. It advances by one, wrapping
at ``num_flow``, in every cycle in which a ``SOP_OPEN`` issues. In that cycle
cs_ctxmem reads the flow row at the pointer and writes the pointer into the
flow field of the open's issue record, so the match flags, the pacer and the
error record all see the visited row there. The flow field that cs_evq issues
with the open is not used. The k-th open after a reset, counting from 0,
therefore visits row ``k mod num_flow``, whatever context it opens. For
example, after a reset the opens of contexts 37, 5 and 12 visit flow rows 0, 1
and 2.

The visit reads the row like any other operation. A single-bit error is
corrected, written back and counted in ``SBE_FLOW``. A double-bit error is
repaired at merge (:doc:`context_memory`, "Uncorrectable errors"), counted in
``DBE_FLOW`` and logged once as ``ERR_DBE`` from ``SRC_SLANE``. The index of
the entry is the visited row, or the context when the same open also found
its sender row poisoned or both configuration copies lost. The visit then
runs on the repaired row and writes it back, so a lost binding or finish word
leaves the row lost and the flow's next send reads F as V. A flip that lands
after the open's read and before its write-back is overwritten by that
write-back and is never seen.

Hazards and forwarding
----------------------

A lane reads its rows at issue and writes them back at a fixed later stage
(``S_WB_SEND`` = 13 for sender rows, ``S_WB_FLOW`` = 18 for flow rows,
``R_WB`` for receiver rows). Two layers keep back-to-back operations on one
context or flow serial at one operation per cycle.

Read bypass
  cs_ctxmem keeps every row written back in the last few cycles with its index.
  At merge it replaces the RAM data by the newest such row written after the
  read was issued, so the merged row already holds every write-back that
  happened before the merge.

Home-stage forwarding
  Older operations still between merge and write-back are handled per field.
  Every state field has a home stage where a one-cycle step updates it. At its
  home stage an operation takes the field from the nearest older operation of
  the same context (or flow) that was in flight at its merge, else from its own
  merged row. The older operation has passed the home stage, so its copy of the
  field is final.

At merge, cs_ctxmem computes match vectors ``match_send[k]`` for
``k = 1 .. S_FWD_SEND`` and ``match_flow[k]`` for ``k = 1 .. S_FWD_FLOW``:
bit k is set when the operation k positions ahead in the lane is valid and has
the same sender row (or flow row). Distances never change, so at stage *h* the
older operation at distance k sits at position *h + k*. Positions up to the
write-back stage are pipeline registers of cs_rate and cs_pacer. Positions past
it belong to operations that have already retired, and cs_ctxmem keeps their
written rows in a history shift register (``S_FWD_SEND`` sender rows,
``S_FWD_FLOW`` flow rows, ``R_FWD`` receiver rows) for exactly this purpose.
The lane view that a home stage reads is therefore one array indexed by
position: ``send_view[p]`` and ``flow_view[p]`` carry a valid bit and the row as
it stands after every home stage below *p*.

=================================  ==========  ==============================================
Field                              Home stage  Written by
=================================  ==========  ==============================================
cfg, cfg_copy                      4           CTX_OPEN, CTX_CLOSE, seeding event, renewal
tx_ece, tx_loc, tx_cap, ss_done,   4           send (local mark), fb_in, CTX_OPEN
r_min, t_fb, t_loc, t_cap
t_ctrl, t_send                     4           control step, send (decided at stage 4)
r, m_prev, r_bkt, t_bkt            6 to 9      control step (loop), CTX_OPEN and the seeding
                                               event (stage 4)
vt                                 12          send, CTX_OPEN (FLOW_JOIN reads it)
vt_high                            13          send (carry of V), CTX_OPEN
finish, binding                    13          send, FLOW_JOIN, CTX_OPEN (visit)
last_deadline                      17          send
=================================  ==========  ==============================================

A poisoned row is built by cs_ctxmem at merge, and only when no older
operation of the same row is in flight, so it never needs forwarding.

The views
  ``send_view[p]`` for p = ``S_VIEW_LO`` (5) to ``S_VIEW_HI`` (23) and
  ``flow_view[p]`` for p = ``F_VIEW_LO`` (14) to ``F_VIEW_HI`` (33). cs_top
  builds them from the stage registers of cs_rate (positions 5 to 9), cs_pacer
  (10 to 13 for sender rows, where position 10 is cs_rate's output row, and
  14 to 18 for flow rows) and the history of
  cs_ctxmem (14 to 23 and 19 to 33). Each home stage reads only the positions
  listed here:

  ==========================  ==============  ====================
  Consumer                    Stage           Positions
  ==========================  ==============  ====================
  stage-4 fields              4               5 to 14
  loop entry (stepping op)    6               10 to 16
  loop exit (non-stepping)    9               10 to 19
  V                           12              13 to 22
  vt_high (idle branch)       12              13 to 22
  vt_high                     13              14 to 23
  F and binding               13              14 to 28
  last deadline               17              18 to 32
  ==========================  ==============  ====================

The rate loop
  The control step is longer than a cycle. An operation that runs a step
  takes r, m_prev, r_bkt and t_bkt at loop entry (stage 6) from positions 10
  to 16 only, that is from older operations whose loop has finished, else
  from its merged row. An older operation of the same context still inside the
  loop (positions 7 to 9) is skipped. This is exact because the issue hold
  below keeps every older operation that runs a step out of those positions,
  and an operation that runs no step leaves these fields as it found them. An operation that seeds a freshly opened row writes t_bkt
  in the loop without running a step (r_bkt already equals r on an unseeded
  row), but it sets t_ctrl to its own time, so a younger operation that steps
  behind it is held by the same rule. An operation that
  runs no step takes r, m_prev, r_bkt and t_bkt again at loop exit (stage 9)
  from positions 10 to 19, where every older operation is final.

The V increment
  The increment r_in * dt of stages 10 and 11 uses the rate in force before
  the operation's own step (r_in) and ``dt = elapsed(t, t_send)``, with t_send
  taken at stage 4. cs_rate hands r_in on already scaled to bytes per ns
  (:doc:`pacer`). The scaled value follows the same picks as r_in itself:
  loop entry (positions 10 to 16 at stage 6) for a stepping operation, and
  for any other operation loop exit, where positions 10 to 12 supply the
  scaled r' of that older operation and farther ones the value scaled at
  entry. V is then selected at stage 12 from V + increment and the
  idle-credit candidates, with V from positions 13 to 22. The idle-credit
  branch (dt above the idle cap) reads the flow's F. An older send of the same
  context is at least four positions ahead, because the idle cap is above the
  control interval and the issue hold applies. Position 13 can only hold a
  FLOW_JOIN, a CTX_OPEN visiting the flow row, a scrub of the row or a send
  of another aggregate on the same flow. A join to an open aggregate makes F
  read as V, a visit that retires the tag does the same, and so does a repair
  of the binding or finish word at that operation's merge. Otherwise it never
  changes whether F is valid, so stage 12 reads F from positions 14 to 27 and
  handles position 13 by those rules (:doc:`pacer`).

Capacity staleness
  Capacity staleness depends on r, so it is evaluated inside the loop, and a
  stale capacity is not written back. The step uses the default floor and
  slope while the capacity is stale, and the stored derived floor is kept.
  The next capacity code therefore moves the floor half way from the kept
  value, not from the default. Writing the default back would put a loop
  result into a stage-4 field and break the one-cycle home of r_min.

Issue hold
  cs_evq holds an S-lane candidate at issue while an operation of the same
  context issued in the last ``I_S`` = 3 cycles has a timestamp at least one
  control interval below the candidate's (``t_cand >= t_older +
  ctrl_interval``, saturating at 2^64 - 1). Only then can the candidate run a
  control step that depends on an older one still in the loop. The hold lasts
  at most ``I_S`` cycles and is counted. The R lane has the same rule with
  ``I_R`` = 6 and a spacing of ``w_min`` for the window resize
  (:doc:`receive_lane`).

With timestamps that advance with the clock the hold never fires. A test
that compresses time (two operations of one context a control interval apart
in t_ns but a few cycles apart at issue) pays it, and the throughput test
reports that figure.

Which operations take part
  Every S-lane operation except ``SOP_SKIP`` reads and writes back its sender
  row and sets match flags for it. ``SOP_SEND``, ``SOP_JOIN``, ``SOP_SCRUB``
  and ``SOP_OPEN`` also read and write back a flow row, an open the one it
  visits. An operation that
  changes nothing still writes back the row it holds after forwarding, which
  keeps the history uniform. ``SOP_SKIP`` (a send that failed its range or
  timestamp check in cs_evq) touches no row and only returns its send_rsp.

Error budgets
-------------

The wait and ece budgets are given term by term in :doc:`reciprocal`,
:doc:`pacer` and :doc:`receive_lane`. The targets are a wait within 2^-12
relative of the exact (s - V)/r' and an ece within 1 LSB of the exact
32 * A / elapsed.

Observation points
------------------

The testbench checks the rate state bit for bit at two internal interfaces of
``cs_top``, whose names are part of this specification:

==============================================  ==========================================
Signal                                          Meaning
==============================================  ==========================================
``u_evq.s_valid_o``, ``u_evq.s_issue_o``        S-lane operation issued (stage 0)
``u_pacer.wb_send_valid_o``, ``wb_send_ctx_o``  sender row written back, ``S_WB_SEND`` = 13
and ``wb_send_row_o``                           cycles after the issue of the operation
``u_evq.r_valid_o``, ``u_evq.r_issue_o``        R-lane operation issued
``u_rxest.wb_valid_o``, ``wb_ctx_o`` and        receiver row written back, ``R_WB`` cycles
``wb_row_o``                                    after issue
==============================================  ==========================================

Every issued S-lane operation except ``SOP_SKIP`` writes its sender row back
exactly ``S_WB_SEND`` cycles after its issue, and the row it writes is the state
after that operation in lane order. A scrub operation writes the row unchanged.
