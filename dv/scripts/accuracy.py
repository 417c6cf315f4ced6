#!/usr/bin/env python3
import argparse
import math
import multiprocessing
import os
import pathlib
import sys

import numpy as np
from py3gpp.nrRateRecoverLDPC import _rateRecover

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import ldpc_model  # noqa: E402
import ldpc_tables  # noqa: E402
import ldpc_vectors  # noqa: E402
import turbo_model  # noqa: E402

TARGET_BLER = 0.1
LIMIT_DB = 0.1       # fixed point against floating point at 10% BLER
LLR_SCALE = 4.0      # LLR byte units per natural-log unit
OFFSET = 1           # LDPC min-sum offset in LLR byte units, so 0.25 in the floating-point mode
LDPC_MAXIT = 10
EXT_SCALE = 12       # turbo extrinsic scale 12/16 in both modes
TURBO_MAXIT = 8

# BPSK, SNR as 1/sigma^2 of the real noise (Es/N0 + 3 dB). LDPC codes use the full circular
# buffer, rv 0 and E = N. The turbo code is rate 1/3 without puncturing (3K + 12 values), with
# CRC24A and early stop.
CODES = {
    "bg1_z384_r1/3": dict(family="ldpc", bg=1, z=384, kprime=8448, e=25344, start_db=-1.0),
    "bg2_z384_r1/5": dict(family="ldpc", bg=2, z=384, kprime=3840, e=19200, start_db=-3.4),
    "turbo_k6144_r1/3": dict(family="turbo", k=6144, start_db=-1.3),
}

# Grid step and blocks per point, quick and full
FAMILIES = {
    "ldpc": dict(step_db=0.1, blocks=(32, 1000)),
    "turbo": dict(step_db=0.05, blocks=(200, 2000)),
}


def ldpc_block(name, snr_db, block, seed):
    code = CODES[name]
    bg, z, kprime, e = code["bg"], code["z"], code["kprime"], code["e"]
    rng = np.random.default_rng([seed, block, int(round(snr_db * 1000)) + 100000,
                                 sum(map(ord, name))])
    info = ldpc_vectors.attach_crc(rng.integers(0, 2, kprime - 24), ldpc_model.CRC_24B)
    codeword = ldpc_vectors.encode(bg, z, info)
    sent = ldpc_vectors.rate_match(bg, z, kprime, 0, 0, 1, e, codeword)
    sigma2 = 10.0 ** (-snr_db / 10.0)
    received = 1.0 - 2.0 * sent + rng.normal(0.0, math.sqrt(sigma2), e)
    real = 2.0 * received / sigma2 * LLR_SCALE
    edges = ldpc_tables.edge_words(bg, ldpc_tables.set_index(z))
    cols = ldpc_model.SHAPE[bg]["cols"]
    n = (cols - 2) * z

    # Fixed point: byte LLRs through the model's rate recovery
    channel = np.clip(np.rint(real), -127, 127).astype(np.int8)
    soft = ldpc_model.rate_recover(bg, z, kprime, 0, 0, 1, channel)
    llr = ldpc_model.codeword_llr(bg, z, kprime, 0, soft)
    status, hard, _, fixed_it, _, _ = ldpc_model.decode(bg, z, kprime, llr, edges,
                                                        offset=OFFSET, maxit=LDPC_MAXIT)
    if status != 0:
        raise RuntimeError(f"fixed decode status {status}")
    fixed_error = bool(np.any(hard[:kprime] != codeword[:kprime]))

    # Floating point: unquantized LLRs through py3gpp's rate recovery
    k = ldpc_model.SHAPE[bg]["sys"] * z
    info_rr = {"K": k, "Zc": z, "F": k - kprime, "N": n}
    soft_real = _rateRecover(real, info_rr, 0, n, 1)
    soft_real[np.isinf(soft_real)] = 1e6
    llr_real = np.concatenate([np.zeros(2 * z), soft_real])
    status, hard, float_it, _, _ = ldpc_model.decode_float(bg, z, kprime, llr_real, edges,
                                                           float(OFFSET), maxit=LDPC_MAXIT)
    if status != 0:
        raise RuntimeError(f"float decode status {status}")
    float_error = bool(np.any(hard[:kprime] != codeword[:kprime]))
    return fixed_error, float_error, fixed_it, float_it


def turbo_block(name, snr_db, block, seed):
    k = CODES[name]["k"]
    rng = np.random.default_rng([seed, block, int(round(snr_db * 1000)) + 100000,
                                 sum(map(ord, name))])
    bits = turbo_model.crc_attach(turbo_model.CRC_24A, rng.integers(0, 2, k - 24))
    streams = turbo_model.encode(k, bits)
    sigma2 = 10.0 ** (-snr_db / 10.0)
    received = 1.0 - 2.0 * streams + rng.normal(0.0, math.sqrt(sigma2), streams.shape)
    real = 2.0 * received / sigma2 * LLR_SCALE
    options = dict(maxit=TURBO_MAXIT, ext_scale=EXT_SCALE, stop_crc=1, crc_sel=turbo_model.CRC_24A)

    # Fixed point: bytes as the engine reads them, saturated to 6 bits inside the model
    channel = np.clip(np.rint(real), -128, 127)
    hard, fixed_it, _ = turbo_model.decode(k, channel, **options)
    fixed_error = bool(np.any(hard != bits))

    # Floating point: the same received values unquantized
    hard, float_it, _ = turbo_model.decode_float(k, real, **options)
    float_error = bool(np.any(hard != bits))
    return fixed_error, float_error, fixed_it, float_it


def run_block(job):
    name, snr_db, block, seed = job
    if CODES[name]["family"] == "ldpc":
        return ldpc_block(name, snr_db, block, seed)
    return turbo_block(name, snr_db, block, seed)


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
    step_db = FAMILIES[CODES[name]["family"]]["step_db"]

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
        snr -= 2 * step_db
    else:
        raise RuntimeError(f"{name}: no SNR with BLER above the target")
    for _ in range(40):
        if max(measure(snr)) <= TARGET_BLER:
            break
        snr += step_db
    else:
        raise RuntimeError(f"{name}: no SNR with BLER below the target")
    ordered = [(s, *points[s]) for s in sorted(points)]
    return crossing(ordered, 0, blocks), crossing(ordered, 1, blocks)


def main():
    parser = argparse.ArgumentParser(description="BLER of the fixed-point models against their "
                                                 "floating-point modes.")
    parser.add_argument("codes", nargs="+", help="ldpc, turbo or code names: " + ", ".join(CODES))
    parser.add_argument("--quick", action="store_true", help="few blocks per point")
    parser.add_argument("--blocks", type=int, default=None)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    args = parser.parse_args()
    names = []
    for code in args.codes:
        if code in FAMILIES:
            names += [name for name in CODES if CODES[name]["family"] == code]
        elif code in CODES:
            names.append(code)
        else:
            parser.error(f"unknown code {code}")

    failed = False
    with multiprocessing.get_context("fork").Pool(args.jobs) as pool:
        for name in names:
            blocks = args.blocks or FAMILIES[CODES[name]["family"]]["blocks"][0 if args.quick else 1]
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
    result = "accuracy_quick" if args.quick else "accuracy"
    if failed:
        print(f"FAIL {result} {' '.join(args.codes)}")
        sys.exit(1)
    print(f"PASS {result} {' '.join(args.codes)}")


if __name__ == "__main__":
    main()
