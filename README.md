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
  credits after reset.
- Send lane: slow start, additive increase with the proportional probe, PD
  decrease clamped to a halving once per control interval, rate-velocity
  washout, rate-relative staleness, capacity-derived floor and slope, and an
  SFQ virtual clock with per-flow finish tags, the 50 ms idle-credit rule and
  a reciprocal-based wait with a per-flow monotonic deadline.
- Receive lane: dwell-weighted boxcar estimate with the adaptive window, early
  close, onset and gap restarts and the window MIN of the capacity code.
- Egress lane: queue mark with MAX combine, busy-period capacity estimator and
  quarter-log2 MIN stamp, per-port enables.
- Serial semantics for back-to-back events on one aggregate or flow through
  read bypass and home-stage forwarding.
- SECDED on every 64-bit RAM word, correction and write-back of single-bit
  errors, poisoning and recovery on double-bit errors, background scrubbing.
- AXI4-Lite control with context commands, staged parameter sets checked
  against the coupling relations of the algorithm, error counters, an error
  log and an interrupt. The register header for software is `sw/cs_regs.h`.

## Documents

The design is described in `doc/`: `specification.rst` (lanes, pipelines,
formats, hazards), `interface.rst` (ports, credits, reset, registers,
commands, what happens when requests meet) and one chapter per unit. The
review of the plan is in `doc/design_review.rst`, the test plan in
`doc/test_plan.rst` and the open items in `doc/known_issues.rst`.

## Building and testing

```
make lint                      # Verilator -Wall and slang on every build
make test                      # the whole suite, unit and top-level tests
make test TEST=rtt_fair SEED=3 # one top-level test
make test UNIT=cs_rate SEED=1  # one unit testbench
make elab                      # synthesis lint: no latch, loop or bad net
make synth                     # full-size synthesis at the slow corner
make mutants                   # the mutant table against its tests
make formal PROP=pacer_order   # one proof at 8 aggregates and 16 flows
make coverage                  # line, branch and cover-point coverage in Verilator
```

`.ci/run` installs what it needs and runs lint, test, coverage, elab and mutants. The
tools that run each step and their versions are listed in `tools/README.rst`.

## Sizes

`cs_cfg_t` in `rtl/cs_pkg.sv` holds every size. `cs_top` defaults to 4,096
aggregates and 16,384 flows. The formal proofs run at 8 aggregates and 16
flows (`cs_top_formal`), and the layout is meant to run at 512 aggregates and
2,048 flows (`cs_top_layout`) from the same configuration struct.

## Measured results

Each figure names the make target that measured it. The targets come from the
requirements. Misses are listed in `doc/known_issues.rst`.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| send_req to send_rsp, empty queue | 20 cycles or fewer | 19 cycles | `make test TEST=latency SEED=1` |
| Throughput, timestamps with the clock | 1 send and 1 rx event per cycle | 1.000 and 1.000 per cycle over 100,000 events each | `make test TEST=throughput_strict SEED=1` |
| Throughput, compressed time | (no target) | 0.25 send and 0.14 rx events per cycle | `make test TEST=throughput_strict SEED=1` |
| Wait accuracy | within 2^-12 relative | worst 2^-12.89 with the 0.5 ns rounding, waits above 4,096 ns | `make test TEST=wait_sweep SEED=1` |
| ece accuracy | within 1 LSB | worst 0.500031 LSB | `make test TEST=ece_sweep SEED=1` |
| Accepted event answered or logged | within 64 cycles | 49 cycles, directed worst case | `make test TEST=answer_bound SEED=1` |
| Closed loop, rates of 1 ms and 20 ms RTT | within 10 % | 22.9 % apart (missed) | `make test TEST=rtt_fair SEED=3` |
| Closed loop, standing queue | within 25 % of q* | +3.4 % | `make test TEST=rtt_fair SEED=3` |
| Clock at the ASAP7 slow corner, netlist as written | 2.5 ns, no negative slack | worst -306.2 ps, total -56.5 ns (missed) | `make synth` |
| Same, layout estimate of synthesis | | +61.9 ps | `make synth` |
| Size at 4,096 aggregates and 16,384 flows | | 278,229 cells, 52,734 flops, 1,184 register-file macros, 368,298 um2 | `make synth` |
| Coverage after the listed exclusions | 90 % of lines and branches, every cover point | 100.0 % of lines, 99.8 % of branches, 66 of 66 cover points | `make coverage` |
| Mutants | 30 one-line faults, at most two waived | 28 killed, 2 waived | `make mutants` |
| Proofs at 8 aggregates and 16 flows | queues, answer bound, pacer_order, rate bounds, forwarding | all five proven by k-induction and run in CI, scope and depth in `formal/README.rst` | `make formal` |

`make test` runs 64 unit and top-level tests and the closed loop, which is
listed as a known issue. No layout has been run yet.
