#!/usr/bin/env python3
import argparse
import math
import multiprocessing
import os
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import turbo_model  # noqa: E402

TARGET_BLER = 0.1
LIMIT_DB = 0.1       # fixed point against floating point at 10% BLER
LLR_SCALE = 4.0      # input byte units per natural-log unit of LLR
EXT_SCALE = 12       # extrinsic scale 12/16 in both modes
MAXIT = 8
STEP_DB = 0.05

# BPSK, rate 1/3 without puncturing (3K + 12 values), CRC24A with early stop.
# SNR is 1/sigma^2 of the real noise (Es/N0 + 3 dB), as in accuracy.py.
CODES = {
    "turbo_k6144_r1/3": dict(k=6144, start_db=-1.3),
}


def run_block(job):
    name, snr_db, block, seed = job
    k = CODES[name]["k"]
    rng = np.random.default_rng([seed, block, int(round(snr_db * 1000)) + 100000,
                                 sum(map(ord, name))])
    bits = turbo_model.crc_attach(turbo_model.CRC_24A, rng.integers(0, 2, k - 24))
    streams = turbo_model.encode(k, bits)
    sigma2 = 10.0 ** (-snr_db / 10.0)
    received = 1.0 - 2.0 * streams + rng.normal(0.0, math.sqrt(sigma2), streams.shape)
    real = 2.0 * received / sigma2 * LLR_SCALE
    options = dict(maxit=MAXIT, ext_scale=EXT_SCALE, stop_crc=1, crc_sel=turbo_model.CRC_24A)

    # Fixed point: bytes as the engine reads them, saturated to 6 bits inside the model
    channel = np.clip(np.rint(real), -128, 127)
    hard, fixed_it, _ = turbo_model.decode(k, channel, **options)
    fixed_error = bool(np.any(hard != bits))

    # Floating point: the same received values unquantized
    hard, float_it, _ = turbo_model.decode_float(k, real, **options)
    float_error = bool(np.any(hard != bits))
    return fixed_error, float_error, fixed_it, float_it


def crossing(points, index, blocks):
    """SNR where log10(BLER) crosses the target, interpolated between grid points."""
    floor = 0.5 / blocks
    for (snr_a, *rates_a), (snr_b, *rates_b) in zip(points, points[1:]):
        a, b = rates_a[index], rates_b[index]
        if a > TARGET_BLER >= b:
            la, lb = math.log10(max(a, floor)), math.log10(max(b, floor))
            return snr_a + (math.log10(TARGET_BLER) - la) / (lb - la) * (snr_b - snr_a)
    return None


def sweep(pool, name, blocks, seed):
    points = {}

    def measure(snr):
        snr = round(snr, 3)
        if snr not in points:
            results = pool.map(run_block, [(name, snr, b, seed) for b in range(blocks)])
            fixed = sum(r[0] for r in results) / blocks
            real = sum(r[1] for r in results) / blocks
            iterations = sum(r[2] for r in results) / blocks
            points[snr] = (fixed, real)
            print(f"  {name} {snr:+.2f} dB  BLER fixed {fixed:.3f} float {real:.3f}  "
                  f"mean iterations fixed {iterations:.1f}", flush=True)
        return points[snr]

    snr = CODES[name]["start_db"]
    for _ in range(20):
        if min(measure(snr)) > TARGET_BLER:
            break
        snr -= 2 * STEP_DB
    else:
        raise RuntimeError(f"{name}: no SNR with BLER above the target")
    for _ in range(40):
        if max(measure(snr)) <= TARGET_BLER:
            break
        snr += STEP_DB
    else:
        raise RuntimeError(f"{name}: no SNR with BLER below the target")
    ordered = [(s, *points[s]) for s in sorted(points)]
    return crossing(ordered, 0, blocks), crossing(ordered, 1, blocks)


def main():
    parser = argparse.ArgumentParser(description="BLER of the fixed-point turbo model against "
                                                 "its floating-point mode.")
    parser.add_argument("--quick", action="store_true", help="few blocks per point")
    parser.add_argument("--blocks", type=int, default=None)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    args = parser.parse_args()
    blocks = args.blocks or (200 if args.quick else 2000)

    failed = False
    with multiprocessing.get_context("fork").Pool(args.jobs) as pool:
        for name in CODES:
            fixed, real = sweep(pool, name, blocks, args.seed)
            if fixed is None or real is None:
                print(f"FAIL {name}: no 10% BLER crossing found")
                failed = True
                continue
            gap = fixed - real
            verdict = "within" if gap <= LIMIT_DB else "outside"
            print(f"{name}: 10% BLER at {fixed:+.3f} dB fixed, {real:+.3f} dB float, gap "
                  f"{gap:+.3f} dB, {verdict} the {LIMIT_DB} dB limit ({blocks} blocks per point)")
            failed |= gap > LIMIT_DB
    if failed:
        print("FAIL turbo_accuracy_quick" if args.quick else "FAIL turbo_accuracy")
        sys.exit(1)
    print("PASS turbo_accuracy_quick" if args.quick else "PASS turbo_accuracy")


if __name__ == "__main__":
    main()
