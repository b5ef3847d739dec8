Design review
=============

The architecture was reviewed before any design work by reviewers who had no
part in it and saw only the requirements and the plan. They worked concrete
cases through it (operations that meet on the same state, full queues, errors
and resets in mid-operation) and recomputed its budgets. A second review of the
plan found six more cases (rows 14 to 19). Rows 1 to 19 were fixed in the
plan before the RTL was written. Rows 20 and later were found in the design
afterwards and fixed there. The last column names the test or run that
covers the row, or says that none does yet.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The staleness test written as a rate threshold was inverted. At
       2^30 B/s a local mark never aged out and every step cut the rate to
       the floor, while at 2^13 B/s a 1 s old signal counted as stale against
       a 7.8 s horizon.
     - High
     - A signal is stale when its age is above the floor and
       ``r * age > 4 * b_target * 10^9`` (16 times both for capacity).
     - ``staleness`` (top level) and the unit test of cs_rate.
   * - 2
     - After a 60 ms idle gap two sends arrive in consecutive cycles. The
       first takes the idle-credit branch, the second starts from the old V
       and erases the credit.
     - High
     - The idle-credit advance is a one-cycle step at V's home stage and is
       forwarded like any other field.
     - ``idle_credit`` and ``floor_idle`` (top level) and the unit test of cs_pacer.
   * - 3
     - Compressed time on one egress port: a fold one cycle after another
       fold reads the estimate before the first update.
     - Medium
     - The estimate's filter is a one-cycle home-stage step with forwarding.
       The window needs none, because cs_evq holds an egress_obs one cycle
       behind one of the same port, so the window written at the end of
       stage 1 is in its registers when the next observation of that port
       reads it at stage 0.
     - Unit test of cs_egress (folds on one port two cycles apart, two ports
       in turns) and ``egress_fold`` (top level, one port in compressed
       time).
   * - 4
     - The model took the issue order and the first-hop mark from inside the
       design, and a send_req with an egress_obs to its port in one cycle had
       no defined outcome.
     - Medium
     - Lanes issue in acceptance order with stated tie rules, and the mark
       visibility rule (``MARK_LAG`` = 2) makes the mark exact.
     - ``same_cycle_fb_send`` and ``mark_lag``.
   * - 5
     - A flow paced at 8 KB/s is moved with FLOW_JOIN, which cleared its last
       deadline, so its next deadline went back by hundreds of milliseconds.
     - Medium
     - FLOW_JOIN sets F to V and keeps the last deadline.
     - ``flow_move`` (top level) and the unit test of cs_pacer. The pacer_order proof is not landed yet.
   * - 6
     - PARAM_LOAD under traffic never finished, because scrub slots kept the
       lanes busy after the queues drained.
     - High
     - The quiesce suspends scrub slots and the starvation guard until the
       swap.
     - ``param_load_traffic``, ``param_load_live`` and the unit tests of cs_evq and cs_csr.
   * - 7
     - The block is reset alone while the source holds four credits. After the
       sweep the block grants four more and eight transfers meet a four-entry
       queue.
     - High
     - ``init_done_o`` is low in reset and during the sweep, the source holds
       its count at zero meanwhile, and credits are granted only after it
       rises.
     - ``reset_traffic``.
   * - 8
     - CTX_OPEN in the first cycle after reset collided with the init sweep
       and left the row closed after an OK status.
     - Medium
     - Commands are held until the sweep ends.
     - ``reset_traffic`` (CTX_OPEN written in the first cycle after reset).
   * - 9
     - Six error sources reporting every cycle met one log write port, so
       accepted events were neither answered nor logged.
     - Medium
     - Every error is counted per source and cause at once, the log is fed
       from per-source staging with run merging, and drops are counted.
     - ``error_flood`` and ``error_flood_full``.
   * - 10
     - The latency count left out the V advance, which must wait for the
       rate step just before it.
     - High
     - Stage table recounted with V after the rate loop: send_rsp 19 cycles
       after the send_req, with the reciprocal in parallel.
     - ``latency``.
   * - 11
     - Same-context events a control interval apart in t_ns but a few cycles
       apart at issue cannot all be taken at one per cycle.
     - High
     - The hold stays for that compressed-time case only and is counted.
       Timestamps that advance with the clock never trigger it.
     - ``throughput`` and ``throughput_strict`` (compressed-time figure reported).
   * - 12
     - The 64-cycle answer bound left out the event's own hold and allowed
       several commands inside one wait, giving 67 and 69 cycles.
     - High
     - Acceptance-order issue keeps later commands behind, the own hold is
       counted and ``I_R`` = 6. The sums are 59 and 57 cycles.
     - ``answer_bound`` (directed worst case, longest answer 49 cycles). ``make formal PROP=answer_bound`` proves the bound.
   * - 13
     - ece from a 16-bit reciprocal was off by up to 2^-13 before rounding,
       so an exact 8,000.45 came out as 7,999. The wait's error was also
       understated.
     - Medium
     - The ece path uses a 24-bit reciprocal and A at full width, and both
       error budgets are written term by term.
     - ``wait_sweep`` and ``ece_sweep``, and the unit tests of cs_recip, cs_pacer and cs_rxest.
   * - 14
     - A port's mark changes only on egress_obs. After a burst the port idles
       for 10 s, and the first send of a new aggregate reads the old mark,
       ends slow start and later takes a false cut.
     - High
     - Each port mark keeps the t_ns of its observation, and a send reads it
       as zero once it is older than the feedback staleness floor.
     - ``mark_lag`` (a mark exactly ``fb_floor`` old and one ns older).
   * - 15
     - The staleness thresholds were to come from a reciprocal of the age
       inside two cycles, which cannot fit and would make every send late.
     - High
     - No reciprocal: the loop compares ``r * age`` against the constant
       ``4 * b_target * 10^9`` for every candidate in parallel and selects
       late.
     - ``latency`` (sends that run a control step) and the unit test of cs_rate.
   * - 16
     - A send_req with a timestamp regression got no response, so every later
       response of the flow was matched to the wrong packet.
     - High
     - The regressed send passes through the send lane without touching
       state and is answered in order with ``ST_REGRESS`` and deadline = t.
     - ``errors_basic``.
   * - 17
     - Poisoning kept a corrupted last-control time far in the future, so no
       control step ran again and the rate stayed at the floor.
     - High
     - A poisoned row is unseeded like a fresh CTX_OPEN, and the next timed
       event seeds every timestamp with its own t_ns.
     - ``dbe_poison``.
   * - 18
     - A double-bit error in the configuration word closed the aggregate and
       lost the epoch, so an old finish tag came back valid after a reopen.
     - Medium
     - The configuration word is stored twice. One bad copy is repaired from
       the other, and poisoning bumps the epoch as usual.
     - ``dbe_cfg_copy``.
   * - 19
     - A flow row with a double-bit error found by the scrubber was rewritten
       as unbound, so the flow failed until software rejoined it, unlike the
       same error found by a send.
     - Medium
     - The scrubber writes a "binding lost" row with valid check bits, and the
       next send takes the binding from its request with F = V.
     - ``dbe_flow_scrub``.
   * - 20
     - A set with ``r_min_def`` above ``r_max`` (or above ``r_min_ceil``)
       passed PARAM_LOAD, and every control step then clamped the rate below
       its own floor.
     - Medium
     - PARAM_LOAD also checks ``r_min_def <= r_min_ceil`` (bit 21) and
       ``r_min_def <= r_max`` (bit 22).
     - ``param_coupling`` and the unit test of cs_csr.
   * - 21
     - A source whose credit loop is exactly the four cycles of the interface
       sends one event per cycle. After 65,536 such cycles the scrub guard
       forced a scrub slot, the waiting event issued a cycle late, its credit
       came back late and the source missed a cycle.
     - Medium
     - A scrub takes only cycles in which nothing else may issue (an empty
       order FIFO or a held head), never one that an event could use. The
       guard no longer forces a slot. It reports a starved lane in
       ``STATUS``, and a lane that is busy in every cycle is not scrubbed
       (listed in the known issues).
     - ``zero_slack`` and the unit test of cs_evq.
   * - 22
     - A finish tag came back valid after it had gone stale, and the flow's
       next deadline landed seconds to days late: after 256 reopens of the
       aggregate (the 8-bit epoch wrapped), after more than 2^55 bytes of
       the aggregate's service (F behind V read as ahead modulo 2^64), and
       after both configuration copies were lost (the epoch restarted at 0
       and a reopen handed out one an old flow row held).
     - High
     - Epochs take their stamp from one engine-wide counter in flops, stepped
       by every open and by a renewal when an aggregate's stamp grows old.
       Every open visits one flow row in turn and retires a tag whose stamp
       is old. V and F carry 18 more bits, so their compare never wraps. The
       specification, "Finish-tag validity", states the rule and its bound.
     - ``stale_tag_reopen``, ``stale_tag_stamp`` (7-bit stamp at the small
       size), ``stale_tag_idle``, ``stale_tag_cfg``, ``dbe_cfg_copy`` and the
       unit tests of cs_pacer, cs_ctxmem and cs_rate.
   * - 23
     - A source that still held a credit could present a send in the quiesce
       acknowledge cycle. Its first-hop marks were taken at acceptance with
       the old ``fb_floor`` while it ran under the new set. Lowering
       ``fb_floor`` from 2^28 to 2^27 ns with a mark 1.5 * 2^27 ns old left a
       nonzero mark where the new set gives zero.
     - Medium
     - cs_evq holds the acknowledge in any cycle with a transfer on a
       channel. The other checks at acceptance read no parameter, or (the
       same-context hold) none that matters once the lanes have drained.
     - ``quiesce_edge`` and the unit test of cs_evq.
   * - 24
     - The idle branch tests F against V on the 82-bit values at stage 12,
       but the views table gave ``vt_high`` a home at stage 13 only. Taken
       from the merged row, V that wrapped into its high bits three cycles
       earlier reads 2^64 behind, and a flow's lead is lost.
     - Document gap
     - Stage 12 takes ``vt_high`` from positions 13 to 22 with the pick of
       V, as the RTL does, and the views table lists it.
     - None yet, the send that wraps V with F ahead and behind in the unit
       test of cs_pacer covers stage 13 only.
   * - 25
     - The pacer text treated any join at position 13 as "F reads as V",
       including a join to a closed aggregate, which changes nothing. Built
       as written, an idle send right behind it loses its lead (V + 50,000 B
       instead of V + 70,000 B).
     - Document gap
     - The rule applies only to a join whose aggregate was open at its
       stage 4, as the specification and the RTL have it.
     - Unit test of cs_pacer (a join to a closed and to an open aggregate
       right ahead of an idle send).
   * - 26
     - An operation on a flow row (a send of another aggregate, a join to a
       closed aggregate, a scrub, or an open whose visit does not retire the
       tag) repaired a double-bit error in the finish word at its merge. The
       idle send of the flow's aggregate one cycle behind it matched it, so
       its merged row kept the bad word, and stage 12 read F from it. With
       bits 45 and 46 flipped and F = V + 20,000 B at r = 10^6 B/s, V stepped
       by 100,000 B instead of 50,000 B and stayed ahead of the serial value.
     - High
     - Stage 11 registers a flag when the operation one position ahead
       repaired the row and its merged row has lost set, and stage 12 then
       reads F as V. A repair of the last-deadline word alone leaves F valid.
     - ``dbe_flow_pos13`` (a send of another aggregate and the scrubber) and
       the unit test of cs_pacer (all four kinds, a lost binding word and a
       lost last-deadline word).
   * - 27
     - V wrapped past 2^64 in its low bits on a send of an aggregate, a
       FLOW_JOIN of the same aggregate followed two cycles later, and an idle
       send of the aggregate one cycle after the join. Stage 12 of the idle
       send took the high bits of V from the join at position 13, which had
       not yet taken the carry at its own stage 13, so V read 2^64 behind and
       the flow's lead was lost.
     - Medium
     - Stage 12 reads the high bits of V at position 13 from that stage's
       home result, not from its register.
     - The pacer task of the forwarding proof (``make formal
       PROP=forwarding``), whose induction failed on this case before the fix.
   * - 28
     - Where the flow row visited by a CTX_OPEN comes from was stated three
       ways. The context memory named its visit pointer, the event queues
       passed the open's flow field on as presented, and the read monitor of
       the memory-error tests saw no flow read in an open at all. It then
       expected a flip in the visited row to be counted at the flow's next
       read: too late for a flip that the open finds, and wrongly for a flip
       after the open's read, which the open's write-back overwrites.
     - Document gap
     - The specification, "Visited row", is the one statement: the pointer
       in cs_ctxmem, cleared by ``rst_ni`` only, its step at every issued
       open, the issue record that carries the row and the index of the
       log entry. The other chapters refer to it, and the monitor takes
       the row from the pointer.
     - ``dbe_visit``.
   * - 29
     - Two sends of a NOP aggregate, or two rx_pkt of one context, both with
       t_ns = 2^64 - 1, accepted two cycles apart. The threshold of the first,
       t_ns plus the spacing saturated at 2^64 - 1, is reached by the second,
       so the issue hold of the specification holds it for 2 cycles (S lane)
       or 5 (R lane). The block held it for none, and cs_evq's assertion that
       the hold decided a cycle ahead equals the compare with the window
       failed. One cycle apart it held none where the rule gives 3 and 6. The
       decision ahead was a difference, ``t_ns - t_issue >= spacing``, which
       does not saturate, while the window held saturated thresholds.
     - Low
     - The hold is not needed there, because no control step or resize can
       follow within one spacing, so only ``HOLD_S``, ``HOLD_R``, the issue
       cycle and the assertion showed it. In the re-timed cs_evq both
       compares follow the saturated threshold, and the pairs are held as the
       rule says.
     - ``review_hold_top``.
   * - 30
     - Four egress_obs of port 2 presented in cycles 10 to 13. With the
       E-lane hold they issue in 11, 13, 15 and 17, but the queues and
       answer_bound proofs, and their SVA twins that run in every top-level
       test, still required every egress_obs to issue in the cycle after its
       acceptance, and both twins failed for the second observation.
     - Medium
     - Recounted with the hold, at most three observations wait ahead of
       one and each issues at most two cycles after the one before, so an
       egress_obs issues at most 2 * ``queue_depth`` - 2 = 6 cycles after
       acceptance and is answered within 15, far inside 64. The proofs and
       their twins now state that bound and the spacing.
     - ``review_e_lane`` (issue 6 cycles after acceptance and answer after
       15 at the longest), ``make formal PROP=queues`` and ``make formal
       PROP=answer_bound``.
   * - 31
     - Observations of ports 2, 2 and 3 presented in cycles 10, 11 and 12.
       The specification's E-lane text answers an observation that is not
       held ``E_LATENCY`` cycles after acceptance, but the port-3 one is not
       held and is answered in cycle 23, behind the held one. The egress lane
       chapter also read a port's window in the acceptance cycle, which for
       the second port-2 observation is cycle 11, when the first is still in
       stage 0, so built as written it would have missed the first one's
       window.
     - Document gap
     - The window is now read at the issued port in stage 0, where the
       spacing leaves the write of the observation before it in the
       registers. The specification and the egress lane chapter now say, as
       the interface does, that the answer comes ``E_LATENCY`` cycles after
       acceptance only for an observation that issues in the next cycle, and
       later by every cycle it waits, held or not.
     - ``review_e_lane`` (response cycles and estimator results),
       ``egress_same_port``.
   * - 32
     - A FIXED aggregate at 10^6 B/s sends 1,500 bytes at t_ns = 2^64 - 501
       and again at 2^64 - 1 in the next cycle. The second packet's exact
       wait is 1.4995 ms, but its deadline_ns is 2^64 - 1, a wait of 0. The
       pacer chapter saturates the deadline there, while the interface
       promises every paced wait within ``2^-12 * w + 0.5`` ns and says
       nothing of the top of the range, so a testbench written from the
       interface fails the block.
     - Document gap
     - The interface states that deadline_ns saturates at 2^64 - 1 and that
       the wait bound holds only below it, and the scoreboard's wait check
       skips a saturated deadline, which the bit-exact compare with the
       model still checks.
     - ``review_deadline_top``.

Buffer manager
--------------

The plan of the buffer manager was reviewed in the same way before its RTL
was written, by a reviewer who saw only the requirements, the flow-control
tutorial and the plan. Rows B1 to B8 were fixed in the plan. Row B9 was
found by the top-level testbench, written from the interface chapter, and
fixed in the specification and the design. Rows B10 and B11 were found at
the top level once the block ran (B11 first as the testbench's finding F6),
and rows B12 to B15 by a review of their fixes, given only the requirements,
the plan and the block's chapters.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - A packet of 8 cells is admitted and its input sends eop (or a new
       sop) after 5 cells. The 5 stored addresses were in no queue, no list
       and no delay line, and the 8 reserved cells were never released, so a
       PFC input ended in permanent XOFF. A sop of length 0 reserved nothing
       and still took an address.
     - High
     - Lengths outside 64 to 9,216 bytes are dropped before admission. A
       cut or overlong packet is appended with the cells already stored and
       marked bad on ``deq``, and the unused reservation is released in the
       same update.
     - ``review_b1`` (every input, then the address and counter checks at
       rest) and the ``addresses`` proof, whose inputs include malformed
       sequences.
   * - B2
     - XOFF on input 0 from its shared use. Priority 3's headroom fills as
       sized, priority 1 drains, and XON goes out for priority 3 with its
       headroom still full because its port is paused. The next XOFF finds
       no headroom and lossless packets are dropped.
     - High
     - XON for (i,p) also needs the headroom use of (i,p) at zero.
     - ``review_b2``.
   * - B3
     - A credit input with 25 credits (bandwidth times round trip) never
       gets a 9,216-byte packet in, because admission reserves all 72 cells
       at sop. With 195 credits at 100 Gb/s and 2 us, jumbo traffic reaches
       about 64 % of line rate.
     - High
     - The credits of each class must cover a maximum packet (a
       CONFIG_APPLY check). The credit target counts the packet's
       store-and-forward time in the round trip and adds two maximum
       packets.
     - ``review_b3`` and ``credit_rate``.
   * - B4
     - An idle credit input is disabled, given 1,000 credits and enabled
       while the shared pool holds 6,100 cells. Every listed check passes,
       and 416 admitted cells find no address.
     - High
     - CONFIG_APPLY also checks the cells in use at the moment it applies
       and returns ``BST_BUSY`` without applying.
     - ``review_b4``.
   * - B5
     - A credit input is disabled with its sender holding 200 credits, set
       to 120 and enabled. The block sends 120 more and drops the sender's
       valid cells as violations. A soft reset did the same, and restarted
       the address counter while cells just dequeued were still being read.
     - High
     - Initial credits at enable and after a soft reset use ``set``. Cells
       at a disabled input are dropped and not charged. ``init_done_o``
       stays low for at least ``free_delay`` cycles after a soft reset.
     - ``review_b5`` and ``soft_reset_traffic``.
   * - B6
     - XON levels of zero, or a hysteresis at least the partition limit, can
       never be reached, so XOFF stays on for good.
     - Medium
     - XON is at or below its levels, and CONFIG_APPLY keeps every XON
       level reachable.
     - ``review_b6`` and ``config_edges``.
   * - B7
     - "One cell out per cycle with two ports busy" cannot be met by two
       100 Gb/s ports draining at line rate.
     - Medium
     - The throughput target is the block's capacity, with ports that
       return a credit for every cell at once.
     - ``review_b7`` and ``throughput``.
   * - B8
     - A double-bit error in a cell link word in the middle of a packet
       left its port stuck inside that packet, blocking its other priorities.
     - Medium
     - The packet in progress ends at that cell with ``eop`` and ``bad``,
       the queue freezes and the port goes on with its other queues.
     - ``review_b8``.
   * - B9
     - The pool holds 195 cells with ``T_H`` at 200, and a lossless input
       whose partner obeys PFC sends 72-cell packets to a paused port. Each
       goes to headroom, since 195 + 72 is above ``T_H``, but no XOFF term
       holds (shared use 0, pool below ``T_H``), so the partner keeps
       sending and the third packet overflows the headroom.
     - High
     - Headroom use above zero is an XOFF term, the mirror of the XON term.
     - ``headroom_without_xoff``.
   * - B10
     - A PFC input with lossless priority 0 and 4 cells of headroom takes
       the sop of a three-cell packet, and its partner, which obeys PFC,
       sends nothing more of it. The packet's headroom raises XOFF, the
       refresh keeps the partner paused, and only the input's next sop
       would end the packet. 60,000 cycles later the priority is still in
       XOFF and the sop's address was never freed.
     - High
     - A stored packet whose input has had no cell for ``STALL`` cycles
       ends as stalled (``MAL_STALL``), appended as bad with its unstored
       cells released, and the sender's pace is stated.
     - ``stall_headroom``, ``stall_shared``, ``random_mix_stall``.
   * - B11
     - A lossy 20-cell packet whose sop also carries eop is admitted for
       all of its cells and released one cycle later. For that cycle the
       input's shared use reaches ``T_H_N``, so an XOFF and an XON go out
       for its lossless priority and ``XOFF_COUNT`` counts one.
     - Medium
     - The admission and the release of such a packet reach the counters
       in one update.
     - ``err_cut_xoff``.
   * - B12
     - The first fix of B10 counted only cycles in which a lossless priority
       of the packet's own input was in XOFF. An open packet on a PFC input
       whose priorities are all lossy can hold the pool at ``T_H``, which
       keeps a lossless priority of every other input in XOFF, and it was
       never ended. An input disabled inside a stored packet whose sender
       stops stayed open too, and ``CONFIG_APPLY`` of that input returned
       ``BST_BUSY`` until a soft reset.
     - High
     - The limit applies to every input whatever its XOFF state, counted in
       the cycles in which the input's cell queue is empty.
     - ``stall_lossy``, ``stall_credit``, ``stall_disabled``.
   * - B13
     - Keyed to XOFF and to takes, the first fix also ended packets of a
       sender slower than one cell in 1,024 cycles, which the chapter did
       not forbid, and a cell delivered in time but held back by the round
       robin.
     - Medium
     - The sender's pace (one cell within ``STALL`` cycles of the one
       before) is part of the interface, and the boundary is stated at the
       pins from the last cell's ``enq_rsp``.
     - ``stall_cell``, ``stall_cell_late``.
   * - B14
     - The first fix of B11 released the unstored cells headroom first. With
       19 headroom cells of the same input and priority held on a paused
       port and the pool at 180 of a ``T_H`` of 200, a 20-cell packet cut at
       its sop and admitted to the shared pool left the pool at 200, and
       every input went to XOFF.
     - Medium
     - A packet cut at its sop counts only its stored cell, in the pool the
       decision chose for it. A free in the admission window may come before
       or after that update, and both end states are allowed.
     - ``err_cut_xoff`` (the held headroom, held shared and reserved cases).
   * - B15
     - Several inputs that stop in the same cycle reach the limit together,
       while the ingress ends one packet per cycle, and the chapter gave no
       order, no bound for the last of them and no outcome when a soft
       reset meets a stall end.
     - Low
     - Stall ends are served one per cycle in any order, each in place of a
       take, within ``STALL`` + 8 + ``num_input`` cycles of the last cell's
       ``enq_rsp``, and a soft reset drops a stall end not yet applied.
     - ``stall_inputs``.
