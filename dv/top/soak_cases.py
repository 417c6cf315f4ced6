#!/usr/bin/env python3
import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "top_ldpc"))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import enc_cases  # noqa: E402
import ldpc_top_cases as cases  # noqa: E402

SHAPE = cases.SHAPE
LIFTING_SIZES = sorted({a << j for a in (2, 3, 5, 7, 9, 11, 13, 15) for j in range(8) if a << j <= 384})
QM = (1, 2, 4, 6, 8)
DECODE = dict(odds=0.15, maxit=(1, 9))


# Small sizes are drawn more often, because a Z = 384 block takes several thousand cycles per
# iteration in simulation.
def draw_z(rng):
    if rng.random() < 0.2:
        return int(rng.choice([z for z in LIFTING_SIZES if z >= 208]))
    return int(rng.choice([z for z in LIFTING_SIZES if z < 208]))


def draw_shape(rng, harq):
    bg = int(rng.choice([1, 2]))
    z = draw_z(rng)
    k = SHAPE[bg]["sys"] * z
    n = (SHAPE[bg]["cols"] - 2) * z
    num_cb = int(rng.choice([1, 1, 2, 3, 4]))
    l_cb = 24 if num_cb > 1 else 0
    low = 2 * z + 1 + l_cb
    # BG2 at Z = 2 and 3 leaves no K' between 2Z + 25 and K for two or more blocks, so the shape
    # is drawn again. The test must stay ahead of the K' draws, because the pools of the seeds
    # that never draw such a shape depend on it.
    if low > k:
        return None

    for _ in range(1000):
        kprime = k if rng.random() < 0.3 else int(rng.integers(low, k + 1))
        total = num_cb * (kprime - l_cb)
        if total % 8 == 0 and total >= 40:
            break
    else:
        return None
    ncb = 0 if rng.random() < 0.6 else int(rng.integers(k - 2 * z, n + 1))
    return dict(bg=bg, z=z, kprime=kprime, num_cb=num_cb, ncb=ncb,
                tb_crc16=int(rng.integers(0, 2)), harq=harq)


def draw_e(rng, shape, qm, allow_zero):
    ncb = shape["ncb"] or (SHAPE[shape["bg"]]["cols"] - 2) * shape["z"]
    low = max(shape["kprime"] // 2, 2 * qm)
    high = max(low + qm, min(2 * ncb, 12000))
    e = []
    for _ in range(shape["num_cb"]):
        if allow_zero and shape["num_cb"] > 1 and rng.random() < 0.15:
            e.append(0)
        else:
            e.append(qm * int(rng.integers(low // qm, high // qm + 1)))
    return e


def plain_jobs(rng, count):
    jobs = []
    while len(jobs) < count:
        shape = draw_shape(rng, 0)
        if shape is None:
            continue
        qm = int(rng.choice(QM))
        jobs.append(cases.job(name=f"plain{len(jobs)}", qm=qm, rv=int(rng.integers(0, 4)),
                              e=draw_e(rng, shape, qm, True), snr_db=float(rng.uniform(-1.0, 6.0)),
                              **shape, **cases.draw_decode(rng, shape, **DECODE)))
    return jobs


# A first transmission at rv 0 and one or two combining retransmissions of the same transport
# block. The buffer numbers are placeholders, the testbench gives each run of a process its own
# buffers.
def harq_processes(rng, count):
    jobs = []
    process = 0
    while process < count:
        shape = draw_shape(rng, 1)
        if shape is None:
            continue
        steps = int(rng.choice([2, 3]))
        snr = float(rng.uniform(-3.0, 3.0))
        for step, rv in enumerate((0, 2, 3)[:steps]):
            qm = int(rng.choice(QM))
            shape["harq"] = 1 if step == 0 else 2
            jobs.append(cases.job(name=f"harq{process}_step{step}", tb=f"process{process}", qm=qm, rv=rv,
                                  rd_buf=-1 if step == 0 else 0, wr_buf=0,
                                  e=draw_e(rng, shape, qm, step > 0), snr_db=snr,
                                  **shape, **cases.draw_decode(rng, shape, **DECODE)))
        process += 1
    return jobs


def main():
    parser = argparse.ArgumentParser(description="Write the LDPC job pool of the top-level soak test.")
    parser.add_argument("--out", default="build/test/top_soak")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--plain", type=int, default=48, help="LDPC jobs without HARQ")
    parser.add_argument("--processes", type=int, default=12, help="HARQ processes")
    parser.add_argument("--encode", type=int, default=24, help="LDPC_ENC jobs")
    args = parser.parse_args()
    rng = np.random.default_rng([args.seed, 5033])
    jobs = plain_jobs(rng, args.plain) + harq_processes(rng, args.processes)
    count = cases.write_case(pathlib.Path(args.out) / "pool", jobs, rng)
    encode = enc_cases.write_pool(pathlib.Path(args.out) / "pool", args.seed, args.encode)
    print(f"pool: {count} jobs, {args.processes} HARQ processes, {encode} encode jobs")


if __name__ == "__main__":
    main()
