#!/usr/bin/env python3
import argparse
import filecmp
import os
import pathlib
import shutil
import sys
import tempfile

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

# The filler sweeps take the least K' that the descriptor accepts (2Z + 1, or 25 below Z = 12,
# in whole bytes) and that keeps E = Ncb within two laps of the Ncb - F positions that carry
# bits. RV alternates with the size and Qm, so that each Qm sees RV 0 and 2 at neighbouring
# sizes. A sweep that lists only HARQ 2 starts each combining job on a buffer that the model's
# first transmission wrote into memory, which halves its run time. Limited Ncb is 3K/2, about
# where LBRM puts it, and there the two-lap bound sets K'. The sweeps are split by lifting size
# (span, lowest and first size left out) to keep each run near a minute.
SWEEPS = {
    "sweep_bg1_qm2": dict(bg=1, qm=(2,), harq=(1, 2)),
    "sweep_bg1_qm8": dict(bg=1, qm=(8,), harq=(1, 2)),
    "sweep_bg2_qm2": dict(bg=2, qm=(2,), harq=(1, 2)),
    "sweep_bg2_qm8": dict(bg=2, qm=(8,), harq=(1, 2)),
    "sweep_bg2_off": dict(bg=2, qm=(2, 8), harq=(0,),
                          sizes=(112, 120, 128, 208, 224, 240, 256, 288, 320, 352, 384)),
    "sweep_filler_bg1_small": dict(bg=1, qm=(2, 8), harq=(2,), filler=True, rv=(0, 2),
                                   span=(2, 32)),
    "sweep_filler_bg1_middle": dict(bg=1, qm=(2, 8), harq=(2,), filler=True, rv=(0, 2),
                                    span=(32, 144)),
    "sweep_filler_bg1_large": dict(bg=1, qm=(2, 8), harq=(2,), filler=True, rv=(0, 2),
                                   span=(144, 385)),
    "sweep_filler_bg2_small": dict(bg=2, qm=(2, 8), harq=(2,), filler=True, rv=(0, 2),
                                   span=(2, 96)),
    "sweep_filler_bg2_large": dict(bg=2, qm=(2, 8), harq=(2,), filler=True, rv=(0, 2),
                                   span=(96, 385)),
    "sweep_filler_ncb": dict(qm=(2, 8), harq=(2,), filler=True, rv=(1, 3), ncb="limited",
                             points=[(1, 104), (1, 208), (1, 288), (1, 352),
                                     (2, 16), (2, 240), (2, 320), (2, 384)]),
    # BG2 blocks at Z = 256 and 384 with K' from 2Z + 8 to K/2, at every Qm, with HARQ 0, 1, 2
    "sweep_filler_fault": dict(bg=2, harq=(0, 1, 2), filler=True, points=[
        dict(z=384, kprime=776, qm=qm, rv=0) for qm in (1, 2, 4, 6, 8)] + [
        dict(z=384, kprime=1192, qm=8, rv=0), dict(z=384, kprime=1192, qm=8, rv=2),
        dict(z=384, kprime=1920, qm=8, rv=0), dict(z=256, kprime=520, qm=8, rv=0)]),
}


def full_kprime(bg, z):
    return ldpc_vectors.SHAPE[bg]["sys"] * z // 8 * 8


def filler_kprime(bg, z, ncb, e):
    """Least K' in whole bytes with E <= 2(Ncb - F), or None where that passes K."""
    k = ldpc_vectors.SHAPE[bg]["sys"] * z
    least = max(25 if z < 12 else 2 * z + 1, k - (ncb - (e + 1) // 2))
    kprime = (least + 7) // 8 * 8
    return kprime if kprime <= k else None


def sweep_sizes(bg):
    sizes = []
    for z in LIFTING_SIZES:
        if SWEEP_BLOCKS * (full_kprime(bg, z) - 24) > 16:
            sizes.append(z)
    return sizes


def buffer_size(bg, z, limit):
    shape = ldpc_vectors.SHAPE[bg]
    n = (shape["cols"] - 2) * z
    return n if limit != "limited" else min(n, 3 * shape["sys"] * z // 2)


def make_point(sweep, bg, z, qm, rv=0, kprime=None):
    """Job fields of one point, with a name tag and a seed for its vectors."""
    shape = ldpc_vectors.SHAPE[bg]
    n = (shape["cols"] - 2) * z
    ncb = buffer_size(bg, z, sweep.get("ncb"))
    e = ncb // qm * qm
    if not sweep.get("filler"):
        return dict(bg=bg, z=z, qm=qm, e=e, kprime=full_kprime(bg, z), fields={}, tag="",
                    seed=[z, qm])
    if kprime is None:
        kprime = filler_kprime(bg, z, ncb, e)
        if kprime is None:
            return None
    fields = dict(rv=rv, ncb=ncb if ncb < n else 0)
    tag = f"_k{kprime}_rv{rv}" + (f"_ncb{ncb}" if ncb < n else "")
    return dict(bg=bg, z=z, qm=qm, e=e, kprime=kprime, fields=fields, tag=tag,
                seed=[z, qm, rv, kprime, ncb])


def size_points(sweep, bg, z):
    rvs = sweep.get("rv", (0,))
    for index, qm in enumerate(sweep["qm"]):
        yield make_point(sweep, bg, z, qm, rvs[(LIFTING_SIZES.index(z) + index) % len(rvs)])


def sweep_points(sweep):
    if "points" in sweep:
        points = []
        for entry in sweep["points"]:
            if isinstance(entry, dict):
                points.append(make_point(sweep, sweep["bg"], **entry))
            else:
                points.extend(size_points(sweep, *entry))
        return points
    if "span" in sweep:
        low, high = sweep["span"]
        sizes = [z for z in LIFTING_SIZES if low <= z < high]
    else:
        sizes = sweep.get("sizes", sweep_sizes(sweep["bg"]))
    return [point for z in sizes for point in size_points(sweep, sweep["bg"], z)
            if point is not None]


def sweep_jobs(point, modes):
    """The jobs of a point by name, and the names that the testbench runs. A combining job
    needs its first transmission, which is modelled but not run where modes leave it out."""
    bg, z, qm = point["bg"], point["z"], point["qm"]
    base = dict(bg=bg, z=z, kprime=point["kprime"], num_cb=SWEEP_BLOCKS, qm=qm,
                e=[point["e"]] * SWEEP_BLOCKS, maxit=2, stop_syn=0, stop_crc=0, tb_crc16=1,
                snr_db=1.0, **point["fields"])
    needed = sorted(set(modes) | ({1} if 2 in modes else set()))
    jobs = {}
    for place, harq in enumerate(needed, start=1):
        job = dict(base, harq=harq, place=place,
                   harq_wr=ldpc_vectors.HARQ_WR_ADDR + place * HARQ_STEP)
        if harq == 2:
            job["harq_rd"] = jobs[f"bg{bg}_z{z}{point['tag']}_qm{qm}_h1"]["harq_wr"]
        if harq == 0:
            del job["harq_wr"]
        jobs[f"bg{bg}_z{z}{point['tag']}_qm{qm}_h{harq}"] = job
    shown = [name for name, job in jobs.items() if job["harq"] in modes]
    return jobs, shown


def build_point(jobs, shown, seed):
    """Builds the inputs of each job alone, then runs the jobs in order through one model, so
    that a combining job sees the buffer of the first transmission. Every job takes the same
    seed, so that the retransmission carries the same transport block. The HARQ buffer that a
    job left out of the run has written goes into the memory image of the jobs after it."""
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
    carried = {}
    for name, (initial, descriptors, completions) in built.items():
        memory.data.update(initial)
        status, cpl = model.run(descriptors[-1])
        if status != 0:
            raise RuntimeError(f"model returned {status} for {name}")
        if name not in shown:
            low = jobs[name]["harq_wr"]
            for addr, payload in model.writes:
                for i, byte in enumerate(payload):
                    if low <= addr + i < low + HARQ_STEP:
                        carried[addr + i] = byte
            continue
        completions = completions[:-1] + [ldpc_model.JobModel.pack(cpl, 0, len(descriptors) - 1)]
        results[name] = ({**initial, **carried}, descriptors, completions, list(model.writes),
                         cpl)
    return results


def write_sweep(out, name, seed):
    sweep = SWEEPS[name]
    lines = []
    for point in sweep_points(sweep):
        jobs, shown = sweep_jobs(point, sweep["harq"])
        key = [seed, sum(map(ord, name))] + point["seed"]
        for job, built in build_point(jobs, shown, key).items():
            initial, descriptors, completions, writes, cpl = built
            ldpc_vectors.write_job(out, job, initial, descriptors, completions, writes)
            print(f"{job}: status {cpl.status} cb_done {cpl.cb_done} "
                  f"harq_incomplete {cpl.harq_incomplete} iterations {cpl.iterations}")
        lines.append(" ".join(shown))
    ldpc_vectors.write_file(out / f"{name}.list", "\n".join(lines) + "\n")


def install(built, out):
    """Moves the files of a finished generation into out, leaving alone every file that is
    already there with the same contents, so that a run that reads out while the same test
    is prepared again never sees a file change."""
    out.mkdir(parents=True, exist_ok=True)
    for path in sorted(built.iterdir()):
        target = out / path.name
        if target.is_file() and filecmp.cmp(path, target, shallow=False):
            path.unlink()
        else:
            os.replace(path, target)
    built.rmdir()


def generate(args, out):
    if args.sweep:
        write_sweep(out, args.sweep, args.seed)
        return
    for name in args.cases or list(CASES):
        rng = np.random.default_rng([args.seed, sum(map(ord, name))])
        initial, descriptors, completions, writes, cpl = build_placed(CASES[name], rng)
        ldpc_vectors.write_job(out, name, initial, descriptors, completions, writes)
        print(f"{name}: status {cpl.status} cb_done {cpl.cb_done} tb_crc_ok {cpl.tb_crc_ok} "
              f"cb_crc_all {cpl.cb_crc_all} iterations {cpl.iterations}")


def main():
    parser = argparse.ArgumentParser(description="Write the job vectors of the code-block tests.")
    parser.add_argument("--out", required=True, help="folder of the test's vectors")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sweep", choices=sorted(SWEEPS), help="write the jobs of a loader sweep")
    parser.add_argument("cases", nargs="*", help="case names, all when empty")
    args = parser.parse_args()
    for name in args.cases:
        if name not in CASES:
            parser.error(f"unknown case {name}")
    out = pathlib.Path(args.out)
    out.parent.mkdir(parents=True, exist_ok=True)
    built = pathlib.Path(tempfile.mkdtemp(prefix=f".{out.name}.", dir=out.parent))
    try:
        generate(args, built)
        install(built, out)
    finally:
        shutil.rmtree(built, ignore_errors=True)


if __name__ == "__main__":
    main()
