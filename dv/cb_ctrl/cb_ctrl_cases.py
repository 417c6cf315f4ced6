#!/usr/bin/env python3
import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "scripts"))
import ldpc_vectors  # noqa: E402

# E = 2·m·Z at Qm = 2 with no filler makes every stream start on a column boundary.
CASES = {
    "one_cb": dict(bg=1, z=384, kprime=8448, num_cb=1, qm=2, e=[25344]),
    "one_cb_noisy": dict(bg=1, z=384, kprime=8448, num_cb=1, qm=2, e=[25344], snr_db=0.0),
    "two_cb": dict(bg=1, z=384, kprime=8448, num_cb=2, qm=2, e=[25344, 25344]),
    "two_cb_noisy": dict(bg=1, z=384, kprime=8448, num_cb=2, qm=2, e=[25344, 25344],
                         snr_db=0.3),
    "bg2_one_cb": dict(bg=2, z=384, kprime=3840, num_cb=1, qm=2, e=[19200], snr_db=-1.0),
    "bg2_two_cb": dict(bg=2, z=384, kprime=3840, num_cb=2, qm=2, e=[19200, 19200],
                       snr_db=-1.0, tb_crc16=1),
    "crc_stop": dict(bg=1, z=384, kprime=8448, num_cb=2, qm=2, e=[25344, 25344], snr_db=0.3,
                     stop_syn=0, stop_crc=1),
    "skip_cb": dict(bg=2, z=384, kprime=3840, num_cb=3, qm=2, e=[19200, 0, 19200], snr_db=0.0),
}


def main():
    parser = argparse.ArgumentParser(description="Write the job vectors of the code-block tests.")
    parser.add_argument("--out", default="build/cbctl/vectors")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("cases", nargs="*", help="case names, all when empty")
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    for name in args.cases or list(CASES):
        if name not in CASES:
            parser.error(f"unknown case {name}")
        rng = np.random.default_rng([args.seed, sum(map(ord, name))])
        initial, descriptors, completions, writes, cpl = ldpc_vectors.build_job(CASES[name], rng)
        ldpc_vectors.write_job(out, name, initial, descriptors, completions, writes)
        print(f"{name}: status {cpl.status} cb_done {cpl.cb_done} tb_crc_ok {cpl.tb_crc_ok} "
              f"cb_crc_all {cpl.cb_crc_all} iterations {cpl.iterations}")


if __name__ == "__main__":
    main()
