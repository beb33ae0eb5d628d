#!/usr/bin/env python3
# -----------------------------------------------------------------------------
# float_ref.py : floating-point max-log-MAP turbo decoder reference
# -----------------------------------------------------------------------------
"""Floating-point max-log-MAP reference for the Hull-TDEC error-rate targets.

Each constituent code runs over the whole block in one window, from state 0
forward and from the tail path sums backward. Extrinsics are scaled by s/16
and exchanged through the same combined word as in the fixed-point engine,
without rounding or saturation.
"""

import argparse
import multiprocessing
import sys

import numpy as np

STATES = 8
NEG = -1.0e12

# -----------------------------------------------------------------------------
# Trellis
# -----------------------------------------------------------------------------

NEXT = np.zeros((STATES, 2), dtype=np.int64)
PARITY = np.zeros((STATES, 2), dtype=np.int64)
TAIL_INPUT = np.zeros(STATES, dtype=np.int64)
TAIL_PARITY = np.zeros(STATES, dtype=np.int64)
TAIL_NEXT = np.zeros(STATES, dtype=np.int64)
for s in range(STATES):
    s1, s2, s3 = (s >> 2) & 1, (s >> 1) & 1, s & 1
    for u in range(2):
        a = u ^ s2 ^ s3
        NEXT[s, u] = 4 * a + 2 * s1 + s2
        PARITY[s, u] = a ^ s1 ^ s3
    TAIL_INPUT[s] = s2 ^ s3
    TAIL_PARITY[s] = s1 ^ s3
    TAIL_NEXT[s] = 2 * s1 + s2

# predecessors of each state: (state, input) pairs
PRED_STATE = np.zeros((STATES, 2), dtype=np.int64)
PRED_INPUT = np.zeros((STATES, 2), dtype=np.int64)
_fill = [0] * STATES
for s in range(STATES):
    for u in range(2):
        n = NEXT[s, u]
        PRED_STATE[n, _fill[n]] = s
        PRED_INPUT[n, _fill[n]] = u
        _fill[n] += 1

U_ZERO = np.array([[1.0, 0.0]] * STATES)
Z_ZERO = (PARITY == 0).astype(np.float64)

# tail lanes of (x, z) at K, K+1, K+2 for each constituent code
TAIL_LANES = (((0, 4), (8, 1), (5, 9)), ((2, 6), (10, 3), (7, 11)))


def qpp(k, f1, f2):
    x = np.arange(k, dtype=np.int64)
    return (f1 * x + f2 * x % k * x) % k


# -----------------------------------------------------------------------------
# Max-log-MAP
# -----------------------------------------------------------------------------


def tail_metric(tail, code):
    """Backward metric at K from the three termination steps, per frame."""
    batch = tail.shape[0]
    out = np.zeros((batch, STATES))
    for s0 in range(STATES):
        s = s0
        for j in range(3):
            xl, zl = TAIL_LANES[code][j]
            if TAIL_INPUT[s] == 0:
                out[:, s0] += tail[:, xl]
            if TAIL_PARITY[s] == 0:
                out[:, s0] += tail[:, zl]
            s = TAIL_NEXT[s]
    return out


def siso(v, p, beta_end):
    """A-posteriori LLRs of one constituent code, batch by position."""
    batch, k = v.shape
    vt = np.ascontiguousarray(v.T)[:, :, None]
    pt = np.ascontiguousarray(p.T)[:, :, None]

    # branch metric of (state, input) per position, position-major
    gam = [vt * U_ZERO[:, u] + pt * Z_ZERO[:, u] for u in range(2)]

    # forward: each state has two predecessors
    fwd = [np.where(PRED_INPUT[:, j] == 0, gam[0][:, :, PRED_STATE[:, j]], gam[1][:, :, PRED_STATE[:, j]])
           for j in range(2)]
    alpha = np.empty((k, batch, STATES))
    a = np.full((batch, STATES), NEG)
    a[:, 0] = 0.0
    p0 = PRED_STATE[:, 0]
    p1 = PRED_STATE[:, 1]
    f0, f1 = fwd
    for i in range(k):
        alpha[i] = a
        a = np.maximum(a[:, p0] + f0[i], a[:, p1] + f1[i])

    # backward: each state has two successors
    beta = np.empty((k + 1, batch, STATES))
    b = beta_end.copy()
    beta[k] = b
    n0 = NEXT[:, 0]
    n1 = NEXT[:, 1]
    g0, g1 = gam
    for i in range(k - 1, -1, -1):
        b = np.maximum(b[:, n0] + g0[i], b[:, n1] + g1[i])
        beta[i] = b

    m0 = (alpha + g0 + beta[1:][:, :, n0]).max(axis=2)
    m1 = (alpha + g1 + beta[1:][:, :, n1]).max(axis=2)
    return (m0 - m1).T


def turbo_decode(sys_llr, par1, par2, tail, pi, iterations, scale):
    """Hard decisions after half-iteration 2N, batch by position."""
    factor = scale / 16.0
    apriori = np.zeros_like(sys_llr)
    tail1 = tail_metric(tail, 0)
    tail2 = tail_metric(tail, 1)
    hd = None
    for h in range(1, 2 * iterations + 1):
        if h % 2 == 1:
            v = sys_llr + (apriori if h > 1 else 0.0)
            lam = siso(v, par1, tail1)
            apriori = sys_llr + (lam - v) * factor
            hd = lam < 0
        else:
            v = apriori[:, pi]
            lam = siso(v, par2, tail2)
            ext = (lam - v) * factor
            apriori = np.empty_like(ext)
            apriori[:, pi] = ext
            hd = np.empty_like(lam, dtype=bool)
            hd[:, pi] = lam < 0
    return hd


# -----------------------------------------------------------------------------
# Frames from the channel driver
# -----------------------------------------------------------------------------


def read_line(stream):
    line = stream.readline()
    if not line:
        raise SystemExit("float_ref: input ended early")
    return line.decode().split()


def decode_batch(job):
    info, soft, k, f1, f2, iterations, scale = job
    pi = qpp(k, f1, f2)
    hd = turbo_decode(
        soft[:, :k].astype(np.float64),
        soft[:, k:2 * k].astype(np.float64),
        soft[:, 2 * k:3 * k].astype(np.float64),
        soft[:, 3 * k:].astype(np.float64),
        pi,
        iterations,
        scale,
    )
    errors = (hd != info.astype(bool)).sum(axis=1)
    return int((errors > 0).sum()), int(errors.sum())


def run_decode(args):
    stream = sys.stdin.buffer
    head = read_line(stream)
    if head[0] != "HTDCHAN":
        raise SystemExit("float_ref: not a channel stream")
    k, f1, f2, points, frames = (int(x) for x in head[1:6])
    width = k + 4 * (3 * k + 12)
    record = np.dtype([("info", np.uint8, k), ("soft", "<f4", 3 * k + 12)])

    out = open(args.out, "w") if args.out else None
    title = (
        f"# float_ref K {k} f1 {f1} f2 {f2} ITER {args.iter} SCALE {args.scale} frames {frames}\n"
        "# ebn0 frames fer_errors_float bit_errors_float\n"
    )
    sys.stdout.write(title)
    if out:
        out.write(title)

    with multiprocessing.Pool(args.workers or None) as pool:
        for _ in range(points):
            tag = read_line(stream)
            ebn0 = float(tag[1])
            jobs = []
            left = frames
            while left > 0:
                count = min(args.batch, left)
                raw = stream.read(width * count)
                if len(raw) != width * count:
                    raise SystemExit("float_ref: frame data ended early")
                data = np.frombuffer(raw, dtype=record)
                jobs.append((data["info"].copy(), data["soft"].copy(), k, f1, f2, args.iter, args.scale))
                left -= count
            results = pool.map(decode_batch, jobs)
            fer = sum(r[0] for r in results)
            bits = sum(r[1] for r in results)
            line = f"{ebn0:.3f} {frames} {fer} {bits}\n"
            sys.stdout.write(line)
            sys.stdout.flush()
            if out:
                out.write(line)
                out.flush()
    if out:
        out.close()
    return 0


# -----------------------------------------------------------------------------
# Self-test with its own encoder
# -----------------------------------------------------------------------------


def encode(info, f1, f2):
    """Rate-1/3 LTE turbo encoder; returns systematic, parities and tail lanes."""
    k = info.size
    pi = qpp(k, f1, f2)
    out = []
    tails = []
    for bits in (info, info[pi]):
        r1 = r2 = r3 = 0
        parity = np.zeros(k, dtype=np.int64)
        for i, c in enumerate(bits):
            a = int(c) ^ r2 ^ r3
            parity[i] = a ^ r1 ^ r3
            r1, r2, r3 = a, r1, r2
        xt, zt = [], []
        for _ in range(3):
            x = r2 ^ r3
            xt.append(x)
            zt.append(r1 ^ r3)
            r1, r2, r3 = 0, r1, r2
        if r1 or r2 or r3:
            raise AssertionError("encoder not terminated")
        out.append(parity)
        tails.append((xt, zt))
    (x1, z1), (x2, z2) = tails
    tail = [x1[0], z1[1], x2[0], z2[1], z1[0], x1[2], z2[0], x2[2], x1[1], z1[2], x2[1], z2[2]]
    return info.astype(np.int64), out[0], out[1], np.array(tail, dtype=np.int64)


def run_selftest(_args):
    passed = 0
    failed = 0
    rng = np.random.default_rng(0x5E1F)

    def check(ok, text):
        nonlocal passed, failed
        if ok:
            passed += 1
        else:
            failed += 1
            print(f"FAIL {text}")

    for k, f1, f2 in ((40, 3, 10), (1008, 55, 84), (6144, 263, 480)):
        check(np.unique(qpp(k, f1, f2)).size == k, f"QPP K={k} not a permutation")
        info = rng.integers(0, 2, size=(4, k))
        coded = [encode(row, f1, f2) for row in info]

        def stack(idx):
            return np.stack([c[idx] for c in coded]).astype(np.float64)

        sys_bits, par1, par2, tail = stack(0), stack(1), stack(2), stack(3)
        sign = lambda bits: 1.0 - 2.0 * bits
        pi = qpp(k, f1, f2)

        hd = turbo_decode(sign(sys_bits) * 4, sign(par1) * 4, sign(par2) * 4, sign(tail) * 4, pi, 2, 12)
        check(np.array_equal(hd, info.astype(bool)), f"noiseless K={k} not decoded")

        # 2.5 dB, rate with tail
        rate = k / (3 * k + 12)
        sigma2 = 1.0 / (2 * rate * 10 ** 0.25)
        llr = [2.0 * (sign(x) + np.sqrt(sigma2) * rng.standard_normal(x.shape)) / sigma2
               for x in (sys_bits, par1, par2, tail)]
        hd = turbo_decode(*llr, pi, 6, 12)
        check(np.array_equal(hd, info.astype(bool)), f"2.5 dB K={k} not decoded")

        zero = np.zeros_like(sys_bits)
        lam = siso(zero, zero, np.zeros((4, STATES)))
        check(np.all(lam == 0.0), f"erasure K={k} gives non-zero LLRs")

        # the a-posteriori LLR moves with the systematic input one for one
        base = siso(sign(sys_bits) * 3, sign(par1) * 3, tail_metric(sign(tail) * 3, 0))
        lifted = sign(sys_bits) * 3
        lifted[:, 0] += 5
        moved = siso(lifted, sign(par1) * 3, tail_metric(sign(tail) * 3, 0))
        check(np.allclose(moved[:, 0] - base[:, 0], 5.0), f"K={k} LLR does not follow its systematic input")

    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


def main():
    parser = argparse.ArgumentParser(description="floating-point max-log-MAP turbo decoder reference")
    sub = parser.add_subparsers(dest="command", required=True)
    dec = sub.add_parser("decode", help="decode channel frames from stdin")
    dec.add_argument("--iter", type=int, default=6)
    dec.add_argument("--scale", type=int, default=12)
    dec.add_argument("--batch", type=int, default=32)
    dec.add_argument("--workers", type=int, default=0)
    dec.add_argument("--out", default="")
    sub.add_parser("selftest", help="encode and decode known blocks")
    args = parser.parse_args()
    if args.command == "decode":
        return run_decode(args)
    return run_selftest(args)


if __name__ == "__main__":
    sys.exit(main())
