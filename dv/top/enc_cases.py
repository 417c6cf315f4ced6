#!/usr/bin/env python3
import argparse
import pathlib
import sys

import numpy as np
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrLDPCEncode import _encode, _gen_submat
from py3gpp.nrRateMatchLDPC import _rateMatch

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "scripts"))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "top_ldpc"))
import ldpc_tables  # noqa: E402
import ldpc_vectors  # noqa: E402
import ldpc_top_cases as decode_cases  # noqa: E402

SHAPE = {1: dict(rows=46, cols=68, sys=22, edges=316), 2: dict(rows=42, cols=52, sys=10, edges=197)}
LIFTING_SIZES = sorted({a << j for a in (2, 3, 5, 7, 9, 11, 13, 15) for j in range(8) if a << j <= 384})
QM = (1, 2, 4, 6, 8)
FIELDS = ("bg", "z", "kprime", "num_cb", "rv", "qm", "ncb", "tb_crc16", "e0", "e1", "e_switch",
          "in_off", "out_off", "maxit", "action")
DEFAULTS = dict(bg=1, z=384, num_cb=1, rv=0, qm=2, ncb=0, tb_crc16=0, e_switch=0, e0=0, maxit=0,
                action="none", snr_db=None)


# REFERENCE ENCODER
# Written from 38.212 sections 5.1 to 5.5 with py3gpp for the CRCs and the parity of one code
# block. The bit selection and the interleaver are written here and checked against py3gpp's rate
# matcher on every code block, so that two implementations agree before a case is written.

def k0(bg, z, ncb, rv):
    """Table 5.4.2.1-2"""
    n = (SHAPE[bg]["cols"] - 2) * z
    numerator = {1: (0, 17, 33, 56), 2: (0, 13, 25, 43)}[bg][rv]
    return (numerator * ncb // n) * z


def crc_attach(bits, name):
    return nrCRCEncode(np.asarray(bits, dtype=int), name)[:, 0].astype(np.uint8)


def lifted(bg, z, matrix=None):
    if matrix is None:
        matrix = ldpc_tables.base_matrix(bg, ldpc_tables.set_index(z))
    return _gen_submat(matrix, SHAPE[bg]["sys"], z, bg)


def syndrome_ok(matrix, z, codeword):
    check = np.zeros((matrix.shape[0], z), dtype=np.uint8)
    for row in range(matrix.shape[0]):
        for col in range(matrix.shape[1]):
            if matrix[row, col] >= 0:
                check[row] ^= np.roll(codeword[col * z:(col + 1) * z], -(int(matrix[row, col]) % z))
    return not check.any()


def encode_block(bg, z, bits, matrix=None):
    """Codeword bits 0..cols*Z-1 of a code block, filler encoded as 0"""
    if matrix is None:
        matrix = ldpc_tables.base_matrix(bg, ldpc_tables.set_index(z))
    message = np.zeros(SHAPE[bg]["sys"] * z, dtype=int)
    message[:len(bits)] = bits
    codeword = np.asarray(_encode(message, *lifted(bg, z, matrix)), dtype=np.uint8)
    if not syndrome_ok(matrix, z, codeword):
        raise RuntimeError(f"BG{bg} Z = {z}: the encoded block fails its parity checks")
    return codeword


def bit_select(d, filler_lo, filler_hi, start, ncb, e):
    """5.4.2.1: e_k is d at the k-th non-filler position of start, start + 1, ... modulo Ncb"""
    out = np.zeros(e, dtype=np.uint8)
    k = 0
    j = 0
    while k < e:
        position = (start + j) % ncb
        if not filler_lo <= position < filler_hi:
            out[k] = d[position]
            k += 1
        j += 1
    return out


def interleave(e_bits, qm):
    """5.4.2.2: f_(i + j Qm) = e_(i E/Qm + j)"""
    e = len(e_bits)
    return np.asarray(e_bits).reshape(qm, e // qm).T.reshape(e)


def rate_match(bg, z, kprime, ncb, rv, qm, e, codeword):
    n = (SHAPE[bg]["cols"] - 2) * z
    ncb = ncb or n
    d = codeword[2 * z:].astype(int)
    lo, hi = kprime - 2 * z, SHAPE[bg]["sys"] * z - 2 * z
    start = k0(bg, z, ncb, rv)
    ours = interleave(bit_select(d, lo, hi, start, ncb, e), qm)
    marked = d[:ncb].copy()
    marked[lo:min(hi, ncb)] = -1
    theirs = _rateMatch(marked, e, start, ncb, qm).astype(np.uint8)
    if not np.array_equal(ours, theirs):
        raise RuntimeError(f"BG{bg} Z = {z} K' = {kprime} Ncb = {ncb} rv {rv} Qm {qm} E = {e}: "
                           "the bit selection differs from py3gpp")
    return ours


def e_list(spec):
    return [spec["e0"] if r < spec["e_switch"] else spec["e1"] for r in range(spec["num_cb"])]


def transport_block(spec, rng):
    """Payload bytes, the B bits with the transport-block CRC and the code blocks of K' bits"""
    c, kprime = spec["num_cb"], spec["kprime"]
    l_cb = 24 if c > 1 else 0
    l_tb = 16 if spec["tb_crc16"] else 24
    a = c * (kprime - l_cb) - l_tb
    payload = rng.integers(0, 256, a // 8, dtype=np.uint8)
    tb = crc_attach(np.unpackbits(payload), "16" if spec["tb_crc16"] else "24A")
    blocks = []
    for r in range(c):
        part = tb[r * (kprime - l_cb):(r + 1) * (kprime - l_cb)]
        blocks.append(crc_attach(part, "24B") if c > 1 else part)
    return payload, tb, blocks


def codeword_bits(spec, blocks, matrix=None):
    parts = []
    for block, e in zip(blocks, e_list(spec)):
        if e == 0:
            continue
        word = encode_block(spec["bg"], spec["z"], block, matrix)
        parts.append(rate_match(spec["bg"], spec["z"], spec["kprime"], spec["ncb"], spec["rv"],
                                spec["qm"], e, word))
    return np.concatenate(parts) if parts else np.zeros(0, dtype=np.uint8)


# CHANNEL
# Both LLR bytes of every codeword bit, for bit 0 and for bit 1, from one noise draw. BPSK over
# AWGN, scaled and saturated as in the LDPC top-level cases.
def noise_table(g, rng, snr_db, scale=4.0):
    sigma2 = 10.0 ** (-snr_db / 10.0)
    noise = rng.normal(0.0, np.sqrt(sigma2), g)
    table = np.zeros((g, 2), dtype=np.int8)
    for bit, symbol in ((0, 1.0), (1, -1.0)):
        llr = 2.0 * (symbol + noise) / sigma2 * scale
        table[:, bit] = np.clip(np.rint(llr), -127, 127).astype(np.int8)
    return table


def decodes(spec, bits, table, tb):
    """The LDPC model decodes the noisy codeword to the transport block sent"""
    import struct
    import ldpc_model

    memory = ldpc_model.Memory()
    table_addr = {1: 0x10000, 2: 0x20000}
    for bg in (1, 2):
        memory.write(table_addr[bg], ldpc_tables.code_table(bg))
    llr = table[np.arange(len(bits)), bits]
    memory.write(0x100000, llr.tobytes())
    for r, e in enumerate(e_list(spec)):
        memory.write(0x30000 + 16 * r, struct.pack("<I", e))
    model = ldpc_model.JobModel(memory)
    for bg in (1, 2):
        model.run(struct.pack("<IIQQQQQQQ", 3 | (bg - 1) << 8, 0, 0, table_addr[bg], 0, 0, 0, 0, 0))
    ctrl = (1 | (spec["bg"] - 1) << 8 | spec["rv"] << 9 | spec["qm"] << 11 | 1 << 17 | 1 << 19 |
            spec["maxit"] << 21 | spec["tb_crc16"] << 26)
    desc = struct.pack("<IIIIQQQQQQ", ctrl, 0, spec["z"] | spec["kprime"] << 16,
                       spec["ncb"] | spec["num_cb"] << 16, 0x100000, 0x200000, 0, 0, 0x30000, 0)
    status, cpl = model.run(desc)
    if status != 0 or cpl.status != 0 or not cpl.tb_crc_ok or not cpl.cb_crc_all:
        return False
    return memory.read(0x200000, len(tb) // 8) == np.packbits(tb).tobytes()


# JOB CHECKS
def check_job(spec):
    bg, z, kprime, c = spec["bg"], spec["z"], spec["kprime"], spec["num_cb"]
    k = SHAPE[bg]["sys"] * z
    n = (SHAPE[bg]["cols"] - 2) * z
    l_cb = 24 if c > 1 else 0
    a = c * (kprime - l_cb) - (16 if spec["tb_crc16"] else 24)
    problems = []
    if z not in LIFTING_SIZES:
        problems.append("Z")
    if not 2 * z + 1 <= kprime <= k or (c > 1 and kprime <= 24):
        problems.append("K'")
    if spec["ncb"] and not k - 2 * z <= spec["ncb"] <= n:
        problems.append("NCB")
    if a % 8 or a < 8:
        problems.append("A")
    if not 0 <= spec["e_switch"] <= c:
        problems.append("E_SWITCH")
    if any(e % spec["qm"] for e in e_list(spec)) or spec["qm"] not in QM:
        problems.append("E or Qm")
    if problems:
        raise ValueError(f"{spec['name']}: {', '.join(problems)} outside the specification")


def job(name, **fields):
    spec = dict(DEFAULTS)
    spec.update(fields)
    spec["name"] = name
    spec.setdefault("kprime", SHAPE[spec["bg"]]["sys"] * spec["z"])
    spec.setdefault("e1", spec["e0"])
    return spec


def whole_bytes(bg, z, num_cb, kprime=None):
    """The largest K' up to the given one (K by default) with a payload of whole bytes"""
    kprime = kprime or SHAPE[bg]["sys"] * z
    l_cb = 24 if num_cb > 1 else 0
    while (num_cb * (kprime - l_cb)) % 8:
        kprime -= 1
    return kprime


# CASES
# Z = 384 gives K = 8448 and N = 25344 for BG1, K = 3840 and N = 19200 for BG2. An offset pair
# sets the byte alignment of IN_ADDR and OUT_ADDR within a 32-byte beat.
BASIC = [
    job("bg1_z384_rate3", e0=25344, e1=25344),
    job("bg2_z384_rv2_qm4", bg=2, rv=2, qm=4, e0=9600, e1=9600),
    job("bg1_z2_odd_e", z=2, kprime=40, rv=1, qm=1, e0=101, e1=101),
    job("bg2_z3_crc16", bg=2, z=3, kprime=24, tb_crc16=1, rv=2, qm=2, e0=30, e1=30),
    job("bg1_z16_rv3_qm4", z=16, kprime=304, rv=3, qm=4, e0=700, e1=700),
    job("bg2_z36_switch", bg=2, z=36, kprime=328, num_cb=3, rv=1, qm=6, e_switch=1, e0=606, e1=612),
    job("bg1_z104_crc16", z=104, kprime=2000, num_cb=2, tb_crc16=1, rv=0, qm=8, e0=4000, e1=4008),
    job("bg1_z128", z=128, rv=2, qm=2, e0=8450, e1=8450),
    job("bg2_z256_qm8", bg=2, z=256, rv=3, qm=8, e0=7000, e1=7000),
    job("bg1_z320", z=320, kprime=6000, rv=1, qm=6, e0=12006, e1=12006),
    job("bg2_z352", bg=2, z=352, kprime=3000, rv=0, qm=4, e0=9004, e1=9004),
    job("bg1_z352_switch", z=352, num_cb=2, kprime=7000, rv=3, qm=2, e_switch=1, e0=14002, e1=13998),
    job("bg2_z320_qm1", bg=2, z=320, rv=1, qm=1, e0=8003, e1=8003),
    job("bg1_z144", z=144, kprime=3000, rv=0, qm=2, e0=6002, e1=6002),
    job("bg2_z208_crc16", bg=2, z=208, kprime=2000, tb_crc16=1, rv=2, qm=6, e0=4806, e1=4806),
    job("bg1_z240", z=240, kprime=5000, rv=3, qm=8, e0=10000, e1=10000),
    job("bg2_z288", bg=2, z=288, kprime=2800, rv=1, qm=2, e0=7002, e1=7002),
    job("bg1_z176", z=176, kprime=3800, rv=2, qm=4, e0=9004, e1=9004),
    job("bg2_z224", bg=2, z=224, rv=0, qm=1, e0=6001, e1=6001),
    job("bg1_z60_set7", z=60, kprime=1200, rv=1, qm=2, e0=2998, e1=2998),
    job("bg2_z26_set6", bg=2, z=26, kprime=200, rv=3, qm=4, e0=604, e1=604),
    job("bg1_z44_set5", z=44, kprime=904, rv=0, qm=6, e0=2406, e1=2406),
    job("bg2_z56_set3", bg=2, z=56, kprime=520, num_cb=2, rv=2, qm=2, e_switch=1, e0=1402, e1=1398),
    job("bg1_z20_set2", z=20, kprime=400, rv=3, qm=1, e0=1001, e1=1001),
    # The window of rv 0 crosses the filler of K - K' = 408 bits, and that of rv 3 wraps into it.
    job("bg1_z64_filler_rv0", z=64, kprime=1000, rv=0, qm=2, e0=3000, e1=3000),
    job("bg1_z64_filler_rv3", z=64, kprime=1000, rv=3, qm=2, e0=2200, e1=2200),
    job("bg2_z48_filler_rv2", bg=2, z=48, kprime=304, rv=2, qm=4, e0=1600, e1=1600),
    # rv 3 with E below K - 2Z, so the window ends inside the systematic part after the wrap
    job("bg1_z96_rv3_short", z=96, kprime=2000, rv=3, qm=2, e0=1200, e1=1200),
    job("bg2_z96_rv3_short", bg=2, z=96, kprime=800, rv=3, qm=4, e0=700, e1=700),
    job("bg1_z384_limited", ncb=15000, rv=2, qm=2, e0=14000, e1=14000),
    job("bg2_z128_ncb_min", bg=2, z=128, kprime=1000, ncb=8 * 128, rv=1, qm=2, e0=2000, e1=2000),
    # E above Ncb, so the selection wraps more than once and skips the filler each time
    job("bg2_z32_repeat", bg=2, z=32, kprime=200, ncb=1000, rv=1, qm=2, e0=2502, e1=2502),
    job("bg1_z384_four", num_cb=4, rv=0, qm=6, e_switch=2, e0=12000, e1=12006),
    job("bg2_z16_many", bg=2, z=16, kprime=152, num_cb=8, rv=2, qm=2, e_switch=3, e0=300, e1=302),
    # Code blocks that send no bit, and a job that sends none at all
    job("bg1_z40_zero_first", z=40, kprime=600, num_cb=4, rv=0, qm=2, e_switch=2, e0=0, e1=1200),
    job("bg2_z72_zero_last", bg=2, z=72, kprime=600, num_cb=3, rv=1, qm=4, e_switch=1, e0=1200, e1=0),
    job("bg1_z12_nothing", z=12, kprime=208, num_cb=2, rv=0, qm=2, e_switch=2, e0=0, e1=0),
    job("bg2_z8_one_bit", bg=2, z=8, kprime=64, rv=0, qm=1, e0=1, e1=1),
]

# Limited buffers against the reference selection: Ncb at K - 2Z, one above, at N - 1 and at N
# written out, values where the rounding of k0 moves by one Z, and E past Ncb with filler inside.
LIMITED_NCB = [
    job("bg1_z384_min_rv2", ncb=8448 - 768, rv=2, qm=2, e0=9000, e1=9000),
    job("bg1_z384_min1_rv3", ncb=8448 - 768 + 1, rv=3, qm=4, e0=9000, e1=9000),
    job("bg1_z384_nm1_rv1", ncb=25343, rv=1, qm=6, e0=12000, e1=12000),
    job("bg1_z384_n_rv3", ncb=25344, rv=3, qm=2, e0=8000, e1=8000),
    job("bg2_z384_min_rv1", bg=2, ncb=3840 - 768, rv=1, qm=2, e0=6000, e1=6000),
    job("bg2_z384_k0_edge", bg=2, ncb=19200 * 25 // 25 - 383, rv=2, qm=8, e0=8000, e1=8000),
    job("bg1_z208_filler_wrap", z=208, kprime=3000, ncb=6000, rv=3, qm=2, e0=13002, e1=13002),
    job("bg2_z104_filler_wrap", bg=2, z=104, kprime=704, ncb=1500, rv=2, qm=4, e0=4000, e1=4000),
    job("bg1_z36_two", z=36, kprime=500, num_cb=2, ncb=1000, rv=1, qm=6, e_switch=1, e0=1998, e1=2004),
    job("bg2_z15_four", bg=2, z=15, kprime=120, num_cb=4, ncb=200, rv=3, qm=2, e_switch=2, e0=500, e1=0),
    job("bg1_z7_rv0", z=7, kprime=104, ncb=300, rv=0, qm=1, e0=777, e1=777),
    job("bg2_z352_rv3", bg=2, z=352, kprime=3200, ncb=9000, rv=3, qm=4, tb_crc16=1, e0=7000, e1=7000),
]

# Decoded after encoding, with the decoder's rate recovery at the same rv, Qm, Ncb and E
LOOPBACK = [
    job("bg1_z384_two", num_cb=2, rv=0, qm=2, e0=16896, e1=16900, e_switch=1, maxit=10, snr_db=3.0),
    job("bg2_z104_rv2", bg=2, z=104, kprime=904, rv=2, qm=4, e0=4800, e1=4800, maxit=10, snr_db=3.0),
    job("bg1_z36_three", z=36, kprime=600, num_cb=3, rv=3, qm=6, e_switch=1, e0=1506, e1=1512, maxit=10,
        snr_db=4.0),
    job("bg2_z256_limited", bg=2, z=256, ncb=4000, rv=1, qm=2, e0=5000, e1=5000, maxit=10, snr_db=4.0),
    job("bg1_z160_crc16", z=160, kprime=2600, tb_crc16=1, rv=0, qm=8, e0=6400, e1=6400, maxit=10, snr_db=4.0),
    job("bg2_z9_small", bg=2, z=9, kprime=80, num_cb=2, rv=0, qm=1, e_switch=2, e0=401, e1=401, maxit=10,
        snr_db=5.0),
]

# Named jobs of the ordering, fault and throughput tests. The long jobs hold eight BG1 blocks of
# Z = 384 at code rate 1/3.
MIXED = [
    job("long8", num_cb=8, rv=0, qm=2, e0=25344, e1=25344),
    job("long8b", num_cb=8, rv=1, qm=4, e0=25344, e1=25344),
    job("two", num_cb=2, rv=0, qm=2, e0=25344, e1=25344),
    job("small_a", z=36, kprime=704, rv=0, qm=2, e0=2000, e1=2000),
    job("small_b", bg=2, z=64, kprime=600, rv=2, qm=4, e0=1600, e1=1600),
    job("small_c", z=104, kprime=2000, num_cb=2, rv=1, qm=6, e_switch=1, e0=3006, e1=3000),
    job("small_d", bg=2, z=20, kprime=160, rv=3, qm=2, e0=500, e1=500),
    job("medium", z=384, kprime=6000, num_cb=3, rv=0, qm=2, e0=12000, e1=12000),
    # Z = 56 uses set 3, which the other table of E4 changes
    job("table_wait", z=56, kprime=1000, rv=0, qm=2, e0=3000, e1=3000, action="alt"),
]

# Background decode jobs. long16 runs 16 blocks to MAXIT 8 without a stop, long3 three blocks
# of Z = 384. The HARQ process combines on ring 1 while an encode job is reset.
MIXED_DECODE = [
    decode_cases.job(name="long16", z=64, kprime=1400, num_cb=16, e=[4000] * 16, stop_syn=0, maxit=8,
                     snr_db=2.0),
    decode_cases.job(name="long3", num_cb=3, e=[25344] * 3, stop_syn=0, maxit=6, snr_db=1.0),
    decode_cases.job(name="dec_a", z=36, kprime=704, e=[2000], snr_db=3.0),
    decode_cases.job(name="dec_b", bg=2, z=128, kprime=1200, qm=4, e=[3600], snr_db=3.0),
    decode_cases.job(name="dec_z384", num_cb=2, e=[25344] * 2, stop_syn=0, maxit=2, snr_db=2.0),
    decode_cases.job(name="harq_first", bg=2, z=96, kprime=900, num_cb=2, e=[2400, 2400], harq=1, wr_buf=0,
                     tb="harq", snr_db=0.0),
    decode_cases.job(name="harq_combine", bg=2, z=96, kprime=900, num_cb=2, rv=2, e=[2400, 2400], harq=2,
                     rd_buf=0, wr_buf=1, tb="harq", stop_syn=0, maxit=10, snr_db=0.0),
]

SMALL_DECODE = [decode_cases.job(name="neighbour", bg=2, z=40, kprime=400, e=[1200], snr_db=4.0)]

# The set and edge whose shift the other BG1 table of E4 changes: the first edge of row 8 that
# lies in a systematic column.
ALT_SET = 3


def alt_matrix():
    matrix = ldpc_tables.base_matrix(1, ALT_SET).copy()
    col = int(np.flatnonzero(matrix[8, :22] >= 0)[0])
    matrix[8, col] = (matrix[8, col] + 1) % 384
    return matrix


def alt_table():
    table = bytearray(ldpc_tables.code_table(1))
    edges = SHAPE[1]["edges"]
    matrix = alt_matrix()
    words = []
    for row in range(matrix.shape[0]):
        for col in range(matrix.shape[1]):
            if matrix[row, col] >= 0:
                words.append(row << 24 | col << 16 | int(matrix[row, col]))
    offset = 32 + 4 * edges * ALT_SET
    table[offset:offset + 4 * edges] = np.asarray(words, dtype="<u4").tobytes()
    return bytes(table)


# A short job A ahead of a multi-block job B whose payload fits a few beats. B's intake can read
# the payload as soon as B is set up, while its edge list waits for A's parity.
BEHIND = [
    job("bg2z8_a", bg=2, z=8, kprime=72, qm=2, e_switch=1, e0=100, e1=100),
    job("bg2z8_b", bg=2, z=8, kprime=80, num_cb=4, qm=2, e_switch=1, e0=200, e1=200),
    job("bg2z6_a", bg=2, z=6, kprime=56, qm=2, e_switch=1, e0=100, e1=100),
    job("bg2z6_b", bg=2, z=6, kprime=60, num_cb=6, qm=2, e_switch=1, e0=180, e1=180),
    job("bg2z4_a", bg=2, z=4, kprime=40, qm=2, e_switch=1, e0=80, e1=80),
    job("bg2z4_b", bg=2, z=4, kprime=40, num_cb=12, qm=2, e_switch=1, e0=120, e1=120),
    job("bg1z8_a", z=8, kprime=72, qm=2, e_switch=1, e0=100, e1=100),
    job("bg1z8_b", z=8, kprime=71, num_cb=24, qm=2, e_switch=1, e0=200, e1=200),
    job("bg2z16_a", bg=2, z=16, kprime=72, qm=2, e_switch=1, e0=100, e1=100),
    job("bg2z16_b", bg=2, z=16, kprime=40, num_cb=10, qm=2, e_switch=1, e0=200, e1=200),
    job("bg1z16_a", z=16, kprime=72, qm=2, e_switch=1, e0=100, e1=100),
    job("bg1z16_b", z=16, kprime=72, num_cb=6, qm=4, e_switch=3, e0=200, e1=240),
    job("bg2z32_a", bg=2, z=32, kprime=72, qm=2, e_switch=1, e0=100, e1=100),
    job("bg2z32_b", bg=2, z=32, kprime=72, num_cb=16, qm=2, e_switch=1, e0=200, e1=200),
    job("bg1z32_a", z=32, kprime=72, qm=2, e_switch=1, e0=100, e1=100),
    job("bg1z32_b", z=32, kprime=66, num_cb=12, qm=6, e_switch=0, e0=0, e1=300),
]


# Pairs of the random sweep: a job A of one to three blocks at Z up to 64, then a job B of four
# to 24 short blocks at Z up to 32, each drawn until the descriptor checks accept it.
SMALL_Z = [z for z in LIFTING_SIZES if z <= 64]


def behind_job(rng, name, z_list, counts, kprime_span, e_high):
    while True:
        bg = int(rng.choice([1, 2]))
        z = int(rng.choice(z_list))
        num_cb = int(rng.choice(counts))
        k = SHAPE[bg]["sys"] * z
        low = max(2 * z + 1, 25 if num_cb > 1 else 1)
        if low > k:
            continue
        kprime = int(rng.integers(low, min(k, low + kprime_span) + 1))
        tb_crc16 = int(rng.integers(0, 2))
        l_cb = 24 if num_cb > 1 else 0
        a = num_cb * (kprime - l_cb) - (16 if tb_crc16 else 24)
        if a % 8 or a < 8:
            continue
        qm = int(rng.choice(QM))
        e0 = qm * int(rng.integers(1, e_high // qm + 1))
        e1 = qm * int(rng.integers(1, e_high // qm + 1))
        return job(name, bg=bg, z=z, kprime=kprime, num_cb=num_cb, rv=int(rng.integers(0, 4)), qm=qm,
                   tb_crc16=tb_crc16, e_switch=int(rng.integers(0, num_cb + 1)), e0=e0, e1=e1)


def behind_random(rng, pairs=24):
    jobs = []
    for index in range(pairs):
        jobs.append(behind_job(rng, f"pair{index}_a", SMALL_Z, (1, 1, 2, 3), 64, 400))
        jobs.append(behind_job(rng, f"pair{index}_b", [z for z in SMALL_Z if z <= 32],
                               (4, 6, 8, 12, 16, 24), 48, 300))
    return jobs


# RANDOM POOL
# Mostly small lifting sizes, which take few cycles in simulation
def random_job(rng, index):
    while True:
        bg = int(rng.choice([1, 2]))
        z = int(rng.choice([z for z in LIFTING_SIZES if z >= 128])) if rng.random() < 0.2 else \
            int(rng.choice([z for z in LIFTING_SIZES if z < 128]))
        k = SHAPE[bg]["sys"] * z
        n = (SHAPE[bg]["cols"] - 2) * z
        num_cb = int(rng.choice([1, 1, 2, 3, 4]))
        l_cb = 24 if num_cb > 1 else 0
        tb_crc16 = int(rng.integers(0, 2))
        low = max(2 * z + 1, 25 if num_cb > 1 else 1)
        if low > k:
            continue
        kprime = int(rng.integers(low, k + 1))
        if (num_cb * (kprime - l_cb)) % 8 or num_cb * (kprime - l_cb) - (16 if tb_crc16 else 24) < 8:
            continue
        qm = int(rng.choice(QM))
        ncb = 0 if rng.random() < 0.6 else int(rng.integers(k - 2 * z, n + 1))
        high = min(2 * (ncb or n), 12000)
        e0 = qm * int(rng.integers(0 if rng.random() < 0.1 else 1, high // qm + 1))
        e1 = qm * int(rng.integers(1, high // qm + 1))
        return job(f"enc{index}", bg=bg, z=z, kprime=kprime, num_cb=num_cb, rv=int(rng.integers(0, 4)), qm=qm,
                   ncb=ncb, tb_crc16=tb_crc16, e_switch=int(rng.integers(0, num_cb + 1)), e0=e0, e1=e1)


# WRITER
def write_enc_case(out, jobs, rng, alignment=True):
    out.mkdir(parents=True, exist_ok=True)
    lines = []
    for index, spec in enumerate(jobs):
        check_job(spec)
        if alignment:
            spec["in_off"] = (7 * index + 3) % 32
            spec["out_off"] = (11 * index + 5) % 32
        else:
            spec["in_off"] = int(rng.integers(0, 32))
            spec["out_off"] = int(rng.integers(0, 32))
        name = spec["name"]
        payload, tb, blocks = transport_block(spec, rng)
        bits = codeword_bits(spec, blocks)
        ldpc_vectors.write_bytes(out / f"{name}.pay", payload.tobytes())
        ldpc_vectors.write_bytes(out / f"{name}.cw", np.packbits(bits).tobytes())
        noise_name = tb_name = "-"
        if spec["action"] == "alt":
            alt = codeword_bits(spec, blocks, alt_matrix())
            if np.array_equal(alt, bits):
                raise RuntimeError(f"{name}: the other table gives the same codeword")
            ldpc_vectors.write_bytes(out / f"{name}_alt.cw", np.packbits(alt).tobytes())
        if spec["snr_db"] is not None:
            snr = spec["snr_db"]
            for _ in range(8):
                table = noise_table(len(bits), rng, snr)
                if decodes(spec, bits, table, tb):
                    break
                snr += 1.0
            else:
                raise RuntimeError(f"{name}: no SNR up to {snr} dB decodes")
            noise_name, tb_name = f"{name}.noise", f"{name}.tb"
            ldpc_vectors.write_bytes(out / noise_name, table.tobytes())
            ldpc_vectors.write_bytes(out / tb_name, np.packbits(tb).tobytes())
        fields = " ".join(str(spec[f]) for f in FIELDS)
        lines.append(f"{name} {name}.pay {name}.cw {noise_name} {tb_name} {fields}")
    ldpc_vectors.write_file(out / "enc_jobs.txt", "\n".join(lines) + "\n")
    return len(lines)


CASES = {
    "basic": (BASIC, SMALL_DECODE),
    "limited_ncb": (LIMITED_NCB, SMALL_DECODE),
    "loopback": (LOOPBACK, SMALL_DECODE),
    "mixed": (MIXED, MIXED_DECODE),
    "behind": (BEHIND, SMALL_DECODE),
}


def write_folder(out, name, seed):
    rng = np.random.default_rng([seed, sum(map(ord, name))])
    if name == "behind_random":
        encode_jobs, decode_jobs = behind_random(rng), SMALL_DECODE
        folder = out / name / f"seed{seed}"
    else:
        encode_jobs, decode_jobs = CASES[name]
        folder = out / name
    if name == "mixed":
        folder.mkdir(parents=True, exist_ok=True)
        ldpc_vectors.write_bytes(folder / "code_table_bg1_alt.bin", alt_table())
    decode_cases.write_case(folder, decode_jobs, rng)
    return write_enc_case(folder, [dict(spec) for spec in encode_jobs], rng)


def write_pool(folder, seed, count):
    """Encode jobs of the soak pool, from a stream of their own"""
    rng = np.random.default_rng([seed, 4071])
    return write_enc_case(folder, [random_job(rng, i) for i in range(count)], rng, alignment=False)


def main():
    parser = argparse.ArgumentParser(description="Write the inputs of the top-level encoder tests.")
    parser.add_argument("--out", default="build/test/top_enc")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("cases", nargs="*", help="case folders, all when empty")
    args = parser.parse_args()
    for name in args.cases or list(CASES):
        if name not in CASES and name != "behind_random":
            parser.error(f"unknown case {name}")
        count = write_folder(pathlib.Path(args.out), name, args.seed)
        print(f"{name}: {count} encode jobs")


if __name__ == "__main__":
    main()
