#!/usr/bin/env python3
"""Writes the code blocks of one encoder core test into a build folder."""
import argparse
import functools
import pathlib
import sys

import numpy as np
from py3gpp.nrDLSCHInfo import getZarray
from py3gpp.nrLDPCEncode import _encode, _gen_submat, nrLDPCEncode
from py3gpp.nrRateMatchLDPC import nrRateMatchLDPC

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "scripts"))
import ldpc_tables  # noqa: E402

# STORE LAYOUT (rtl/abj_enc_pkg.sv)
STORE_BITS = 384
EDGE_ROWS = 15
SYS_ROWS = 22
PARITY_ROWS = 46
EDGES_PER_ROW = 22
REC_BITS = 17

SHAPE = {1: {"sys": 22, "rows": 46, "cols": 68}, 2: {"sys": 10, "rows": 42, "cols": 52}}
K0_FACTOR = {1: (0, 17, 33, 56), 2: (0, 13, 25, 43)}
MODULATION = {1: "BPSK", 2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}


def block(bg, z, kprime, rv=0, qm=2, e=None, ncb=0, **extra):
    """One code block. e defaults to the full circular buffer, ncb 0 to the full N."""
    spec = {"bg": bg, "z": z, "kprime": kprime, "rv": rv, "qm": qm, "e": e, "ncb": ncb,
            "rate": 0, "clear_parity": 0, "clear_rm": 0}
    spec.update(extra)
    return spec


# Each case set is a list of jobs, each job a list of code blocks. clear_parity and clear_rm
# kill the job that many cycles into the parity pass or the rate matcher, and the next job
# starts afresh.
SETS = {
    # Every lifting-size set of both base graphs, every rv and Qm, filler in most blocks.
    "bg1": [
        [block(1, 2, 40, rv=0, qm=1)],
        [block(1, 6, 120, rv=1, qm=2, e=300)],
        [block(1, 20, 400, rv=2, qm=4, e=1000)],
        [block(1, 28, 600, rv=3, qm=6, e=1200)],
        [block(1, 36, 700, rv=0, qm=8, e=1600)],
        [block(1, 44, 968, rv=1, qm=1, e=1777)],
        [block(1, 104, 2200, rv=2, qm=2, e=4002)],
        [block(1, 60, 1250, rv=3, qm=4, e=2604)],
        [block(1, 256, 5000, rv=0, qm=6, e=9000)],
        [block(1, 208, 4500, rv=1, qm=8, e=8000)],
        [block(1, 224, 4900, rv=3, qm=6, e=6000)],
        [block(1, 240, 5200, rv=2, qm=4, e=7000)],
    ],
    "bg1_big": [
        [block(1, 384, 8000, rv=0, qm=8, e=20000)],
        [block(1, 320, 7000, rv=1, qm=6, e=13002)],
        [block(1, 352, 7700, rv=2, qm=2, e=9998)],
        [block(1, 288, 6300, rv=3, qm=4, e=12000)],
    ],
    "bg2": [
        [block(2, 2, 16, rv=0, qm=2, e=50)],
        [block(2, 6, 50, rv=1, qm=1, e=199)],
        [block(2, 20, 180, rv=2, qm=4, e=500)],
        [block(2, 28, 250, rv=3, qm=6, e=600)],
        [block(2, 36, 330, rv=0, qm=8, e=880)],
        [block(2, 44, 400, rv=1, qm=2, e=1002)],
        [block(2, 52, 500, rv=2, qm=6, e=1200)],
        [block(2, 60, 560, rv=3, qm=8, e=1400)],
        [block(2, 64, 640, rv=0, qm=4, e=1500)],
        [block(2, 120, 1100, rv=1, qm=1, e=2000)],
    ],
    "bg2_big": [
        [block(2, 384, 3800, rv=0, qm=2, e=8000)],
        [block(2, 352, 3500, rv=3, qm=8, e=10000)],
        [block(2, 320, 3200, rv=2, qm=6, e=9000)],
        [block(2, 208, 2000, rv=1, qm=4, e=5000)],
        [block(2, 240, 2300, rv=0, qm=1, e=7001)],
        [block(2, 288, 2800, rv=3, qm=2, e=6000)],
    ],
    # Limited buffers: filler inside the window, E past 2 Ncb, rv 3 with E below the
    # systematic part and E not a multiple of 8. The last two jobs end the window inside the
    # filler, which no 38.212 buffer does, the second with k0 in the filler.
    "ncb": [
        [block(1, 64, 1300, rv=0, qm=2, ncb=3000, e=7002)],
        [block(1, 64, 1300, rv=3, qm=4, ncb=3000, e=300)],
        [block(1, 96, 2000, rv=1, qm=6, ncb=4500, e=9600)],
        [block(1, 32, 600, rv=2, qm=8, ncb=1500, e=4000)],
        [block(2, 64, 450, rv=1, qm=1, ncb=700, e=2101)],
        [block(2, 64, 450, rv=2, qm=2, ncb=600, e=1500)],
        [block(2, 144, 1200, rv=3, qm=4, ncb=2000, e=4440)],
        [block(2, 384, 3300, rv=3, qm=6, e=1200)],
        [block(1, 384, 8000, rv=3, qm=2, ncb=12000, e=6000)],
        [block(2, 36, 250, rv=1, qm=2, ncb=290, e=1000)],
        [block(2, 64, 450, rv=0, qm=2, ncb=400, e=1500)],
        [block(2, 64, 200, rv=2, qm=2, ncb=300, e=500)],
    ],
    # Jobs of several blocks: two values of E, a block with E = 0, a job with G = 0, and
    # partial beats carried from block to block.
    "concat": [
        [block(1, 64, 1400, rv=0, qm=2, e=1002), block(1, 64, 1400, rv=0, qm=2, e=1004),
         block(1, 64, 1400, rv=0, qm=2, e=1004)],
        [block(2, 104, 1000, rv=2, qm=6, e=2406), block(2, 104, 1000, rv=2, qm=6, e=0),
         block(2, 104, 1000, rv=2, qm=6, e=2412)],
        [block(1, 20, 440, rv=1, qm=1, e=0), block(1, 20, 440, rv=1, qm=1, e=0)],
        [block(2, 16, 150, rv=3, qm=4, e=36), block(2, 16, 150, rv=3, qm=4, e=40),
         block(2, 16, 150, rv=3, qm=4, e=256), block(2, 16, 150, rv=3, qm=4, e=0)],
        [block(1, 384, 8448, rv=0, qm=8, e=25344), block(1, 384, 8448, rv=0, qm=8, e=25352)],
    ],
    # Kill in the parity pass and in the rate matcher, each followed by a clean job.
    "kill": [
        [block(1, 128, 2800, rv=0, qm=4, e=6000, clear_parity=100)],
        [block(1, 128, 2800, rv=0, qm=4, e=6000)],
        [block(2, 128, 1200, rv=1, qm=2, e=4000),
         block(2, 128, 1200, rv=1, qm=2, e=4000, clear_rm=30)],
        [block(2, 128, 1200, rv=1, qm=2, e=4002), block(2, 128, 1200, rv=1, qm=2, e=4002)],
        [block(1, 64, 1400, rv=2, qm=8, e=3000, clear_rm=5)],
        [block(1, 64, 1400, rv=2, qm=8, e=3000)],
    ],
    # Rate 1/3 at BG1 and Z = 384 for every Qm, with no backpressure, then with filler and
    # other redundancy versions.
    "rate": [
        [block(1, 384, 8448, rv=0, qm=qm, e=25344, rate=1) for _ in range(2)]
        for qm in (1, 2, 4, 6, 8)
    ] + [
        [block(1, 384, 8000, rv=rv, qm=qm, e=25344, rate=1)]
        for rv, qm in ((1, 8), (2, 6), (3, 8), (2, 2))
    ],
}


def random_set(seed, jobs):
    rng = np.random.default_rng(seed)
    sizes = {b: [z for z in lifting_sizes() if z <= 128] for b in (1, 2)}
    out = []
    for _ in range(jobs):
        bg = int(rng.integers(1, 3))
        z = int(rng.choice(sizes[bg]))
        kb = SHAPE[bg]["sys"]
        n = (SHAPE[bg]["cols"] - 2) * z
        blocks = []
        for _ in range(int(rng.integers(1, 4))):
            kprime = int(rng.integers(max(2 * z + 1, kb * z - 3 * z), kb * z + 1))
            qm = int(rng.choice([1, 2, 4, 6, 8]))
            ncb = 0 if rng.random() < 0.5 else int(rng.integers(kb * z, n + 1))
            e = qm * int(rng.integers(0 if rng.random() < 0.1 else 1, 3 * n // qm + 2))
            blocks.append(block(bg, z, kprime, rv=int(rng.integers(0, 4)), qm=qm, e=e, ncb=ncb))
        out.append(blocks)
    return out


def lifting_sizes():
    return sorted({z for sizes in getZarray() for z in sizes})


# ENCODING

@functools.lru_cache(maxsize=None)
def submatrices(bg, z):
    # nrLDPCEncode takes the set index from K and picks a wrong set for BG2 at Z <= 64,
    # so its encoder runs here on the base matrix of the set that holds Z.
    matrix = ldpc_tables.base_matrix(bg, ldpc_tables.set_index(z))
    return _gen_submat(matrix, SHAPE[bg]["sys"], z, bg)


def encode(bg, z, message):
    """Codeword columns 0..cols-1 of K bits of message (filler as 0)."""
    word = np.asarray(_encode(message, *submatrices(bg, z)), dtype=np.uint8)
    if bg == 1 or z > 64:
        cbs = message.astype(int).reshape(-1, 1)
        library = nrLDPCEncode(cbs, bg)[:, 0].astype(int)
        if not np.array_equal(library, word[2 * z:].astype(int)):
            raise ValueError(f"BG{bg} Z={z}: nrLDPCEncode disagrees with the set of Z")
    return word


def shifted_edges(bg, z):
    """Records (row, col, shift mod Z) in table order."""
    matrix = ldpc_tables.base_matrix(bg, ldpc_tables.set_index(z))
    return [(r, c, int(matrix[r, c]) % z) for r in range(matrix.shape[0])
            for c in range(matrix.shape[1]) if matrix[r, c] >= 0]


def syndrome_ok(bg, z, word):
    """H c = 0 with rot(x, s)[k] = x[(k + s) mod Z] for the circulant of shift s."""
    check = np.zeros((SHAPE[bg]["rows"], z), dtype=np.uint8)
    for r, c, s in shifted_edges(bg, z):
        check[r] ^= np.roll(word[c * z:(c + 1) * z], -s)
    return not check.any()


def core_structure_ok(bg, z):
    """The parity engine's solve: column 0 of the core in three rows, two shifts equal, the
    other three core columns in two rows each with equal shifts, and rows 0 to 2 in order each
    leave one unknown column."""
    kb = SHAPE[bg]["sys"]
    shifts = {(r, c - kb): s for r, c, s in shifted_edges(bg, z) if r < 4 and kb <= c < kb + 4}
    if any(c >= kb + 4 for r, c, _ in shifted_edges(bg, z) if r < 4):
        return False
    p0 = [shifts[(r, 0)] for r in range(4) if (r, 0) in shifts]
    if len(p0) != 3 or len(set(p0)) > 2:
        return False
    for k in range(1, 4):
        rows = [shifts[(r, k)] for r in range(4) if (r, k) in shifts]
        if len(rows) != 2 or rows[0] != rows[1]:
            return False
    solved = {0}
    for r in range(4):
        unknown = {k for k in range(4) if (r, k) in shifts} - solved
        if len(unknown) > 1 or (r == 3 and unknown):
            return False
        solved |= unknown
    return solved == {0, 1, 2, 3}


# RATE MATCHING

def k0_of(bg, z, ncb, rv):
    n = (SHAPE[bg]["cols"] - 2) * z
    return (K0_FACTOR[bg][rv] * ncb // n) * z


def select(d, ncb, k0, e):
    """38.212 5.4.2.1 on d (filler as -1): positions and bits of e_0..e_(E-1)."""
    positions = []
    bits = []
    k = 0
    while len(bits) < e:
        p = (k0 + k) % ncb
        if d[p] >= 0:
            positions.append(p)
            bits.append(int(d[p]))
        k += 1
    return positions, bits


def interleave(bits, qm):
    """38.212 5.4.2.2: f_(i + j Qm) = e_(i E/Qm + j)."""
    e = len(bits)
    return [bits[(n % qm) * (e // qm) + n // qm] for n in range(e)]


def hex_row(value):
    return f"{value:0{STORE_BITS // 4}x}"


def row_value(bits, garbage=0):
    value = garbage
    for k, b in enumerate(bits):
        value = (value & ~(1 << k)) | (int(b) << k)
    return value


def write_set(name, jobs, out, seed):
    rng = np.random.default_rng(seed)
    out.mkdir(parents=True, exist_ok=True)
    block_lines = []
    job_lines = []
    bank = 0
    count = 0
    for j, job in enumerate(jobs):
        stream = []
        killed = any(b["clear_parity"] or b["clear_rm"] for b in job)
        for i, spec in enumerate(job):
            bg, z, kprime = spec["bg"], spec["z"], spec["kprime"]
            kb = SHAPE[bg]["sys"]
            k = kb * z
            n = (SHAPE[bg]["cols"] - 2) * z
            ncb = spec["ncb"] or n
            e = n if spec["e"] is None else spec["e"]
            qm = spec["qm"]
            if e % qm or not (2 * z < kprime <= k) or ncb > n or ncb <= kprime - 2 * z:
                raise ValueError(f"{name}: block {count} is not a valid code block")

            message = np.zeros(k, dtype=np.uint8)
            message[:kprime] = rng.integers(0, 2, kprime)
            word = encode(bg, z, message)
            if not syndrome_ok(bg, z, word):
                raise ValueError(f"BG{bg} Z={z}: codeword fails the parity check")

            d = word[2 * z:].astype(int)
            d[kprime - 2 * z:k - 2 * z] = -1
            k0 = k0_of(bg, z, ncb, spec["rv"])
            positions, bits = select(d, ncb, k0, e)
            f = interleave(bits, qm)
            if ncb == n and e > 0:
                library = nrRateMatchLDPC(d.reshape(-1, 1), e, spec["rv"], MODULATION[qm], 1)
                if not np.array_equal(library.astype(int), np.asarray(f)):
                    raise ValueError(f"{name}: block {count} differs from nrRateMatchLDPC")
            stream += f
            last_col = max((p + 2 * z) // z for p in positions) if positions else kb + 3

            # Store image: edge rows, systematic columns with junk above Z, parity columns.
            edges = shifted_edges(bg, z)
            recs = [((1 if t + 1 == len(edges) or edges[t + 1][0] != r else 0) << 16) | (c << 9) | s
                    for t, (r, c, s) in enumerate(edges)]
            rows = []
            for er in range(EDGE_ROWS):
                value = int(rng.integers(0, 1 << 62)) << (EDGES_PER_ROW * REC_BITS)
                for slot, rec in enumerate(recs[er * EDGES_PER_ROW:(er + 1) * EDGES_PER_ROW]):
                    value |= rec << (slot * REC_BITS)
                rows.append(value & ((1 << STORE_BITS) - 1))
            for c in range(SYS_ROWS):
                junk = int.from_bytes(rng.bytes(STORE_BITS // 8), "little") & ~((1 << z) - 1)
                rows.append(row_value(word[c * z:(c + 1) * z], junk) if c < kb else junk)
            for p in range(PARITY_ROWS):
                c = kb + p
                rows.append(row_value(word[c * z:(c + 1) * z]) if c < SHAPE[bg]["cols"] else 0)
            ldpc_tables.write_file(out / f"block{count}.hex",
                                   "".join(hex_row(v) + "\n" for v in rows))

            block_lines.append(" ".join(str(v) for v in (
                j, int(i == 0), int(i + 1 == len(job)), bg - 1, z, bank, last_col, ncb, k0,
                kprime - 2 * z, k - 2 * z, e, e // qm, qm, kb, SHAPE[bg]["cols"], spec["rate"],
                spec["clear_parity"], spec["clear_rm"])))
            bank ^= 1
            count += 1

        data = bytearray((len(stream) + 7) // 8)
        for bit_index, b in enumerate(stream):
            data[bit_index // 8] |= b << (7 - bit_index % 8)
        ldpc_tables.write_file(out / f"job{j}.hex", "".join(f"{v:02x}\n" for v in data))
        job_lines.append(f"{len(stream)} {len(data)} {int(killed)}")

    ldpc_tables.write_file(out / "blocks.txt",
                           f"{count}\n" + "".join(line + "\n" for line in block_lines))
    ldpc_tables.write_file(out / "jobs.txt",
                           f"{len(jobs)}\n" + "".join(line + "\n" for line in job_lines))
    print(f"{name}: {len(jobs)} jobs, {count} blocks in {out}")


def check_tables():
    for bg in (1, 2):
        for z in lifting_sizes():
            if not core_structure_ok(bg, z):
                raise SystemExit(f"BG{bg} Z={z}: the core rows do not have the solved structure")


def main():
    parser = argparse.ArgumentParser(description="Write encoder core test cases.")
    parser.add_argument("--out", required=True)
    parser.add_argument("sets", nargs="+")
    args = parser.parse_args()
    check_tables()
    for name in args.sets:
        if name.startswith("random"):
            jobs = random_set(int(name[len("random"):] or 1), 24)
        elif name in SETS:
            jobs = SETS[name]
        else:
            raise SystemExit(f"unknown case set {name}")
        write_set(name, jobs, pathlib.Path(args.out) / name, seed=sum(map(ord, name)))


if __name__ == "__main__":
    main()
