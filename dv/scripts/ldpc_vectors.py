#!/usr/bin/env python3
import argparse
import functools
import pathlib
import struct
import sys

import numpy as np
from py3gpp.nrCRCEncode import nrCRCEncode
from py3gpp.nrLDPCEncode import _encode, _gen_submat
from py3gpp.nrRateMatchLDPC import _rateMatch

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import ldpc_model  # noqa: E402
import ldpc_tables  # noqa: E402

SHAPE = ldpc_model.SHAPE
CRC_NAME = {ldpc_model.CRC_24A: "24A", ldpc_model.CRC_24B: "24B", ldpc_model.CRC_16: "16"}

# MEMORY MAP
TABLE_ADDR = {1: 0x0001_0000, 2: 0x0002_0000}
ORDER_ADDR = 0x0003_0000
CB_ADDR = 0x0003_1000
DESC_ADDR = 0x0003_2000
OUT_ADDR = 0x0004_0003
HARQ_RD_ADDR = 0x0010_0000
HARQ_WR_ADDR = 0x0020_0000
IN_ADDR = 0x0100_0005


# ENCODING

@functools.lru_cache(maxsize=None)
def _submatrices(bg, z):
    # nrLDPCEncode derives the set index from K for BG2 and picks the wrong set
    # for Z <= 64, so the encoder is fed the set of 38.212 Table 5.3.2-1 here.
    matrix = ldpc_tables.base_matrix(bg, ldpc_tables.set_index(z))
    return _gen_submat(matrix, SHAPE[bg]["sys"], z, bg)


def encode(bg, z, info):
    """Codeword bits 0..cols*Z-1 of K' information bits (filler encoded as 0)."""
    k = SHAPE[bg]["sys"] * z
    message = np.zeros(k, dtype=int)
    message[:len(info)] = info
    return np.asarray(_encode(message, *_submatrices(bg, z)), dtype=np.uint8)


def syndrome_ok(bg, z, codeword):
    edges = ldpc_tables.edge_words(bg, ldpc_tables.set_index(z))
    check = np.zeros((SHAPE[bg]["rows"], z), dtype=np.uint8)
    for word in edges:
        row, col, shift = int(word >> 24 & 0x3F), int(word >> 16 & 0x7F), int(word & 0x1FF) % z
        check[row] ^= np.roll(codeword[col * z:(col + 1) * z], -shift)
    return not check.any()


def attach_crc(bits, crc_type):
    return nrCRCEncode(np.asarray(bits, dtype=int), CRC_NAME[crc_type])[:, 0].astype(np.uint8)


def rate_match(bg, z, kprime, ncb, rv, qm, e, codeword):
    """38.212 5.4.2 through py3gpp, with the limited buffer taken before selection."""
    n = (SHAPE[bg]["cols"] - 2) * z
    ncb = ncb or n
    d = codeword[2 * z:].astype(int)
    d[kprime - 2 * z:SHAPE[bg]["sys"] * z - 2 * z] = -1
    return _rateMatch(d[:ncb], e, ldpc_model.k0(bg, z, ncb, rv), ncb, qm).astype(np.uint8)


# CHANNEL

def llr_bytes(bits, rng, snr_db=None, scale=4.0):
    """BPSK over AWGN (noiseless without snr_db), quantized to one signed byte."""
    symbols = 1.0 - 2.0 * np.asarray(bits, dtype=float)
    if snr_db is None:
        llr = symbols * 4.0 * scale
    else:
        sigma2 = 10.0 ** (-snr_db / 10.0)
        received = symbols + rng.normal(0.0, np.sqrt(sigma2), len(symbols))
        llr = 2.0 * received / sigma2 * scale
    return np.clip(np.rint(llr), -127, 127).astype(np.int8)


# TRANSPORT BLOCKS

def transport_block(bg, z, kprime, num_cb, tb_crc16, rng):
    """Code blocks of K' bits (CRCs attached) and the B output bits."""
    l_cb = 24 if num_cb > 1 else 0
    l_tb = 16 if tb_crc16 else 24
    total = num_cb * (kprime - l_cb)
    data = rng.integers(0, 2, total - l_tb)
    tb = attach_crc(data, ldpc_model.CRC_16 if tb_crc16 else ldpc_model.CRC_24A)
    blocks = []
    for r in range(num_cb):
        part = tb[r * (kprime - l_cb):(r + 1) * (kprime - l_cb)]
        blocks.append(attach_crc(part, ldpc_model.CRC_24B) if num_cb > 1 else part)
    return blocks, tb


def descriptor(bg, z, kprime, num_cb, *, rv=0, qm=2, ncb=0, harq=0, offset=1, stop_syn=1,
               stop_crc=0, maxit=8, tb_crc16=0, layers=0, tag=0, order_addr=0):
    ctrl = (1 | (bg - 1) << 8 | rv << 9 | qm << 11 | harq << 15 | offset << 17 |
            stop_syn << 19 | stop_crc << 20 | maxit << 21 | tb_crc16 << 26)
    return struct.pack("<IIIIQQQQQQ", ctrl, tag, z | kprime << 16,
                       ncb | num_cb << 16 | layers << 24, IN_ADDR, OUT_ADDR, HARQ_RD_ADDR,
                       HARQ_WR_ADDR, CB_ADDR, order_addr)


def code_load(bg, tag=0):
    return struct.pack("<IIQQQQQQQ", 3 | (bg - 1) << 8, tag, 0, TABLE_ADDR[bg], 0, 0, 0, 0, 0)


def build_job(case, rng):
    """Memory image, descriptors and expected writes of one job case."""
    bg, z, kprime, num_cb = case["bg"], case["z"], case["kprime"], case["num_cb"]
    params = {k: case[k] for k in ("rv", "qm", "ncb", "harq", "offset", "stop_syn", "stop_crc",
                                   "maxit", "tb_crc16", "layers") if k in case}
    memory = ldpc_model.Memory()
    for graph in (1, 2):
        memory.write(TABLE_ADDR[graph], ldpc_tables.code_table(graph))

    blocks, _ = transport_block(bg, z, kprime, num_cb, params.get("tb_crc16", 0), rng)
    llr_stream = []
    for r, block in enumerate(blocks):
        e = case["e"][r]
        memory.write(CB_ADDR + 16 * r, struct.pack("<I", e))
        if e == 0:
            continue
        sent = rate_match(bg, z, kprime, params.get("ncb", 0), params.get("rv", 0),
                          params.get("qm", 2), e, encode(bg, z, block))
        llr_stream.append(llr_bytes(sent, rng, case.get("snr_db")))
    stream = np.concatenate(llr_stream) if llr_stream else np.zeros(0, dtype=np.int8)
    memory.write(IN_ADDR, stream.tobytes())

    order_addr = 0
    if "order" in case:
        order_addr = ORDER_ADDR
        memory.write(ORDER_ADDR, np.asarray(case["order"], dtype="<u2").tobytes())

    descriptors = [code_load(1, tag=0x100), code_load(2, tag=0x200),
                   descriptor(bg, z, kprime, num_cb, tag=case.get("tag", 0x1234),
                              order_addr=order_addr, **params)]
    initial = dict(memory.data)
    model = ldpc_model.JobModel(memory)
    completions, writes = [], []
    for index, desc in enumerate(descriptors):
        status, cpl = model.run(desc)
        if status != 0:
            raise RuntimeError(f"model returned {status} for descriptor {index}")
        completions.append(ldpc_model.JobModel.pack(cpl, 0, index))
        writes.extend(model.writes)
    return initial, descriptors, completions, writes, cpl


write_bytes = ldpc_tables.write_bytes
write_file = ldpc_tables.write_file


def write_mem_image(path, data):
    """$readmemh image of a byte-wide memory: @address lines and one byte per line."""
    lines, previous = [], None
    for addr in sorted(data):
        if previous is None or addr != previous + 1:
            lines.append(f"@{addr:x}")
        lines.append(f"{data[addr]:02x}")
        previous = addr
    write_file(path, "\n".join(lines) + "\n")


def write_job(out, name, initial, descriptors, completions, writes):
    write_mem_image(out / f"{name}.mem", initial)
    expected = {}
    for addr, payload in writes:
        for i, byte in enumerate(payload):
            expected[addr + i] = byte
    write_mem_image(out / f"{name}.exp", expected)
    write_file(out / f"{name}.desc",
               "".join(f"{b:02x}\n" for desc in descriptors for b in desc))
    write_file(out / f"{name}.cpl",
               "".join(f"{b:02x}\n" for entry in completions for b in entry))


def write_code_block(out, name, case, rng):
    """Codeword LLRs, edges and expected decode of one code block for core tests."""
    bg, z, kprime = case["bg"], case["z"], case["kprime"]
    info = attach_crc(rng.integers(0, 2, kprime - 24), ldpc_model.CRC_24B)
    codeword = encode(bg, z, info)
    e = case["e"]
    sent = rate_match(bg, z, kprime, case.get("ncb", 0), case.get("rv", 0), case.get("qm", 2),
                      e, codeword)
    stream = llr_bytes(sent, rng, case.get("snr_db"))
    soft = ldpc_model.rate_recover(bg, z, kprime, case.get("ncb", 0), case.get("rv", 0),
                                   case.get("qm", 2), stream)
    llr = ldpc_model.codeword_llr(bg, z, kprime, case.get("ncb", 0), soft)
    edges = ldpc_tables.edge_words(bg, ldpc_tables.set_index(z))
    status, hard, post, iterations, weight, crc_ok = ldpc_model.decode(
        bg, z, kprime, llr, edges, layers=case.get("layers", 0), offset=case.get("offset", 1),
        maxit=case.get("maxit", 8), stop_syn=case.get("stop_syn", 1),
        stop_crc=case.get("stop_crc", 0), crc_type=ldpc_model.CRC_24B, order=case.get("order"))
    if status != 0:
        raise RuntimeError(f"model refused {name} ({status})")
    ncb = case.get("ncb", 0)
    fields = (bg, z, kprime, ncb, case.get("rv", 0), case.get("qm", 2), e,
              case.get("layers", 0), case.get("offset", 1), case.get("maxit", 8),
              case.get("stop_syn", 1), case.get("stop_crc", 0), len(edges))
    write_file(out / f"{name}.params", " ".join(str(f) for f in fields) + "\n")
    write_file(out / f"{name}.in", "".join(f"{v:02x}\n" for v in stream.view(np.uint8)))
    landing = ldpc_model.landing_image(bg, z, llr).reshape(-1)
    write_file(out / f"{name}.landing", "".join(f"{v:02x}\n" for v in landing.view(np.uint8)))
    write_file(out / f"{name}.llr", "".join(f"{v:02x}\n" for v in llr.view(np.uint8)))
    write_file(out / f"{name}.edges", "".join(f"{w:08x}\n" for w in edges))
    write_file(out / f"{name}.hard", "".join(f"{v:x}\n" for v in hard))
    write_file(out / f"{name}.post", "".join(f"{v:02x}\n" for v in post.view(np.uint8)))
    write_file(out / f"{name}.result", 
        f"iterations {iterations}\nsyndrome_weight {weight}\ncrc_ok {crc_ok}\n")
    return iterations, weight, crc_ok


# CASES

JOB_CASES = {
    "bg1_z384_one": dict(bg=1, z=384, kprime=8448, num_cb=1, qm=2, e=[25344], snr_db=0.0),
    "bg2_z36_two": dict(bg=2, z=36, kprime=344, num_cb=2, qm=4, rv=1, e=[1000, 1004],
                        snr_db=1.0),
    "bg1_z104_rv3_short": dict(bg=1, z=104, kprime=304, num_cb=1, qm=6, rv=3,
                               e=[1200], tb_crc16=1, snr_db=6.0),
    "bg2_z15_skip": dict(bg=2, z=15, kprime=120, num_cb=3, qm=1, e=[600, 0, 600], snr_db=3.0),
}

CB_CASES = {
    "cb_bg1_z384": dict(bg=1, z=384, kprime=8448, qm=2, e=25344, snr_db=0.5),
    "cb_bg2_z384": dict(bg=2, z=384, kprime=3840, qm=2, e=19200, snr_db=-1.0),
    "cb_bg1_z36": dict(bg=1, z=36, kprime=700, qm=1, e=2000, snr_db=4.0, layers=12),
    "cb_bg2_z120_ncb": dict(bg=2, z=120, kprime=1100, qm=8, e=4000, ncb=3000, rv=2,
                            snr_db=4.0),
}


def main():
    parser = argparse.ArgumentParser(description="Write LDPC test vectors.")
    parser.add_argument("--out", default="build/ldpcv/vectors")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("cases", nargs="*", help="case names, all when empty")
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    names = args.cases or list(JOB_CASES) + list(CB_CASES)
    for name in names:
        rng = np.random.default_rng([args.seed, sum(map(ord, name))])
        if name in JOB_CASES:
            initial, descriptors, completions, writes, cpl = build_job(JOB_CASES[name], rng)
            write_job(out, name, initial, descriptors, completions, writes)
            print(f"{name}: status {cpl.status} cb_done {cpl.cb_done} tb_crc_ok {cpl.tb_crc_ok} "
                  f"iterations {cpl.iterations}")
        elif name in CB_CASES:
            iterations, weight, crc_ok = write_code_block(out, name, CB_CASES[name], rng)
            print(f"{name}: iterations {iterations} weight {weight} crc_ok {crc_ok}")
        else:
            parser.error(f"unknown case {name}")


if __name__ == "__main__":
    main()
