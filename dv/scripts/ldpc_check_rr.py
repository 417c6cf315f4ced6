#!/usr/bin/env python3
import pathlib
import sys

import numpy as np
from py3gpp.nrRateRecoverLDPC import _rateRecover

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import ldpc_model  # noqa: E402

SHAPE = ldpc_model.SHAPE
K0_FACTOR = {1: (0, 17, 33, 56), 2: (0, 13, 25, 43)}
SIZES = {1: (2, 15, 36, 104, 208, 384), 2: (5, 12, 64, 120, 352)}


def reference(bg, z, kprime, ncb, rv, qm, llr):
    """py3gpp rate recovery with k0 of 38.212 Table 5.4.2.1-2."""
    n = (SHAPE[bg]["cols"] - 2) * z
    k = SHAPE[bg]["sys"] * z
    k0 = (K0_FACTOR[bg][rv] * ncb // n) * z
    info = {"K": k, "Zc": z, "F": k - kprime, "N": n}
    out = _rateRecover(llr.astype(float), info, k0, ncb, qm)
    out[np.isinf(out)] = 31
    return out


def run_case(bg, z, kprime, ncb, rv, qm, e, rng):
    n = (SHAPE[bg]["cols"] - 2) * z
    buffer = ncb - (SHAPE[bg]["sys"] * z - kprime)

    # py3gpp adds nothing for the remainder when E is a multiple of the buffer
    if e > buffer and e % buffer == 0:
        e += qm
    repeats = -(-e // buffer)
    limit = max(1, min(3, 31 // repeats))
    llr = rng.integers(-limit, limit + 1, e).astype(np.int8)
    expected = reference(bg, z, kprime, ncb, rv, qm, llr)
    got = ldpc_model.rate_recover(bg, z, kprime, 0 if ncb == n else ncb, rv, qm, llr)
    bad = np.nonzero(expected != got.astype(float))[0]
    return e, bad


def main():
    rng = np.random.default_rng(2024)
    cases = []

    # rv 3 with E shorter than the systematic part and filler in the window
    cases.append((1, 104, 304, 66 * 104, 3, 6, 1200))
    cases.append((2, 64, 200, 50 * 64, 3, 2, 400))

    for bg in (1, 2):
        for z in SIZES[bg]:
            n = (SHAPE[bg]["cols"] - 2) * z
            k = SHAPE[bg]["sys"] * z
            for rv in range(4):
                for qm in (1, 2, 4, 6, 8):
                    kprime = int(rng.integers(2 * z + 1, k + 1))
                    ncb = n if rng.random() < 0.5 else int(rng.integers(k - 2 * z, n + 1))
                    for scale in (0.3, 0.9, 1.7):
                        e = max(qm, int(ncb * scale) // qm * qm)
                        cases.append((bg, z, kprime, ncb, rv, qm, e))

    failures = 0
    for bg, z, kprime, ncb, rv, qm, e in cases:
        e, bad = run_case(bg, z, kprime, ncb, rv, qm, e, rng)
        if len(bad):
            failures += 1
            print(f"MISMATCH bg {bg} z {z} kprime {kprime} ncb {ncb} rv {rv} qm {qm} e {e}: "
                  f"{len(bad)} positions, first {bad[:5]}")
    print(f"{len(cases)} rate-recovery cases, {failures} mismatches")
    if failures:
        sys.exit(1)
    print("PASS ldpc_check_rr")


if __name__ == "__main__":
    main()
