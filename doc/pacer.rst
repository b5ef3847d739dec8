Pacer (cs_pacer)
================

cs_pacer runs the start-time fair-queuing pacer of "Congestion avoidance",
section 4, in stages 10 to 18 of the send lane. Every aggregate keeps a
virtual time V, and every flow keeps a finish tag F and the last deadline it
was given. For a paced send we advance V by the service the aggregate earned
since its last send, start the packet at ``s = max(F, V)``, move F to
``s + bytes`` and return the deadline ``t + (s - V) / r'``, never earlier than
the flow's last deadline. The unit also writes the sender row back (stage 13)
and the flow row (stage 18), answers send_req, completes the S-lane commands
and reports one error record per operation.

V, F with the binding, and the last deadline each have a one-cycle home stage
(12, 13 and 17), where they are taken from the nearest older operation of the
same row through the lane views, as the specification describes.

Stages
------

=====  =================================================================
Stage  Work
=====  =================================================================
10     ``r_ns * dt`` and ``r_ns * idle_cap`` as carry-save pairs, reciprocal
       of r' started (4 cycles)
11     ``inc`` and ``burst`` from the two pairs
12     home of V: plain advance, idle credit, reset by CTX_OPEN
13     home of F and the binding, lead s - V, sender row written back
14     lead normalized to 16 bits, 10^9 folded into 1/r'
15     wait product, its exponent decoded into a byte and a bit place
16     wait placed in two levels and rounded, added to t
17     home of the last deadline, deadline clamp
18     send_rsp, command completion and error record, flow row written back
=====  =================================================================

A send_rsp leaves 18 cycles after the operation's issue. Only the idle
credit cap (``idle_cap``) of the parameter set is read.

Virtual clock
-------------

Every quantity here is an unsigned integer. V and F are 56.8 bytes modulo
2^64, rates are 38.16 B/s, times are ns, and ``INV_NS = floor(2^60 / 10^9)``.

================  ============================================  ==========
Quantity          Definition                                    Width
================  ============================================  ==========
``r_ns``          ``floor(r_in * INV_NS / 2^24)``               61
``dt``            ``min(dt_send, 2^40 - 1)``                    40
``inc``           ``floor(r_ns * dt / 2^44)``                   57
``service``       ``floor(r_ns * idle_cap / 2^44)``             49
``burst``         ``max(service, bytes * 2^8)``                 49
================  ============================================  ==========

``r_ns`` is the rate before this operation's own step (r_in) in bytes per ns
with an LSB of 2^-52, and ``inc`` is the service earned over ``dt`` in 56.8
bytes. ``inc`` lies below the exact ``r_in * dt / 10^9`` by at most one part
in 2^30 plus 1.1 LSB. We scale the rate rather than the time because the
sends of a busy aggregate are a few ns apart. A 2 ns gap in 12.32 seconds is
8.6 LSBs, so truncating it would slow V by up to 7 %.

V at stage 12, with ``V`` the value taken from the nearest older operation of
the aggregate (else the merged row):

==================================================  ==========================================
Operation                                           New V
==================================================  ==========================================
CTX_OPEN                                            0
send that advances, ``dt_send <= idle_cap``         ``V + inc``
send that advances, ``dt_send > idle_cap``          ``V + min(lead_F + burst, inc)``
anything else                                       V
==================================================  ==========================================

A send advances when the rate unit says so, that is an MBECN or FIXED send to
an open aggregate. The seeding send after CTX_OPEN has ``dt_send = 0`` and
leaves V as it is. In the idle case ``lead_F = F - V`` when the flow's F is
valid (below) and ahead of V (``0 <= F - V < 2^63`` on the 82-bit values of
the specification), else 0. So a flow that is owed service gets its lead plus one burst of 50 ms, at
least one packet, but never more than the real elapsed service. A flow behind
V gets one burst.

The idle branch needs F at stage 12, one stage before F's home. Positions 14
and up are final. Position 13 holds a FLOW_JOIN, an open, a scrub or a send of
another aggregate, because a send of this aggregate that far back in time is
held at issue. A join to an open aggregate leaves F reading as V here, and a send of
another aggregate never changes whether F is valid for this one, so stage 12
takes F from positions 14 to 27 and treats a join at position 13 as "F reads
as V" when the join's aggregate was open at its stage 4. A join to a closed
aggregate changes nothing. An open at position 13 visits the flow row, and
when it retires the tag, stage 12 reads F as V too. Stage 12 does not wait
for the open's own decision at stage 13. It forms the same decision from the
row it reads (positions 14 to 27 and its merged row, which hold what the
open's positions 14 to 28 hold) and the open's stamp, so this compare is not
one of the picks registered a stage early. The high bits of V for the
82-bit compare come from positions 13 to 22 with the same pick as V.

The operation at position 13 may also have repaired the row at its merge
(context memory, "Uncorrectable errors"), while the send behind it, which
matched it, was passed the bad word as read. Take flow f of X with
F = V + 20,000 B and bits 45 and 46 of its finish word flipped, a send of
another aggregate on f in cycle c and an idle send of X on f in cycle c+1,
100 ms after X's last send at r = 10^6 B/s. Read from the merged row, F is
2^37 B or more ahead and V would step by ``inc`` (100,000 B). The repair set
lost, so the serial step is ``min(burst, inc)`` (50,000 B). Stage 11 therefore
registers a flag for the operation one position ahead when it repaired the
row (``flow_lost``) and its merged row has ``lost`` set, and stage 12 then
reads F as V, as for a join or a retiring visit. A repair of the binding or
the finish word always sets lost. A repair of the last deadline alone leaves
lost as the RAM held it, and then the merged row of the send reads the same
word, so the flag is exact. It is one more input of the validity term and
adds no logic to the forwarding muxes.

The whole step is one cycle. Stage 12 forms ``V + inc``, ``V + burst``,
``F + burst``, the sign of ``F - V - inc + burst`` and the two compares
``inc > burst`` and ``inc < burst`` in parallel and selects one of them, so
``V + min(burst, inc)`` is a choice between two sums rather than a sum
behind a choice. The compares read only registers and run beside the
forwarding mux of V.

The two products are too deep for one cycle behind the scaling of r_in, so
the scaling runs in cs_rate beside the rate loop and ``r_ns`` and the clipped
``dt`` arrive with the operation at stage 10. A stepping operation takes r_in
at loop entry (stage 6), and cs_rate scales it over stages 7 and 8. Any
other operation takes r_in at loop exit from the nearest older operation of
the aggregate. When that one is at least four positions ahead, r_in is the
same value that loop entry saw, which is already scaled. When it is one to
three positions ahead (10 to 12 at stage 9), cs_rate takes the scaled r' of
that operation, formed from its own r' as it left the loop. The scaled r'
at position 10 is computed in the same cycle. This case (a send right behind
a stepping fb_in) is what the scaling at stage 9 must still fit.

Stage 10 builds each product as rows of ANDs, one row per bit of ``dt``
(40 rows) or of ``idle_cap`` (32 rows), and eight levels of 3:2 compressors
reduce the rows to a sum row and a carry row, as cs_rate_step does with the
rate products. No multiplier encodes an operand on this path and no carry
runs through it. Stage 11 adds each
pair in 16-bit blocks, each block summed for both carries in and picked by the
carry out of the block below, because synthesis builds a plain 101-bit sum as
a long carry chain. Every row is nonnegative and the products stay below
2^101, so the sums are exact.

The record carries ``r_ns`` four times and ``dt`` twice, and the pacer keeps
two copies of ``idle_cap``. The rows of each product are split in two halves
with their own copy of ``r_ns``, and each half of ``r_ns`` reads its own copy
of ``dt`` (or ``idle_cap``), so that no register bit drives more than about
32 AND gates. The copies of ``idle_cap`` lag the parameter set by a cycle, which
is safe because a set is swapped only after the lanes drain.
The forwarding picks of stages 12, 13 and 17 are registered a stage early,
with one copy per word (or half word) of the field they select, and the wait
places of stage 16 have one copy per half of the placed bits.

Finish tag and binding
----------------------

At stage 13 a send whose status is still ``ST_OK`` checks the flow row, taken
from the nearest older operation of the flow (positions 14 to 28) or the
merged row:

====================================================  ===================================================
Flow row                                              Outcome
====================================================  ===================================================
bound to this ctx, epoch equal to the sender's,       F is valid
not lost
bound to this ctx, other epoch or lost                F reads as V
not bound and lost                                    binding taken from the request, F reads as V
bound to another ctx, or not bound and not lost       ``ST_UNBOUND`` and ``ERR_UNBOUND``, nothing changes
====================================================  ===================================================

The high 18 bits of V (``vt_high``) have their home here as well. They are
taken from the nearest older operation of the aggregate (positions 14 to 23)
or the merged row, plus one when this operation's own V step wrapped the low
64 bits, and an open clears them. The tag and V below are the 82-bit values.

For a paced send (one that advances) we then compute, with V from stage 12:

* ``s = F`` when F is valid and ahead of V, else ``s = V``,
* ``lead = s - V`` (below 2^63),
* ``F = s + bytes * 2^8``, and the binding becomes bound, this ctx, the
  sender epoch, not lost.

A NOP send takes the binding check like any other send. One that passes it
changes nothing and answers with ``deadline = t``. FLOW_JOIN to an open
aggregate binds the flow (bound, ctx, sender epoch, not lost) and sets
``F = V``, and it keeps the last deadline so that the flow's deadlines never
decrease across a rejoin or a move. A join to a closed aggregate completes
with ``CST_NOT_OPEN`` and changes nothing. A scrub writes the flow row back as
it found it. A CTX_OPEN writes back the flow row it visits, which its issue
record names (:doc:`specification`, "Visited row"), with the lost bit set when
the row is bound, not lost and its stamp is old against the open's own stamp
(:doc:`specification`, "Finish-tag validity").

Note that an unbound send still moved V and t_send at stages 4 to 12, because
its binding is known only at stage 13. V then holds the service up to this
send instead of the next one, which changes no later deadline beyond the
1-LSB truncation of one more increment.

Wait
----

The wait is ``lead / r'`` in ns, where r' is the rate after this operation's
step. cs_recip (narrow, ``IN_W = 54``) gives ``1 / r' ~= M * 2^-(E + 16)``,
that is ``M * 2^-E`` seconds per byte. Its result meets the operation at
stage 14.

=====  ====================================================================  ==========
Step   Operation                                                             Width
=====  ====================================================================  ==========
1      ``el = floor(log2 lead)``, ``L = floor(lead * 2^(15 - el))``          16
2      ``P = M * 61035`` (61035 = round(10^9 / 2^14))                        32
3      ``f = P[31]``, ``G = floor(P / 2^(14 + f))``                          17
4      ``W = L * G``                                                         33
5      ``k = el + f - E + 5``                                                signed
6      ``wait = floor(W * 2^k + 1/2)``                                       64
7      ``deadline = t + wait``, saturated at 2^64 - 1                        64
=====  ====================================================================  ==========

A lead of 0 gives a wait of 0, so a packet behind the virtual clock gets
``deadline = t``. For ``k >= 0`` step 6 is ``W * 2^k`` and for ``k < 0`` it
rounds half up. When the wait does not fit in 64 bits, or ``r' = 0`` with a
nonzero lead, the deadline saturates. In hardware the product is shifted left
by ``k + 34`` into 99 bits, bit 34 is 1 ns and bit 33 rounds. ``k`` above 32
always overflows and ``k`` below -34 always rounds to 0. Stage 15 decodes
``k + 34`` into a one-hot byte place (0 to 8) and a one-hot bit place (0 to
7), and stage 16 shifts by the bit place and then by the byte place. A wait
that rounds to 0 selects no byte place, so nothing is placed.

For example, at ``r' = 2^20`` B/s (``r' = 2^36`` in 38.16) the reciprocal is
``M = 65535``, ``E = 36``. A lead of 1,500 bytes (384,000 in 56.8) gives
``el = 18``, ``L = 48000``, ``P = 3,999,928,725``, ``f = 1``,
``G = 122068``, ``W = 5,859,264,000`` and ``k = -12``, so
``wait = 1,430,484`` ns. The exact wait is 1,430,511.47 ns, 2^-15.7 below.

Deadline
--------

At stage 17 a paced send takes the flow's last deadline from the nearest
older operation of the flow (positions 18 to 32) or its merged row, returns
``deadline = max(t + wait, last deadline)`` and stores it as the new last
deadline. The clamp binds only after a rate rise, an idle credit, a rejoin or
a poison. Every other operation keeps the last deadline, and every send that
is not paced answers ``deadline = t``.

Answers
-------

Stage 18 drives one of each of these per operation. The strobes are decoded
at stage 17 and registered with the answer, so that every output of the
pacer that leaves cs_top comes straight from a register.

===================  =================================================================
Output               Contents
===================  =================================================================
``send_rsp``         SOP_SEND and SOP_SKIP: status, ctx, flow, deadline, first-hop
                     mark. A failed send carries ``deadline = t``, a skip its own
                     status.
flow row             SOP_SEND, SOP_JOIN, SOP_SCRUB and SOP_OPEN, with F, binding and last
                     deadline final
``done``             CTX_OPEN, CTX_CLOSE, FLOW_JOIN (``CST_OK`` or
                     ``CST_NOT_OPEN``) and CTX_READ
error record         when the operation has a cause
===================  =================================================================

CTX_READ returns r, tx_ece, the regime (closed, unpaced for NOP and FIXED,
slow start or avoidance for MBECN by ss_done) and the ages
``elapsed(t, t_fb)``, ``elapsed(t, t_loc)``, ``elapsed(t, t_cap)`` and
``elapsed(t, t_ctrl)``, where t is the read's own t_ns. The other commands
return zeros beside their status.

An operation raises at most one error. ``ERR_DBE`` from the rate unit wins
over ``ERR_UNBOUND`` found here.

=================  =================  ===========================================
Cause              Source             Index
=================  =================  ===========================================
``ERR_DBE``        ``SRC_SLANE``      flow if the flow row was repaired and the
                                      sender row was not, else ctx. The flow
                                      of a CTX_OPEN is the visited row.
``ERR_UNBOUND``    ``SRC_SEND``       flow
``ERR_CLOSED``     ``SRC_SEND`` or    ctx
                   ``SRC_FB``
=================  =================  ===========================================

Error budget of the wait
------------------------

The wait is compared with the exact ``lead / r'`` in ns from the same lead
and r'. All relative terms except the reciprocal make the wait short.

=====================================  ==================================
Term                                   Bound
=====================================  ==================================
reciprocal of r' (:doc:`reciprocal`)   ``-0.75 * 2^-15`` to ``+1.25 * 2^-15``
10^9 as 61035 * 2^14                   ``-2^-18.6``
truncation of G (step 3)               ``-2^-16``
truncation of the lead (step 1)        ``-2^-15``
rounding to 1 ns (step 6)              +-0.5 ns
total                                  ``-2^-13.78`` to ``+2^-14.68``, +-0.5 ns
=====================================  ==================================

So every wait is within ``2^-13.7`` of the exact one plus half a ns. That
meets the ``2^-12`` target for every wait above 3 us, and below that the 1-ns
resolution of ``deadline_ns`` dominates. The testbench checks
``|wait - exact| <= 2^-12 * exact + 0.5`` and the tighter documented bound on
every paced send whose clamp does not bind.

Verification
------------

The unit testbench (``dv/unit/cs_pacer``) drives operations at stage 10 the
way the rate unit hands them on, loops the pacer's own views back and feeds
the retired rows of its write-backs as the context memory would. Its model
applies the operations one at a time from the rules above, with its own
reciprocal from :doc:`reciprocal`, and the testbench compares every
write-back, send_rsp, completion and error record bit for bit. It places
operations under the issue hold of the specification and covers:

* paced sends on several flows, spaced and back to back at every distance,
* idle credit after 60 to 80 ms for a flow with a lead, a flow behind V and
  a floor-rate flow, with a second send right behind on the same flow and on
  another flow, and a join or another aggregate's send one position ahead,
* the deadline clamp after a rate rise and across FLOW_JOIN to the same and
  to another aggregate,
* tags retired by an open's visit, also one position ahead of an idle-credit
  send, and tags far behind V across the 2^64 wrap of its low bits,
* a join to a closed aggregate one position ahead of an idle-credit send,
  where the flow keeps its lead, and a join to an open aggregate there, where
  F reads as V,
* unbound flows, epoch mismatch, lost bindings and lost finish tags, NOP and
  FIXED aggregates, closed aggregates, skips, memory errors and commands,
* a wait sweep over r' from 2^13 to 2^37 B/s and leads from 1 byte to
  2^55 bytes, with V near the wrap, plus 20,000 random pairs and saturation,
* 20,000 random operations on three aggregates and six flows,
* a reset with operations in flight and an operation in the first cycle
  after it.

==========  ===============  ===============  ========================================
Seed        send_rsp         waits checked    worst wait error (waits of 2^24 ns up)
==========  ===============  ===============  ========================================
1           42,839           22,564           ``2^-14.31``
2           42,898           22,529           ``2^-14.22``
3           42,916           22,570           ``2^-14.23``
==========  ===============  ===============  ========================================
