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

``tb_top`` holds two copies of the block on one 2.5 ns clock: the default
size, and the small size of ``CS_CFG_FORMAL`` (8 contexts, 16 flows). A test
runs on one of them and holds the other in reset. We need the small copy
because at the default size every index field of a port struct covers
exactly the configured count, so ``ST_RANGE``, ``ERR_RANGE`` and
``CST_BAD_INDEX`` cannot occur there. ``+SMALL`` moves any test to the small
copy.

The environment samples every port at the rising edge and drives at the
falling edge. Its parts are these:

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
                       known out of reset.
Watchdog               Ends a test that runs past its cycle budget. It is the
                       only time-out.
=====================  ==========================================================

Some rules of the interface are also checked directly, whatever the model
says: send_rsp echoes ctx and flow, a failed or NOP send has ``deadline_ns =
t_ns``, a paced deadline is never before t_ns, the paced deadlines of one flow
never decrease (across rejoins and moves too), egress_rsp has the mark
``min(queued >> q_shift, 255)`` of an enabled port, ``ecn_out`` is the MAX and
``cap8_out`` the MIN stamp, and exactly ``queue_depth`` initial credits arrive
on every channel.

The first-hop mark follows the ``MARK_LAG`` rule exactly. The scoreboard
keeps the model's port marks after the egress events of each cycle and hands
the marks of two cycles before a send's acceptance to ``model.send()``.

Beyond the bit-exact compare, every paced ``ST_OK`` send whose deadline is not
set by the per-flow clamp has its wait checked against the model's exact
``(s - V) / r'``. The allowed error is 2^-12 of the exact wait plus 0.5 ns,
the rounding of the deadline to whole nanoseconds. Every fb_out has its
ece checked to be within 1 LSB of the model's exact ``32 * A / elapsed``.

A test passes when no check failed, every send_req got its send_rsp within
64 cycles, every fb_out came within 15 cycles of its rx_pkt's issue to the R
lane and within 64 of its acceptance, every egress_rsp came exactly
``E_LATENCY`` cycles after its egress_obs, nothing is left unanswered after
the drain, and every error counter equals the count of errors the model
raised.

Commands and traffic
~~~~~~~~~~~~~~~~~~~~

The interface leaves the order free between a command and the events of its
context accepted while the command is in flight. The tests therefore keep a
context's own events out of that window (and all S-lane events for CTX_READ,
whose ages depend on the newest S-lane time), and the model applies a command
in the cycle the block takes the write of ``CMD``. Traffic of other contexts
keeps going. PARAM_LOAD and writes of ``MARK_EN`` and ``STAMP_EN`` are made
with the channels they affect idle.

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
       after, marks changing every cycle, a mark exactly ``fb_floor`` old and
       one nanosecond older.
     - Findings 4 and 14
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
     - Signals just inside and just past the horizon at high and floor rate.
     - Finding 1
     - Not written
   * - ``param_load_traffic``
     - Twelve PARAM_LOADs of three sets with every queue full and scrubbing
       going on. The sources stop in the cycle the block takes the write of
       ``CMD`` and go on once the command is done, so each event runs under
       a known set. Each load must finish within 150 cycles, status polls
       included.
     - Finding 6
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
       commands with records in both lanes in the order and forced scrubs
       every 64 cycles. Small size. Reports the longest wait for an answer,
       which the scoreboard bounds at 64 cycles.
     - Finding 12 (a directed case, not a proof)
     - Written
   * - ``dbe_inflight``
     - Double-bit errors in sender, flow and receiver rows with events in
       flight, and single-bit errors corrected and counted.
     - Findings 17 to 19, corner case "double-bit error with events in
       flight"
     - Not written
   * - ``rtt_fair``
     - The closed loop of two aggregates at 1 ms and 20 ms RTT.
     - Closed-loop target
     - Not written

Runs
----

Every line of ``dv/tests/suite.txt`` passes in the simulator and in
Verilator. Beyond the suite, ``random_mix`` has passed with ``+EVENTS=20000``
on 96 further seeds at each size in the simulator and on 32 seeds at the
default size in Verilator, and every directed test has passed from X
(``INIT=x``) on seed 7. Measured on the suite:

=======================================  ====================================
Figure                                   Value
=======================================  ====================================
send_rsp latency, empty queues           19 cycles, every send
Throughput with the clock                1.000 send_req and 1.000 rx_pkt per
                                         cycle over 50,000 cycles, no hold
Throughput in compressed time            0.28 send_req and 0.27 rx_pkt per
                                         cycle, held 2,899 (S) and 2,931 (R)
                                         of 4,058 cycles
Longest wait for an answer               49 cycles (``answer_bound``)
Largest relative wait error              4.9e-5 (waits above 1 ms)
Largest ece error                        0.499 LSB
Longest PARAM_LOAD under traffic         72 cycles, status polls included
=======================================  ====================================

Not run yet: fault injection of single- and double-bit errors, and the
closed loop.
