Known issues
============

Each entry is a test that fails, a target that is missed, a feature not yet
built or a weakness found by reasoning, with its reason. A failing test stays
in the suite, marked ``known`` in ``dv/tests/suite.txt``, so the runner reports
it without failing the run.

Failing tests and missed targets
--------------------------------

* ``rtt_fair`` fails. After 30 simulated seconds the aggregates with 1 ms and
  20 ms RTT run 17.0 % apart (target 10 %), the 20 ms one faster. The
  floating-point loop model gives 18.3 % on the same set-up, so the law as the
  algorithm document writes it misses the target here, and the design follows
  the law. In the model the one-sided derivative term is the main cause
  (7.1 % apart without it). The standing queue meets its target (+7.2 % of
  q*). Measured by ``make test TEST=rtt_fair SEED=3``.
* Timing at 400 MHz is not met on the netlist as written. ``make synth``
  reports a worst slack of -306.2 ps and a total of -56.5 ns at the slow
  corner, while its layout estimate gives +61.9 ps. Two rounds of RTL work
  took the worst slack from -492 ps. The paths that remain are the egress
  window fold behind the port read (stage 0 of cs_egress), the pacer's
  stage-11 increment compare, the rate step's proportional product and final
  sum, and two products in cs_rxest. A fix of the egress path needs the window
  read a cycle earlier, in the acceptance cycle. The place-and-route flow
  (``make pnr``) does not exist yet, so no routed figure is available.
* Throughput in compressed time is below one event per cycle: 0.25 send_req
  and 0.14 rx_pkt per cycle when consecutive events of one context are a
  control interval (or ``w_min``) apart in t_ns, because of the issue hold.
  With timestamps that advance with the clock both lanes take one event per
  cycle. Measured by ``make test TEST=throughput_strict SEED=1``.

* The scrubber's starvation guard forces one scrub slot every 65,536 cycles
  even under full traffic. A source whose credit loop is exactly four cycles
  (the interface's derivation) then loses one transfer slot per guard slot,
  so a run of more than 65,536 events at one per cycle sees one missed cycle.
  The testbench's sources keep one credit of slack and do not show it.

Not built yet
-------------

* ``make pnr`` (the layout at 512 aggregates and 2,048 flows, equivalence of
  the routed netlist, the gate-level test from X) has no target.
* ``make coverage`` fails and is not in ``.ci/run``. Lines and branches are
  at 100.0 % and 99.8 % after the exclusions in ``dv/coverage/exclusions.txt``,
  but three cover points are never hit: credits held and returned during a
  PARAM_LOAD quiesce (``param_load_traffic`` stops its sources before the
  quiesce) and a control step that reaches r_max. The full run takes about
  27 minutes on 2 cores, mostly building the testbenches.
* ``make formal`` runs five SymbiYosys proofs at the formal size
  (``formal/README.rst`` gives engine, depth and result of each), but it is
  not in ``.ci/run`` yet. The forwarding proof covers the stage-4 fields of
  the sender row only and takes about 15 minutes. The "no cut above r/2"
  half of rate_bounds is proven on the cut coefficient, not on the summed
  product rows. The concurrent SVA twins in ``dv/sva`` are not yet part of the
  top-level testbench build.
* PARAM_LOAD does not check ``r_min_def <= r_min_ceil`` or
  ``r_min_def <= r_max``. A set with the floor above r_max loads, and every
  step then clamps to r_max below the floor.

Deviations and limits of the design
-----------------------------------

* The pacer follows section 4 of "Congestion avoidance" as written: V advances
  with wall-clock time at the aggregate's rate, so every backlogged flow of an
  aggregate is paced at the whole rate r, and n busy flows send at n r. A
  trial in the closed loop with two greedy flows in one aggregate sent
  870,100 B/s at r = 435,100 B/s. The rate law then sees the sum and cuts
  accordingly, but the aggregate's share is not r.
* A stale capacity code is not written back. While it is stale the control
  step uses the default floor and slope, and the next capacity code moves the
  floor half way from the kept derived value instead of from the default.
  Writing the default back would make r_min a loop result (see
  :doc:`specification`, "Capacity staleness").
* All terms of one control step are evaluated on the rate entering the step.
  Section 5 of "Congestion avoidance" applies the additive term before the
  probe, which differs in the second order only.
* A double-bit error in a flow row's last-deadline word restarts that flow's
  last deadline at 0, so its next deadline may be earlier than the last one
  returned.
* An aggregate that stays open while 2^23 other epoch stamps are handed out
  (opens of other aggregates and renewals) renews its own stamp at its next
  operation, and its flows then read F as V once, as after a poison. This
  keeps the finish-tag bound of the specification ("Finish-tag validity"),
  which holds unless more than 2.1 * 10^9 poisons fall in one run of 2^23
  stamps.
* The forwarding proof leaves the epoch out of the compared fields, because
  its harness does not model the engine-wide stamp counter. The top-level
  scoreboard checks the epoch of every sender row written back.
* The wider finish tags and the stamp logic cost timing margin in cs_pacer.
  ``make synth-units SYNTH_UNITS=cs_pacer`` gives a slack of -0.3 ps on the
  stage-13 path from V to the flow row (+10.3 ps before) and +60.6 ps at
  stage 12 (+26.9 ps before), with 43,404 cells against 42,502. Repeated runs
  of unchanged logic moved single paths by up to 100 ps, so these figures
  are rough. cs_rate showed no change beyond that spread (84,591 cells
  against 84,291).
* The read monitor of the memory-error tests does not see the flow row that
  a CTX_OPEN visits, because cs_ctxmem picks it after issue. A flip placed in
  that row while an open is in flight would be counted wrongly. The current
  tests place no flip there.
* ``deadline_ns`` is in whole ns, so a wait below about 2 us can only meet the
  2^-12 relative target within the 0.5 ns of rounding that the interface
  allows.
* The enable polarities of the register-file macro's simulation model
  (``rtl/sim/fakeregfile_128x64.sv``) are read from its pin names, because its
  Liberty file gives no function. They must be checked against the macro
  before tape-out.
* The testbench's ``settle()`` can return in the cycle an event is popped from
  a source but not yet accepted, so a command written right after it may meet
  an event still in flight. The directed lane tests use their own settle that
  samples after the edge.
