Test plan
=========

The top-level tests drive ``cs_top`` through its ports only and check every
answer against the reference model (``cs_model``), which is fed the events in
acceptance order. Expected values never come from the design. Each test is
selected with ``+TEST=name`` and runs from a fixed seed listed in
``dv/tests/suite.txt``. The unit testbenches under ``dv/unit`` are listed in
their own chapters and not here.

Testbench
---------

``tb_top`` holds one copy of the block on a 2.5 ns clock, at the size that
the build chose: the default (full) size, the layout size of
``CS_CFG_LAYOUT`` (512 contexts, 2,048 flows) or the small size of
``CS_CFG_FORMAL`` (8 contexts, 16 flows). Each line of ``dv/tests/suite.txt``
names the size of its run, and ``make test TEST=name`` takes it from there
unless ``SIZE`` is given. We need the small size because at the other sizes
every index field of a port struct covers exactly the configured count, so
``ST_RANGE``, ``ERR_RANGE`` and ``CST_BAD_INDEX`` cannot occur there. A test
that needs it refuses to run in another build.

Tests whose subject is size run at the full size: the smoke tests, whose
init sweep covers every row, ``random_mix``, the throughput and latency tests,
and the tests that pick rows in the upper macro tiles (contexts above 511 or
flows above 2,047). The other directed tests run at the layout size, which has
the same fields, pipeline and RAM wrapper with fewer tiles, and a run there
takes a quarter of the CPU time. The SVA twins of the proofs
(``dv/sva``) are built into the runs marked ``sva``: ``random_mix``, and the
tests that drive what a twin checks (queues and credits, answer bound,
forwarding, deadline order and rate bounds).

The environment samples every port at the rising edge and drives at the
falling edge. ``cs_tb_inject`` is bound into the block. It flips
stored bits through the names in the context memory's "Error injection"
section, in macro tiles only, at a falling edge, in a row with no write-back
pending and away from the scrub pointer. Its parts are these:

=====================  ==========================================================
Part                   Job
=====================  ==========================================================
Credit sources (4)     Keep the credit count, zero while ``init_done_o`` is low,
                       spend one per transfer, throttle at random, and present an
                       event in an exact cycle when a test asks for it.
AXI4-Lite master       One access at a time, random delays on every valid and
                       ready, shadow copies of the registers it wrote.
Scoreboard             Feeds the model per cycle (fb_in, then send_req, rx_pkt,
                       egress_obs, then a command taken in that cycle) and
                       compares send_rsp, fb_out, egress_rsp, command status and
                       the ``RES_*`` registers exactly.
Row monitors           Match every S-lane and R-lane issue against the events
                       in acceptance order and check the row written back
                       ``S_WB_SEND`` (or ``R_WB``) cycles later against the
                       model's row after that operation. Sender rows compare
                       cfg, sig, r, r_min, r_bkt and V, receiver rows every
                       field. A scrub must write back the row unchanged, except
                       that a receiver row's W is clamped to the active bounds
                       whenever it is read.
Checkers               Credit protocol (no credit in reset or init, never more
                       than ``queue_depth`` held), AXI response hold, outputs
                       known out of reset. They sit in the pin interface
                       ``cs_dut_if``, so the RTL and the netlist get the same
                       checks.
Watchdog               Ends a test that runs past its cycle budget. It is the
                       only time-out.
=====================  ==========================================================

A test waits for the block to go quiet with ``settle()``. It returns when
every source is empty, no transfer driven at a falling edge is still waiting
for the rising edge that takes it, every answer and row write-back the
scoreboard expects has been seen, every source holds its ``queue_depth``
credits again and no register access is open, and then waits a given margin.
The condition is checked after the environment has sampled the edge, never
in the same edge, so the order in which the simulator wakes the processes of
one edge cannot hide a transfer. The end of every test drains the same way.

Some rules of the interface are also checked directly, whatever the model
says: send_rsp echoes ctx and flow, a failed or NOP send has ``deadline_ns =
t_ns``, a paced deadline is never before t_ns, the paced deadlines of one flow
never decrease (across rejoins and moves too), egress_rsp has the mark
``min(queued >> q_shift, 255)`` of an enabled port, ``ecn_out`` is the MAX and
``cap8_out`` the MIN stamp, and exactly ``queue_depth`` initial credits arrive
on every channel.

The scoreboard predicts the issue cycle of every egress_obs from the rule of
the E queue: observations issue in acceptance order, at most one per cycle,
and one is held a cycle when the observation that issued in the cycle before
has the same port. Its egress_rsp is due ``E_LATENCY`` - 1 cycles after that
issue, which is ``E_LATENCY`` cycles after acceptance when nothing waits. The
held cycles are summed as the expected ``HOLD_E``. A send sees the marks of
the observations that issued before the cycle of its acceptance, which is
the ``MARK_LAG`` rule when no observation is held.

Beyond the bit-exact compare, every paced ``ST_OK`` send whose deadline is not
set by the per-flow clamp has its wait checked against the model's exact
``(s - V) / r'``. The allowed error is 2^-12 of the exact wait plus 0.5 ns,
the rounding of the deadline to whole nanoseconds. Every fb_out has its
ece checked to be within 1 LSB of the model's exact ``32 * A / elapsed``.

A test passes when no check failed, every send_req got its send_rsp within
64 cycles, every fb_out came within 15 cycles of its rx_pkt's issue to the R
lane and within 64 of its acceptance, every egress_rsp came in order in the
cycle predicted above and within 64 of its acceptance, nothing is left
unanswered after the drain, and every error counter equals the count of
errors the model raised.

Commands and traffic
~~~~~~~~~~~~~~~~~~~~

The interface leaves the order free between a command and the events of its
context accepted while the command is in flight. The tests therefore keep a
context's own events out of that window (and all S-lane events for CTX_READ,
whose ages depend on the newest S-lane time), and the model applies a command
in the cycle the block takes the write of ``CMD``. Traffic of other contexts
keeps going. Writes of ``MARK_EN`` and ``STAMP_EN`` are made with the
egress channel idle. A PARAM_LOAD is the exception to the rule above: the
model takes the new set in the cycle of the swap, which the testbench sees at
cs_evq's quiesce acknowledge (:doc:`event_queues`), and the events accepted
after that cycle run under the new set. The swap cycle accepts no transfer,
and the testbench fails a run in which one arrives in it. Traffic may then go
on through the load.

Tests
-----

Findings are the rows of :doc:`design_review`. Corner cases are those listed
in the requirements.

.. list-table::
   :header-rows: 1
   :widths: 18 50 20 12

   * - Test
     - What it covers
     - Serves
     - State
   * - ``smoke_send``
     - CTX_OPEN in MBECN, FIXED and NOP, FLOW_JOIN, 300 sends on nine flows
       with same-time bursts, a 3 ms pause, CTX_READ.
     - Pacer, latency of 19 cycles, wait accuracy
     - Written
   * - ``smoke_fb``
     - Slow start, feedback a control interval apart and closer, back-to-back
       feedback in compressed time, staleness after 400 ms, capacity older
       than 16 horizons, FIXED and NOP recording feedback.
     - Rate law, corner case "capacity older than 16 horizons", finding 1
       (partly)
     - Written
   * - ``smoke_rx``
     - Unmarked packets on an idle estimate, onset, early close at twice the
       target, close on elapsed window, zero estimate then onset, gap restart
       after 2 s, back-to-back packets in compressed time, closed and NOP
       contexts.
     - Receive lane, corner cases "onset on an idle estimate" and "gap longer
       than 4 windows", finding 13 (ece checked on every fb_out)
     - Written
   * - ``smoke_egress``
     - Marks up to saturation, per-port enables, busy periods that raise and
       lower the estimate, empty-queue rejection, byte counter wrap,
       back-to-back folds in compressed time, staleness reopen, stamping off.
     - Egress lane, finding 3
     - Written
   * - ``smoke_cmd``
     - Reset values of the registers and both parameter sets, byte strobes,
       ``SLVERR`` on unmapped addresses, every command and status code,
       PARAM_LOAD of the default, a refused and another good set, traffic
       under the new set, a ``CMD`` write while a command is busy
       (``STATUS[6]``). Small size.
     - Register map, commands
     - Written
   * - ``same_cycle_fb_send``
     - fb_in and send_req of one aggregate in one cycle with the feedback time
       before, at and after the send's, across control steps. Pairs on two
       aggregates, a regressed fb_in beside a send, pairs in consecutive
       cycles.
     - Finding 4, collision table
     - Written
   * - ``mark_lag``
     - egress_obs and send_req to its port from two cycles before to four
       after, a mark changing every second cycle under a send in every cycle,
       a mark exactly ``fb_floor`` old and one nanosecond older.
     - Findings 4 and 14
     - Written
   * - ``egress_same_port``
     - Observations of one port in consecutive cycles: a pair, three in a row,
       a pair followed by another port, two pairs of two ports and a pair
       followed by a one-cycle gap, each against latencies worked out from the
       rule. One port every second cycle, never held. 64 back to back at the
       full credit rate (63 held cycles, an answer every second cycle) and
       48 in compressed time with a fold at each. A send every cycle while
       its port is observed back to back, so that the first-hop marks of held
       observations arrive late. ``HOLD_E`` after every phase.
     - E queue hold, ``HOLD_E``, credits of a held queue, mark visibility
     - Written
   * - ``egress_alternate``
     - Two ports alternating, from directed cycles and at the full credit
       rate, every port in turn, and two ports alternating with a fold at each
       observation. Every answer ``E_LATENCY`` cycles after its observation,
       one per cycle, and ``HOLD_E`` unchanged.
     - E queue hold (none)
     - Written
   * - ``egress_fold``
     - Pairs of two busy ports at the full credit rate with every pair in a
       new fold (48 held cycles, windows closing), 400 observations of three
       ports with steps on both sides of the fold spacing and empty queues,
       and one port back to back after a gap past the estimator staleness.
     - E queue hold with the capacity estimator
     - Written
   * - ``cmd_order``
     - CTX_CLOSE, CTX_OPEN and FLOW_JOIN with the context's events in flight
       and other traffic going on, a flow moved with its sends in flight, a
       rejoin, CTX_READ right behind sends.
     - Finding 5 (move and rejoin), collision table
     - Written
   * - ``errors_basic``
     - Closed aggregate, unbound flow, flow of another aggregate, every index
       out of range, ece above 8,160, regression on every channel with the
       largest time kept, three sources in one cycle, a flood past the log.
       Each entry popped and compared. Small size.
     - Error table, finding 16, finding 9 (partly)
     - Written
   * - ``random_mix``
     - Thousands of events on all channels with random throttling,
       same-aggregate bursts, 60 ms idle jumps, regressions, out-of-range ece,
       unbound flows, and CTX_READ, close and reopen, flow moves, enable
       writes and PARAM_LOAD between them. The seed picks the time scale
       (3 ns to 250 us per cycle), so some seeds run in compressed time and
       pay the hold.
     - Everything above at random, finding 2 (partly), corner case "idle gap
       over 50 ms" (partly)
     - Written
   * - ``reset_traffic``
     - Reset with every channel busy, events waiting for the first credits,
       an ID read in the first cycle after reset, a CTX_OPEN written in the
       first cycle after reset and held over the init sweep.
     - Findings 7 and 8, reset requirements
     - Written
   * - ``idle_credit``
     - Sends in consecutive cycles after gaps of 60 ms, just above and just
       below the 50 ms cap and 2 s, on one flow and on two flows, at
       10 MB/s and at the floor rate in FIXED and MBECN.
     - Finding 2, corner case "idle gap over 50 ms at floor rate"
     - Written
   * - ``staleness``
     - An ece fed back and, separately, a first-hop mark, then one control step with the signal
       exactly at the horizon max(4 b_target / r, fb_floor) and 1 ns past it, at 2^30 B/s, at the
       2^13 B/s floor (ece 96 and ece 1) and on FIXED rows. The rate from CTX_READ and from the
       written row must equal the rate law with the signal used at the horizon and ignored past
       it, and the ages must read back exactly.
     - Finding 1, rate law
     - Written
   * - ``floor_idle``
     - FIXED and MBECN aggregates at the floor idle for 50 ms, 50 ms and 1 ns, 60 ms and 2 s,
       then four sends in consecutive cycles: the flow that idled twice, a flow owed more, and
       a flow that never sent, with 1,500- and 64-byte packets. Every deadline is checked
       against the model and against the idle-credit rule in real arithmetic.
     - Finding 2, corner case "idle gap over 50 ms at floor rate"
     - Written
   * - ``cap_revert``
     - A capacity code, then feedback without one exactly at and 1 ns past 16 horizons on fast
       rows (16 fb_floor) and slow rows (16 k_stale / r), then a new code. The rate must use the
       derived floor and slope while the code is fresh and r_min_def and a_def once it is
       stale, the derived floor must stay written, and the new code must move it half way from
       the kept value. A 5.6 s chain of steps must match the rate law bit for bit across the
       change.
     - Corner case "capacity older than 16 horizons", rate law
     - Written
   * - ``slope``
     - Three aggregates end slow start and then step every 2 ms on feedback without marks: one
       with code 81 (10 Mbit/s, derived slope near 39,000 B/s^2, under the default), one with
       code 100 (slope near 2^20 B/s^2) and one without a code (default slope). Each step's
       rate and floor must equal the model's, and the model's step must equal
       ``r + r dt / T_probe + a dt`` with ``a = r_min`` (``a_def`` without a code) within
       rounding, far enough from the other reading to tell them apart.
     - Rate law, capacity-derived slope (section 5.5)
     - Written
   * - ``flow_move``
     - A flow at 8,192 B/s with deadlines 1.2 to 1.6 s ahead rejoins its aggregate, moves to a
       FIXED 1 MB/s aggregate, to NOP and back, to MBECN, to a reopened aggregate, and back and
       forth. The first paced send after each join must return exactly max(t_ns, last
       deadline), paced deadlines never decrease, and NOP answers t_ns.
     - Finding 5
     - Written
   * - ``wait_sweep``
     - 77 FIXED aggregates from r_min_def to r_max, three flows each, sends of 1 to 65,535 bytes
       in consecutive cycles, leads from under one byte to 7 MB. Each wait is checked against
       lead / r' from the pacer chapter, within 2^-12 w + 0.5 ns and within the pacer's budget,
       with V and F compared to the model. The worst relative error is printed.
     - Finding 13, accuracy target
     - Written
   * - ``rx_corners``
     - Onset on an idle estimate, closes with 64 A = E - 1 and 64 A = E, packets exactly 4 W and
       4 W + 1 ns after the last one at W = w_init, w_min and w_max, early closes at 2 b_target
       after and before w_min, and streams that walk W to w_min and to w_max. Every fb_out and
       the written receiver row are checked against the window rules, and the rx_pkt to fb_out
       latency against 16 cycles. A compressed-time stream reports its latency under the hold.
     - Corner cases "onset on an idle estimate" and "gap longer than 4 windows", fb_out latency
     - Written
   * - ``ece_sweep``
     - 2,000 windows of exactly 2^20 ns on eight contexts, with integrals at ties n + 1/2 and one
       unit either side, whole values, both ends of the range, random means and random mixes of
       marks and dwells. Every ece must be within 1 LSB and 0.5013 LSB of the exact mean, zero
       exactly below one half, and the other neighbour only within 0.0013 of a tie.
     - Finding 13, accuracy target
     - Written
   * - ``rx_reroute``
     - Windows on a slow path, a reroute to a faster path half way through a window, a reroute
       to a slower path, a window of unknown codes, and a gap restart with an unknown code. Each
       fb_out carries the MIN of the nonzero codes of its own window, and each code fed back
       moves the sender's floor half way.
     - Receive lane, window MIN of cap8
     - Written
   * - ``param_load_traffic``
     - Twelve PARAM_LOADs of three sets with every queue full and scrubbing
       going on. The sources stop in the cycle the block takes the write of
       ``CMD`` and go on once the command is done, so each event runs under
       a known set. Each load must finish within 150 cycles, status polls
       included.
     - Finding 6
     - Written
   * - ``param_coupling``
     - For each coupling relation of PARAM_LOAD (bits 16 to 22) a set that
       breaks it alone, and one on each boundary that must load, such as a
       gap horizon exactly one packet's service time (refused) and one
       ns * B/s above it (loaded). A floor above r_max always breaks bit 20
       or 21 as well, so both pairs are loaded. The status and violation bits
       must match the model and the set's intent, and the active set is read
       back after every load. An aggregate opened with rate 1 starts at the
       floor of the set in force.
     - PARAM_LOAD call of the requirements
     - Written
   * - ``param_load_live``
     - Twelve PARAM_LOADs of three sets that change every lane, with every
       channel still sending through the quiesce. The sources spend the
       credits they hold, the block holds the credits of what it pops, and
       the model swaps sets at the acknowledge. No credit may come back while
       the request is high, except one released in the cycle before it rose.
       At least half the loads must take events while quiescing and every
       channel must see held credits returned, or the test fails. Each load
       must finish within 150 cycles, status polls included.
     - Finding 6, the PARAM_LOAD rule of :doc:`interface`
     - Written
   * - ``quiesce_edge``
     - A PARAM_LOAD that lowers ``fb_floor`` from 2^28 to 2^27 ns, with a port
       mark 1.5 * 2^27 ns old and one send presented in the cycle before, the
       cycle of and the cycle after the acknowledge of an idle load. The send
       must be taken in its cycle, the acknowledge must never fall in the
       send's cycle, the model's mark must be set for the first two sends
       and zero for the third, and every answer must match the model.
     - Finding 23
     - Written
   * - ``rate_max``
     - A set with r_max = 2^20 B/s and a_def = 2^20 B/s^2. One MBECN
       aggregate steps every control interval from r_seed through slow start
       into r_max, then an ece of 256 ends slow start and cuts it, and the
       probe and the slope bring it back to r_max. Five more steps at the
       ceiling each time, and CTX_READ must return exactly r_max.
     - Rate law, the clamp to r_max
     - Written
   * - ``error_flood``
     - Failing events on every channel in every cycle while the log stays
       full: counters, merging, drops, the order of the log and the 64-cycle
       bound, against a model of the staging registers and the FIFO.
     - Finding 9
     - Written
   * - ``latency``
     - send_rsp in exactly 19 cycles with empty queues, on seeding sends,
       sends that run a control step, sends right behind one in the next
       cycle and sends right behind feedback, in every mode.
     - Finding 10, latency target
     - Written
   * - ``throughput``
     - 100,000 send_req and rx_pkt at one each per cycle, with
       same-aggregate bursts of up to 64 events and egress traffic beside,
       timestamps with the clock. Both rates must be at least 0.995 per
       cycle. A second phase puts events 1 ms apart and reports the rates and
       the hold counters without a limit.
     - Finding 11, throughput target
     - Written
   * - ``answer_bound``
     - One context with every send, fb_in and rx_pkt a control interval (or
       ``w_min``) after the one before, so each is held, queues kept full,
       commands with records in both lanes in the order and scrubs in the
       held cycles. Small size. Reports the longest wait for an answer,
       which the scoreboard bounds at 64 cycles.
     - Finding 12 (a directed case, not a proof)
     - Written
   * - ``sbe_correct``
     - A single flipped bit in every word of sender, flow and receiver rows, data
       and check bits, two words of one row, a burst behind a flip, and flips in
       rows that only the scrubber reads. Answers match the model, a second read
       counts nothing, ``SBE_*`` equal the reads that saw a flip, nothing is logged.
     - Single-bit errors
     - Written
   * - ``dbe_poison``
     - Bits 60 and 61 of t_ctrl flipped and found by a send: r_min_def, avoidance,
       every age 0 after the seeding send, two flows with a 65,535-byte lead
       answered at t, ``STATUS[5]``, ``IRQ_STATUS[2]`` and ``irq_o`` with the
       clear, the rate climbing under 1 ms steps. Bursts of twelve events behind a
       flip, a flip after an older send read the row (counted only), a poison found
       by the scrubber and seeded by the next fb_in, a FIXED aggregate at the floor.
     - Double-bit error table, corner case "a double-bit error with events in
       flight", finding 17
     - Written
   * - ``dbe_cfg_copy``
     - One configuration copy lost in MBECN, FIXED and NOP aggregates, both copies
       lost, and a flow eight seconds ahead of V through one lost copy with and
       without a reopen and through both lost copies with a reopen.
     - Finding 18
     - Written
   * - ``dbe_flow_scrub``
     - A bound flow's binding word lost and found by the scrubber and by a send,
       both answered at t with the binding from the request and paced alike after,
       and every other set of lost flow words found by sends.
     - Finding 19
     - Written
   * - ``dbe_flow_pos13``
     - A flow's finish word lost (bits 45 and 46) and repaired by a send of
       another aggregate, then by the scrubber, each one cycle ahead of an idle
       send of the flow's aggregate. V in the sender write-back and the next
       deadline of a second flow of the aggregate match the model.
     - Finding 26
     - Written
   * - ``dbe_visit``
     - The flow row that the next CTX_OPEN visits is bound, with F eight
       seconds ahead of V, and loses its binding word, its finish word, its
       last deadline or all three in the cycle the open issues. Each loss is
       counted in ``DBE_FLOW`` and logged once with the visited row as its
       index, and the flow's next two sends match the model (at t and then
       paced, or still eight seconds out). A flip after the open's read is
       overwritten by its write-back and counted nowhere.
     - Specification "Visited row", finding 28
     - Written
   * - ``dbe_recv``
     - Every receiver word lost, found by one packet and by a burst, the open bit
       from either copy, both copies lost, a loss found by the scrubber, a closed row.
     - Double-bit error table
     - Written
   * - ``error_flood_full``
     - The error flood at the default size without pops: every log entry and drop
       predicted from the staging rules of the control chapter, and the cycles from
       acceptance to answer or count measured for every event against 64.
     - Finding 9
     - Written
   * - ``throughput_strict``
     - 100,000 send_req and 100,000 rx_pkt at one per cycle with t_ns advancing
       2.5 ns per cycle. Fails on any missed cycle or hold. A compressed-time phase
       reports its rates and hold counts.
     - Throughput target, finding 11
     - Written
   * - ``zero_slack``
     - 70,000 send_req and 70,000 rx_pkt from sources that register each
       credit before they count it (the four-cycle loop of the interface,
       with exactly the granted credits), timestamps with the clock, at the
       default scrub guard of 65,536. Every cycle from the first event of a
       lane to its last must take one, with no hold. ``STATUS[8:7]`` must read
       0 before, 3 once both lanes have run a guard of full cycles, and 0
       after the traffic.
     - Throughput target with no credit slack, scrub progress rule
     - Written
   * - ``stale_tag_reopen``
     - A flow eight seconds ahead of V, then 256 reopens of its aggregate, where
       an 8-bit epoch would come back, and its next send at t. A flow of another
       aggregate keeps its lead.
     - Finding 22
     - Written
   * - ``stale_tag_stamp``
     - At the small size, where the stamp is 7 bits and 16 flow rows are visited:
       128 reopens bring the stamp back to a flow's value, a long-lived aggregate
       renews its stamp while another one is reopened 90 times, and a flow keeps
       sending across a renewal. Stands in for 2^24 opens at the full size.
     - Finding 22
     - Written
   * - ``stale_tag_idle``
     - A FIXED rate of 2^37 B/s and one send every 3.8 s under an idle cap of
       2^32 - 1 ns, so 70,000 sends of one flow put V 0.507 * 2^64 past an
       idle flow's F, which then sends at t, and back-to-back packets still
       queue. V crossing 2^64 is covered by the unit test of cs_pacer. Runs at
       the layout size, on flows 2,000 to 2,002, because its 600,000 cycles
       cost several times more at the full size.
     - Finding 22
     - Written
   * - ``stale_tag_cfg``
     - Both configuration copies lost after the first and after the third open,
       then one and three reopens: a flow eight seconds ahead of V sends at t.
     - Finding 22
     - Written
   * - ``review_e_lane``
     - Egress observations of one port 1, 2 and 3 cycles apart and of two
       ports in every order, at full rate and with folds closing windows, and
       a regressed observation between two others.
       The test applies the E-lane issue rule of the specification to the
       acceptances and checks the cycle of every egress_rsp, the count in
       ``HOLD_E`` and the first-hop mark of every send. Four observations of one port back to back, one of
       another port behind them and a send of each port's aggregate in every
       cycle check the interface's mark rule for held observations. Bursts
       of one port spend the held credits during PARAM_LOADs that change
       ``q_shift`` and must run under the old set. A reset
       with held observations queued, then the same port at the first
       credits, must start the count and the spacing afresh.
     - The E-lane rule, ``MARK_LAG``, reset requirements, findings 30 and 31
     - Written
   * - ``review_hold_load``
     - PARAM_LOADs that alternate between the default set and one with
       ``ctrl_interval`` = 4 ms, ``w_min`` = 2^22 ns, ``bucket`` = 20 ms and
       ``idle_cap`` = 30 ms. Two sends and two rx_pkt of one context, 2 ms
       and 2^21 ns apart and 40 ms after the pair before, go 1 to 5 cycles
       after the swap. ``HOLD_S`` and ``HOLD_R`` must count the holds of the
       set in force, and the rows must show its control steps and idle
       credit. Pairs exactly one spacing apart and one ns short follow.
     - Issue hold, the PARAM_LOAD rule of :doc:`interface`, private
       parameter copies
     - Written
   * - ``review_hold_top``
     - Pairs of one NOP aggregate and one receiver context at t_ns =
       2^64 - 1, one, two and three cycles apart, where the threshold of the
       first saturates.
     - Finding 29
     - Written
   * - ``review_distance``
     - Two events of one aggregate at every issue distance from 1 to 26
       cycles: sends that both step, feedback before and after a send, two
       idle-credit sends, a send that does not step, a send of another
       aggregate on the flow, two feedbacks, feedback and sends whose times
       interleave by 100 ns, pairs one ns short of and exactly at the
       control interval and at the idle cap and one ns past it, and rx_pkt
       that count, resize and close windows. The row monitors check every
       write-back.
     - Serial semantics at every forwarding distance
     - Written
   * - ``review_mark_load``
     - PARAM_LOADs that alternate between ``fb_floor`` = 2^28 ns with
       ``q_shift`` = 2 and 2^27 ns with 3. A send whose port mark is
       1.5 * 2^27 ns old and an egress_obs of another port go 1 to 4 cycles
       after the swap, and their marks must follow the new set.
     - The PARAM_LOAD rule of :doc:`interface`, private parameter copies
     - Written
   * - ``review_accept``
     - On all four channels at once, events in consecutive cycles that fail
       the range, ece and regression checks between good ones: a failed event
       raises the channel's last time, a regressed one does not lower it, and
       an equal time passes. Every status, answer and error counter is
       checked.
     - Acceptance checks made in the cycle after the transfer
     - Written
   * - ``review_rx_shift``
     - With ``w_min`` = 1 and ``b_target`` of 16,000, 64 and 1 bytes, a
       reopened receiver context takes an onset and packets of 64, 1,500 or
       65,535 bytes in one ns, then one more 1 to 1,000 ns later closes the
       window early. The resize shift ``63 - eP + eB`` then reaches up to 79,
       beyond the shifts 28 to 63 that stage 10 decodes, and W must follow
       the model.
     - The one-level resize shift of :doc:`receive_lane`
     - Written
   * - ``review_deadline_top``
     - A FIXED aggregate at 10^6 B/s sends two 1,500-byte packets at
       t_ns = 2^64 - 501 and 2^64 - 1, so the second deadline falls past the
       top of the time range.
     - Finding 32
     - Passes
   * - ``review_time_top``
     - Four MBECN aggregates and receiver contexts seeded at 1 s, then
       events 2^63 - 1, 2^63, 2^63 + 1 and 1.5 * 2^63 ns later with
       feedback behind them and a second send and rx_pkt of each. The
       step decision and the idle test of stage 4, each the sign of one sum,
       must read these elapsed times as positive.
     - Stage-4 sums of the re-timed rate unit
     - Written
   * - ``rtt_fair``
     - The closed loop of two aggregates at 1 ms and 20 ms RTT through a 10 Mbit/s bottleneck
       for 30 simulated seconds, described below, against the floating-point loop model.
     - Closed-loop target
     - Written, fails (listed in the known issues)

Closed loop
~~~~~~~~~~~

``rtt_fair`` closes the loop around the block with a behavioral network
(``dv/loop``). The block is the sender of two MBECN aggregates, the marker of
their shared bottleneck and their receiver. A discrete-event loop in the test
orders the network's events by t_ns and hands each to the block as it happens,
so 30 simulated seconds take about 35,000 packets and 810,000 cycles.

=============  ===============================================================
Part           Behavior
=============  ===============================================================
Sender         One greedy flow per aggregate with 1,000-byte packets. It asks
               for a deadline as its previous packet leaves, and the packet
               leaves at the ``deadline_ns`` of its send_rsp.
Access hop     1 Gbit/s, one per aggregate.
Bottleneck     10 Mbit/s FIFO on port 2. Every arrival is an egress_obs with
               the packets it finds (the one on the wire included) and the
               port's byte counter, which counts the packet on the wire as far
               as it has gone and wraps about 13 s into the run. The packet
               then carries ``ecn_out`` and ``cap8_out`` of the egress_rsp.
Core hop       100 Mbit/s, shared, behind the bottleneck.
Receiver       rx_pkt to the aggregate's receiver context (1037 and 1038).
Reverse path   A delay line per aggregate hands every fb_out back as an fb_in
               to the sender context (37 and 38) half an RTT later.
=============  ===============================================================

A hop MAX-combines its own mark (queued / 4) into the packet and, once it has
been backlogged, MIN-stamps its own capacity code. In this set-up neither hop
ever queues. The RTTs of 1 ms and 20 ms are propagation delay, half on the
forward path, split evenly around the bottleneck, and half on the reverse
path. The aggregates are opened on port 0, which sees no observations, so the
first-hop mark stays 0 and only fed-back marks steer the rates.

Each aggregate has a single flow, because the pacer paces every backlogged
flow at the whole rate of its aggregate ("Congestion avoidance", section 4).
Two greedy flows of one aggregate send at 2r, which a trial run confirmed
(870,100 B/s at r = 435,100 B/s).

The loop waits for the block only where an answer could schedule an event
earlier than the next one. A send waits for its send_rsp, a packet waits for
its egress_rsp before it reaches the next hop, and an rx_pkt is settled
``R_WB`` cycles after its R-lane issue, when its fb_out is due if it has one.
Every answer also goes through the scoreboard, as in the other tests.

The figures are taken from 10 s to 30 s after the start:

==============  ============================================================
Figure          Definition
==============  ============================================================
Mean rate       Bytes of the packets whose deadline falls in the window, per
                second, for each aggregate.
Standing queue  Time mean of the bottleneck's occupancy, in packets.
q*              ``64 * a / r + 64 / T_probe`` (section 7), averaged over the
                two aggregates, with r the time mean of each aggregate's rate
                and a the slope in force, both read from the sender rows
                written back.
==============  ============================================================

The test passes when the larger mean rate is at most 10 % above the smaller
one and the standing queue is within 25 % of q*. ``scripts/loop_check.py``
runs the floating-point loop model (``dv/model/cs_loop_model.py``) on the same
set-up and prints its figures beside the design's, and the test fails if the
model cannot run. The test also checks that both aggregates end in congestion
avoidance and that the fed-back estimates carry the bottleneck's capacity code.

Seed 3, in the simulator (not rerun in Verilator since the slope became
r_min):

==================  ==========  ==========  ================
Figure              Design      Model       Target
==================  ==========  ==========  ================
Mean rate, 1 ms     560,800     558,700     B/s
Mean rate, 20 ms    689,000     691,250     B/s
Rates apart         22.9 %      23.7 %      at most 10 %
Standing queue      12.45       12.01       packets
q*                  12.03       12.04       packets
Queue against q*    +3.4 %      -0.2 %      within 25 %
==================  ==========  ==========  ================

The queue meets its target and the rates do not, in the design and in the
model alike (see :doc:`known_issues`).

A second floating-point loop, ``dv/model/cs_loop_reading.py``, was written
from sections 3 to 7 of "Congestion avoidance" and the set-up above alone,
without the design or the loop model, and ``scripts/loop_check.py`` prints it
beside them as the ``reading`` column. On seed 3's set-up it gives 560,750 and
689,100 B/s (22.9 % apart) and a standing queue of 12.95 packets against
q* = 12.03 (+7.6 %). With the slope taken as max(r_min, a_def), the reading
before the change to r_min, it gives 17.2 % apart, where the design gave
17.0 % and the loop model 18.3 %. So the three readings agree, and the miss
belongs to the law on this set-up.

Its options leave out one term at a time (``python3
dv/model/cs_loop_reading.py --help``):

=======================================  ===========
Second reading                           Rates apart
=======================================  ===========
As written                               22.9 %
Without the one-sided derivative         17.8 %
Without the washout                      17.2 %
Without both                             9.5 %
Every term on the rate entering a step   23.1 %
Feedback steps not held to 1 ms          22.7 %
=======================================  ===========

The derivative and the washout each widen the spread, and only without both
does the reading meet the 10 % target. Neither is a misreading: section 5.3
gives the derivative and section 6 the washout as the document writes them.

Runs
----

Every line of ``dv/tests/suite.txt`` passes in the simulator in ``make
test`` and in Verilator in ``make coverage``, as ``.ci/run`` runs them, except
``rtt_fair``, which is listed. After the re-timing of the lanes these extra
runs were made once, outside CI, on the final RTL:

* ``random_mix`` with ``+EVENTS=20000`` on seeds 101 to 196 at the full size
  and at the layout size in the simulator, with the SVA twins: 96 of 96 at
  the full size and 96 of 96 at the layout size passed;
* the same on seeds 201 to 232 in the Verilator build of the coverage step
  (full size): 32 of 32 passed;
* every directed top-level test of the suite from X (``INIT=x``) on seed 7,
  each at its suite size: 53 of 53 passed;
* ``param_coupling`` and ``zero_slack`` in Verilator, as the coverage step of
  ``.ci/run`` runs them: both passed.

None of these runs found a fault.
Measured on the suite:

=======================================  ====================================
Figure                                   Value
=======================================  ====================================
send_rsp latency, empty queues           19 cycles, every send
Throughput with the clock                1.000 send_req and 1.000 rx_pkt per
                                         cycle over 50,000 cycles, no hold
Throughput in compressed time            0.28 send_req and 0.27 rx_pkt per
                                         cycle, held 2,899 (S) and 2,931 (R)
                                         of 4,058 cycles
Longest wait for an answer               48 cycles (``answer_bound``)
Longest egress_rsp after its egress_obs  15 cycles (``egress_same_port``)
Largest relative wait error              4.9e-5 (waits above 1 ms)
Largest ece error                        0.499 LSB
Longest PARAM_LOAD under traffic         72 cycles, status polls included
Longest PARAM_LOAD, traffic through it   79 cycles, status polls included
                                         (``param_load_live``)
=======================================  ====================================

The closed loop (``rtt_fair``) runs and misses its fairness target, as
described above and in :doc:`known_issues`.

Equivalence of the cs_evq split
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

cs_evq had grown past the size limit of a module, so the issue logic of its S
and R lanes moved into ``cs_evq_s_lane`` and ``cs_evq_r_lane``, and the scrub
slot and guard, alike in both, into ``cs_evq_scrub``. We proved the split unit
equal to the RTL before it (commit 9a15fc8) once, outside CI.
``make pnr-synth PNR_UNIT=cs_evq PNR_CORES=2`` synthesized the new RTL at the
layout size with its stages. The reference was written from a copy of the old
RTL under ``build/`` by the ``eq_reference`` step of ``tools/tools.mk`` with
``CFG=cs_pkg::CS_CFG_LAYOUT``, and the job by its ``eq_job`` step, as
``make pnr-eq`` does for a routed netlist, with two threads.

============================  ==========================================  ======
Step                          Result                                      Time
============================  ==========================================  ======
Synthesis of the split unit   27,107 cells, 5,271 flops, worst slack      21 s
                              -34.5 ps, the figures and worst paths of
                              the old RTL under the new instance names
Netlist against the old RTL   equivalent                                  111 s
============================  ==========================================  ======

The times are wall-clock times on two cores of the shared machine.

Buffer manager
--------------

The buffer manager has a test plan of its own, :doc:`bm/test_plan`, with its
testbench, reference model, tests, review rows B1 to B9, measured figures
and the equivalence runs of its split units. ``make test BLOCK=bm`` runs its
suite, ``dv/bm/tests/suite.txt``.
