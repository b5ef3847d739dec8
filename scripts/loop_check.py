#!/usr/bin/env python3
"""Run both floating-point readings of the loop on a closed-loop test's set-up, beside the design."""

import argparse
import sys
from pathlib import Path

RATE_TOLERANCE = 0.10
QUEUE_TOLERANCE = 0.25


def model_figures(args):
    sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "dv" / "model"))
    import cs_loop_model as model

    senders, rates, queue = model.run([x * 1e-3 for x in args.rtt_ms], args.capacity_bps / 8,
                                      args.size, args.seconds, args.settle)

    # Section 7 of "Congestion avoidance": q* = 64 a / r + 64 / T_probe, averaged over the aggregates
    q_star = 64 / model.T_PROBE
    for sender, rate in zip(senders, rates):
        slope = sender.r_min if sender.cap_known else model.A_DEF
        q_star += 64 * slope / rate / len(rates)
    return list(rates), queue, q_star


def reading_figures(args):
    sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "dv" / "model"))
    import cs_loop_reading as reading

    rates, _, queue, q_star, _ = reading.run(reading.options(), args.rtt_ms, args.capacity_bps / 8,
                                             args.seconds, args.settle, args.size)
    return list(rates), queue, q_star


def spread(rates):
    return max(rates) / min(rates) - 1


def verdict(ok):
    return "meets" if ok else "misses"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtt-ms", type=float, nargs="+", required=True)
    parser.add_argument("--capacity-bps", type=float, required=True)
    parser.add_argument("--size", type=float, required=True)
    parser.add_argument("--seconds", type=float, required=True)
    parser.add_argument("--settle", type=float, required=True,
                        help="seconds left out of the means")
    parser.add_argument("--design-rates", type=float, nargs="+", required=True)
    parser.add_argument("--design-queue", type=float, required=True)
    parser.add_argument("--design-q-star", type=float, required=True)
    args = parser.parse_args()
    if len(args.design_rates) != len(args.rtt_ms):
        parser.error("give one design rate per RTT")

    try:
        rates, queue, q_star = model_figures(args)
        second = dict(zip(("rates", "queue", "q_star"), reading_figures(args)))
    except Exception as error:  # any failure of either model is a failed check
        print(f"loop_check: a loop model did not run: {error!r}")
        return 2

    design = {"rates": args.design_rates, "queue": args.design_queue, "q_star": args.design_q_star}
    model = {"rates": rates, "queue": queue, "q_star": q_star}

    print(f"loop_check: means from {args.settle:g} s to {args.seconds:g} s, "
          f"{args.capacity_bps / 1e6:g} Mbit/s, {args.size:g}-byte packets")
    columns = (design, model, second)
    print(f"loop_check: {'figure':<26}{'design':>14}{'model':>14}{'reading':>14}   target")
    for index, rtt in enumerate(args.rtt_ms):
        print(f"loop_check: {f'mean rate, RTT {rtt:g} ms':<26}"
              + "".join(f"{c['rates'][index]:>14.0f}" for c in columns) + "   B/s")
    print(f"loop_check: {'rates apart':<26}"
          + "".join(f"{100 * spread(c['rates']):>13.1f}%" for c in columns)
          + f"   at most {100 * RATE_TOLERANCE:.0f} %")
    print(f"loop_check: {'standing queue':<26}"
          + "".join(f"{c['queue']:>14.2f}" for c in columns) + "   packets")
    print(f"loop_check: {'q*':<26}" + "".join(f"{c['q_star']:>14.2f}" for c in columns)
          + "   packets")
    for figures in columns:
        off = figures["queue"] / figures["q_star"] - 1
        figures["ok"] = (spread(figures["rates"]) <= RATE_TOLERANCE
                         and abs(off) <= QUEUE_TOLERANCE)
        figures["off"] = off
    print(f"loop_check: {'queue against q*':<26}"
          + "".join(f"{100 * c['off']:>+13.1f}%" for c in columns)
          + f"   within {100 * QUEUE_TOLERANCE:.0f} %")
    print(f"loop_check: {'targets':<26}" + "".join(f"{verdict(c['ok']):>14}" for c in columns))
    return 0


if __name__ == "__main__":
    sys.exit(main())
