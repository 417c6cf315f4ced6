#!/usr/bin/env python3
import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "scripts"))
import ldpc_model  # noqa: E402
import ldpc_vectors  # noqa: E402

# The first cases take E = 2·m·Z at Qm = 2 with no filler, where every stream starts on a column
# boundary. The later ones have streams that meet inside a column, filler, limited Ncb and
# repetition, so that rate recovery reads landing rows back.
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
    "filler_qm4": dict(bg=1, z=384, kprime=8000, num_cb=2, qm=4, rv=0, e=[17000, 17004],
                       snr_db=3.5),
    "filler_qm6": dict(bg=2, z=240, kprime=2176, num_cb=1, qm=6, rv=3, ncb=9000, e=[8100],
                       snr_db=1.0),
    "filler_qm8": dict(bg=1, z=208, kprime=4400, num_cb=1, qm=8, rv=2, e=[9600], snr_db=3.0),
    "repeat_qm6": dict(bg=2, z=384, kprime=3600, num_cb=1, qm=6, rv=2, ncb=12000, e=[15000],
                       snr_db=-0.5),
    "repeat_qm8": dict(bg=1, z=96, kprime=2000, num_cb=1, qm=8, rv=0, e=[8000], snr_db=-1.0),
    "repeat_small_z": dict(bg=2, z=36, kprime=320, num_cb=1, qm=2, rv=1, e=[2402]),
    "qm1_filler": dict(bg=1, z=96, kprime=2000, num_cb=1, qm=1, rv=3, e=[3001], snr_db=4.5),
    # Two fixed iterations per block, where the loader must keep up with the decoder.
    "loader_bg1": dict(bg=1, z=384, kprime=8448, num_cb=3, qm=2, e=[25344] * 3, maxit=2,
                       stop_syn=0, snr_db=1.0),
    "loader_bg2": dict(bg=2, z=384, kprime=3840, num_cb=3, qm=8, rv=2, e=[19200] * 3, maxit=2,
                       stop_syn=0, snr_db=1.0),
    "loader_small_z": dict(bg=1, z=16, kprime=352, num_cb=4, qm=2, e=[1056] * 4, maxit=2,
                           stop_syn=0, snr_db=1.0),
    # E = Ncb = N at sizes of one lane chunk, for the loader and decode times per block. At
    # Qm = 6 E is the largest multiple of Qm below N.
    "loader_z16_qm4": dict(bg=1, z=16, kprime=352, num_cb=3, qm=4, e=[1056] * 3, maxit=2,
                           stop_syn=0, stop_crc=0, tb_crc16=1, snr_db=1.0),
    "loader_z64_bg2": dict(bg=2, z=64, kprime=640, num_cb=3, qm=6, e=[3198] * 3, maxit=2,
                           stop_syn=0, stop_crc=0, tb_crc16=1, snr_db=1.0),
    "loader_z104_qm2": dict(bg=1, z=104, kprime=2288, num_cb=3, qm=2, e=[6864] * 3, maxit=2,
                            stop_syn=0, stop_crc=0, tb_crc16=1, snr_db=1.0),
    "loader_z16_bg2": dict(bg=2, z=16, kprime=160, num_cb=3, qm=2, e=[800] * 3, maxit=2,
                           stop_syn=0, stop_crc=0, tb_crc16=1, snr_db=1.0),
    "loader_z64_bg1": dict(bg=1, z=64, kprime=1408, num_cb=3, qm=4, e=[4224] * 3, maxit=2,
                           stop_syn=0, stop_crc=0, tb_crc16=1, snr_db=1.0),
    "loader_z128_bg1": dict(bg=1, z=128, kprime=2816, num_cb=3, qm=8, e=[8448] * 3, maxit=2,
                            stop_syn=0, stop_crc=0, tb_crc16=1, snr_db=1.0),
    "loader_z128_bg2": dict(bg=2, z=128, kprime=1280, num_cb=3, qm=4, e=[6400] * 3, maxit=2,
                            stop_syn=0, stop_crc=0, tb_crc16=1, snr_db=1.0),
    "loader_z192_bg1": dict(bg=1, z=192, kprime=4224, num_cb=3, qm=2, e=[12672] * 3, maxit=2,
                            stop_syn=0, stop_crc=0, tb_crc16=1, snr_db=1.0),
    "loader_z240_bg2": dict(bg=2, z=240, kprime=2400, num_cb=3, qm=6, e=[12000] * 3, maxit=2,
                            stop_syn=0, stop_crc=0, tb_crc16=1, snr_db=1.0),
    "loader_filler": dict(bg=1, z=384, kprime=8000, num_cb=3, qm=2, e=[24896] * 3, maxit=2,
                          stop_syn=0, snr_db=1.0),
    "loader_repeat": dict(bg=1, z=384, kprime=8000, num_cb=3, qm=8, e=[25344] * 3, maxit=2,
                          stop_syn=0, snr_db=1.0),
    # The same at four chunks, every column landed (264 rows at BG1), and Z = 352 jobs between
    # Z = 384 jobs with +mix.
    "loader_four_bg1": dict(bg=1, z=352, kprime=7744, num_cb=3, qm=2, e=[23232] * 3, maxit=2,
                            stop_syn=0, snr_db=1.0),
    "loader_four_z320": dict(bg=1, z=320, kprime=7040, num_cb=3, qm=2, e=[21120] * 3, maxit=2,
                             stop_syn=0, snr_db=1.0),
    "loader_mix_four": dict(bg=1, z=352, kprime=7744, num_cb=3, qm=2, e=[23232] * 3, maxit=2,
                            stop_syn=0, snr_db=1.0, place=1),
    # Four chunks per circulant. The partial case lands only part of the columns and skips a
    # block.
    "four_bg1": dict(bg=1, z=352, kprime=7744, num_cb=2, qm=2, e=[23232, 23232], snr_db=0.3),
    "four_bg2": dict(bg=2, z=320, kprime=3000, num_cb=2, qm=4, rv=2, e=[16000, 16004],
                     snr_db=-0.5),
    "four_partial": dict(bg=1, z=320, kprime=6000, num_cb=3, qm=6, rv=3, e=[9000, 0, 12000],
                         snr_db=3.0),
    # Jobs at Z = 384 and their four-chunk partners at place 1, run alternately with +mix
    "mix_bg1": dict(bg=1, z=384, kprime=8448, num_cb=2, qm=2, e=[25344, 25344], snr_db=0.3),
    "mix_bg1_four": dict(bg=1, z=352, kprime=7000, num_cb=2, qm=2, e=[20000, 23232],
                         snr_db=0.5, place=1),
    "mix_bg2": dict(bg=2, z=384, kprime=3840, num_cb=2, qm=2, e=[19200, 19200], snr_db=-1.0),
    "mix_bg2_four": dict(bg=2, z=352, kprime=3520, num_cb=2, qm=8, rv=1, e=[17600, 9000],
                         snr_db=1.0, place=1),
    # E = 0 blocks of a few output bits. Four bits per block put two blocks in a byte, ten bits
    # per block put a block across the first beat boundary, and 32 bits per block end blocks
    # exactly on the beat boundaries.
    "skip_bits": dict(bg=2, z=3, kprime=28, num_cb=12, qm=2,
                      e=[0, 90, 0, 90, 90, 0, 0, 90, 90, 0, 0, 0]),
    "skip_cross": dict(bg=2, z=4, kprime=34, num_cb=28, qm=2, stop_syn=0, stop_crc=1,
                       e=[0, 120, 0] + [120] * 2 + [0, 0] + [120] * 18 + [0, 120, 0]),
    "skip_beat": dict(bg=2, z=6, kprime=56, num_cb=20, qm=2,
                      e=[180] * 7 + [0, 0] + [180] * 7 + [0, 180, 0, 0]),
}

# E = Ncb = N and K' = K at the middle and large BG2 sizes, the rows of the HARQ loader budget
for z in (96, 104, 112, 120, 128, 192, 208, 224, 240, 256, 288, 320, 352, 384):
    for qm in (2, 8):
        CASES[f"loader_bg2_z{z}_qm{qm}"] = dict(bg=2, z=z, kprime=10 * z, num_cb=3, qm=qm,
                                                e=[50 * z] * 3, maxit=2, stop_syn=0, stop_crc=0,
                                                tb_crc16=1, snr_db=1.0)

# A case at place k keeps its buffers 256 MB on per step, apart from the code tables. The HARQ
# buffers of a sweep job are set apart by the job itself.
PLACED = ("ORDER_ADDR", "CB_ADDR", "OUT_ADDR", "IN_ADDR")
HARQ_PLACED = {"harq_rd": "HARQ_RD_ADDR", "harq_wr": "HARQ_WR_ADDR"}
PLACE_STEP = 0x1000_0000


def build_placed(case, rng):
    names = PLACED + tuple(HARQ_PLACED.values())
    saved = {name: getattr(ldpc_vectors, name) for name in names}
    try:
        for name in PLACED:
            setattr(ldpc_vectors, name, saved[name] + case.get("place", 0) * PLACE_STEP)
        for key, name in HARQ_PLACED.items():
            if key in case:
                setattr(ldpc_vectors, name, case[key])
        return ldpc_vectors.build_job(case, rng)
    finally:
        for name, value in saved.items():
            setattr(ldpc_vectors, name, value)


# LOADER SWEEPS
# Every lifting size of 38.212 Table 5.3.2-1 with K' = K cut to whole bytes, E = Ncb = N cut to a
# multiple of Qm, two iterations and TB CRC16. A point runs its jobs one after another: HARQ off
# where asked, a first transmission, then a combining job that reads the buffer the first
# transmission wrote. Sizes whose three blocks leave no room for the TB CRC are left out.
LIFTING_SIZES = (2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 18, 20, 22, 24, 26, 28, 30,
                 32, 36, 40, 44, 48, 52, 56, 60, 64, 72, 80, 88, 96, 104, 112, 120, 128, 144, 160,
                 176, 192, 208, 224, 240, 256, 288, 320, 352, 384)
SWEEP_BLOCKS = 3
HARQ_STEP = 0x0010_0000

SWEEPS = {
    "sweep_bg1_qm2": dict(bg=1, qm=(2,), harq=(1, 2)),
    "sweep_bg1_qm8": dict(bg=1, qm=(8,), harq=(1, 2)),
    "sweep_bg2_qm2": dict(bg=2, qm=(2,), harq=(1, 2)),
    "sweep_bg2_qm8": dict(bg=2, qm=(8,), harq=(1, 2)),
    "sweep_bg2_off": dict(bg=2, qm=(2, 8), harq=(0,),
                          sizes=(112, 120, 128, 208, 224, 240, 256, 288, 320, 352, 384)),
}


def sweep_sizes(bg):
    shape = ldpc_vectors.SHAPE[bg]
    sizes = []
    for z in LIFTING_SIZES:
        kprime = shape["sys"] * z // 8 * 8
        if SWEEP_BLOCKS * (kprime - 24) > 16:
            sizes.append(z)
    return sizes


def sweep_point(bg, z, qm, modes):
    shape = ldpc_vectors.SHAPE[bg]
    n = (shape["cols"] - 2) * z
    base = dict(bg=bg, z=z, kprime=shape["sys"] * z // 8 * 8, num_cb=SWEEP_BLOCKS, qm=qm,
                e=[n // qm * qm] * SWEEP_BLOCKS, maxit=2, stop_syn=0, stop_crc=0, tb_crc16=1,
                snr_db=1.0)
    jobs = {}
    for place, harq in enumerate(modes, start=1):
        job = dict(base, harq=harq, place=place,
                   harq_wr=ldpc_vectors.HARQ_WR_ADDR + place * HARQ_STEP)
        if harq == 2:
            job["harq_rd"] = jobs[f"bg{bg}_z{z}_qm{qm}_h1"]["harq_wr"]
        if harq == 0:
            del job["harq_wr"]
        jobs[f"bg{bg}_z{z}_qm{qm}_h{harq}"] = job
    return jobs


def build_point(jobs, seed):
    """Builds the inputs of each job alone, then runs the jobs in order through one model, so
    that a combining job sees the buffer of the first transmission. Every job takes the same
    seed, so that the retransmission carries the same transport block."""
    memory = ldpc_model.Memory()
    model = ldpc_model.JobModel(memory)
    built = {}
    for name, job in jobs.items():
        initial, descriptors, completions, _, _ = build_placed(job, np.random.default_rng(seed))
        built[name] = (initial, descriptors, completions)
    first_initial, first_descriptors, _ = built[next(iter(built))]
    memory.data.update(first_initial)
    for index, load in enumerate(first_descriptors[:2]):
        status, _ = model.run(load)
        if status != 0:
            raise RuntimeError(f"model returned {status} for code load {index}")
    results = {}
    for name, (initial, descriptors, completions) in built.items():
        memory.data.update(initial)
        status, cpl = model.run(descriptors[-1])
        if status != 0:
            raise RuntimeError(f"model returned {status} for {name}")
        completions = completions[:-1] + [ldpc_model.JobModel.pack(cpl, 0, len(descriptors) - 1)]
        results[name] = (initial, descriptors, completions, list(model.writes), cpl)
    return results


def write_sweep(out, name, seed):
    sweep = SWEEPS[name]
    lines = []
    for z in sweep.get("sizes", sweep_sizes(sweep["bg"])):
        for qm in sweep["qm"]:
            jobs = sweep_point(sweep["bg"], z, qm, sweep["harq"])
            for job, built in build_point(jobs, [seed, sum(map(ord, name)), z, qm]).items():
                initial, descriptors, completions, writes, cpl = built
                ldpc_vectors.write_job(out, job, initial, descriptors, completions, writes)
                print(f"{job}: status {cpl.status} cb_done {cpl.cb_done} "
                      f"harq_incomplete {cpl.harq_incomplete} iterations {cpl.iterations}")
            lines.append(" ".join(jobs))
    ldpc_vectors.write_file(out / f"{name}.list", "\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description="Write the job vectors of the code-block tests.")
    parser.add_argument("--out", default="build/cbctl/vectors")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sweep", choices=sorted(SWEEPS), help="write the jobs of a loader sweep")
    parser.add_argument("cases", nargs="*", help="case names, all when empty")
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    if args.sweep:
        write_sweep(out, args.sweep, args.seed)
        return
    for name in args.cases or list(CASES):
        if name not in CASES:
            parser.error(f"unknown case {name}")
        rng = np.random.default_rng([args.seed, sum(map(ord, name))])
        initial, descriptors, completions, writes, cpl = build_placed(CASES[name], rng)
        ldpc_vectors.write_job(out, name, initial, descriptors, completions, writes)
        print(f"{name}: status {cpl.status} cb_done {cpl.cb_done} tb_crc_ok {cpl.tb_crc_ok} "
              f"cb_crc_all {cpl.cb_crc_all} iterations {cpl.iterations}")


if __name__ == "__main__":
    main()
