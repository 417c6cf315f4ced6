#!/usr/bin/env python3
import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "top_ldpc"))
import ldpc_top_cases  # noqa: E402

job = ldpc_top_cases.job

# One-block LDPC jobs, small enough to interleave with turbo jobs in one run
MIXED = [
    job(bg=2, z=64, kprime=640, qm=2, e=[3200], snr_db=2.0, maxit=6),
    job(bg=1, z=32, kprime=704, qm=4, e=[2112], snr_db=3.0, maxit=5),
    job(bg=2, z=96, kprime=800, qm=1, rv=2, e=[2400], snr_db=1.0, maxit=8, stop_syn=0,
        stop_crc=1),
]


def main():
    parser = argparse.ArgumentParser(description="Write the LDPC inputs of the mixed top-level "
                                                 "turbo test.")
    parser.add_argument("--out", default="build/test/top_turbo")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng([args.seed, 1007])
    out = pathlib.Path(args.out) / "mixed"
    count = ldpc_top_cases.write_case(out, MIXED, rng)
    print(f"mixed: {count} LDPC jobs")


if __name__ == "__main__":
    main()
