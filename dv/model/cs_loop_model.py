#!/usr/bin/env python3
"""Floating-point closed loop of mb-ecn: aggregates sharing one marked bottleneck."""

import argparse
import heapq
import math
from collections import deque

import numpy as np

# Parameter table of "Congestion avoidance", section 11, in seconds and B/s
Q = 4
M = 512.0
B_TARGET = 16000.0
W_INIT = 2.0**26 * 1e-9
W_MIN = 2.0**20 * 1e-9
W_MAX = 2.0**32 * 1e-9
GAP_WINDOWS = 4
A_DEF = 2.0**16
R_MIN_DEF = 2.0**13
R_SEED = 2.0**16
R_MAX = 2.0**37
R_MIN_CEIL = 2.0**32
T_SS = 0.02
T_PROBE = 8.0
CTRL_INTERVAL = 1e-3
IDLE_CAP = 0.05
FB_FLOOR = 2.0**28 * 1e-9
BUCKET = 1e9 / 32 * 1e-9


def cap_decode(code):
    return 0.0 if code == 0 else 2.0 ** (code / 4.0)


def cap_encode(rate):
    return min(255, max(1, int(math.floor(4.0 * math.log2(rate)))))


class Sender:
    def __init__(self, rtt):
        self.rtt = rtt
        self.r = R_SEED
        self.r_min = R_MIN_DEF
        self.ss_done = False
        self.m_prev = 0.0
        self.tx_ece = 0.0
        self.t_fb = self.t_cap = -1e9
        self.t_ctrl = self.t_bkt = 0.0
        self.r_bkt = self.r
        self.cap_known = False

    def horizon(self):
        return max(4.0 * B_TARGET / self.r, FB_FLOOR)

    def step(self, t):
        dt = t - self.t_ctrl
        if dt < CTRL_INTERVAL:
            return
        banked = min(dt, IDLE_CAP)
        horizon = self.horizon()
        m = self.tx_ece if t - self.t_fb <= horizon else 0.0
        if self.cap_known and t - self.t_cap <= 16 * horizon:
            floor, slope = self.r_min, self.r_min
        else:
            floor, slope = R_MIN_DEF, A_DEF

        # Every term on the rate entering the step: growth, then the PD cut
        # clamped to a halving on the uncapped interval
        if not self.ss_done:
            growth, cut, add = banked / T_SS, 0.0, 0.0
        else:
            mark = min(m, M)
            rise = min(max(m - self.m_prev, 0.0), M)
            growth = banked / T_PROBE
            cut = min(rise / (4 * M) + mark * dt / M, 0.5)
            add = slope * banked
        self.m_prev = m
        self.r = self.r * (1.0 + growth - cut) + add

        # Washout toward the rate at the start of the damping bucket
        restart = True
        if self.ss_done and dt <= IDLE_CAP:
            if t - self.t_bkt >= BUCKET:
                self.r += (self.r_bkt - self.r) / 4
            else:
                restart = False

        self.r = min(max(self.r, floor), R_MAX)
        if restart:
            self.r_bkt = self.r
            self.t_bkt = t
        self.t_ctrl = t

    def feedback(self, t, ece, cap8):
        self.tx_ece = ece
        self.t_fb = t
        if ece > 0:
            self.ss_done = True
        if cap8:
            target = min(max(cap_decode(cap8) / 32, R_MIN_DEF), R_MIN_CEIL)
            self.r_min += (target - self.r_min) / 2
            self.t_cap = t
            self.cap_known = True
        self.step(t)


class Receiver:
    def __init__(self):
        self.w = W_INIT
        self.est = 0.0
        self.integ = 0.0
        self.bytes = 0.0
        self.t_start = self.t_last = None
        self.cap_min = 0

    def packet(self, t, ecn, cap8, size):
        """Returns (ece, cap8) when feedback is emitted, else None."""
        if self.t_last is None:
            self.t_start = self.t_last = t
        gap = t - self.t_last
        idle = self.est == 0 and self.integ == 0
        if idle and ecn == 0:
            self.t_last = t
            return None
        self.t_last = t
        if idle or gap > GAP_WINDOWS * self.w:
            self.t_start = t
            self.integ = 0.0
            self.bytes = size
            self.cap_min = cap8
            self.est = 32.0 * ecn
            return self.est, cap8
        self.integ += ecn * min(gap, self.w)
        self.bytes += size
        if cap8 and (self.cap_min == 0 or cap8 < self.cap_min):
            self.cap_min = cap8
        elapsed = t - self.t_start
        if elapsed >= self.w or (self.bytes >= 2 * B_TARGET and elapsed >= W_MIN):
            self.est = 32.0 * self.integ / elapsed
            self.w += (B_TARGET * elapsed / self.bytes - self.w) / 4
            self.w = min(max(self.w, W_MIN), W_MAX)
            fed = (self.est, self.cap_min)
            self.integ = self.bytes = 0.0
            self.cap_min = 0
            self.t_start = t
            return fed
        return None


def run(rtts, capacity, size, duration, settle):
    senders = [Sender(rtt) for rtt in rtts]
    receivers = [Receiver() for _ in rtts]
    events = [(0.0, 0, "send", i, None) for i in range(len(rtts))]
    heapq.heapify(events)
    order = len(events)

    service = size / capacity
    backlog = deque()  # departure times of the packets in the bottleneck, in order
    backlogged_once = False
    sent = np.zeros(len(rtts))
    queue_area = 0.0
    t_prev = settle

    while events:
        t, _, kind, i, data = heapq.heappop(events)
        if t > duration:
            break
        while backlog and backlog[0] <= t:
            backlog.popleft()
        if t > settle:
            queue_area += len(backlog) * (t - t_prev)
            t_prev = t

        if kind == "send":
            sender = senders[i]
            sender.step(t)
            queued = len(backlog)
            backlogged_once |= queued > 0
            mark = min(queued // Q, 255)
            cap8 = cap_encode(capacity) if backlogged_once else 0
            depart = max(t, backlog[-1] if backlog else t) + service
            backlog.append(depart)
            if t > settle:
                sent[i] += size
            order += 1
            heapq.heappush(events, (depart + sender.rtt / 2, order, "recv", i, (mark, cap8)))
            order += 1
            heapq.heappush(events, (t + size / sender.r, order, "send", i, None))
        elif kind == "recv":
            fed = receivers[i].packet(t, data[0], data[1], size)
            if fed is not None:
                order += 1
                heapq.heappush(events, (t + senders[i].rtt / 2, order, "fb", i, fed))
        else:
            senders[i].feedback(t, *data)

    window = duration - settle
    rates = sent / window
    queue = queue_area / window
    return senders, rates, queue


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtt-ms", type=float, nargs="+", default=[1.0, 20.0])
    parser.add_argument("--capacity-bps", type=float, default=10e6)
    parser.add_argument("--size", type=float, default=1000.0)
    parser.add_argument("--seconds", type=float, default=30.0)
    parser.add_argument("--settle", type=float, default=10.0,
                        help="seconds left out of the means")
    args = parser.parse_args()

    capacity = args.capacity_bps / 8
    senders, rates, queue = run([x * 1e-3 for x in args.rtt_ms], capacity, args.size,
                                args.seconds, args.settle)

    # Section 7: q* = 64 a / r + 64 / T_probe, with each aggregate's own slope
    slopes = np.array([s.r_min if s.cap_known else A_DEF for s in senders])
    q_star = float(np.mean(64 * slopes / rates + 64 / T_PROBE))
    for rtt, rate in zip(args.rtt_ms, rates):
        print(f"rtt {rtt:g} ms: mean rate {rate:.0f} B/s")
    spread = (rates.max() - rates.min()) / rates.mean()
    print(f"rate spread {100 * spread:.1f} %")
    print(f"standing queue {queue:.2f} packets, q* {q_star:.2f} packets")


if __name__ == "__main__":
    main()
