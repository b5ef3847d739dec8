Reference model
===============

``cs_model`` (package ``cs_model_pkg`` in ``dv/model``) is the transaction
model that the top-level tests compare the block against. It holds the whole
architectural state and applies one operation at a time, in the order that
:doc:`interface` defines for the ports. There are no clocks, pipelines or
forwarding in it. Each operation gets the serial result that the unit chapters
describe, with the same fixed-point formats and the same reciprocal
arithmetic, so rates, V, finish tags, deadlines, receiver rows, fb_out and the
egress codes match the design bit for bit.

We wrote it from the specification, the interface and the unit chapters
only, without reading the RTL. Where the text left a choice open the model
takes the reading listed under `Assumptions`_.

State
-----

=====================  ==================================================================
Member                 Contents
=====================  ==================================================================
``srows``              Sender rows (``cs_srow_t``), one per context
``frows``              Flow rows (``cs_frow_t``), one per flow
``rrows``              Receiver rows (``cs_rrow_t``), one per context
``ports``              Per port: mark and its time, estimator window, estimate, code
``active``             The parameter set in force, and ``derived`` its constants
``mark_en``,           The ``MARK_EN`` and ``STAMP_EN`` registers
``stamp_en``
``last_t_*``           Largest accepted t_ns of each channel
``newest_t_slane``     Largest t_ns of any send or fb_in issued to the S lane (CTX_READ)
``err_q``              Every error raised, in order, with cause, source, index and t_ns
``err_count``          Count per source and cause, ``sbe_count`` and ``dbe_count`` per RAM
=====================  ==================================================================

After ``new`` and ``reset`` the state is the one the init sweep leaves: every
row zero (closed, unbound), the default parameter set, marking and stamping
enabled on every port, and every counter zero.

API
---

========================================  ==========================================================
Call                                      Effect
========================================  ==========================================================
``send(req, port_mark, port_mark_t)``     One send_req. The testbench passes the port marks and their
                                          times that the ``MARK_LAG`` rule makes visible, and the
                                          model applies the ``fb_floor`` age test. Returns send_rsp.
``fb_in(fb)``                             One fb_in.
``rx_pkt(pkt, fb)``                       One rx_pkt. Returns 1 and fills ``fb`` when fb_out is
                                          emitted.
``egress(obs, rsp)``                      One egress_obs. Returns 1 and fills ``rsp`` when it is
                                          answered, 0 when it is discarded.
``port_mark(port, mark, t_ns)``           The port's mark and the t_ns of the observation that set it.
``set_enables(mark_en, stamp_en)``        Writes of ``MARK_EN`` and ``STAMP_EN``.
``ctx_open``, ``ctx_close``,              The commands, applied to both lanes at once. Each returns
``flow_join``, ``ctx_read``,              the status that ``CMD_STATUS`` shows at completion.
``param_load``                            ``param_load`` also returns ``CMD_STATUS[31:16]``.
``srow``, ``frow``, ``rrow``              The rows as they stand after the last operation.
``last_wait_exact_ns``                    ``(s - V) / r'`` in real arithmetic for the last paced send.
``last_ece_exact``                        ``32 * A / elapsed`` in real arithmetic for the last close.
========================================  ==========================================================

Two groups of calls serve memory-error tests:

================================================  ==============================================
Call                                              Effect
================================================  ==============================================
``corrupt_send``, ``corrupt_flow``,               Marks words of a row as holding a double-bit
``corrupt_recv`` (row, dbe_words, sbe_words)      or a single-bit error. The next operation that
                                                  reads the row sees the repair of
                                                  :doc:`context_memory` and raises the error.
``scrub_send(ctx, flow)``, ``scrub_recv(ctx)``    A scrub slot reading those rows, for a
                                                  testbench that follows the scrub pointers.
================================================  ==============================================

A typical scoreboard step for one cycle looks like this::

    model.fb_in(fb);                          // fb_in goes first in a cycle
    rsp = model.send(req, marks_two_cycles_ago, mark_times_two_cycles_ago);
    if (model.rx_pkt(pkt, fb_out)) expect_fb.push_back(fb_out);
    if (model.egress(obs, egr)) expect_egr.push_back(egr);

What it leaves out
------------------

Everything that depends on cycles is left to the testbench: credits, latency,
the issue hold and its counters, the quiesce, and the order of a command
against the events of its own context while it is in flight. The error log
is modelled only as ``err_q`` and the counters, because its staging, merging
and drops depend on the cycle in which each error arrives. ERR_POP, the
interrupt and the AXI register file are not modelled.

A single-bit or double-bit error that an older operation in flight
supersedes is counted by the design and has no other effect. The model does
not know what is in flight, so a test that injects an error must either keep
the row quiet until the next read or clear the pending word itself. The same
holds for scrub slots. The model sees them only through ``scrub_send`` and
``scrub_recv``. Because the receive lane clamps W on every read, a scrub of
a closed receiver row changes its W from 0 to ``w_min``, which the ports
never show.

The closed-loop model
---------------------

``dv/model/cs_loop_model.py`` runs the loop of "Congestion avoidance" in
floating point: aggregates with their own RTTs share one bottleneck, each
with the rate law of section 5 (all terms on the entering rate, as
:doc:`rate_law` does), the pacer spacing packets at ``S / r``, the boxcar
receiver of section 3 and a forwarder that marks ``queued / Q`` and stamps
the quarter-log2 capacity once its queue has been backlogged. It prints the
mean rate of each aggregate over the time after ``--settle`` and the
time-averaged queue next to ``q* = 64 a / r + 64 / T_probe`` of section 7.

=================================================  ======================  ========
Run (10 Mbit/s, RTTs of 1 ms and 20 ms)            Rates, B/s              Queue
=================================================  ======================  ========
1,000-byte packets, 30 s, mean over 10 to 30 s     572,500 and 677,500     15.4
1,500-byte packets, 30 s, mean over 10 to 30 s     586,275 and 663,900     15.3
1,000-byte packets, 300 s, mean over 280 to 300 s  599,750 and 650,250     15.4
=================================================  ======================  ========

In each run q* is 14.7 to 14.8 packets. The queue is within 5 % of q*, but
the two rates differ by 12 % to 17 % after 30 s and still by 8 % after
300 s, with the longer RTT ahead. The model leaves out the first-hop mark and the egress
estimator's window, so it predicts the loop, not the design's numbers.

Self-test
---------

``dv/unit/cs_model`` checks the model alone against values worked by hand or
computed in real arithmetic, never against the model's own output:

* the seed table and the worked reciprocal, and both variants against their
  error bounds over every 16-bit mantissa, every seed boundary and random
  operands,
* decode and encode of cap8 (``decode(code) <= est < decode(code + 1)``),
* PARAM_LOAD with each violation alone, the limits on both sides and the
  derived constants,
* the egress worked window, the 1/8 rejection, a refused rise and the 1/16
  decay, staleness, MAX and MIN combining and the enables,
* the receive lane's worked mean and resize, an ece sweep against the exact
  mean and the 0.5013 LSB bound, onset, a close by time, an early close, the
  gap edge at exactly 4 W, saturation of B, and the errors,
* the worked wait and a sweep of r' and lead against the exact quotient and
  the documented bound, the V increment and burst,
* one control step at 2^20 B/s with ece 256 over 1 ms, slow start over 20 ms
  against ``(1 + 1/20)^20``, the halving clamp, the capacity floor and
  staleness one nanosecond inside and past both horizons,
* pacing, the idle credit after 60 ms, NOP, closed, unbound, range and
  regression cases, CTX_READ, marks exactly ``fb_floor`` old, and repairs of
  sender, flow and receiver rows,
* 30,000 random operations on eight aggregates and 16 flows, checking that
  every rate stays in ``[r_min_def, r_max]``, every deadline is at least t
  and the deadlines of a flow on paced aggregates never decrease.

It passes in the simulator from random state and from X, and in Verilator.
The worst errors seen on seed 1 are ``2^-14.73`` (narrow) and ``2^-22.74``
(wide) for the reciprocal, 0.50012 LSB for ece, and ``-2^-14.18`` to
``+2^-15.13`` for the wait.

Assumptions
-----------

* A NOP send whose flow row is "not bound and lost" passes the binding check
  and leaves the row as it is, because :doc:`pacer` says a NOP send changes
  nothing.
* An uncorrectable error found by a command is logged with t_ns = 0 (the
  read's own t_ns for CTX_READ), the value the command's issue record carries.
* A command that finds an uncorrectable error in both its rows logs the S
  lane's error before the R lane's. The design may log them in either order.
