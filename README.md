# Constance-CC

Constance-CC is a rate-based congestion-avoidance and pacing engine for a
200 Gb/s DPU. It runs the multi-bit ECN law (mb-ecn) of "Congestion avoidance"
(Ouroboros) for 4,096 aggregates and 16,384 paced flows, marks and stamps 8
egress ports, and takes one send event and one receive event per clock at
400 MHz on ASAP7. Its state lives in SECDED-protected RAMs with a background
scrubber.

```
 send_req ─┐                 ┌─ S lane: cs_ctxmem (sender, flow) ─ cs_rate ─ cs_pacer ─> send_rsp
 fb_in ────┤                 │          ^ first-hop mark, sampled at acceptance
 rx_pkt ───┼─> cs_evq ───────┼─ R lane: cs_ctxmem (receiver) ─ cs_rxest ──────────────> fb_out
 egress_obs┘  credits,       └─ E lane: cs_egress ─────────────────────────────────────> egress_rsp
              checks, order          ^ commands, parameters, quiesce      │ errors, counters
                             AXI4-Lite <──> cs_csr <───────────────────────┘──────────> irq_o
```

## Features

- Four credit-based input channels (send_req, fb_in, rx_pkt, egress_obs) with
  timestamp regression checks, in-order answers and `init_done_o` gating the
  credits after reset. A source with no credit slack keeps one event per
  cycle per lane, since scrubs take only cycles that no event could use.
- Send lane: slow start, additive increase with the proportional probe, PD
  decrease clamped to a halving once per control interval, rate-velocity
  washout, rate-relative staleness, capacity-derived floor and slope, and an
  SFQ virtual clock with per-flow finish tags, the 50 ms idle-credit rule and
  a reciprocal-based wait with a per-flow monotonic deadline. A stale finish
  tag never comes back as valid (engine-wide epoch stamps, 82-bit V and F).
- Receive lane: dwell-weighted boxcar estimate with the adaptive window, early
  close, onset and gap restarts and the window MIN of the capacity code.
- Egress lane: queue mark with MAX combine, busy-period capacity estimator and
  quarter-log2 MIN stamp, per-port enables.
- Serial semantics for back-to-back events on one aggregate or flow through
  read bypass and home-stage forwarding.
- SECDED on every 64-bit RAM word, correction and write-back of single-bit
  errors, poisoning and recovery on double-bit errors, background scrubbing.
- AXI4-Lite control with context commands, staged parameter sets checked
  against every coupling relation of the algorithm, error counters, an error
  log and an interrupt. The register header for software is `sw/cs_regs.h`.

## Documents

The design is described in `doc/`: `specification.rst` (lanes, pipelines,
formats, hazards), `interface.rst` (ports, credits, reset, registers,
commands, what happens when requests meet) and one chapter per unit. The
reviews of the plan and of later changes are in `doc/design_review.rst`, the
test plan in `doc/test_plan.rst` and the open items in
`doc/known_issues.rst`. The proofs are described in `formal/README.rst`,
coverage in `dv/coverage/README.rst`, the mutants in `dv/mutants/README.rst`
and the layout in `pnr/README.rst`.

## Building and testing

```
make lint                      # Verilator -Wall and slang on every build
make test                      # the whole suite, unit and top-level tests
make test TEST=rtt_fair SEED=3 # one top-level test
make test UNIT=cs_rate SEED=1  # one unit testbench
make coverage                  # line, branch and cover-point coverage in Verilator
make elab                      # synthesis lint: no latch, loop or bad net
make mutants                   # the mutant table against its tests
make mutants-equiv             # the proofs of the rows marked equivalent
make formal                    # every proof at 8 aggregates and 16 flows
make formal PROP=pacer_order   # one proof
make formal PROP=rate_bounds:cut  # one task of a proof
make synth                     # full-size synthesis at the slow corner
make pnr                       # layout of every unit at 512 aggregates and 2,048 flows
make pnr PNR_UNIT=cs_rate      # layout of one unit
```

`.ci/run` installs what it needs and runs lint, test, coverage, elab, mutants
and formal, in that order, and ends with a table of each step's wall and CPU
time. Top-level tests build the block at the size their suite line names
(full, layout or small), and only the runs marked `sva` carry the SVA twins
of the proofs. On two cores (`taskset -c 0,1`, JOBS=2, a fresh clone, an
empty HOME, six other cores busy) it took 85.6 minutes: lint 1, test 12,
coverage 46, elab 0, mutants 2 and formal 24 minutes. The two event-queue
proofs failed there at elaboration, because that clone predates the fix of
their wrapper, and they add about 15 minutes of CPU time, so the whole run
takes about 93 minutes on two cores. `make synth`, `make pnr` and `make mutants-equiv` stay
outside it. The tools that run each step and their versions are listed in
`tools/README.rst`.

## Sizes

`cs_cfg_t` in `rtl/cs_pkg.sv` holds every size. `cs_top` defaults to 4,096
aggregates and 16,384 flows. The formal proofs run at 8 aggregates and 16
flows (`cs_top_formal`), and most directed tests and the layout run at 512
aggregates and 2,048 flows, all from the same configuration struct. The
layout runs unit by unit, each unit synthesized as its own top at that size,
because the whole block is about 290,000 cells even at that size and did not
route as one (`pnr/README.rst`).

## Status

This is not release 1.0. Of the release checks of the requirements these do
not pass yet, each with its figure below and its entry in
`doc/known_issues.rst`:

- the layout (`make pnr`): six of the seven units pass, and `cs_ctxmem`,
  which holds the 148 register-file macros, ends detailed routing with
  router DRC violations on the macro pin layer;
- `.ci/run` within 60 minutes on two cores: it takes about 93 minutes there,
  most of it in the Verilator builds of the coverage step and in the proofs.

The closed-loop fairness target (`rtt_fair`) is missed as well, by the law
as the algorithm document writes it, in the design and in two independent
floating-point readings alike. The full-size netlist misses 400 MHz as
written by 137.8 ps at worst, less than the spread between synthesis runs,
and meets it by the layout estimate.

## Measured results

Each figure names the make target that measured it. The targets come from the
requirements. Misses are listed in `doc/known_issues.rst`.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| send_req to send_rsp, empty queue | 20 cycles or fewer | 19 cycles | `make test TEST=latency SEED=1` |
| Throughput, timestamps with the clock | 1 send and 1 rx event per cycle | 1.000 and 1.000 per cycle over 100,000 events each | `make test TEST=throughput_strict SEED=1` |
| Throughput, sources with no credit slack | 1 send and 1 rx event per cycle | 70,000 events each in 70,000 cycles, past the scrub guard | `make test TEST=zero_slack SEED=1` |
| Throughput, compressed time | (no target) | 0.25 send and 0.14 rx events per cycle | `make test TEST=throughput_strict SEED=1` |
| Wait accuracy | within 2^-12 relative | worst 2^-12.89 with the 0.5 ns rounding, waits above 4,096 ns | `make test TEST=wait_sweep SEED=1` |
| ece accuracy | within 1 LSB | worst 0.5000 LSB | `make test TEST=ece_sweep SEED=1` |
| Accepted event answered or logged | within 64 cycles | 48 cycles (send_rsp), 40 (fb_out), directed worst case | `make test TEST=answer_bound SEED=1` |
| egress_rsp after egress_obs, same-port burst | within 64 cycles | 15 cycles | `make test TEST=egress_same_port SEED=1` |
| Closed loop, rates of 1 ms and 20 ms RTT | within 10 % | 22.9 % apart (missed); loop model 23.7 %, second reading 22.9 % | `make test TEST=rtt_fair SEED=3` |
| Closed loop, standing queue | within 25 % of q* | +3.4 % | `make test TEST=rtt_fair SEED=3` |
| Clock at the ASAP7 slow corner, netlist as written | 2.5 ns, no negative slack | worst -137.8 ps, total -8.3 ns (missed) | `make synth` |
| Same, layout estimate of synthesis | no negative slack | +44.1 ps | `make synth` |
| Size at 4,096 aggregates and 16,384 flows | | 320,563 cells, 58,874 flops, 1,184 register-file macros, 374,598 um2 | `make synth` |
| Layout of the units at 512 aggregates and 2,048 flows, 2.5 ns | every net routed, no DRC, no negative slack at WC and BC, routed netlist proved equal to the RTL | 6 of 7 units pass, worst setup +23.1 ps (cs_pacer, WC); cs_ctxmem 22,403 router DRC violations (missed) | `make pnr PNR_UNIT=UNIT` |
| Gate-level test and reset from X, synthesized layout netlist | pass | both pass (`smoke_send`, and 0 unknown control outputs over 2,249 cycles from X) | `make pnr-gate-test`, `make pnr-reset-x` |
| Coverage after the listed exclusions | 90 % of lines and branches, every cover point | 100.0 % of lines (2,539), 99.7 % of branches (930 of 933), 66 of 66 cover points | `make coverage` |
| Mutants | 30 one-line faults, at most two waived | 27 killed, 1 proved equivalent by eqy (m32), 2 waived with reasons (m17, m33) | `make mutants`, `make mutants-equiv` |
| Proofs at 8 aggregates and 16 flows | ordering, forwarding, rate bounds, queues, answer bound | all nine tasks of the six proofs proven by k-induction, scope and depth in `formal/README.rst`; the r/2 cut is proven on the cut coefficient only | `make formal` |
| `.ci/run` on two cores (`taskset -c 0,1`, JOBS=2) | 60 minutes | 85.6 minutes measured with two proofs failing at elaboration, about 93 with them (missed) | `.ci/run` |

`make test` runs 84 unit and top-level runs, one of them the closed loop,
which is listed as a known issue.
