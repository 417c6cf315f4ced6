#!/usr/bin/env python3
import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "scripts"))
import ldpc_tables  # noqa: E402
import ldpc_vectors  # noqa: E402

SHAPE = ldpc_vectors.SHAPE
FIELDS = ("bg", "z", "kprime", "num_cb", "rv", "qm", "ncb", "offset", "stop_syn", "stop_crc",
          "maxit", "tb_crc16", "layers", "harq", "rd_buf", "wr_buf", "action")
DEFAULTS = dict(bg=1, z=384, num_cb=1, rv=0, qm=2, ncb=0, offset=1, stop_syn=1, stop_crc=0,
                maxit=8, tb_crc16=0, layers=0, harq=0, rd_buf=-1, wr_buf=-1, action="none",
                snr_db=1.0, order=None)


FIXED2 = dict(maxit=2, stop_syn=0, stop_crc=0, snr_db=2.0)

# The 51 lifting sizes of TS 38.212 Table 5.3.2-1
LIFTING_SIZES = sorted({a << j for a in (2, 3, 5, 7, 9, 11, 13, 15) for j in range(8) if a << j <= 384})


def job(**fields):
    spec = dict(DEFAULTS)
    spec.update(fields)
    spec.setdefault("kprime", SHAPE[spec["bg"]]["sys"] * spec["z"])
    return spec


# Reversed rows with the edges of each row reversed as well
def reversed_order(bg, z, layers=0):
    edges = ldpc_tables.edge_words(bg, ldpc_tables.set_index(z))
    rows = layers or SHAPE[bg]["rows"]
    order = []
    for row in reversed(range(rows)):
        order.extend(reversed([i for i, word in enumerate(edges) if word >> 24 == row]))
    return order


def shuffled_order(bg, z, layers, rng):
    edges = ldpc_tables.edge_words(bg, ldpc_tables.set_index(z))
    rows = layers or SHAPE[bg]["rows"]
    order = []
    for row in rng.permutation(rows):
        order.extend(rng.permutation([i for i, word in enumerate(edges) if word >> 24 == row]))
    return [int(i) for i in order]


# Decoder settings of a random job. Partial layers and a shuffled order table each come with
# probability odds, and MAXIT is drawn from the range [low, high) of maxit, or of maxit_no_stop
# when neither stop rule is on. The draws must stay in this order, because the case files of
# every seed depend on it.
def draw_decode(rng, shape, odds, maxit, maxit_no_stop=None):
    stop = int(rng.integers(0, 4))
    layers = 0
    if rng.random() < odds:
        layers = int(rng.integers(4, SHAPE[shape["bg"]]["rows"] + 1))
    order = None
    if rng.random() < odds:
        order = shuffled_order(shape["bg"], shape["z"], layers, rng)
    offset = int(rng.integers(0, 4))
    low, high = maxit if stop or maxit_no_stop is None else maxit_no_stop
    return dict(offset=offset, stop_syn=stop & 1, stop_crc=stop >> 1,
                maxit=int(rng.integers(low, high)), layers=layers, order=order)


# A warm-up job and three jobs behind it, BG1 with no filler and E = Ncb
def loader_floor(group, z, blocks=(1, 3, 2, 3), qm=2):
    return [job(name=f"{group}_{part}", z=z, qm=qm, num_cb=count, e=[66 * z] * count, **FIXED2)
            for part, count in zip(("warm", "a", "b", "c"), blocks)]


# A first transmission and two combining jobs, each reading the buffer the one before wrote
def loader_harq(group, z, first_buf):
    e = [66 * z] * 2
    return [
        job(name=f"{group}_warm", z=z, num_cb=2, e=e, harq=1, wr_buf=first_buf, **FIXED2),
        job(name=f"{group}_a", z=z, num_cb=2, e=e, harq=2, rd_buf=first_buf, wr_buf=first_buf + 1,
            **FIXED2),
        job(name=f"{group}_b", z=z, num_cb=2, e=e, harq=2, rd_buf=first_buf + 1,
            wr_buf=first_buf + 2, **FIXED2),
    ]


# Rate recovery past two laps of the circular buffer at Z = 384, E = Ncb times laps rounded down to
# a multiple of Qm. A HARQ group
# sends one transport block three times, a first transmission and two combining jobs, each reading
# the buffer the one before wrote.
def loader_repeat(group, bg, laps, qm=2, first_buf=None, blocks=(2, 3, 2)):
    e = int(laps * (SHAPE[bg]["cols"] - 2) * 384) // qm * qm
    if first_buf is None:
        return [job(name=f"{group}_{part}", bg=bg, qm=qm, num_cb=count, e=[e] * count, **FIXED2)
                for part, count in zip(("warm", "a", "b"), blocks)]
    return [
        job(name=f"{group}_warm", bg=bg, qm=qm, num_cb=2, e=[e] * 2, harq=1, wr_buf=first_buf,
            tb=group, **FIXED2),
        job(name=f"{group}_a", bg=bg, qm=qm, num_cb=2, e=[e] * 2, harq=2, rd_buf=first_buf,
            wr_buf=first_buf + 1, tb=group, **FIXED2),
        job(name=f"{group}_b", bg=bg, qm=qm, num_cb=2, e=[e] * 2, harq=2, rd_buf=first_buf + 1,
            wr_buf=first_buf + 2, tb=group, **FIXED2),
    ]



# One job of a single code block and the same job with three, each run alone after a clear of
# LOADER_WAIT. K' is K rounded down to whole bytes, which both block counts accept, and E is Ncb
# rounded down to a multiple of Qm. A combining group first writes the buffer that both measured
# jobs read, as a first transmission at RV 0. counts=(3,) leaves out the job of one block, which
# only the tests that subtract its count need. With process set, every job of the group sends the
# same transport block, as the transmissions of one HARQ process do.
def loader_blocks(group, bg, z, qm=2, harq=0, kprime=None, ncb=0, first_buf=0, laps=1, rv=0, counts=(1, 3),
                  process=False):
    k = SHAPE[bg]["sys"] * z
    kprime = kprime or k // 8 * 8
    ncb = ncb or (SHAPE[bg]["cols"] - 2) * z
    e = int(laps * ncb) // qm * qm
    shape = dict(bg=bg, z=z, kprime=kprime, qm=qm, ncb=ncb if ncb != (SHAPE[bg]["cols"] - 2) * z else 0,
                 tb_crc16=1, **FIXED2)
    if process:
        shape["tb"] = group
    jobs = []
    read = -1
    if harq == 2:
        jobs.append(job(name=f"{group}_first", num_cb=3, e=[e] * 3, harq=1, wr_buf=first_buf, **shape))
        read = first_buf
    for part, count, buf in (("one", 1, first_buf + 1), ("three", 3, first_buf + 2)):
        if count in counts:
            jobs.append(job(name=f"{group}_{part}", num_cb=count, e=[e] * count, harq=harq, rv=rv,
                            rd_buf=read, wr_buf=buf if harq else -1, **shape))
    return jobs


# Lifting sizes of the loader sweep: every set index below Z = 128, and one size of each class
# above it (multiples of 128, 320 and 352, the other sizes from 144 to 288)
LOADER_SIZES = (2, 8, 12, 16, 26, 36, 60, 64, 104, 128, 176, 240, 320, 352, 384)


# BG2 at Z = 2 has K = 20, too short for three blocks with their CRC.
def loader_sweep(bg, harq):
    jobs = []
    for index, z in enumerate(LOADER_SIZES):
        if SHAPE[bg]["sys"] * z // 8 * 8 <= 24:
            continue
        qm = (2, 4, 6, 8)[index % 4]
        jobs += loader_blocks(f"harq{harq}bg{bg}z{z}", bg, z, qm, harq, first_buf=100 * bg + 3 * index)
    return jobs


# BG2 with HARQ combining at the lifting sizes where the combining pass used to outlast the decode,
# and their neighbours 128 and 384, at Qm 2 and 8
HARQ_BG2_SIZES = (112, 120, 128, 208, 224, 240, 256, 384)


def loader_harq_bg2(harq):
    jobs = []
    for index, (z, qm) in enumerate((z, qm) for z in HARQ_BG2_SIZES for qm in (2, 8)):
        jobs += loader_blocks(f"harq{harq}bg2z{z}qm{qm}", 2, z, qm, harq, first_buf=3 * index)
    return jobs


# Every lifting size at Qm 2 and 8, without the shapes too short for three blocks with their CRC
def loader_harq_all(bg, harq):
    jobs = []
    index = 0
    for z in LIFTING_SIZES:
        if SHAPE[bg]["sys"] * z // 8 * 8 <= 24:
            continue
        for qm in (2, 8):
            jobs += loader_blocks(f"harq{harq}bg{bg}z{z}qm{qm}", bg, z, qm, harq, first_buf=3 * index)
            index += 1
    return jobs


# Rate recovery of many laps at BG1, Z = 384 and NCB = K - 2Z = 7680. A lap of Ncb - F = K' - 768
# positions, so K' = 776 gives laps of 8 positions and E = Ncb takes 960 of them. Blocks without
# filler at E of 2.5 and 4 times the full buffer follow, where the loader reads each beat Qm times.
LAP_KPRIME = (776, 784, 792, 800, 816, 832, 1024, 1768, 2296, 2504)


def loader_laps():
    jobs = []
    for kprime in LAP_KPRIME:
        for qm in (2, 6, 8) if kprime == 776 else (2, 8) if kprime in (784, 800, 832) else (2,):
            jobs += loader_blocks(f"laps{kprime}qm{qm}", 1, 384, qm, kprime=kprime, ncb=7680)
    for laps in (2.5, 4):
        for qm in (2, 8):
            jobs += loader_blocks(f"laps8448e{int(laps * 100)}qm{qm}", 1, 384, qm, kprime=8448, laps=laps)
    return jobs


# BG2 with HARQ combining and filler at Z = 384 and 256, and the same shapes at K' = K. The wait of
# each block is taken from the job of three blocks.
HARQ_FILLER_CASES = (
    [(384, 776, qm, 0) for qm in (1, 2, 4, 6, 8)] +
    [(384, 1192, 8, rv) for rv in (0, 2)] +
    [(384, 1920, qm, 0) for qm in (1, 2, 4, 6, 8)] +
    [(256, 520, 8, 0)] +
    [(z, 10 * z, qm, 0) for z in (384, 256) for qm in (1, 2, 4, 6, 8)])


def loader_harq_filler():
    jobs = []
    for index, (z, kprime, qm, rv) in enumerate(HARQ_FILLER_CASES):
        jobs += loader_blocks(f"bg2z{z}k{kprime}qm{qm}rv{rv}", 2, z, qm, 2, kprime=kprime, rv=rv,
                              first_buf=3 * index, counts=(3,), process=True)
    return jobs


# The most filler that three blocks with their CRC allow, and no more than half the circular buffer,
# so that E = Ncb stays within two laps. K' is above 2Z and C (K' - 24) a whole number of bytes.
def most_filler_kprime(bg, z, ncb):
    k = SHAPE[bg]["sys"] * z
    low = max(2 * z + 1, k - ncb // 2, 25)
    return -(-low // 8) * 8


# Every lifting size of a graph with the most filler, at Qm 2 and 8 with Ncb = N, and a third point
# with an Ncb drawn between K - 2Z and N, where a small Ncb limits the filler to half of it. The
# redundancy version turns over the points so that each Qm meets all four.
def loader_filler_sweep(bg, harq):
    rng = np.random.default_rng([bg, harq, 4242])
    jobs = []
    index = 0
    for count, z in enumerate(LIFTING_SIZES):
        k = SHAPE[bg]["sys"] * z
        n = (SHAPE[bg]["cols"] - 2) * z
        limited = int(rng.integers(k - 2 * z, n + 1))
        for point, (qm, ncb) in enumerate(((2, 0), (8, 0), ((2, 8)[count % 2], limited))):
            kprime = most_filler_kprime(bg, z, ncb or n)
            if kprime > k:
                continue
            name = f"h{harq}bg{bg}z{z}qm{qm}" + (f"ncb{ncb}" if ncb else "")
            jobs += loader_blocks(name, bg, z, qm, harq, kprime=kprime, ncb=ncb, rv=(count + point) % 4,
                                  first_buf=3 * index, counts=(3,), process=True)
            index += 1
    return jobs


# FIXED CASES
# Z = 384 throughout. BG1 has K = 8448 and N = 25344, BG2 has K = 3840 and N = 19200.
CASES = {
    "single_cb": [
        job(bg=1, e=[25344], snr_db=1.0),
        job(bg=2, e=[19200], snr_db=-1.5),
        job(bg=1, kprime=6000, e=[16000], qm=4, snr_db=1.5),
    ],
    "multi_cb": [
        job(bg=1, num_cb=3, qm=4, e=[25344, 25348, 25340], snr_db=1.0),
        job(bg=2, num_cb=2, e=[19200, 19202], tb_crc16=1, snr_db=-1.5),
        job(bg=1, kprime=8004, num_cb=2, qm=6, e=[24000, 24006], snr_db=1.0),
    ],
    "qm_rv": [
        job(bg=1, kprime=6000, qm=1, rv=1, e=[12001], snr_db=1.0),
        job(bg=2, kprime=3000, qm=4, rv=2, e=[9000], snr_db=2.0),
        job(bg=1, qm=6, rv=3, e=[27000], snr_db=0.0),
        job(bg=2, qm=8, rv=0, e=[16000], snr_db=0.0),
        job(bg=2, kprime=2000, num_cb=2, qm=8, rv=3, e=[8000, 8008], snr_db=3.0),
        job(bg=1, kprime=4000, qm=2, rv=2, e=[10000], snr_db=3.0),
        job(bg=2, kprime=1000, qm=1, rv=3, e=[4001], snr_db=2.0),
        job(bg=1, kprime=2400, qm=8, rv=1, e=[6000], snr_db=5.0),
    ],
    # The window of rv 3 wraps into the systematic part and crosses the filler before E runs out.
    "rv3_filler": [
        job(bg=1, kprime=2000, rv=3, e=[6000], snr_db=4.0),
        job(bg=2, kprime=1200, qm=6, rv=3, e=[3600], snr_db=4.0),
        job(bg=1, kprime=3000, qm=4, rv=3, ncb=20000, e=[7000], snr_db=4.0),
        job(bg=2, kprime=1920, num_cb=2, qm=2, rv=3, ncb=5000, e=[3000, 2998], snr_db=6.0),
    ],
    "long_e": [
        job(bg=2, e=[30000], snr_db=-3.0),
        job(bg=1, qm=4, rv=1, ncb=12000, e=[16000], snr_db=4.0),
        job(bg=1, kprime=1000, qm=2, rv=2, ncb=7680, e=[20000], snr_db=0.0),
    ],
    # Ncb = K - 2Z leaves no parity in the buffer, so the last two jobs cannot converge.
    "limited_ncb": [
        job(bg=1, ncb=15000, rv=2, e=[14000], snr_db=5.0),
        job(bg=2, ncb=6000, rv=1, qm=4, e=[8000], snr_db=3.0),
        job(bg=1, kprime=5000, ncb=7680, rv=0, e=[9000], snr_db=2.0, maxit=2),
        job(bg=2, kprime=3000, ncb=3072, rv=3, qm=6, e=[4200], snr_db=6.0, maxit=2),
    ],
    # One block under several stop rules, then blocks that do not decode.
    "stop_modes": [
        job(bg=1, e=[25344], snr_db=0.3, stop_syn=1, stop_crc=0, llr="shared"),
        job(bg=1, e=[25344], snr_db=0.3, stop_syn=0, stop_crc=1, llr="shared"),
        job(bg=1, e=[25344], snr_db=0.3, stop_syn=1, stop_crc=1, llr="shared"),
        job(bg=1, e=[25344], snr_db=0.3, stop_syn=0, stop_crc=0, maxit=5, llr="shared"),
        job(bg=1, e=[25344], snr_db=0.3, stop_syn=1, maxit=1, llr="shared"),
        job(bg=1, e=[25344], snr_db=0.3, offset=0, llr="shared"),
        job(bg=1, e=[25344], snr_db=0.3, offset=3, llr="shared"),
        job(bg=1, e=[25344], snr_db=0.3, order="reversed", llr="shared"),
        job(bg=1, e=[25344], snr_db=0.3, layers=30, stop_syn=0, maxit=3, llr="shared"),
        job(bg=2, num_cb=2, e=[19200, 19200], snr_db=-1.5, stop_syn=0, stop_crc=1),
        job(bg=2, e=[19200], snr_db=-9.0, stop_syn=1, maxit=6),
        job(bg=2, e=[19200], snr_db=-9.0, stop_crc=1, stop_syn=0, maxit=4, tb_crc16=1),
    ],
    # Both graphs at each lifting-size class: below 128, multiples of 128, 320 and 352, and the
    # other sizes from 144 to 288
    "lifting_classes": [
        job(bg=2, z=352, e=[17600], snr_db=-1.5),
        job(bg=2, z=320, qm=4, rv=2, e=[16000], snr_db=-1.0),
        job(bg=1, z=208, qm=6, e=[13728], snr_db=1.5),
        job(bg=2, z=144, qm=8, rv=1, e=[7200], snr_db=0.0),
        job(bg=1, z=288, rv=3, e=[19008], snr_db=1.0),
        job(bg=2, z=240, qm=1, e=[12000], snr_db=-1.5),
        job(bg=1, z=256, e=[16896], snr_db=1.0),
        job(bg=2, z=128, e=[6400], snr_db=-1.5),
        job(bg=1, z=36, e=[2376], snr_db=1.0),
        job(bg=2, z=16, kprime=152, num_cb=2, e=[800, 800], snr_db=0.0),
    ],
    "unscheduled": [
        job(bg=2, num_cb=3, e=[19200, 0, 19200], snr_db=-1.5),
        job(bg=1, num_cb=2, e=[0, 25344], snr_db=1.0),
        job(bg=2, kprime=1000, num_cb=1, e=[0]),
        job(bg=1, kprime=1000, num_cb=3, e=[3000, 0, 3002], snr_db=3.0),
        job(bg=1, kprime=1004, num_cb=2, e=[0, 3002], snr_db=3.0),
        job(bg=2, kprime=2024, num_cb=4, e=[0, 6000, 0, 6000], snr_db=2.0),
    ],
    # Blocks of a few bytes, so that the bytes of an E = 0 block share an output beat with the
    # decoded blocks around it. The first two jobs are the soak jobs plain1#48 and plain10#21.
    # In the job at Z = 3 every block carries 4 bits, and three E = 0 blocks in a row leave
    # byte 1 to no decoded block.
    "unscheduled_short": [
        job(bg=1, z=7, kprime=48, num_cb=3, rv=3, ncb=145, offset=3, stop_syn=0, maxit=7,
            e=[30, 0, 78], snr_db=6.0),
        job(bg=1, z=10, kprime=94, num_cb=4, rv=2, qm=6, ncb=649, offset=0, maxit=3,
            tb_crc16=1, e=[390, 0, 642, 0], snr_db=6.0),
        job(bg=2, z=3, kprime=28, num_cb=6, e=[90, 0, 0, 0, 90, 90], snr_db=8.0),
        job(bg=2, z=5, kprime=48, num_cb=4, e=[0, 150, 0, 150], snr_db=6.0),
        job(bg=2, z=5, kprime=48, num_cb=4, e=[150, 0, 0, 150], tb_crc16=1, snr_db=6.0),
        job(bg=1, z=10, kprime=120, num_cb=4, e=[600, 600, 0, 600], snr_db=4.0),
        job(bg=1, z=10, kprime=120, num_cb=4, e=[600, 600, 600, 600], tb_crc16=1, snr_db=4.0),
        job(bg=2, z=30, kprime=300, num_cb=4, e=[900, 0, 900, 0], snr_db=4.0),
    ],
    "queues": [
        job(bg=2, kprime=1600, e=[4800], snr_db=3.0),
        job(bg=2, kprime=2000, qm=4, e=[6000], snr_db=3.0),
        job(bg=1, kprime=1200, qm=2, rv=2, e=[4000], snr_db=3.0),
        job(bg=2, kprime=1024, num_cb=2, e=[3000, 3000], snr_db=4.0),
        job(bg=1, kprime=2000, qm=6, e=[6000], snr_db=3.0),
        job(bg=2, kprime=3840, e=[9600], snr_db=2.0),
        job(bg=2, kprime=1200, rv=1, e=[3600], snr_db=3.0),
        job(bg=1, kprime=3000, qm=8, e=[8000], snr_db=6.0),
        job(bg=2, kprime=800, qm=2, e=[2400], snr_db=4.0),
        job(bg=2, kprime=2400, qm=4, rv=3, e=[6400], snr_db=4.0),
        job(bg=1, kprime=1600, qm=1, e=[4800], snr_db=2.0),
        job(bg=2, kprime=1800, num_cb=2, e=[2000, 2400], snr_db=5.0),
    ],
    # The first block decodes for a fixed 20 iterations, so a reset lands inside it.
    "reset_mid": [
        job(bg=1, num_cb=2, e=[25344, 25344], snr_db=-1.0, stop_syn=0, maxit=20),
        job(bg=2, num_cb=2, e=[19200, 19200], snr_db=-1.5),
    ],
    "utilization": [
        job(bg=1, e=[25344], snr_db=-1.0, stop_syn=0, stop_crc=0, maxit=4),
        job(bg=1, e=[25344], snr_db=1.0, stop_syn=0, stop_crc=0, maxit=6),
    ],
    # Groups of back-to-back jobs at two fixed iterations. The first job of a group warms the
    # loader up, and LOADER_WAIT counts from its decode on. The floor and harq groups must read
    # 0, the figures of the other groups are printed.
    "loader": [
        job(name="floor_warm", e=[25344], **FIXED2),
        job(name="floor_a", num_cb=3, e=[25344] * 3, **FIXED2),
        job(name="floor_b", num_cb=2, e=[25344] * 2, **FIXED2),
        job(name="floor_c", num_cb=3, e=[25344] * 3, **FIXED2),
    ],
    "loader_figures": [
        job(name="filler_warm", kprime=6000, num_cb=2, e=[22896] * 2, **FIXED2),
        job(name="filler_a", kprime=6000, num_cb=2, e=[22896] * 2, **FIXED2),
        job(name="filler_b", kprime=6000, num_cb=2, e=[22896] * 2, **FIXED2),
        job(name="smallz_warm", z=32, kprime=704, num_cb=3, e=[2112] * 3, **FIXED2),
        job(name="smallz_a", z=32, kprime=704, num_cb=3, e=[2112] * 3, **FIXED2),
        job(name="smallz_b", bg=2, z=15, kprime=148, num_cb=2, e=[750] * 2, **FIXED2),
        job(name="smallz_c", z=32, kprime=704, num_cb=3, e=[2112] * 3, **FIXED2),
        job(name="repetition_warm", num_cb=2, e=[38016] * 2, **FIXED2),
        job(name="repetition_a", num_cb=2, e=[38016] * 2, **FIXED2),
        job(name="repetition_b", num_cb=2, e=[38016] * 2, **FIXED2),
        job(name="harq_warm", num_cb=2, e=[25344] * 2, harq=1, wr_buf=0, **FIXED2),
        job(name="harq_a", num_cb=2, e=[25344] * 2, harq=2, rd_buf=0, wr_buf=1, **FIXED2),
        job(name="harq_b", num_cb=2, e=[25344] * 2, harq=2, rd_buf=1, wr_buf=2, **FIXED2),
    ],
    # The four-chunk sizes, without and with HARQ combining. BG1 has N = 66Z, so E = Ncb is
    # 23232 at Z = 352 and 21120 at Z = 320.
    "loader_z352": loader_floor("floor352", 352) + loader_harq("harq352", 352, 0),
    "loader_z320": loader_floor("floor320", 320) + loader_harq("harq320", 320, 0),
    "loader_mixed": [
        job(name="floormixed_warm", e=[25344], **FIXED2),
        job(name="floormixed_a", z=352, num_cb=3, e=[23232] * 3, **FIXED2),
        job(name="floormixed_b", num_cb=2, e=[25344] * 2, **FIXED2),
        job(name="floormixed_c", z=352, num_cb=2, e=[23232] * 2, **FIXED2),
        job(name="floormixed_d", num_cb=3, e=[25344] * 3, **FIXED2),
        job(name="floormixed_e", z=352, e=[23232], **FIXED2),
    ],
    # E of 2.5 and 4 times Ncb, so BG1 blocks take 1980 and 3168 input beats and BG2 blocks 1500
    # and 2400. The floor group at Qm = 8 goes first, under the rule for E = Ncb, and two groups
    # at exactly two laps and just past them follow it.
    "loader_repetition": (loader_floor("floorqm8", 384, (1, 3, 2), qm=8) +
                          loader_repeat("repeat200bg1", 1, 2, blocks=(1, 2)) +
                          loader_repeat("repeat205bg1", 1, 2.05, blocks=(1, 2)) +
                          loader_repeat("repeat250bg1", 1, 2.5) +
                          loader_repeat("repeat400bg1", 1, 4) +
                          loader_repeat("repeat250bg2", 2, 2.5) +
                          loader_repeat("repeat400bg2", 2, 4) +
                          loader_repeat("repeat250bg1harq", 1, 2.5, first_buf=0) +
                          loader_repeat("repeat400bg1harq", 1, 4, first_buf=3) +
                          loader_repeat("repeat250bg2harq", 2, 2.5, first_buf=6) +
                          loader_repeat("repeat400bg2harq", 2, 4, first_buf=9) +
                          loader_repeat("repeat250bg1qm8", 1, 2.5, 8, blocks=(1, 2)) +
                          loader_repeat("repeat400bg1qm8", 1, 4, 8, blocks=(1, 2)) +
                          loader_repeat("repeat250bg2qm8", 2, 2.5, 8, blocks=(1, 2)) +
                          loader_repeat("repeat250bg2qm8harq", 2, 2.5, 8, first_buf=12)),
    # At Z = 2 a code block carries 20 output bits, so every job has an even count of blocks.
    "loader_small_z": loader_floor("floorz2", 2, (2, 2, 4, 2)) + loader_floor("floorz16", 16) +
                      loader_floor("floorz36", 36),
    # Measured jobs of one and of three blocks. The harq and plain groups must wait for no block
    # after the first.
    "loader_blocks": (loader_blocks("harq1bg1z16", 1, 16, 4, 1) +
                      loader_blocks("harq2bg2z64", 2, 64, 6, 2, first_buf=3) +
                      loader_blocks("harq2bg1z104", 1, 104, 2, 2, first_buf=6) +
                      loader_blocks("plainbg1z16", 1, 16, 4) +
                      loader_blocks("plainbg2z64", 2, 64, 6) +
                      loader_blocks("plainbg1z104", 1, 104, 2)),
    "loader_sweep_harq1": loader_sweep(1, 1) + loader_sweep(2, 1),
    "loader_sweep_harq2": loader_sweep(1, 2) + loader_sweep(2, 2),
    "loader_laps": loader_laps(),
    "loader_harq_bg2": loader_harq_bg2(1) + loader_harq_bg2(2),
    **{f"loader_harq_all_bg{bg}_harq{harq}": loader_harq_all(bg, harq) for bg in (1, 2) for harq in (0, 1, 2)},
    "loader_harq_filler": loader_harq_filler(),
    **{f"loader_filler_bg{bg}_harq{harq}": loader_filler_sweep(bg, harq) for bg in (1, 2) for harq in (1, 2)},
}


def random_pool(rng, count):
    jobs = []
    for _ in range(count):
        bg = int(rng.choice([1, 2]))
        z = 384
        k = SHAPE[bg]["sys"] * z
        n = (SHAPE[bg]["cols"] - 2) * z
        num_cb = int(rng.choice([1, 1, 2, 3]))
        l_cb = 24 if num_cb > 1 else 0
        while True:
            kprime = int(rng.integers(2 * z + 1 + l_cb, k + 1))
            if (num_cb * (kprime - l_cb)) % 8 == 0:
                break
        qm = int(rng.choice([1, 2, 4, 6, 8]))
        ncb = 0 if rng.random() < 0.6 else int(rng.integers(k - 2 * z, n + 1))
        layers = 0 if rng.random() < 0.8 else int(rng.integers(4, SHAPE[bg]["rows"] + 1))
        e = []
        for _ in range(num_cb):
            if num_cb > 1 and rng.random() < 0.1:
                e.append(0)
            else:
                e.append(qm * int(rng.integers(max(kprime // 2, 64) // qm, 30000 // qm + 1)))
        order = None
        if rng.random() < 0.2:
            order = shuffled_order(bg, z, layers, rng)
        stop = int(rng.integers(0, 4))
        jobs.append(job(bg=bg, z=z, kprime=kprime, num_cb=num_cb, rv=int(rng.integers(0, 4)),
                        qm=qm, ncb=ncb, offset=int(rng.integers(0, 4)), stop_syn=stop & 1,
                        stop_crc=stop >> 1, maxit=int(rng.integers(1, 9)),
                        tb_crc16=int(rng.integers(0, 2)), layers=layers, e=e,
                        snr_db=float(rng.uniform(-2.0, 6.0)), order=order))
    return jobs


# UNSCHEDULED BLOCKS AT RANDOM
# Every job has two or more code blocks, so L_CB = 24, and the output of a block is K' - 24 bits.
# Lengths that are no whole number of bytes need an even count of blocks (a multiple of four for
# a length of 2 mod 4 bits, of eight for an odd one), and a block then ends inside a byte that its
# neighbour shares. No block length is a multiple of 32 bytes, so block boundaries fall anywhere in a beat.
QM = (1, 2, 4, 6, 8)
ZERO_PATTERNS = ("first", "last", "middle", "pair", "all_but_one", "subset")


def unscheduled_mask(rng, num_cb, pattern):
    zero = np.zeros(num_cb, dtype=bool)
    if pattern in ("middle", "pair") and num_cb < 3:
        pattern = "subset"
    if pattern == "first":
        zero[0] = True
    elif pattern == "last":
        zero[-1] = True
    elif pattern == "middle":
        zero[int(rng.integers(1, num_cb - 1))] = True
    elif pattern == "pair":
        first = int(rng.integers(0, num_cb - 1))
        zero[first:first + 2] = True
    elif pattern == "all_but_one":
        zero[:] = True
        zero[int(rng.integers(0, num_cb))] = False
    else:
        while not zero.any() or zero.all():
            zero = rng.random(num_cb) < 0.4
    return pattern, zero


# Z is mostly below 64, because a Z = 384 block takes thousands of cycles per iteration.
def unscheduled_shape(rng):
    for _ in range(1000):
        bg = int(rng.choice([1, 2]))
        roll = rng.random()
        if roll < 0.08:
            z = int(rng.choice([z for z in LIFTING_SIZES if z >= 208]))
        elif roll < 0.25:
            z = int(rng.choice([z for z in LIFTING_SIZES if 64 <= z < 208]))
        else:
            z = int(rng.choice([z for z in LIFTING_SIZES if z < 64]))
        k = SHAPE[bg]["sys"] * z
        n = (SHAPE[bg]["cols"] - 2) * z
        num_cb = int(rng.choice([2, 2, 3, 4, 4, 6, 8] if z < 64 else
                                [2, 3, 4, 4, 6] if z < 208 else [2, 3, 4]))
        whole_bytes = num_cb % 2 == 1 or rng.random() < 0.15
        low = max(2 * z + 1, 25)
        if low > k:
            continue
        for _ in range(200):
            kprime = int(rng.integers(low, k + 1))
            bits = kprime - 24
            total = num_cb * bits
            if total % 8 == 0 and bits % 256 != 0 and (bits % 8 == 0) == whole_bytes and total >= 48:
                break
        else:
            continue
        ncb = 0 if rng.random() < 0.6 else int(rng.integers(k - 2 * z, n + 1))
        return dict(bg=bg, z=z, kprime=kprime, num_cb=num_cb, ncb=ncb,
                    tb_crc16=int(rng.integers(0, 2)))
    raise RuntimeError("no code-block shape found")


def unscheduled_e(rng, shape, qm, zero):
    ncb = shape["ncb"] or (SHAPE[shape["bg"]]["cols"] - 2) * shape["z"]
    low = max(3 * shape["kprime"] // 2, 2 * qm)
    high = max(low + qm, min(2 * ncb, 20000))
    return [0 if off else qm * int(rng.integers(low // qm, high // qm + 1)) for off in zero]


# Iterations set the run time, so a block runs at most four, or three without a stop.
UNSCHEDULED_DECODE = dict(odds=0.1, maxit=(2, 5), maxit_no_stop=(1, 4))


# About one draw in seven is a HARQ process, a first transmission and one or two combining
# retransmissions of one transport block, each with its own unscheduled blocks. With
# HARQ on an E = 0 block is decoded from the soft buffer, so the first transmission writes it
# as zeros and a retransmission combines nothing into it.
def unscheduled_random(rng):
    count = int(rng.integers(30, 61))
    jobs = []
    process = 0
    buffers = 0
    while len(jobs) < count:
        shape = unscheduled_shape(rng)
        if rng.random() < 0.15:
            steps = int(rng.choice([2, 3]))
            snr = float(rng.uniform(1.0, 6.0))
            for step, rv in enumerate((0, 2, 3)[:steps]):
                qm = int(rng.choice(QM))
                pattern, zero = unscheduled_mask(rng, shape["num_cb"], str(rng.choice(ZERO_PATTERNS)))
                jobs.append(job(name=f"harq{process}_step{step}_{pattern}", tb=f"process{process}",
                                qm=qm, rv=rv, harq=1 if step == 0 else 2, rd_buf=buffers - 1 if step else -1,
                                wr_buf=buffers, e=unscheduled_e(rng, shape, qm, zero), snr_db=snr,
                                **shape, **draw_decode(rng, shape, **UNSCHEDULED_DECODE)))
                buffers += 1
            process += 1
        else:
            qm = int(rng.choice(QM))
            pattern, zero = unscheduled_mask(rng, shape["num_cb"], str(rng.choice(ZERO_PATTERNS)))
            jobs.append(job(name=f"plain{len(jobs)}_{pattern}", qm=qm, rv=int(rng.integers(0, 4)),
                            e=unscheduled_e(rng, shape, qm, zero), snr_db=float(rng.uniform(2.0, 8.0)),
                            **shape, **draw_decode(rng, shape, **UNSCHEDULED_DECODE)))
    return jobs


# LLRs of the scheduled code blocks and the transport block that was sent, packed MSB first.
# Jobs that name the same "tb" send the same transport block, as the transmissions of one HARQ
# process do.
def llr_stream(spec, rng, sent_blocks):
    bg, z, kprime, num_cb = spec["bg"], spec["z"], spec["kprime"], spec["num_cb"]
    key = spec.get("tb")
    if key is not None and key in sent_blocks:
        blocks, tb = sent_blocks[key]
    else:
        blocks, tb = ldpc_vectors.transport_block(bg, z, kprime, num_cb, spec["tb_crc16"], rng)
        if key is not None:
            sent_blocks[key] = (blocks, tb)
    parts = []
    for block, e in zip(blocks, spec["e"]):
        if e == 0:
            continue
        sent = ldpc_vectors.rate_match(bg, z, kprime, spec["ncb"], spec["rv"], spec["qm"], e,
                                       ldpc_vectors.encode(bg, z, block))
        parts.append(ldpc_vectors.llr_bytes(sent, rng, spec["snr_db"]))
    stream = np.concatenate(parts) if parts else np.zeros(0, dtype=np.int8)
    return stream, np.packbits(tb)


def write_case(out, jobs, rng):
    out.mkdir(parents=True, exist_ok=True)
    for bg in (1, 2):
        ldpc_vectors.write_bytes(out / f"code_table_bg{bg}.bin", ldpc_tables.code_table(bg))
    shared = {}
    sent_blocks = {}
    lines = []
    for index, spec in enumerate(jobs):
        if len(spec["e"]) != spec["num_cb"] or any(e % spec["qm"] for e in spec["e"]):
            raise ValueError(f"job {index}: E list does not fit num_cb and Qm")
        l_cb = 24 if spec["num_cb"] > 1 else 0
        if spec["num_cb"] * (spec["kprime"] - l_cb) % 8:
            raise ValueError(f"job {index}: the output is no whole number of bytes")
        key = spec.get("llr")
        if key is not None and key in shared:
            llr_name = shared[key]
        else:
            llr_name = f"job{index}.llr"
            stream, sent = llr_stream(spec, rng, sent_blocks)
            ldpc_vectors.write_bytes(out / llr_name, stream.tobytes())
            ldpc_vectors.write_bytes(out / f"job{index}.tb", sent.tobytes())
            if key is not None:
                shared[key] = llr_name
        order = spec["order"]
        if order == "reversed":
            order = reversed_order(spec["bg"], spec["z"], spec["layers"])
        order_name = "-"
        if order is not None:
            order_name = f"job{index}.order"
            ldpc_vectors.write_bytes(out / order_name, np.asarray(order, dtype="<u2").tobytes())
        fields = " ".join(str(spec[f]) for f in FIELDS)
        lines.append(f"{spec.get('name', f'job{index}')} {llr_name} {order_name} {fields} " +
                     " ".join(str(e) for e in spec["e"]))
    ldpc_vectors.write_file(out / "jobs.txt", "\n".join(lines) + "\n")
    return len(lines)


def write_cases(table, description, default_out):
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("--out", default=default_out)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("cases", nargs="*", help="case names, all when empty")
    args = parser.parse_args()
    for name in args.cases or list(table):
        if name not in table:
            parser.error(f"unknown case {name}")
        rng = np.random.default_rng([args.seed, sum(map(ord, name))])
        count = write_case(pathlib.Path(args.out) / name, table[name], rng)
        print(f"{name}: {count} jobs")
    return args


def main():
    parser = argparse.ArgumentParser(description="Write the inputs of the top-level LDPC tests.")
    parser.add_argument("--out", default="build/test/top_ldpc")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--pool", type=int, default=24, help="jobs in the random pool")
    parser.add_argument("cases", nargs="*", help="case names (and random), all when empty")
    args = parser.parse_args()
    names = args.cases or list(CASES) + ["random", "unscheduled_random"]
    for name in names:
        rng = np.random.default_rng([args.seed, sum(map(ord, name))])
        folder = pathlib.Path(args.out) / name
        if name == "random":
            jobs = random_pool(rng, args.pool)
        elif name == "unscheduled_random":
            jobs = unscheduled_random(rng)
            folder = folder / f"seed{args.seed}"
        elif name in CASES:
            jobs = CASES[name]
        else:
            parser.error(f"unknown case {name}")
        count = write_case(folder, jobs, rng)
        print(f"{name}: {count} jobs")


if __name__ == "__main__":
    main()
