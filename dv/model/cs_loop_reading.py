#!/usr/bin/env python3
"""Second floating-point reading of the mb-ecn loop, written from sections 3 to 7
of "Congestion avoidance" and the rtt_fair set-up of the test plan alone."""

import argparse
import heapq
import math

MS = 1_000_000
S_NS = 1_000_000_000

# Parameters, section 11
Q = 4
M = 512
B_TARGET = 16_000
W_INIT = 2**26
W_MIN = 2**20
W_MAX = 2**32
A_DEF = 2.0**16
R_MIN_DEF = 2.0**13
R_SEED = 2.0**16
R_MAX = 2.0**37
FLOOR_CEIL = 2.0**32
T_SS = 20e-3
T_PROBE = 8.0
T_CTRL = 1 * MS
IDLE_CAP = 50 * MS
FB_FLOOR = 2**28
BUCKET = S_NS / 32
CAP_MANT = (16384, 19484, 23170, 27554)

# Test set-up
PKT = 1000
C_ACCESS = 1e9 / 8
C_CORE = 100e6 / 8


def cap_code(rate):
    return int(math.floor(4 * math.log2(rate)))


def cap_decode(code):
    return (CAP_MANT[code % 4] << (code >> 2)) >> 14


class Receiver:
    def __init__(self):
        self.w = W_INIT
        self.a = 0.0
        self.b = 0
        self.t_start = None
        self.t_last = None
        self.ece = 0.0
        self.cap_min = 0

    def packet(self, t, ecn, cap):
        """Returns (ece, cap8) when the packet emits feedback, else None."""
        if self.t_start is None:
            self.t_start = self.t_last = t
            self.cap_min = cap
            return self._restart(t, ecn, cap) if ecn else None
        dt = t - self.t_last
        self.t_last = t
        if dt > 4 * self.w:
            return self._restart(t, ecn, cap)
        if ecn and self.ece == 0 and self.a == 0:
            return self._restart(t, ecn, cap)
        self.a += ecn * min(dt, self.w)
        self.b += PKT
        if cap and (self.cap_min == 0 or cap < self.cap_min):
            self.cap_min = cap
        elapsed = t - self.t_start
        if elapsed >= self.w or (self.b >= 2 * B_TARGET and elapsed >= W_MIN):
            self.ece = 32 * self.a / elapsed
            cap_out = self.cap_min
            self.w += (B_TARGET * elapsed / self.b - self.w) / 4
            self.w = min(max(self.w, W_MIN), W_MAX)
            self.a = 0.0
            self.b = 0
            self.t_start = t
            self.cap_min = 0
            return self.ece, cap_out
        return None

    def _restart(self, t, ecn, cap):
        self.ece = 32.0 * ecn
        self.a = 0.0
        self.b = 0
        self.t_start = t
        self.t_last = t
        self.cap_min = 0
        return self.ece, cap


class Sender:
    def __init__(self, opts):
        self.opts = opts
        self.r = R_SEED
        self.r_min = R_MIN_DEF
        self.a = A_DEF
        self.ss = True
        self.m_prev = 0.0
        self.ece = 0.0
        self.t_fb = None
        self.t_cap = None
        self.t_step = None
        self.r_bkt = R_SEED
        self.t_bkt = 0
        self.vt = 0.0
        self.t_vt = 0
        self.finish = 0.0
        self.rate_area = 0.0
        self.a_area = 0.0
        self.t_area = None

    def horizon(self):
        return max(4 * B_TARGET / self.r * S_NS, FB_FLOOR)

    def signal(self, t):
        if self.t_fb is None or t - self.t_fb > self.horizon():
            return 0.0
        return self.ece

    def slope_floor(self, t):
        if self.t_cap is None or t - self.t_cap > 16 * self.horizon():
            return A_DEF, R_MIN_DEF
        return self.a, self.r_min

    def account(self, t, lo, hi):
        if self.t_area is not None:
            start, end = max(self.t_area, lo), min(t, hi)
            if end > start:
                a, _ = self.slope_floor(self.t_area)
                self.rate_area += self.r * (end - start)
                self.a_area += a * (end - start)
        self.t_area = t

    def step(self, t, on_feedback):
        if self.t_step is None:
            self.t_step = t
            self.t_bkt = t
            return
        dt = t - self.t_step
        if dt < T_CTRL and not (on_feedback and self.opts.fb_unlimited):
            return
        self.t_step = t
        dt_bank = min(dt, IDLE_CAP) / S_NS
        m = self.signal(t)
        a, r_min = self.slope_floor(t)
        if self.ss and m > 0:
            self.ss = False
        if self.ss:
            self.r += self.r * dt_bank / T_SS
        else:
            r0 = self.r
            self.r += a * dt_bank
            self.r += (r0 if self.opts.same_rate else self.r) * dt_bank / T_PROBE
            base = r0 if self.opts.same_rate else self.r
            mark = min(m, M)
            rise = min(max(m - self.m_prev, 0.0), M) if self.opts.derivative else 0.0
            cut = base * rise / (4 * M) + base * mark * (dt / MS) / (1000 * M)
            cut = min(cut, self.r / 2)
            self.r -= cut
            self.m_prev = m
        if dt > IDLE_CAP:
            self.r_bkt = self.r
            self.t_bkt = t
        elif self.opts.washout and t - self.t_bkt >= BUCKET:
            self.r += (self.r_bkt - self.r) / 4
            self.r_bkt = self.r
            self.t_bkt = t
        self.r = min(max(self.r, r_min), R_MAX)

    def feedback(self, t, ece, cap):
        self.ece = ece
        self.t_fb = t
        if cap:
            target = min(max(cap_decode(cap) / 32, 2.0**13), FLOOR_CEIL)
            if self.t_cap is None or t - self.t_cap > 16 * self.horizon():
                self.r_min, self.a = R_MIN_DEF, A_DEF
            self.r_min += (target - self.r_min) / 2
            self.a = self.r_min if self.opts.slope_rmin else max(self.r_min, A_DEF)
            self.t_cap = t
        self.step(t, True)

    def send(self, t):
        self.vt += self.r * (t - self.t_vt) / S_NS
        self.t_vt = t
        self.step(t, False)
        start = max(self.finish, self.vt)
        self.finish = start + PKT
        return t + (start - self.vt) / self.r * S_NS


def run(opts, rtts_ms=(1.0, 20.0), capacity=10e6 / 8, seconds=30.0, settle=10.0, size=1000):
    """Both aggregates' mean rates, the mean queue, q* and the senders."""
    global PKT
    PKT = size
    rtts = tuple(rtt * MS for rtt in rtts_ms)
    senders = [Sender(opts) for _ in rtts]
    receivers = [Receiver() for _ in rtts]
    n = len(rtts)
    events = []
    seq = 0

    def push(t, kind, *args):
        nonlocal seq
        heapq.heappush(events, (t, seq, kind, args))
        seq += 1

    lo, hi = settle * S_NS, seconds * S_NS
    end = hi
    bytes_in = [0] * n
    queue = []
    busy_until = 0.0
    q_area = 0.0
    q_t = lo
    occupancy = 0
    backlogged = False
    drained = 0
    core_free = 0.0
    cap_est = 0

    for i in range(n):
        push(0, "send", i)

    while events:
        t, _, kind, args = heapq.heappop(events)
        if t > end:
            break
        if kind == "send":
            i = args[0]
            s = senders[i]
            s.account(t, lo, hi)
            deadline = s.send(t)
            if lo <= deadline < hi:
                bytes_in[i] += PKT
            push(deadline, "leave", i)
        elif kind == "leave":
            i = args[0]
            push(t, "send", i)
            push(t + PKT / C_ACCESS * S_NS + rtts[i] / 4, "arrive", i)
        elif kind == "arrive":
            i = args[0]
            if lo <= t <= hi:
                q_area += occupancy * (t - max(q_t, lo))
            q_t = t
            found = occupancy
            ecn = found // Q
            if found > 0:
                backlogged = True
            stamp = cap_est if backlogged else 0
            occupancy += 1
            begin = max(t, busy_until)
            busy_until = begin + PKT / capacity * S_NS
            push(busy_until, "depart", i, ecn, stamp)
        elif kind == "depart":
            i, ecn, stamp = args
            if lo <= t <= hi:
                q_area += occupancy * (t - max(q_t, lo))
            q_t = t
            occupancy -= 1
            if backlogged:
                drained += 1
                if drained >= 16 and not cap_est:
                    cap_est = cap_code(capacity)
            begin = max(t, core_free)
            core_free = begin + PKT / C_CORE * S_NS
            push(core_free + rtts[i] / 4, "receive", i, ecn, stamp)
        elif kind == "receive":
            i, ecn, stamp = args
            fb = receivers[i].packet(t, ecn, stamp)
            if fb:
                push(t + rtts[i] / 2, "feedback", i, *fb)
        elif kind == "feedback":
            i, ece, cap = args
            senders[i].account(t, lo, hi)
            senders[i].feedback(t, ece, cap)

    span = (hi - lo) / S_NS
    rates = [b / span for b in bytes_in]
    apart = max(rates) / min(rates) - 1
    q_mean = q_area / (hi - lo)
    qstars = []
    for s in senders:
        s.account(hi, lo, hi)
        r_mean = s.rate_area / (hi - lo)
        a_mean = s.a_area / (hi - lo)
        qstars.append(64 * a_mean / r_mean + 64 / T_PROBE)
    qstar = sum(qstars) / n
    return rates, apart, q_mean, qstar, senders


def options(**changes):
    """The reading as written, with the named terms changed."""
    opts = argparse.Namespace(fb_unlimited=False, same_rate=False, derivative=True,
                              washout=True, slope_rmin=True)
    for name, value in changes.items():
        setattr(opts, name, value)
    return opts


def main():
    p = argparse.ArgumentParser()
    p.add_argument("--fb-unlimited", action="store_true",
                   help="feedback steps are not held to the control interval")
    p.add_argument("--same-rate", action="store_true",
                   help="evaluate every term on the rate entering the step")
    p.add_argument("--no-derivative", dest="derivative", action="store_false",
                   help="leave out the one-sided derivative term")
    p.add_argument("--no-washout", dest="washout", action="store_false",
                   help="leave out the damping bucket")
    p.add_argument("--slope-max", dest="slope_rmin", action="store_false",
                   help="a = max(r_min, a_def) instead of a = r_min")
    opts = p.parse_args()
    rates, apart, q_mean, qstar, senders = run(opts)
    print(f"mean rate 1 ms   {rates[0]:12,.0f} B/s")
    print(f"mean rate 20 ms  {rates[1]:12,.0f} B/s")
    print(f"rates apart      {100 * apart:8.1f} %")
    print(f"standing queue   {q_mean:8.2f} packets")
    print(f"q*               {qstar:8.2f} packets  ({100 * (q_mean / qstar - 1):+.1f} %)")
    for i, s in enumerate(senders):
        print(f"aggregate {i}: r {s.r:,.0f}  r_min {s.r_min:,.0f}  a {s.a:,.0f}  slow start {s.ss}")


if __name__ == "__main__":
    main()
