#!/usr/bin/env python3
import collections
import ctypes
import functools
import pathlib
import struct
import subprocess
import sys

import numpy as np
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrCodeBlockSegmentLDPC import nrCodeBlockSegmentLDPC
from py3gpp.nrDLSCHInfo import getCBSInfo, getZarray
from py3gpp.nrLDPCEncode import _encode, _gen_submat, nrLDPCEncode
from py3gpp.nrRateMatchLDPC import _rateMatch, nrRateMatchLDPC

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import ldpc_model  # noqa: E402
import ldpc_tables  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parents[2]
SOURCES = [ROOT / "dv" / "model" / "abj_model_enc.c", ROOT / "dv" / "model" / "abj_model_ldpc.c"]
HEADERS = [ROOT / "dv" / "model" / "abj_model_enc.h", ROOT / "dv" / "model" / "abj_model_ldpc.h"]
BUILD = ROOT / "build" / "encv"
LIBRARY = BUILD / "libabj_model_enc.so"

SHAPE = ldpc_model.SHAPE
OK, DESC_ERROR, SLVERR, DECERR, NO_CODE_TABLE, TABLE_ERROR = 0, 1, 5, 6, 7, 8
EARG, ETABLE, EMEM = -1, -3, -5
DPI_PAYLOAD, DPI_TABLE, DPI_OUT = 8448, 10144, 32768
MODULATION = {1: "BPSK", 2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}
K0_FACTOR = {1: (0, 17, 33, 56), 2: (0, 13, 25, 43)}

TABLE_ADDR = {1: 0x0001_0000, 2: 0x0002_0000}
IN_ADDR = 0x0100_0005
OUT_ADDR = 0x0200_0003

passed = collections.Counter()
failed = collections.Counter()
notes = collections.Counter()


def expect(category, condition, text):
    if condition:
        passed[category] += 1
    else:
        failed[category] += 1
        print(f"FAIL {category}: {text}")


# MODEL LIBRARY

def _load():
    BUILD.mkdir(parents=True, exist_ok=True)
    newest = max(p.stat().st_mtime for p in SOURCES + HEADERS)
    if not LIBRARY.exists() or LIBRARY.stat().st_mtime < newest:
        subprocess.run(["cc", "-std=c99", "-O2", "-Wall", "-Wextra", "-fPIC", "-shared",
                        *map(str, SOURCES), "-o", str(LIBRARY), "-lm"], check=True)
    return ctypes.CDLL(str(LIBRARY))


LIB = _load()


class EncDesc(ctypes.Structure):
    _fields_ = [("bg", ctypes.c_int), ("rv", ctypes.c_int), ("qm", ctypes.c_int),
                ("tb_crc16", ctypes.c_int), ("z", ctypes.c_int), ("kprime", ctypes.c_int),
                ("ncb", ctypes.c_int), ("num_cb", ctypes.c_int), ("e0", ctypes.c_uint32),
                ("e1", ctypes.c_uint32), ("e_switch", ctypes.c_int), ("in_addr", ctypes.c_uint64),
                ("out_addr", ctypes.c_uint64)]


def _u8(array):
    return array.ctypes.data_as(ctypes.POINTER(ctypes.c_uint8))


def parse(desc):
    d = EncDesc()
    LIB.abj_model_enc_parse((ctypes.c_uint8 * 64).from_buffer_copy(desc), ctypes.byref(d))
    return d


def model_segment(desc, payload):
    d = parse(desc)
    blocks = np.zeros(d.num_cb * SHAPE[d.bg]["sys"] * d.z, dtype=np.uint8)
    data = np.frombuffer(payload, dtype=np.uint8).copy()
    status = LIB.abj_model_enc_segment(ctypes.byref(d), _u8(data), _u8(blocks))
    return status, blocks.reshape(d.num_cb, -1)


def model_ldpc(bg, z, edges, block):
    edges = np.ascontiguousarray(edges, dtype=np.uint32)
    block = np.ascontiguousarray(block, dtype=np.uint8)
    codeword = np.zeros(SHAPE[bg]["cols"] * z, dtype=np.uint8)
    status = LIB.abj_model_enc_ldpc(bg, z, edges.ctypes.data_as(ctypes.POINTER(ctypes.c_uint32)),
                                    _u8(block), _u8(codeword))
    return status, codeword


def model_rate_match(bg, z, kprime, ncb, rv, qm, e, d):
    d = np.ascontiguousarray(d, dtype=np.uint8)
    f = np.zeros(max(e, 1), dtype=np.uint8)
    status = LIB.abj_model_enc_rate_match(bg, z, kprime, ncb, rv, qm, ctypes.c_uint32(e), _u8(d),
                                          _u8(f))
    return status, f[:e]


def model_sizes(desc):
    payload, out = ctypes.c_int(), ctypes.c_int()
    status = LIB.abj_model_enc_sizes_dpi(bytes(desc), ctypes.byref(payload), ctypes.byref(out))
    return status, payload.value, out.value


def model_job_dpi(desc, payload, table, table_len=None):
    """DPI entry with arrays of the import sizes, out pre-filled to catch stray writes."""
    payload_array = ctypes.create_string_buffer(bytes(payload), DPI_PAYLOAD)
    table_array = ctypes.create_string_buffer(bytes(table), DPI_TABLE)
    out = ctypes.create_string_buffer(b"\xa5" * DPI_OUT, DPI_OUT)
    status = LIB.abj_model_enc_job_dpi(bytes(desc), payload_array, table_array,
                                       len(table) if table_len is None else table_len, out)
    return status, out.raw


def model_run(desc, payload, edges):
    d = parse(desc)
    g = d.e_switch * d.e0 + (d.num_cb - d.e_switch) * d.e1
    out = np.zeros(max(1, (g + 7) // 8), dtype=np.uint8)
    edges = np.ascontiguousarray(edges, dtype=np.uint32)
    data = np.frombuffer(bytes(payload), dtype=np.uint8).copy()
    status = LIB.abj_model_enc_run(ctypes.byref(d),
                                   edges.ctypes.data_as(ctypes.POINTER(ctypes.c_uint32)),
                                   _u8(data), _u8(out))
    return status, out[:(g + 7) // 8].tobytes()


# DESCRIPTORS

def descriptor(bg, z, kprime, num_cb, e0, e1, e_switch, *, rv=0, qm=2, ncb=0, tb_crc16=0,
               tag=0x1234, opcode=4):
    ctrl = opcode | (bg - 1) << 8 | rv << 9 | qm << 11 | tb_crc16 << 26
    return struct.pack("<IIIIQQIII", ctrl, tag, z | kprime << 16, ncb | num_cb << 16, IN_ADDR,
                       OUT_ADDR, e0, e1, e_switch) + bytes(20)


def patch(desc, offset, value, fmt="<I"):
    desc = bytearray(desc)
    struct.pack_into(fmt, desc, offset, value)
    return bytes(desc)


def set_bits(desc, offset, shift, width, value):
    word = struct.unpack_from("<I", desc, offset)[0]
    mask = (1 << width) - 1
    return patch(desc, offset, (word & ~(mask << shift)) | (value & mask) << shift)


def e_split(g, qm, num_cb):
    """E0, E1 and E_SWITCH of 38.212 section 5.4.2.1 with one layer."""
    symbols = g // qm
    return qm * (symbols // num_cb), qm * -(-symbols // num_cb), num_cb - symbols % num_cb


def payload_bits(kprime, num_cb, tb_crc16):
    return num_cb * (kprime - (24 if num_cb > 1 else 0)) - (16 if tb_crc16 else 24)


# REFERENCES

@functools.lru_cache(maxsize=None)
def code_table(bg):
    return ldpc_tables.code_table(bg)


@functools.lru_cache(maxsize=None)
def set_edges(bg, z):
    edges = ldpc_tables.edge_words(bg, ldpc_tables.set_index(z))
    edges.setflags(write=False)
    return edges


def py3gpp_set(bg, k):
    """Set index that nrLDPCEncode takes: it derives Kb from K for BG2."""
    if bg == 1:
        kb = 22
    else:
        kb = 10 if k > 640 else 9 if k > 560 else 8 if k > 192 else 6
    return min((kb * size, index) for index, sizes in enumerate(getZarray())
               for size in sizes if kb * size >= k)[1]


def encode_with_matrix(bg, z, matrix, block):
    """py3gpp's encoder core with a given base matrix, filler as 0."""
    message = np.where(block < 0, 0, block).astype(int)
    codeword = np.asarray(_encode(message, *_gen_submat(matrix, SHAPE[bg]["sys"], z, bg)),
                          dtype=np.int8)
    codeword[:len(block)][block < 0] = -1
    return codeword[2 * z:]


def syndrome_ok(bg, z, edges, codeword):
    check = np.zeros((SHAPE[bg]["rows"], z), dtype=np.uint8)
    for word in edges:
        row, col, shift = int(word >> 24 & 0x3F), int(word >> 16 & 0x7F), int(word & 0x1FF) % z
        check[row] ^= np.roll(codeword[col * z:(col + 1) * z], -shift)
    return not check.any()


def reference_blocks(b, bg, z, kprime, num_cb):
    """Code blocks from nrCRCEncode, filler -1 as py3gpp writes them."""
    k = SHAPE[bg]["sys"] * z
    per_cb = kprime - (24 if num_cb > 1 else 0)
    blocks = -np.ones((k, num_cb), dtype=int)
    for r in range(num_cb):
        part = b[r * per_cb:(r + 1) * per_cb]
        blocks[:kprime, r] = nrCRCEncode(part, "24B")[:, 0] if num_cb > 1 else part
    return blocks


def k0_of(bg, z, ncb, rv):
    n = (SHAPE[bg]["cols"] - 2) * z
    return (K0_FACTOR[bg][rv] * ncb // n) * z


def select_bits(d, filler, k0, ncb, e):
    """38.212 5.4.2.1: e_k is d at the k-th position of k0, k0 + 1, ... (mod Ncb) that is not
    <NULL>."""
    laps = e // max(1, ncb - int(filler[:ncb].sum())) + 2
    positions = (k0 + np.arange(laps * ncb)) % ncb
    positions = positions[~filler[positions]]
    return np.asarray(d)[positions[:e]]


def interleave(e_bits, qm):
    """38.212 5.4.2.2: f_(i + j*Qm) = e_(i*E/Qm + j)."""
    e = len(e_bits)
    f = np.zeros(e, dtype=np.uint8)
    i = np.arange(qm)[:, None]
    j = np.arange(e // qm)[None, :]
    f[(i + j * qm).ravel()] = np.asarray(e_bits)[(i * (e // qm) + j).ravel()]
    return f


# ONE JOB AGAINST THE REFERENCES

def check_job(name, bg, z, kprime, num_cb, g, *, rv, qm, ncb=0, tb_crc16=0, rng, e_list=None,
              standard=False):
    k = SHAPE[bg]["sys"] * z
    n = (SHAPE[bg]["cols"] - 2) * z
    full = ncb in (0, n)
    if e_list is None:
        if g % qm:
            raise ValueError(f"{name}: G {g} is no multiple of Qm {qm}")
        e0, e1, e_switch = e_split(g, qm, num_cb)
    else:
        e0, e1, e_switch = e_list
        g = e_switch * e0 + (num_cb - e_switch) * e1
    e_of = [e0 if r < e_switch else e1 for r in range(num_cb)]
    desc = descriptor(bg, z, kprime, num_cb, e0, e1, e_switch, rv=rv, qm=qm, ncb=ncb,
                      tb_crc16=tb_crc16)
    a_len = payload_bits(kprime, num_cb, tb_crc16)
    a = rng.integers(0, 2, a_len)
    payload = np.packbits(a).tobytes()
    edges = set_edges(bg, z)
    label = (f"{name}: BG{bg} Z {z} K' {kprime} C {num_cb} rv {rv} Qm {qm} Ncb {ncb or n} "
             f"E {e0}/{e1} from {e_switch}")

    status, payload_bytes, out_bytes = model_sizes(desc)
    expect("sizes", status == OK and payload_bytes == a_len // 8 and out_bytes == (g + 7) // 8,
           f"{label}: sizes {status} {payload_bytes} {out_bytes}")

    # CRC attachment
    b = nrCRCEncode(a, "16" if tb_crc16 else "24A")[:, 0]
    status, blocks = model_segment(desc, payload)
    per_cb = kprime - (24 if num_cb > 1 else 0)
    model_b = np.concatenate([blocks[r, :per_cb] for r in range(num_cb)])
    expect("crc", status == OK and np.array_equal(model_b, b), f"{label}: transport-block CRC")
    reference = reference_blocks(b, bg, z, kprime, num_cb)
    if num_cb > 1:
        for r in range(num_cb):
            expect("crc", np.array_equal(blocks[r, per_cb:kprime], reference[per_cb:kprime, r]),
                   f"{label}: CRC24B of block {r}")

    # Segmentation
    if standard:
        segmented = nrCodeBlockSegmentLDPC(b, bg)
        expect("segmentation", segmented.shape == (k, num_cb), f"{label}: py3gpp gives {segmented.shape}")
        if segmented.shape == (k, num_cb):
            reference = segmented
    filler_ok = bool((reference[kprime:] == -1).all() and (reference[:kprime] >= 0).all())
    same = np.array_equal(np.where(reference < 0, 0, reference).T, blocks)
    expect("segmentation", filler_ok and same and not blocks[:, kprime:].any(),
           f"{label}: code blocks ({'nrCodeBlockSegmentLDPC' if standard else 'nrCRCEncode'})")

    # LDPC encoding. For BG2 with K = 10Z <= 640, nrLDPCEncode takes its set index from K and
    # not from Z (38.212 section 5.3.2), so py3gpp's encoder core is given the set of Z there.
    deviates = py3gpp_set(bg, k) != ldpc_tables.set_index(z)
    if deviates:
        matrix = ldpc_tables.base_matrix(bg, ldpc_tables.set_index(z))
        coded = np.stack([encode_with_matrix(bg, z, matrix, reference[:, r]) for r in range(num_cb)],
                         axis=1)
        try:
            theirs = nrLDPCEncode(reference, bg)
            for r in range(num_cb):
                systematic = np.where(reference[:2 * z, r] < 0, 0, reference[:2 * z, r])
                word = np.concatenate([systematic, np.where(theirs[:, r] < 0, 0, theirs[:, r])])
                if not syndrome_ok(bg, z, edges, word.astype(np.uint8)):
                    notes["blocks where nrLDPCEncode takes another set and fails H c = 0"] += 1
        except ValueError:
            notes["jobs where nrLDPCEncode raises on the set it takes"] += 1
        category = "ldpc (py3gpp core, set of Z)"
    else:
        coded = nrLDPCEncode(reference, bg)
        category = "ldpc (nrLDPCEncode)"
    codewords = []
    for r in range(num_cb):
        status, codeword = model_ldpc(bg, z, edges, blocks[r])
        codewords.append(codeword)
        expect("parity check", status == OK and syndrome_ok(bg, z, edges, codeword),
               f"{label}: block {r} fails H c = 0")
        d = codeword[2 * z:]
        ref = coded[:, r]
        fill = ref < 0
        expect(category, np.array_equal(np.flatnonzero(fill), np.arange(kprime - 2 * z, k - 2 * z))
               and not d[fill].any() and np.array_equal(d[~fill], ref[~fill]),
               f"{label}: codeword of block {r}")

    # Bit selection written here, per block
    filler = np.zeros(n, dtype=bool)
    filler[kprime - 2 * z:k - 2 * z] = True
    ncb_value = ncb or n
    k0 = k0_of(bg, z, ncb_value, rv)
    own = [interleave(select_bits(cw[2 * z:], filler, k0, ncb_value, e), qm)
           for cw, e in zip(codewords, e_of)]
    for r in range(num_cb):
        status, f = model_rate_match(bg, z, kprime, ncb, rv, qm, e_of[r], codewords[r][2 * z:])
        expect("bit selection (model)", status == OK and np.array_equal(f, own[r]),
               f"{label}: rate matching of block {r}")
        if full and e_of[r]:
            one = _rateMatch(coded[:, r], e_of[r], k0, n, qm).astype(np.uint8)
            expect("bit selection (py3gpp)", np.array_equal(own[r], one),
                   f"{label}: own selection against _rateMatch, block {r}")
    own_bits = np.concatenate(own)

    # Rate matching and the job's bytes
    split = e_split(g, qm, num_cb)
    standard_e = [split[0] if r < split[2] else split[1] for r in range(num_cb)] == e_of
    if full and standard_e:
        matched = nrRateMatchLDPC(coded, g, rv, MODULATION[qm], 1).astype(np.uint8)
        expect("bit selection (py3gpp)", np.array_equal(own_bits, matched),
               f"{label}: own selection against nrRateMatchLDPC")
        category = "rate matching (nrRateMatchLDPC)"
    else:
        matched = own_bits
        category = "rate matching (own selection)"
    if (g + 7) // 8 <= DPI_OUT and a_len // 8 <= DPI_PAYLOAD:
        status, raw = model_job_dpi(desc, payload, code_table(bg))
        path = "DPI"
        expect("job bytes", raw[(g + 7) // 8:] == b"\xa5" * (DPI_OUT - (g + 7) // 8),
               f"{label}: DPI wrote past ceil(G/8)")
    else:
        status, raw = model_run(desc, payload, edges)
        path = "abj_model_enc_run"
    bits = np.unpackbits(np.frombuffer(raw[:(g + 7) // 8], dtype=np.uint8))
    expect(category, status == OK and np.array_equal(bits[:g], matched) and not bits[g:].any(),
           f"{label}: {path} codeword bytes")
    notes[f"jobs through {path}"] += 1
    if deviates:
        notes["jobs on a BG2 set that nrLDPCEncode does not take"] += 1


# CASES

def lifting_sizes():
    """Smallest, a middle and the largest size of every set of 38.212 Table 5.3.2-1."""
    chosen = []
    for sizes in getZarray():
        chosen.append((sizes[0], sizes[len(sizes) // 2], sizes[-1]))
    return chosen


def random_kprime(bg, z, num_cb, tb_crc16, rng, low=None):
    k = SHAPE[bg]["sys"] * z
    l_cb = 24 if num_cb > 1 else 0
    low = max(2 * z + 1, l_cb + 1) if low is None else low
    for _ in range(1000 if low <= k else 0):
        kprime = int(rng.integers(low, k + 1))
        bits = num_cb * (kprime - l_cb)
        if bits % 8 == 0 and bits - (16 if tb_crc16 else 24) >= 8:
            return kprime
    return None


def job_g(bg, z, kprime, num_cb, qm, rng, scale=None):
    n = (SHAPE[bg]["cols"] - 2) * z
    scale = rng.uniform(0.3, 2.6) if scale is None else scale
    g = int(num_cb * n * scale) // qm * qm
    while g // qm % num_cb == 0 and num_cb > 1:
        g += qm
    return max(g, qm)


def run_lifting_sweep(rng):
    count = 0
    for bg in (1, 2):
        for i_ls, sizes in enumerate(lifting_sizes()):
            for z in sizes:
                for num_cb in (1, 2):
                    tb_crc16 = int(rng.integers(0, 2))
                    kprime = random_kprime(bg, z, num_cb, tb_crc16, rng)
                    if kprime is None:
                        continue
                    rv, qm = int(rng.integers(0, 4)), int(rng.choice([1, 2, 4, 6, 8]))
                    g = job_g(bg, z, kprime, num_cb, qm, rng)
                    check_job("lifting sizes", bg, z, kprime, num_cb, g, rv=rv, qm=qm,
                              tb_crc16=tb_crc16, rng=rng)
                    count += 1
    return count


def run_rv_qm_sweep(rng):
    count = 0
    setups = {1: ((36, 296, 3), (104, None, 2), (384, 8448, 1)),
              2: ((96, 200, 3), (208, None, 2), (384, 3840, 1))}
    for bg in (1, 2):
        for z, kprime, num_cb in setups[bg]:
            for rv in range(4):
                for qm in (1, 2, 4, 6, 8):
                    k = kprime or random_kprime(bg, z, num_cb, 0, rng)
                    g = job_g(bg, z, k, num_cb, qm, rng)
                    check_job("rv and Qm", bg, z, k, num_cb, g, rv=rv, qm=qm, rng=rng)
                    count += 1
    return count


def run_standard_segmentation(rng):
    """Transport blocks whose C and K' are those of 38.212 section 5.2.2."""
    count = 0
    targets = {1: (300, 1200, 4000, 8424, 9000, 20000, 30000, 60000),
               2: (40, 180, 400, 600, 1500, 3800, 5000, 12000)}
    for bg in (1, 2):
        for target in targets[bg]:
            for a_len in range(target // 8 * 8, target // 8 * 8 + 4000, 8):
                tb_crc16 = int(a_len <= 3824)
                b_len = a_len + (16 if tb_crc16 else 24)
                info = getCBSInfo(b_len, bg)
                num_cb, z, l_cb = int(info["C"]), int(info["Zc"]), int(info["Lcb"])
                if (b_len + num_cb * l_cb) % num_cb:
                    continue
                kprime = (b_len + num_cb * l_cb) // num_cb
                if kprime < 2 * z + 1:
                    continue
                rv, qm = int(rng.integers(0, 4)), int(rng.choice([2, 4, 6, 8]))
                scale = 0.35 if num_cb > 3 else None
                g = job_g(bg, z, kprime, num_cb, qm, rng, scale)
                check_job("38.212 segmentation", bg, z, kprime, num_cb, g, rv=rv, qm=qm,
                          tb_crc16=tb_crc16, rng=rng, standard=True)
                count += 1
                break
    return count


def run_limited_ncb(rng):
    count = 0
    for bg, z in ((1, 12), (1, 120), (2, 36), (2, 144)):
        k = SHAPE[bg]["sys"] * z
        n = (SHAPE[bg]["cols"] - 2) * z
        for ncb in (k - 2 * z, (k - 2 * z + n) // 2, n - z):
            for rv in range(4):
                qm = int(rng.choice([1, 2, 4, 6, 8]))
                num_cb = 2
                kprime = random_kprime(bg, z, num_cb, 1, rng)
                scale = float(rng.choice([0.5, 1.3, 3.7])) * ncb / n
                g = job_g(bg, z, kprime, num_cb, qm, rng, scale)
                check_job("limited Ncb", bg, z, kprime, num_cb, g, rv=rv, qm=qm, ncb=ncb,
                          tb_crc16=1, rng=rng)
                count += 1
    return count


def run_edge_cases(rng):
    count = 0

    # k0 of rv 1 inside the filler, E over many laps, K' at its limits, A = 8, odd G
    for bg, z, kprime, num_cb, g, rv, qm, ncb, crc16 in (
            (1, 36, 304, 1, 4000, 1, 2, 0, 0), (1, 36, 304, 1, 5000, 1, 2, 20 * 36, 0),
            (1, 2, 40, 1, 400, 2, 1, 0, 1), (1, 8, 27, 8, 3000, 3, 4, 0, 1),
            (1, 13, 27, 8, 1001, 2, 1, 0, 1), (1, 64, 22 * 64, 3, 14010, 0, 6, 0, 0),
            (2, 16, 33, 8, 999, 1, 1, 0, 0), (2, 3, 24, 1, 96, 3, 8, 0, 1),
            (1, 2, 32, 1, 24, 0, 8, 0, 0), (1, 2, 24, 1, 24, 2, 2, 0, 1)):
        check_job("edge cases", bg, z, kprime, num_cb, g, rv=rv, qm=qm, ncb=ncb, tb_crc16=crc16,
                  rng=rng)
        count += 1

    # Code blocks that send no bit, and a job with none at all
    for bg, z, kprime, num_cb, e_list, qm in ((1, 16, 200, 3, (0, 480, 2), 2),
                                              (2, 40, 240, 4, (300, 0, 2), 6),
                                              (1, 16, 200, 3, (0, 0, 3), 4),
                                              (2, 40, 240, 4, (0, 7, 4), 2)):
        check_job("edge cases", bg, z, kprime, num_cb, 0, rv=1, qm=qm, rng=rng, e_list=e_list)
        count += 1
    return count


# CODE TABLE AS THE SOURCE OF THE SHIFTS

def run_table_cases(rng):
    for bg, z in ((1, 52), (2, 120), (1, 384)):
        i_ls = ldpc_tables.set_index(z)
        k = SHAPE[bg]["sys"] * z
        edges = ldpc_tables.edge_words(bg, i_ls).copy()
        matrix = ldpc_tables.base_matrix(bg, i_ls).copy()
        block = rng.integers(0, 2, k).astype(np.uint8)
        _, original = model_ldpc(bg, z, edges, block)

        # Systematic edges of a core row and of an extension row take new shift values
        changed = [e for e, w in enumerate(edges) if (w >> 16 & 0x7F) < SHAPE[bg]["sys"] and
                   (w >> 24 & 0x3F) in (1, 7)][:4]
        for e in changed:
            row, col = int(edges[e] >> 24 & 0x3F), int(edges[e] >> 16 & 0x7F)
            value = (int(edges[e] & 0x1FF) + 1 + int(rng.integers(0, z - 1))) % z
            edges[e] = (edges[e] & ~np.uint32(0x1FF)) | np.uint32(value)
            matrix[row, col] = value
        status, codeword = model_ldpc(bg, z, edges, block)
        reference = encode_with_matrix(bg, z, matrix, block.astype(int))
        expect("code table", status == OK and np.array_equal(codeword[2 * z:], reference) and
               not np.array_equal(codeword, original),
               f"BG{bg} Z {z}: systematic shifts of the table changed, py3gpp core")

        # Core shifts: P_A in rows 0 and 3 and P_B of 38.212's double-diagonal structure
        kb = SHAPE[bg]["sys"]
        p_b_row = 1 if bg == 1 else 2
        value_a, value_b = (int(v) for v in rng.integers(0, z, 2))
        for e, w in enumerate(edges):
            row, col = int(w >> 24 & 0x3F), int(w >> 16 & 0x7F)
            if col == kb and row in (0, 3, p_b_row):
                value = value_b if row == p_b_row else value_a
                edges[e] = (w & ~np.uint32(0x1FF)) | np.uint32(value)
                matrix[row, col] = value
        status, codeword = model_ldpc(bg, z, edges, block)
        reference = encode_with_matrix(bg, z, matrix, block.astype(int))
        expect("code table", status == OK and np.array_equal(codeword[2 * z:], reference) and
               syndrome_ok(bg, z, edges, codeword),
               f"BG{bg} Z {z}: core shifts {value_a} and {value_b}, py3gpp core")

        # V past Z wherever 9 bits allow, the same code after V mod Z
        raised = edges.copy()
        for e, w in enumerate(raised):
            value = int(w & 0x1FF)
            raised[e] = (w & ~np.uint32(0x1FF)) | np.uint32(value + (511 - value) // z * z)
        status, codeword_raised = model_ldpc(bg, z, raised, block)
        expect("code table", status == OK and np.array_equal(codeword_raised, codeword) and
               not np.array_equal(raised, edges), f"BG{bg} Z {z}: V raised by multiples of Z")

    # Tables the encoder cannot use
    z = 24
    edges = ldpc_tables.edge_words(1, ldpc_tables.set_index(z)).copy()
    block = np.zeros(22 * z, dtype=np.uint8)
    extension = [e for e, w in enumerate(edges) if (w >> 24 & 0x3F) == 10 and (w >> 16 & 0x7F) == 32][0]
    for name, word in (("row 46", 46 << 24), ("column 68", 68 << 16),
                       ("extension column in another row", (edges[extension] & 0xFF00FFFF) | 33 << 16)):
        bad = edges.copy()
        bad[extension] = word
        status, _ = model_ldpc(1, z, bad, block)
        expect("code table", status == ETABLE, f"edge word with {name}: status {status}")

    # Column 22 left in rows 0 and 3 only, with equal shifts, so the core rows sum to 0
    singular = edges.copy()
    moved = [e for e, w in enumerate(singular) if (w >> 24 & 0x3F) == 1 and (w >> 16 & 0x7F) == 22][0]
    used = {int(w >> 16 & 0x7F) for w in singular if (w >> 24 & 0x3F) == 1}
    free = min(set(range(22)) - used)
    singular[moved] = (singular[moved] & 0xFF00FFFF) | free << 16
    status, _ = model_ldpc(1, z, singular, block)
    expect("code table", status == ETABLE, f"singular core: status {status}")


# DESCRIPTOR CHECKS AND DPI RETURNS

def run_descriptor_checks(rng):
    bg, z, kprime, num_cb, qm = 1, 12, 264, 3, 4
    e0, e1, e_switch = 600, 604, 1
    base = descriptor(bg, z, kprime, num_cb, e0, e1, e_switch, qm=qm)
    table = ldpc_tables.code_table(bg)
    payload = np.packbits(rng.integers(0, 2, payload_bits(kprime, num_cb, 0))).tobytes()
    status, reference = model_job_dpi(base, payload, table)
    expect("descriptor", status == OK, f"base descriptor: status {status}")

    def small(z_value, kprime_value, cbs, bg_value=1, crc16=0):
        return descriptor(bg_value, z_value, kprime_value, cbs, 8, 8, cbs, qm=2, tb_crc16=crc16)

    errors = {
        "opcode 0": set_bits(base, 0, 0, 8, 0),
        "opcode 1": set_bits(base, 0, 0, 8, 1),
        "opcode 5": set_bits(base, 0, 0, 8, 5),
        "IN_ADDR bit 48": patch(base, 0x14, 1 << 16),
        "OUT_ADDR bit 63": patch(base, 0x1C, 1 << 31),
        "Z 0": set_bits(base, 8, 0, 9, 0),
        "Z 17": set_bits(base, 8, 0, 9, 17),
        "Z 385": set_bits(base, 8, 0, 9, 385),
        "NUM_CB 0": set_bits(base, 12, 16, 8, 0),
        "K' 2Z": set_bits(base, 8, 16, 14, 24),
        "K' above K": set_bits(base, 8, 16, 14, 22 * 12 + 8),
        "NCB below K - 2Z": set_bits(base, 12, 0, 16, 20 * 12 - 1),
        "NCB above N": set_bits(base, 12, 0, 16, 66 * 12 + 1),
        "B not whole bytes": set_bits(base, 8, 16, 14, 263),
        "E_SWITCH above NUM_CB": set_bits(base, 0x28, 0, 8, 4),
        "E0 not a multiple of QM": set_bits(base, 0x20, 0, 24, 602),
        "E1 not a multiple of QM": set_bits(base, 0x24, 0, 24, 606),
        "E1 with E_SWITCH 0": set_bits(set_bits(base, 0x28, 0, 8, 0), 0x24, 0, 24, 2),
        "A 0 with CRC24A": small(2, 24, 1),
        "A 0 with CRC16": small(2, 16, 1, crc16=1),
        "K' 24 with two code blocks": small(8, 24, 2),
        "K' 20 with two code blocks, BG2": small(2, 20, 2, 2),
    }
    for qm_bad in (0, 3, 5, 7, 9, 15):
        errors[f"QM {qm_bad}"] = set_bits(base, 0, 11, 4, qm_bad)
    for name, desc in errors.items():
        status, payload_bytes, out_bytes = model_sizes(desc)
        job, raw = model_job_dpi(desc, payload, table)
        expect("descriptor", status == DESC_ERROR and job == DESC_ERROR and
               (payload_bytes, out_bytes) == (0, 0) and raw == b"\xa5" * DPI_OUT,
               f"{name}: sizes {status}, job {job}")

    # Limits and reserved fields, all accepted
    limits = {
        "NCB = K - 2Z": set_bits(base, 12, 0, 16, 20 * 12),
        "NCB = N": set_bits(base, 12, 0, 16, 66 * 12),
        "K' = 2Z + 1 with eight code blocks and A = 8": descriptor(1, 13, 27, 8, 8, 8, 8, qm=2,
                                                                   tb_crc16=1),
        "K' = K": set_bits(base, 8, 16, 14, 22 * 12),
        "A = 8 with CRC24A": small(2, 32, 1),
        "A = 8 with CRC16": small(2, 24, 1, crc16=1),
        "E0 odd with E_SWITCH 0": set_bits(set_bits(base, 0x28, 0, 8, 0), 0x20, 0, 24, 3),
        "E1 odd with E_SWITCH = NUM_CB": set_bits(set_bits(base, 0x28, 0, 8, 3), 0x24, 0, 24, 5),
        "E_SWITCH = NUM_CB": set_bits(base, 0x28, 0, 8, 3),
        "Z 384": descriptor(1, 384, 8448, 1, 8, 8, 1, qm=8),
    }
    for name, desc in limits.items():
        status, _, _ = model_sizes(desc)
        expect("descriptor", status == OK, f"{name}: status {status}")

    # Fields that LDPC_ENC ignores change nothing
    ignored = base
    for offset, shift, width, value in ((0, 15, 2, 3), (0, 17, 2, 3), (0, 19, 2, 3),
                                        (0, 21, 5, 0), (0, 27, 5, 31), (12, 24, 8, 0xFF),
                                        (0x20, 24, 8, 0xFF), (0x24, 24, 8, 0xFF),
                                        (0x28, 8, 24, 0xABCDEF)):
        ignored = set_bits(ignored, offset, shift, width, value)
    for offset in range(0x2C, 0x40, 4):
        ignored = patch(ignored, offset, 0xFFFFFFFF)
    ignored = patch(ignored, 4, 0xCAFEF00D)
    status, raw = model_job_dpi(ignored, payload, table)
    expect("descriptor", status == OK and raw == reference, "reserved fields and TAG set")

    # Table header, with the fields outside the checked bits ignored
    header_errors = {"magic": (0, 0x4350444D), "base graph": (1, 2), "edge count": (2, 317),
                     "rows": (3, 45 | 68 << 16), "columns": (3, 46 | 67 << 16)}
    for w in range(4, 8):
        header_errors[f"word {w}"] = (w, 1 << 31)
    for name, (word, value) in header_errors.items():
        status, raw = model_job_dpi(base, payload, patch(table, 4 * word, value))
        expect("table header", status == TABLE_ERROR and raw == b"\xa5" * DPI_OUT,
               f"header {name}: status {status}")
    bg2 = descriptor(2, 12, 120, 1, 8, 8, 1, qm=2)
    status, _ = model_job_dpi(bg2, payload, table)
    expect("table header", status == TABLE_ERROR, f"BG2 job with the BG1 table: status {status}")
    status, _ = model_job_dpi(bg2, payload, ldpc_tables.code_table(2))
    expect("table header", status == OK, f"BG2 job with the BG2 table: status {status}")
    status, _ = model_job_dpi(base, payload, table, 16)
    expect("table header", status == TABLE_ERROR, f"16-byte table: status {status}")
    for name, (word, value) in {"base graph bits 31:8": (1, 1 | 0xFFFFFF00),
                                "edge count bits 31:16": (2, 316 | 0xFFFF0000),
                                "word 3 bits 15:8 and 31:24": (3, 46 | 68 << 16 | 0xFF00FF00)}.items():
        status, raw = model_job_dpi(base, payload, patch(table, 4 * word, value))
        expect("table header", status == OK and raw == reference, f"header {name}: status {status}")

    # Sizes of the DPI arrays
    i_ls = ldpc_tables.set_index(z)
    status, raw = model_job_dpi(base, payload, table, 32 + 4 * 316 * (i_ls + 1) - 4)
    expect("DPI limits", status == EARG and raw == b"\xa5" * DPI_OUT,
           f"table shorter than the edge array: status {status}")
    status, _ = model_job_dpi(base, payload, table, 32 + 4 * 316 * (i_ls + 1))
    expect("DPI limits", status == OK, f"table ending with the edge array: status {status}")
    big = descriptor(1, 384, 8448, 2, 131072, 131080, 1, qm=8)
    status, _, out_bytes = model_sizes(big)
    job, raw = model_job_dpi(big, bytes(2100), table)
    expect("DPI limits", status == OK and out_bytes == 32769 and job == EARG and raw == b"\xa5" * DPI_OUT,
           f"codeword of 32,769 bytes: sizes {status} {out_bytes}, job {job}")
    big = descriptor(1, 384, 8448, 9, 8, 8, 9, qm=8)
    status, payload_bytes, _ = model_sizes(big)
    job, _ = model_job_dpi(big, bytes(DPI_PAYLOAD), table)
    expect("DPI limits", status == OK and payload_bytes > DPI_PAYLOAD and job == EARG,
           f"payload of {payload_bytes} bytes: job {job}")


# JOB MODEL OVER MEMORY

def run_memory_job(rng):
    memory = ldpc_model.Memory()
    for bg in (1, 2):
        memory.write(TABLE_ADDR[bg], ldpc_tables.code_table(bg))
    reads, writes = [], []

    def read(_user, addr, data, length):
        reads.append((addr, length))
        resp = memory.response(addr, length)
        if resp:
            return resp
        ctypes.memmove(data, memory.read(addr, length), length)
        return 0

    def write(_user, addr, data, length):
        resp = memory.response(addr, length)
        if resp:
            return resp
        memory.write(addr, ctypes.string_at(data, length))
        writes.append((addr, length))
        return 0

    read_fn, write_fn = ldpc_model.READ_FN(read), ldpc_model.WRITE_FN(write)
    state = ldpc_model.ModelState()
    LIB.abj_model_ldpc_init(ctypes.byref(state), read_fn, write_fn, None)

    def run(desc):
        reads.clear()
        writes.clear()
        cpl = ldpc_model.Completion()
        status = LIB.abj_model_enc_job(ctypes.byref(state),
                                       (ctypes.c_uint8 * 64).from_buffer_copy(desc), ctypes.byref(cpl))
        entry = (ctypes.c_uint8 * 32)()
        LIB.abj_model_ldpc_cpl_pack(ctypes.byref(cpl), 3, 77, entry)
        return status, cpl, struct.unpack("<8I", bytes(entry))

    bg, z, kprime, num_cb, qm = 2, 40, 240, 4, 6
    desc = descriptor(bg, z, kprime, num_cb, *e_split(2004, qm, num_cb), qm=qm, rv=2, tag=0xBEEF)
    payload = np.packbits(rng.integers(0, 2, payload_bits(kprime, num_cb, 0))).tobytes()
    memory.write(IN_ADDR, payload)
    memory.write(OUT_ADDR - 1, b"\x5a" * 260)

    status, cpl, words = run(desc)
    expect("job model", cpl.status == NO_CODE_TABLE and not reads and not writes and
           words[1] == (NO_CODE_TABLE | 3 << 8 | 4 << 16) and words[2] == 77,
           f"no registered table: status {cpl.status}, {len(reads)} reads")
    state.table_addr[bg - 1] = TABLE_ADDR[bg]
    state.table_valid[bg - 1] = 1
    status, cpl, words = run(set_bits(desc, 0x28, 0, 8, 5))
    expect("job model", cpl.status == DESC_ERROR and not reads and not writes,
           f"E_SWITCH above NUM_CB: status {cpl.status}")

    status, cpl, words = run(desc)
    _, expected = model_job_dpi(desc, payload, ldpc_tables.code_table(bg))
    offset = 32 + 4 * 197 * ldpc_tables.set_index(z)
    expect("job model", status == OK and cpl.status == OK and
           sorted(reads) == sorted([(TABLE_ADDR[bg] + offset, 4 * 197), (IN_ADDR, len(payload))]) and
           writes == [(OUT_ADDR, 251)] and memory.read(OUT_ADDR, 251) == expected[:251] and
           memory.read(OUT_ADDR - 1, 1) == b"\x5a" and memory.read(OUT_ADDR + 251, 1) == b"\x5a",
           f"encoded job: status {cpl.status}, reads {reads}, writes {writes}")
    expect("job model", words == (0xBEEF, OK | 3 << 8 | 4 << 16, 77 | num_cb << 16, 0, 0, 0, 0, 0),
           f"completion entry {[hex(w) for w in words]}")

    status, cpl, words = run(set_bits(set_bits(desc, 0x20, 0, 24, 0), 0x24, 0, 24, 0))
    expect("job model", cpl.status == OK and cpl.cb_done == num_cb and not writes,
           f"G = 0: status {cpl.status}, writes {writes}")

    for resp, code, where in ((2, SLVERR, IN_ADDR + 10), (3, DECERR, OUT_ADDR + 200),
                              (2, SLVERR, TABLE_ADDR[bg] + offset + 40)):
        memory.errors = [(where, where, resp)]
        status, cpl, words = run(desc)
        expect("job model", status == EMEM and cpl.status == code and cpl.cb_done == 0 and
               words[2] == 77, f"AXI response {resp} at 0x{where:x}: status {cpl.status}")
    memory.errors = []


# FRONT-END MODEL
# The completion path of abj_model_fe.c, driven as the testbench drives it: register writes,
# descriptor fetch beats, then the engine's codeword bytes and completion entry in memory. The
# codewords written come from py3gpp, not from the model.

FE_SOURCES = [ROOT / "dv" / "model" / name for name in
              ("abj_model_fe.c", "abj_model_ldpc.c", "abj_model_enc.c", "abj_model_turbo.c")]
FE_LIBRARY = BUILD / "libabj_model_fe.so"
RING_BASE = 0x0300_0000
CPL_BASE = 0x0310_0000


def _load_front_end():
    headers = list((ROOT / "dv" / "model").glob("*.h")) + [ROOT / "sw" / "include" / "abj_regs.h"]
    newest = max(p.stat().st_mtime for p in FE_SOURCES + headers)
    if not FE_LIBRARY.exists() or FE_LIBRARY.stat().st_mtime < newest:
        subprocess.run(["cc", "-std=c99", "-O2", "-Wall", "-Wextra", "-fPIC", "-shared",
                        "-I", str(ROOT / "sw" / "include"), "-I", str(ROOT / "dv" / "model"),
                        *map(str, FE_SOURCES), "-o", str(FE_LIBRARY), "-lm"], check=True)
    lib = ctypes.CDLL(str(FE_LIBRARY))
    for name in ("abj_mem_write8", "abj_mem_read8"):
        getattr(lib, name).argtypes = [ctypes.c_int64] + [ctypes.c_int] * (name.endswith("write8"))
    lib.abj_model_fetch_beat.argtypes = [ctypes.c_int, ctypes.c_int64, ctypes.c_int, ctypes.c_int64]
    lib.abj_model_cpl_write.argtypes = [ctypes.c_int, ctypes.c_int64, ctypes.c_int, ctypes.c_int64, ctypes.c_int64]
    lib.abj_model_job_start.argtypes = [ctypes.c_int, ctypes.c_int, ctypes.c_int, ctypes.c_int64]
    return lib


def reference_codeword(bg, z, kprime, num_cb, g, rv, qm, tb_crc16, a):
    """Codeword bytes of a job whose E follow 38.212, from py3gpp alone."""
    b = nrCRCEncode(a, "16" if tb_crc16 else "24A")[:, 0]
    blocks = reference_blocks(b, bg, z, kprime, num_cb)
    coded = nrLDPCEncode(blocks, bg)
    bits = nrRateMatchLDPC(coded, g, rv, MODULATION[qm], 1).astype(np.uint8)
    return np.packbits(bits).tobytes()


def run_front_end(rng):
    fe = _load_front_end()
    fe.abj_mem_init(3)
    fe.abj_model_reset(0)
    errors = [fe.abj_model_errors()]

    def write(addr, data):
        for i, byte in enumerate(bytes(data)):
            fe.abj_mem_write8(addr + i, byte)

    def reg(addr, value):
        fe.abj_model_reg_write(0, addr, value, 0xF)

    write(TABLE_ADDR[1], code_table(1))
    for q in range(2):
        reg(0x100 + 0x20 * q, RING_BASE + 0x1000 * q)
        reg(0x108 + 0x20 * q, 4)
        reg(0x114 + 0x20 * q, 1)
    reg(0x040, CPL_BASE)
    reg(0x048, 4)
    reg(0x054, 1)

    # Jobs: (ring, descriptor, payload address, codeword, completion words 1 to 7)
    jobs = []
    cycle = [100]

    def post(q, desc):
        index = sum(1 for job in jobs if job[0] == q)
        write(RING_BASE + 0x1000 * q + 64 * index, desc)
        reg(0x10C + 0x20 * q, index + 1)
        jobs.append([q, desc, index])
        for half in range(2):
            cycle[0] += 3
            fe.abj_model_fetch_beat(0, RING_BASE + 0x1000 * q + 64 * index + 32 * half, 0, cycle[0])
        # The model takes a completion only for a started job, so each job starts as it is posted.
        cycle[0] += 10
        fe.abj_model_job_start(0, q, index, cycle[0])
        return index

    def encode_job(q, bg, z, kprime, num_cb, g, rv, qm, tag, base):
        desc = descriptor(bg, z, kprime, num_cb, *e_split(g, qm, num_cb), rv=rv, qm=qm, tag=tag)
        desc = patch(patch(desc, 0x10, base, "<Q"), 0x18, base + 0x8000, "<Q")
        a = rng.integers(0, 2, payload_bits(kprime, num_cb, 0))
        write(base, np.packbits(a).tobytes())
        return post(q, desc), desc, reference_codeword(bg, z, kprime, num_cb, g, rv, qm, 0, a)

    prod = [0]

    def complete(q, index, desc, words, codeword=b"", base=0):
        write(base + 0x8000, codeword)
        tag = struct.unpack_from("<I", desc, 4)[0]
        entry = struct.pack("<8I", tag, words[0] | q << 8 | desc[0] << 16, index | words[1] << 16,
                            0, 0, *words[2:])
        addr = CPL_BASE + 32 * (prod[0] % 16)
        write(addr, entry)
        cycle[0] += 2000
        result = fe.abj_model_cpl_write(0, addr, 0, cycle[0], cycle[0])
        prod[0] += 1
        return result

    code_load = struct.pack("<IIQQ", 3, 0xC0DE, 0, TABLE_ADDR[1]) + bytes(40)
    post(0, code_load)
    first = encode_job(0, 1, 52, 1144, 1, 3000, 1, 4, 0xA001, 0x0400_0000)
    second = encode_job(1, 1, 120, 2640, 2, 8002, 3, 2, 0xA002, 0x0410_0000)
    unregistered = encode_job(0, 2, 72, 640, 1, 2000, 0, 2, 0xA003, 0x0420_0000)
    refused = set_bits(patch(first[1], 4, 0xA004), 0, 11, 4, 3)
    refused = (post(1, refused), refused)
    bad_byte = encode_job(0, 1, 16, 352, 1, 1000, 2, 2, 0xA005, 0x0440_0000)
    bad_count = encode_job(1, 1, 16, 352, 1, 1000, 2, 2, 0xA006, 0x0450_0000)
    bad_stall = encode_job(1, 1, 16, 352, 1, 1000, 2, 2, 0xA007, 0x0460_0000)
    bad_cycles = encode_job(0, 1, 16, 352, 1, 1000, 2, 2, 0xA008, 0x0470_0000)

    expect("front end", complete(0, 0, code_load, (OK, 0, 0, 0, 0)) == 0, "CODE_LOAD of BG1")

    # Ring 1 completes ahead of ring 0, which the ordering rules allow
    index, desc, codeword = second
    expect("front end", complete(1, index, desc, (OK, 2, 900, 0, 0), codeword, 0x0410_0000) == 0,
           "two code blocks on ring 1 ahead of ring 0")
    index, desc, codeword = first
    expect("front end", complete(0, index, desc, (OK, 1, 700, 0, 0), codeword, 0x0400_0000) == 0,
           "one code block on ring 0")
    index, desc, _ = unregistered
    expect("front end", complete(0, index, desc, (NO_CODE_TABLE, 0, 5, 0, 0)) == 0,
           "BG2 without a registered table")
    index, desc = refused
    expect("front end", complete(1, index, desc, (DESC_ERROR, 0, 0, 0, 0)) == 0, "QM 3")
    expect("front end", fe.abj_model_errors() == errors[0] and fe.abj_model_enc_encoded(0) == 2,
           f"{fe.abj_model_errors() - errors[0]} mismatches, {fe.abj_model_enc_encoded(0)} encoded")

    # Faults the model must report, with its own mismatch lines
    print("front end: the four mismatches that follow are expected")
    index, desc, codeword = bad_byte
    codeword = bytearray(codeword)
    codeword[40] ^= 0x10
    expect("front end", complete(0, index, desc, (OK, 1, 100, 0, 0), codeword, 0x0440_0000) == 1,
           "codeword byte 40 changed is not reported")
    index, desc, codeword = bad_count
    expect("front end", complete(1, index, desc, (OK, 2, 100, 0, 0), codeword, 0x0450_0000) == 1,
           "CB_DONE 2 for one code block is not reported")
    index, desc, codeword = bad_stall
    expect("front end", complete(1, index, desc, (OK, 1, 100, 0, 3), codeword, 0x0460_0000) == 1,
           "BANK_STALLS 3 is not reported")
    index, desc, codeword = bad_cycles
    expect("front end", complete(0, index, desc, (OK, 1, 10 ** 9, 0, 0), codeword, 0x0470_0000) == 1,
           "DECODE_CYCLES past the job's life is not reported")

    # A BG2 job on ring 1 takes the table of a CODE_LOAD whose entry waits behind ring 0
    write(TABLE_ADDR[2], code_table(2))
    older = encode_job(0, 1, 16, 352, 1, 1000, 0, 1, 0xA009, 0x0480_0000)
    code_load = struct.pack("<IIQQ", 3 | 1 << 8, 0xC0DF, 0, TABLE_ADDR[2]) + bytes(40)
    load_index = post(0, code_load)
    late = encode_job(1, 2, 72, 640, 1, 2000, 1, 4, 0xA00A, 0x0490_0000)
    before = fe.abj_model_errors(), fe.abj_model_enc_encoded(0)
    index, desc, codeword = late
    expect("front end", complete(1, index, desc, (OK, 1, 300, 0, 0), codeword, 0x0490_0000) == 0,
           "BG2 job ahead of the entry of its CODE_LOAD")
    index, desc, codeword = older
    complete(0, index, desc, (OK, 1, 300, 0, 0), codeword, 0x0480_0000)
    complete(0, load_index, code_load, (OK, 0, 0, 0, 0))
    expect("front end", (fe.abj_model_errors(), fe.abj_model_enc_encoded(0)) == (before[0], before[1] + 2),
           f"{fe.abj_model_errors() - before[0]} mismatches after the late CODE_LOAD")
    expect("front end", fe.abj_model_pending(0) == 0, f"{fe.abj_model_pending(0)} jobs left pending")


def main():
    rng = np.random.default_rng(5412)
    jobs = {"lifting sizes": run_lifting_sweep(rng),
            "rv and Qm": run_rv_qm_sweep(rng),
            "38.212 segmentation": run_standard_segmentation(rng),
            "limited Ncb": run_limited_ncb(rng),
            "edge cases": run_edge_cases(rng)}
    run_table_cases(rng)
    run_descriptor_checks(rng)
    run_memory_job(rng)
    run_front_end(rng)

    print("jobs: " + ", ".join(f"{name} {count}" for name, count in jobs.items()))
    for name, count in sorted(notes.items()):
        print(f"note: {name}: {count}")
    for category in sorted(set(passed) | set(failed)):
        print(f"{category}: {passed[category]} passed, {failed[category]} failed")
    if failed:
        print(f"{sum(failed.values())} checks failed")
        sys.exit(1)
    print("PASS enc_check")


if __name__ == "__main__":
    main()
