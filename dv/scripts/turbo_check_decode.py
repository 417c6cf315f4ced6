#!/usr/bin/env python3
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import lte_qpp  # noqa: E402
import turbo_check_encoder  # noqa: E402
import turbo_model  # noqa: E402

failures = []


def expect(condition, text):
    if not condition:
        failures.append(text)
        print(f"FAIL {text}")


def noisy_bytes(rng, streams, amplitude, sigma):
    received = amplitude * (1.0 - 2.0 * streams) + rng.normal(0.0, sigma, streams.shape)
    return np.clip(np.rint(received), -128, 127).astype(np.int8)


# BRUTE-FORCE MAX-LOG
# One segment, no windows: for each step and input value, a Viterbi search over the whole
# terminated trellis with that branch forced. The trellis comes from the register equations.

REGISTER_STATES = [(a, b, c) for c in (0, 1) for b in (0, 1) for a in (0, 1)]


def branch(registers, u):
    feedback = u ^ registers[1] ^ registers[2]
    parity = feedback ^ registers[0] ^ registers[2]
    return (feedback, registers[0], registers[1]), parity


def best_path(ls, lp, la, tail, forced_step, forced_u):
    """Largest path metric with step forced_step taking forced_u, its systematic term left out."""
    metric = {state: (0 if state == (0, 0, 0) else -512) for state in REGISTER_STATES}
    for step in range(len(ls)):
        following = {}
        for state, value in metric.items():
            for u in (0, 1):
                if step == forced_step and u != forced_u:
                    continue
                nxt, parity = branch(state, u)
                gain = 0 if parity else lp[step]
                if u == 0 and step != forced_step:
                    gain += ls[step] + la[step]
                if nxt not in following or value + gain > following[nxt]:
                    following[nxt] = value + gain
        metric = following
    for sys_value, par_value in tail:
        following = {}
        for state, value in metric.items():
            u = state[1] ^ state[2]
            nxt, parity = branch(state, u)
            gain = (sys_value if u == 0 else 0) + (par_value if parity == 0 else 0)
            if nxt not in following or value + gain > following[nxt]:
                following[nxt] = value + gain
        metric = following
    return max(metric.values())


def reference_half(ls, lp, la, tail, scale):
    records = []
    for k in range(len(ls)):
        e = best_path(ls, lp, la, tail, k, 0) - best_path(ls, lp, la, tail, k, 1)
        le = int(np.clip(np.floor(e * scale / 16), -127, 127))
        llr = ls[k] + la[k] + e
        records.append({"e": e, "le": le, "llr": llr, "hard": int(llr < 0)})
    return records


def check_brute_force(rng, blocks=3, halves=6):
    k = 40
    perm = lte_qpp.pi(k)
    for block in range(blocks):
        bits = rng.integers(0, 2, k).astype(np.uint8)
        streams = turbo_check_encoder.reference_encode(k, bits)
        data = noisy_bytes(rng, streams, 12.0, 14.0 + 4 * block)
        scale = (0, 11, 15)[block % 3]
        model = turbo_model.Block(k, data, ext_scale=scale, segments=1, window=64)
        d0, d1, d2 = (np.clip(s.astype(int), -31, 31) for s in data)
        tails = ([(d0[k], d1[k]), (d2[k], d0[k + 1]), (d1[k + 1], d2[k + 1])],
                 [(d0[k + 2], d1[k + 2]), (d2[k + 2], d0[k + 3]), (d1[k + 3], d2[k + 3])])
        le1 = np.zeros(k, dtype=int)
        le2 = np.zeros(k, dtype=int)
        mismatches = 0
        for half in range(halves):
            decoder = half % 2
            if decoder == 0:
                ls, lp, la = d0[:k], d1[:k], le2
            else:
                ls, lp, la = d0[perm], d2[:k], le1[perm]
            expected = reference_half(list(ls), list(lp), list(la), tails[decoder], scale or 16)
            model.half()
            for step, (want, got) in enumerate(zip(expected, model.steps())):
                same = all(want[name] == got[name] for name in want)
                same &= got["ls"] == ls[step] and got["lp"] == lp[step] and got["la"] == la[step]
                if not same and mismatches < 5:
                    print(f"FAIL block {block} half {half + 1} step {step}: model {got}, "
                          f"reference {want}")
                mismatches += not same
            values = np.array([r["le"] for r in expected])
            if decoder == 0:
                le1 = values
            else:
                le2[perm] = values
        expect(mismatches == 0, f"brute force, block {block}: {mismatches} step mismatches")
        expect(np.array_equal(model.le(1), le1) and np.array_equal(model.le(2), le2),
               f"brute force, block {block}: stored Le differs")


# WINDOWED SCHEDULE
# A second reading of the segment and window rules, vectorized over the eight segments: alpha
# starts from the previous run's segment ends, beta from the previous run's window starts or
# from the tail.

NEXT = np.zeros((8, 2), dtype=int)
PARITY = np.zeros((8, 2), dtype=int)
for index, registers in enumerate(REGISTER_STATES):
    for u in (0, 1):
        nxt, parity = branch(registers, u)
        NEXT[index, u] = REGISTER_STATES.index(nxt)
        PARITY[index, u] = parity


def tail_vector(tail):
    beta = np.zeros(8, dtype=np.int64)
    for sys_value, par_value in reversed(tail):
        earlier = np.zeros(8, dtype=np.int64)
        for index, registers in enumerate(REGISTER_STATES):
            u = registers[1] ^ registers[2]
            gain = (sys_value if u == 0 else 0) + (par_value if PARITY[index, u] == 0 else 0)
            earlier[index] = gain + beta[NEXT[index, u]]
        beta = earlier
    return beta


def windowed_half(ls, lp, la, tail, scale, store):
    """One half-iteration on K steps in decoder order; store holds this decoder's vectors."""
    k = len(ls)
    m = k // 8
    starts = list(range(0, m, 32))
    ls, lp, la = (np.asarray(v, dtype=np.int64).reshape(8, m) for v in (ls, lp, la))
    gamma = np.zeros((8, m, 8, 2), dtype=np.int64)
    for u in (0, 1):
        gamma[:, :, :, u] = ((ls + la)[:, :, None] if u == 0 else 0) + \
            np.where(PARITY[:, u] == 0, lp[:, :, None], 0)
    beta_next = np.zeros((8, m, 8), dtype=np.int64)
    window_start = {}
    for w, first in enumerate(starts):
        end = min(first + 32, m)
        beta = np.zeros((8, 8), dtype=np.int64)
        for j in range(8):
            if j == 7 and end == m:
                beta[j] = tail_vector(tail)
            elif store is not None:
                beta[j] = store["beta"][(j, w + 1)] if end < m else store["beta"][(j + 1, 0)]
        for t in range(end - 1, first - 1, -1):
            beta_next[:, t] = beta
            beta = np.max(gamma[:, t] + beta[:, NEXT], axis=2)
        for j in range(8):
            window_start[(j, w)] = beta[j].copy()
    alpha = np.zeros((8, 8), dtype=np.int64)
    alpha[0, 1:] = -512
    if store is not None:
        alpha[1:] = store["alpha"][1:]
    records = np.zeros((8, m, 3), dtype=np.int64)
    for t in range(m):
        lam = np.full((8, 2), np.iinfo(np.int64).min // 2, dtype=np.int64)
        following = np.full((8, 8), np.iinfo(np.int64).min // 2, dtype=np.int64)
        for state in range(8):
            for u in (0, 1):
                to = NEXT[state, u]
                total = alpha[:, state] + np.where(PARITY[state, u] == 0, lp[:, t], 0) + \
                    beta_next[:, t, to]
                lam[:, u] = np.maximum(lam[:, u], total)
                following[:, to] = np.maximum(following[:, to], alpha[:, state] + gamma[:, t, state, u])
        e = lam[:, 0] - lam[:, 1]
        records[:, t, 0] = e
        records[:, t, 1] = np.clip(np.floor_divide(e * scale, 16), -127, 127)
        records[:, t, 2] = (ls[:, t] + la[:, t] + e) < 0
        alpha = following
    segment_ends = np.zeros((8, 8), dtype=np.int64)
    segment_ends[1:] = alpha[:7]
    return records.reshape(k, 3), {"alpha": segment_ends, "beta": window_start}


def check_windowed(rng):
    for k, halves in ((40, 4), (1056, 6), (6144, 4)):
        f1, f2 = lte_qpp.coefficients(k)
        perm = np.array(lte_qpp.pi(k))
        bits = rng.integers(0, 2, k).astype(np.uint8)
        data = noisy_bytes(rng, turbo_check_encoder.reference_encode(k, bits), 10.0, 16.0)
        scale = 11
        model = turbo_model.Block(k, data, ext_scale=scale)
        d0, d1, d2 = (np.clip(s.astype(np.int64), -31, 31) for s in data)
        tails = ([(d0[k], d1[k]), (d2[k], d0[k + 1]), (d1[k + 1], d2[k + 1])],
                 [(d0[k + 2], d1[k + 2]), (d2[k + 2], d0[k + 3]), (d1[k + 3], d2[k + 3])])
        le = [np.zeros(k, dtype=np.int64), np.zeros(k, dtype=np.int64)]
        stores = [None, None]
        for half in range(halves):
            decoder = half % 2
            if decoder == 0:
                ls, lp, la = d0[:k], d1[:k], le[1]
            else:
                ls, lp, la = d0[perm], d2[:k], le[0][perm]
            expected, stores[decoder] = windowed_half(ls, lp, la, tails[decoder], scale,
                                                      stores[decoder])
            model.half()
            got = np.array([[r["e"], r["le"], r["hard"]] for r in model.steps()])
            bad = np.nonzero(np.any(got != expected, axis=1))[0]
            expect(len(bad) == 0, f"windowed K = {k} half {half + 1}: {len(bad)} steps differ"
                   + (f", first at step {bad[0]}: model {got[bad[0]]}, reference {expected[bad[0]]}"
                      if len(bad) else ""))
            if decoder == 0:
                le[0] = expected[:, 1].copy()
            else:
                le[1][perm] = expected[:, 1]


# FIXED POINT AGAINST FLOATING POINT
# At high SNR both modes must reach the transmitted block with the same hard bits.

def check_fixed_float(rng):
    for k in (40, 1024, 6144):
        for block in range(2):
            bits = turbo_model.crc_attach(turbo_model.CRC_24A, rng.integers(0, 2, k - 24))
            streams = turbo_model.encode(k, bits)
            real = 8.0 * (1.0 - 2.0 * streams) + rng.normal(0.0, 5.0, streams.shape)
            fixed_in = np.clip(np.rint(real), -128, 127)
            hard_fixed, it_fixed, ok_fixed = turbo_model.decode(k, fixed_in, maxit=6,
                                                                ext_scale=12)
            hard_real, it_real, ok_real = turbo_model.decode_float(k, real, maxit=6,
                                                                   ext_scale=12)
            expect(np.array_equal(hard_fixed, hard_real),
                   f"K = {k} block {block}: fixed and float hard bits differ in "
                   f"{int(np.sum(hard_fixed != hard_real))} places")
            expect(np.array_equal(hard_fixed, bits), f"K = {k} block {block}: fixed decode fails")


# SCHEDULE PROPERTIES
# CRC stop, MAXIT and the spread bound the RTL relies on.

def check_schedule(rng):
    k = 512
    bits = turbo_model.crc_attach(turbo_model.CRC_24B, rng.integers(0, 2, k - 24))
    streams = turbo_model.encode(k, bits)
    clean = noisy_bytes(rng, streams, 20.0, 1.0)
    _, iterations, crc_ok = turbo_model.decode(k, clean, maxit=7, stop_crc=1,
                                               crc_sel=turbo_model.CRC_24B)
    expect(iterations == 1 and crc_ok == 1, f"CRC stop: {iterations} iterations, crc {crc_ok}")
    _, iterations, crc_ok = turbo_model.decode(k, clean, maxit=7, stop_crc=1,
                                               crc_sel=turbo_model.CRC_NONE)
    expect(iterations == 7 and crc_ok == 0, "STOP_CRC with CRC_SEL 0 must run MAXIT")
    _, iterations, crc_ok = turbo_model.decode(k, clean, maxit=3, stop_crc=0,
                                               crc_sel=turbo_model.CRC_24A)
    expect(iterations == 3 and crc_ok == 0, "wrong CRC must fail after MAXIT")

    worst = (0, 0)
    for k in (40, 6144):
        for amplitude in (31.0, 200.0):
            bits = rng.integers(0, 2, k).astype(np.uint8)
            block = turbo_model.Block(k, noisy_bytes(rng, turbo_model.encode(k, bits),
                                                     amplitude, amplitude), ext_scale=0)
            for _ in range(16):
                block.half()
            spread, relative = block.spread()
            worst = (max(worst[0], spread), max(worst[1], relative))
    expect(worst[0] < 2048, f"metric spread {worst[0]} reaches 2^11")
    print(f"  largest metric spread {worst[0]}, largest stored beta relative to state 0 "
          f"{worst[1]}")


def main():
    rng = np.random.default_rng(40)
    print("Per-step outputs at K = 40 against a brute-force max-log search")
    check_brute_force(rng)
    print("Eight segments and 32-step windows against a second implementation")
    check_windowed(rng)
    print("Fixed point against floating point at high SNR")
    check_fixed_float(rng)
    print("CRC stop, MAXIT and metric spread")
    check_schedule(rng)
    if failures:
        print(f"FAIL turbo_check_decode: {len(failures)} mismatches")
        return 1
    print("PASS turbo_check_decode")
    return 0


if __name__ == "__main__":
    sys.exit(main())
