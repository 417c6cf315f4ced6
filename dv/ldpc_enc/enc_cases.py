#!/usr/bin/env python3
"""Writes LDPC_ENC jobs, their memory image and their expected codeword bytes for abj_ldpc_enc_tb.

The expected codeword comes from py3gpp (CRC attachment, LDPC encoding and bit selection) with
k0 of 38.212 Table 5.4.2.1-2 computed here, so it does not depend on the C models.
"""
import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "scripts"))
import ldpc_tables  # noqa: E402
import ldpc_vectors  # noqa: E402
from py3gpp.nrDLSCHInfo import getZarray  # noqa: E402
from py3gpp.nrRateMatchLDPC import _rateMatch  # noqa: E402

SYS = {1: 22, 2: 10}
COLS = {1: 68, 2: 52}
K0_FACTOR = {1: (0, 17, 33, 56), 2: (0, 13, 25, 43)}
TABLE_ADDR = {1: 0x0001_0000, 2: 0x0002_0000}
IN_BASE = 0x0010_0000
OUT_BASE = 0x1000_0000
JOB_SPAN = 0x0004_0000
QMS = (1, 2, 4, 6, 8)
LIFTING = sorted(z for sizes in getZarray() for z in sizes)
KILL_EARLY, KILL_LATE = 400, 3000  # cycles from the start of a job to its kill

# Kinds of injected faults, as the testbench numbers them
ERR_NONE, ERR_IN, ERR_OUT, ERR_TABLE = 0, 1, 2, 3
BEAT = 32
SLVERR, DECERR = 2, 3


def k0(bg, z, ncb, rv):
    n = (COLS[bg] - 2) * z
    return (K0_FACTOR[bg][rv] * ncb // n) * z


def bits_to_bytes(bits):
    padded = np.zeros((len(bits) + 7) // 8 * 8, dtype=np.uint8)
    padded[:len(bits)] = bits
    return np.packbits(padded).tobytes()


def pick_kprime(rng, bg, z, num_cb, tb_crc16, low=None):
    """A K' that passes the descriptor checks, or None."""
    l_cb = 24 if num_cb > 1 else 0
    l_tb = 16 if tb_crc16 else 24
    k = SYS[bg] * z
    lowest = max(2 * z + 1, l_cb + 1, low or 0)
    choices = [kp for kp in range(lowest, k + 1)
               if (num_cb * (kp - l_cb)) % 8 == 0 and num_cb * (kp - l_cb) - l_tb >= 8]
    if not choices:
        return None
    return int(rng.choice(choices))


def encode_job(job):
    """Expected codeword bytes and the K' bits of each code block."""
    bg, z, kprime, num_cb = job["bg"], job["z"], job["kprime"], job["num_cb"]
    l_cb = 24 if num_cb > 1 else 0
    n = (COLS[bg] - 2) * z
    ncb = job["ncb"] or n
    payload = np.unpackbits(np.frombuffer(job["payload"], dtype=np.uint8))
    tb = ldpc_vectors.attach_crc(payload, 3 if job["crc16"] else 1)
    g = []
    blocks = []
    for r in range(num_cb):
        part = tb[r * (kprime - l_cb):(r + 1) * (kprime - l_cb)]
        c = ldpc_vectors.attach_crc(part, 2) if num_cb > 1 else part
        blocks.append(c)
        e = job["e0"] if r < job["e_switch"] else job["e1"]
        if e == 0:
            continue
        codeword = ldpc_vectors.encode(bg, z, c)
        d = codeword[2 * z:].astype(int)
        d[kprime - 2 * z:SYS[bg] * z - 2 * z] = -1
        g.append(_rateMatch(d[:ncb], e, k0(bg, z, ncb, job["rv"]), ncb, job["qm"]))
    bits = np.concatenate(g).astype(np.uint8) if g else np.zeros(0, dtype=np.uint8)
    return bits_to_bytes(bits), len(bits), blocks


def new_job(rng, bg, z, num_cb, *, kprime=None, rv=None, qm=None, ncb=None, crc16=None,
            e0=None, e1=None, e_switch=None):
    crc16 = int(rng.integers(2)) if crc16 is None else crc16
    kprime = kprime or pick_kprime(rng, bg, z, num_cb, crc16)
    if kprime is None:
        return None
    n = (COLS[bg] - 2) * z
    k = SYS[bg] * z
    if ncb is None:
        ncb = 0 if rng.random() < 0.6 else int(rng.integers(k - 2 * z, n + 1))
    rv = int(rng.integers(4)) if rv is None else rv
    qm = int(rng.choice(QMS)) if qm is None else qm
    full = ncb or n

    def draw_e():
        pick = rng.random()
        if pick < 0.1:
            return 0
        if pick < 0.3:
            size = int(rng.integers(1, 3 * full))
        else:
            size = int(rng.integers(max(1, full // 3), full + 1))
        return max(qm, size // qm * qm)

    e0 = draw_e() if e0 is None else e0
    e1 = draw_e() if e1 is None else e1
    e_switch = int(rng.integers(num_cb + 1)) if e_switch is None else e_switch
    l_cb = 24 if num_cb > 1 else 0
    l_tb = 16 if crc16 else 24
    a_bytes = (num_cb * (kprime - l_cb) - l_tb) // 8
    return {"bg": bg, "z": z, "kprime": kprime, "ncb": ncb, "num_cb": num_cb, "rv": rv,
            "qm": qm, "crc16": crc16, "e0": e0, "e1": e1, "e_switch": e_switch,
            "payload": rng.integers(0, 256, a_bytes, dtype=np.uint8).tobytes(),
            "kill": -1, "err": ERR_NONE, "err_addr": 0, "err_resp": 0, "err_beats": 1}


def random_z(rng, low=2, high=384):
    return int(rng.choice([z for z in LIFTING if low <= z <= high]))


# CASE SETS
def cases_basic(rng):
    return [new_job(rng, 1, 384, 1, kprime=8448, rv=0, qm=2, ncb=0, crc16=0, e0=25344,
                    e1=25344, e_switch=1),
            new_job(rng, 2, 52, 2, rv=0, qm=2, ncb=0, crc16=0),
            new_job(rng, 1, 20, 3, rv=1, qm=4),
            new_job(rng, 2, 384, 1, rv=2, qm=6)]


def cases_sizes(rng):
    jobs = []
    for z in (2, 3, 15, 36, 64, 104, 128, 144, 208, 240, 320, 384):
        for bg in (1, 2):
            num_cb = int(rng.integers(1, 4))
            job = new_job(rng, bg, z, num_cb)
            if job is None:
                job = new_job(rng, bg, z, 1)
            if job is not None:
                jobs.append(job)
    return jobs


def cases_rate_match(rng):
    jobs = []
    for rv in range(4):
        for qm in QMS:
            bg = 1 + (rv + qm) % 2
            z = random_z(rng, 16, 192)
            jobs.append(new_job(rng, bg, z, int(rng.integers(1, 3)), rv=rv, qm=qm))
    # limited Ncb, filler inside the window, E across the wrap, E not a multiple of 8
    jobs.append(new_job(rng, 1, 96, 2, rv=1, qm=2, ncb=20 * 96, crc16=0, e0=20 * 96 * 2 + 2,
                        e1=1500))
    jobs.append(new_job(rng, 2, 128, 3, rv=3, qm=6, ncb=8 * 128 + 7, e0=6 * 700, e1=6,
                        e_switch=1))
    jobs.append(new_job(rng, 1, 44, 4, rv=2, qm=2, e0=0, e1=1234, e_switch=2))
    jobs.append(new_job(rng, 2, 30, 2, rv=0, qm=4, e0=0, e1=0, e_switch=1))
    return [job for job in jobs if job is not None]


def cases_crc(rng):
    jobs = []
    for crc16 in (0, 1):
        jobs.append(new_job(rng, 1, 160, 1, crc16=crc16))
        jobs.append(new_job(rng, 2, 72, 3, crc16=crc16))
        # K' - 24 below L_TB: the transport-block CRC spans several code blocks
        for z, num_cb in ((15, 5), (13, 8), (11, 6)):
            job = None
            for _ in range(20):
                kprime = pick_kprime(rng, 2, z, num_cb, crc16)
                if kprime is not None and kprime - 24 < (16 if crc16 else 24):
                    job = new_job(rng, 2, z, num_cb, kprime=kprime, crc16=crc16)
                    break
            if job is None:
                job = new_job(rng, 2, z, num_cb, crc16=crc16)
            jobs.append(job)
    return [job for job in jobs if job is not None]


def cases_multi(rng):
    jobs = []
    for _ in range(6):
        bg = int(rng.integers(1, 3))
        jobs.append(new_job(rng, bg, random_z(rng, 64, 384), int(rng.integers(2, 6))))
    return [job for job in jobs if job is not None]


def cases_kill(rng):
    jobs = cases_multi(rng)
    for index, job in enumerate(jobs):
        if index % 2 == 0:
            job["kill"] = int(rng.integers(20, 2500))
    return jobs


def cases_kill_sweep(rng):
    """Short jobs of small blocks, killed every few cycles through the intake and the edge list
    and then at random through the blocks, so that stops land in the one-cycle states of the
    intake, the table reader and the block sequencer. Every fourth job runs to its end, and its
    codeword shows what a stop left behind for the next job."""
    jobs = []
    offsets = list(range(0, KILL_EARLY, 4)) + [int(k) for k in rng.integers(KILL_EARLY, KILL_LATE, 600)]
    for count, offset in enumerate(offsets):
        bg = 1 + count % 2
        job = new_job(rng, bg, 2 if bg == 1 else 4, 8, ncb=0, e0=120, e1=96, e_switch=3)
        job["kill"] = offset if count % 4 != 3 else -1
        jobs.append(job)
    return jobs


def cases_backpressure(rng):
    # A job whose first block sends nothing reaches the rate matcher at once, and waits there
    # while the writer still drains the long job ahead.
    jobs = cases_multi(rng)
    for _ in range(3):
        jobs.append(new_job(rng, 1, 384, 1, kprime=8448, rv=0, qm=2, ncb=0, e0=25344, e1=25344,
                            e_switch=1))
        jobs.append(new_job(rng, 2, 16, 2, e0=0, e1=300, e_switch=1, qm=2))
    return [job for job in jobs if job is not None]


def with_error(rng, job, kind, resp):
    job["err"] = kind
    job["err_resp"] = resp
    if kind == ERR_IN:
        length = len(job["payload"])
    elif kind == ERR_OUT:
        g = sum(job["e0"] if r < job["e_switch"] else job["e1"] for r in range(job["num_cb"]))
        length = (g + 7) // 8
    else:
        length = 4 * (316 if job["bg"] == 1 else 197)
    job["err_offset"] = int(rng.integers(0, max(1, length - 64)))
    return job


def cases_axi_error(rng):
    jobs = []
    for kind in (ERR_IN, ERR_OUT, ERR_TABLE):
        for resp in (SLVERR, DECERR):
            bg = int(rng.integers(1, 3))
            job = new_job(rng, bg, random_z(rng, 64, 256), 2, e0=8000 // 2 * 2, e1=6000,
                          qm=2)
            jobs.append(with_error(rng, job, kind, resp))
            jobs.append(new_job(rng, bg, random_z(rng, 32, 256), 2))
    return [job for job in jobs if job is not None]


def cases_behind(rng):
    """Short multi-block jobs, each started while the job ahead still encodes, so that the
    intake of the waiting job runs ahead of its edge list. The first pairs are shapes that once
    stopped both jobs, and the rest are drawn at random."""
    jobs = []
    shapes = [(2, 8, 80, 4), (2, 6, 60, 6), (2, 4, 40, 12), (1, 8, 71, 24)]
    for z in (16, 32):
        for num_cb in (6, 16):
            shapes.append((2, z, None, num_cb))
    for bg, z, kprime, num_cb in shapes:
        jobs.append(new_job(rng, 2, 8, 1, kprime=72, qm=2, ncb=0, e0=100, e1=100, e_switch=1))
        crc16 = int(rng.integers(2))
        if kprime is None:
            kprime = int(rng.choice([kp for kp in range(max(40, 2 * z + 1), 73)
                                     if (num_cb * (kp - 24)) % 8 == 0]))
        jobs.append(new_job(rng, bg, z, num_cb, kprime=kprime, qm=2, ncb=0, crc16=crc16,
                            e0=200, e1=200, e_switch=1))
    for _ in range(60):
        bg = int(rng.integers(1, 3))
        z = random_z(rng, 2, 64)
        num_cb = int(rng.integers(2, 25))
        qm = int(rng.choice((1, 2, 4)))
        job = new_job(rng, bg, z, num_cb, qm=qm, e0=qm * int(rng.integers(1, 120)),
                      e1=qm * int(rng.integers(1, 120)))
        if job is None:
            job = new_job(rng, bg, z, 2, qm=qm, e0=qm * 50, e1=qm * 60)
        jobs.append(job)
    return [job for job in jobs if job is not None]


def cases_axi_error_data(rng):
    """SLVERR or DECERR on every beat of a whole table read or payload read. The testbench puts
    random data on those beats, which the design must neither use nor check."""
    jobs = []
    for kind in (ERR_TABLE, ERR_IN):
        for resp in (SLVERR, DECERR):
            for bg in (1, 2):
                job = new_job(rng, bg, random_z(rng, 16, 64), int(rng.integers(1, 3)), qm=2,
                              e0=1000, e1=1000)
                job = with_error(rng, job, kind, resp)
                job["err_offset"] = 0
                if kind == ERR_TABLE:
                    job["err_beats"] = (4 * (316 if bg == 1 else 197) + 2 * BEAT - 1) // BEAT
                else:
                    job["err_beats"] = (len(job["payload"]) + 2 * BEAT - 1) // BEAT
                jobs.append(job)
                jobs.append(new_job(rng, bg, random_z(rng, 16, 64), 2, qm=2))
    return [job for job in jobs if job is not None]


def cases_perf(rng):
    return [new_job(rng, 1, 384, 8, kprime=8448, rv=0, qm=2, ncb=0, crc16=0, e0=25344,
                    e1=25344, e_switch=8) for _ in range(2)]


CASES = {"basic": cases_basic, "sizes": cases_sizes, "rate_match": cases_rate_match,
         "crc": cases_crc, "multi": cases_multi, "kill": cases_kill, "kill_sweep": cases_kill_sweep,
         "axi_error": cases_axi_error, "backpressure": cases_backpressure, "perf": cases_perf,
         "behind": cases_behind, "axi_error_data": cases_axi_error_data}


def hex_lines(base, data, width=64):
    return [f"{base + i:x} {data[i:i + width].hex()}\n" for i in range(0, len(data), width)]


def write_set(out, name, seed):
    rng = np.random.default_rng([seed, sum(map(ord, name))])
    jobs = CASES[name](rng)
    out.mkdir(parents=True, exist_ok=True)
    mem = []
    for bg in (1, 2):
        mem += hex_lines(TABLE_ADDR[bg], ldpc_tables.code_table(bg))
    job_lines, expect, blocks = [], [], []
    for index, job in enumerate(jobs):
        in_addr = IN_BASE + index * JOB_SPAN + int(rng.integers(64))
        out_addr = OUT_BASE + index * JOB_SPAN + int(rng.integers(64))
        data, g, cbs = encode_job(job)
        mem += hex_lines(in_addr, job["payload"])
        expect += hex_lines(out_addr, data)
        for r, c in enumerate(cbs):
            blocks.append(f"{index} {r} {bits_to_bytes(c).hex()}\n")
        err_addr = 0
        if job["err"] == ERR_IN:
            err_addr = in_addr + job["err_offset"]
        elif job["err"] == ERR_OUT:
            err_addr = out_addr + job["err_offset"]
        elif job["err"] == ERR_TABLE:
            err_addr = (TABLE_ADDR[job["bg"]] + 32 +
                        4 * (316 if job["bg"] == 1 else 197) *
                        ldpc_tables.set_index(job["z"]) + job["err_offset"])
        if job["err"] != ERR_NONE and job["err_beats"] > 1:
            err_addr = err_addr // BEAT * BEAT
        elif job["err"] != ERR_NONE:
            err_addr = (err_addr + BEAT - 1) // BEAT * BEAT
        fields = [index, job["bg"], job["z"], job["kprime"], job["ncb"], job["num_cb"],
                  job["rv"], job["qm"], job["crc16"], job["e0"], job["e1"], job["e_switch"]]
        job_lines.append(" ".join(str(f) for f in fields) +
                         f" {in_addr:x} {out_addr:x} {len(job['payload'])} {g}"
                         f" {job['kill']} {job['err']} {err_addr:x} {job['err_resp']}"
                         f" {job['err_beats']}\n")
    ldpc_vectors.write_file(out / "mem.txt", "".join(mem))
    ldpc_vectors.write_file(out / "expect.txt", "".join(expect))
    ldpc_vectors.write_file(out / "blocks.txt", "".join(blocks))
    ldpc_vectors.write_file(out / "jobs.txt", "".join(job_lines))
    print(f"{name} seed {seed}: {len(jobs)} jobs in {out}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seeds", type=int, nargs="+", default=[1])
    parser.add_argument("name", choices=sorted(CASES))
    args = parser.parse_args()
    for seed in args.seeds:
        write_set(pathlib.Path(args.out) / args.name / str(seed), args.name, seed)


if __name__ == "__main__":
    main()
