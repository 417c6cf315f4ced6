#!/usr/bin/env python3
import pathlib
import struct
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import ldpc_check_rr  # noqa: E402
import ldpc_model  # noqa: E402
import ldpc_tables  # noqa: E402
import ldpc_vectors as vec  # noqa: E402

SHAPE = ldpc_model.SHAPE
RV_ORDER = (0, 2, 3, 1)
OK, SLVERR = 0, 5
failures = []


def expect(condition, text):
    if not condition:
        failures.append(text)
        print(f"FAIL {text}")


def geometry(bg, z, kprime, ncb):
    n = (SHAPE[bg]["cols"] - 2) * z
    k = SHAPE[bg]["sys"] * z
    ncb = ncb or n
    stride = -(-(-(-6 * ncb // 8)) // 32) * 32
    return n, k, ncb, stride


def pack(soft, bg, z, kprime, ncb):
    """Write-buffer bytes of one code block: 6 bits per position, filler as 0."""
    n, k, ncb, _ = geometry(bg, z, kprime, ncb)
    values = np.asarray(soft[:ncb], dtype=int).copy()
    values[kprime - 2 * z:k - 2 * z] = 0
    bits = ((values[:, None] & 0x3F) >> np.arange(6)) & 1
    return np.packbits(bits.reshape(-1), bitorder="little").tobytes()


# COMBINED RATE RECOVERY AGAINST PY3GPP
# Small LLRs keep every running sum inside six bits, so the saturating model must equal the plain
# sum of py3gpp's rate recovery over the four transmissions, buffer by buffer.
def combined_case(bg, z, kprime, ncb, qm, scale, rng):
    n, k, ncb_full, stride = geometry(bg, z, kprime, ncb)
    buffer = ncb_full - (k - kprime)
    memory = ldpc_model.Memory()
    for graph in (1, 2):
        memory.write(vec.TABLE_ADDR[graph], ldpc_tables.code_table(graph))
    model = ldpc_model.JobModel(memory)
    for graph in (1, 2):
        model.run(vec.code_load(graph))
    total = np.zeros(n)
    label = f"bg {bg} z {z} kprime {kprime} ncb {ncb_full} qm {qm}"
    for step, rv in enumerate(RV_ORDER):
        e = max(qm, int(buffer * scale) // qm * qm)
        if e > buffer and e % buffer == 0:
            e += qm
        repeats = -(-e // buffer)
        limit = max(1, 7 // repeats)
        llr = rng.integers(-limit, limit + 1, e).astype(np.int8)
        expected = ldpc_check_rr.reference(bg, z, kprime, ncb_full, rv, qm, llr)
        total += np.where(np.isinf(expected) | (expected == 31), 0, expected)
        memory.write(vec.CB_ADDR, struct.pack("<I", e))
        memory.write(vec.IN_ADDR, llr.tobytes())
        if step > 0:
            memory.write(vec.HARQ_RD_ADDR, memory.read(vec.HARQ_WR_ADDR, stride))
        desc = vec.descriptor(bg, z, kprime, 1, rv=rv, qm=qm, ncb=0 if ncb_full == n else ncb_full,
                              harq=1 if step == 0 else 2, maxit=1)
        status, cpl = model.run(desc)
        expect(status == 0 and cpl.status == OK, f"{label} rv {rv}: status {cpl.status}")
        written = memory.read(vec.HARQ_WR_ADDR, -(-6 * ncb_full // 8))
        want = pack(total, bg, z, kprime, ncb_full)
        bad = [i for i in range(len(want)) if written[i] != want[i]]
        expect(not bad, f"{label} after rv {RV_ORDER[:step + 1]}: {len(bad)} buffer bytes "
                        f"differ, first at {bad[:4]}")
    return 1


# SATURATION, FILLER AND UNSCHEDULED BLOCKS
# Large LLRs against a running-sum reference with the saturation of the specification.
def saturating_reference(bg, z, kprime, ncb, rv, qm, llr, old):
    n, k, ncb, _ = geometry(bg, z, kprime, ncb)
    acc = np.zeros(n, dtype=int)
    fill_lo, fill_hi = kprime - 2 * z, k - 2 * z
    per_row = len(llr) // qm
    pos = ldpc_model.k0(bg, z, ncb, rv)
    if fill_lo <= pos < fill_hi:
        pos = fill_hi
    if pos >= ncb:
        pos = 0
    for index in range(per_row * qm):
        row, column = divmod(index, per_row)
        value = int(np.clip(int(llr[row + column * qm]), -31, 31))
        acc[pos] = int(np.clip(acc[pos] + value, -31, 31))
        pos += 1
        if pos == fill_lo:
            pos = fill_hi
        if pos >= ncb:
            pos = 0
    soft = acc if old is None else np.clip(acc + old, -31, 31)
    soft[ncb:] = 0
    soft[fill_lo:fill_hi] = 31
    return soft


def saturation_case(bg, z, kprime, ncb, qm, rng):
    n, k, ncb_full, stride = geometry(bg, z, kprime, ncb)
    old = None
    label = f"saturation bg {bg} z {z} kprime {kprime} ncb {ncb_full} qm {qm}"
    for rv in RV_ORDER:
        e = (2 * ncb_full + 3 * qm) // qm * qm
        llr = rng.choice(np.array([-128, -127, -90, -32, -31, 31, 32, 90, 127], dtype=np.int8), e)
        want = saturating_reference(bg, z, kprime, ncb_full, rv, qm, llr, old)
        old_bytes = None if old is None else np.asarray(old, dtype=np.int8)
        got = ldpc_model.rate_recover(bg, z, kprime, 0 if ncb_full == n else ncb_full, rv, qm, llr,
                                      old_bytes)
        bad = np.nonzero(got.astype(int) != want)[0]
        expect(not len(bad), f"{label} rv {rv}: {len(bad)} positions differ, first {bad[:4]}")
        both_ends = (got[:ncb_full] == 31).sum() > 0 and (got[:ncb_full] == -31).sum() > 0
        expect(both_ends, f"{label} rv {rv}: the buffer does not reach both ends")
        old = np.where((np.arange(n) >= kprime - 2 * z) & (np.arange(n) < k - 2 * z), 0, want)
    return 1


# A code-block-group retransmission: code block 1 has E = 0 and keeps its stored soft values,
# which it still decodes and writes back.
def unscheduled_case(rng):
    bg, z, kprime, num_cb, qm = 2, 16, 128, 3, 2
    n, k, ncb, stride = geometry(bg, z, kprime, 0)
    memory = ldpc_model.Memory()
    for graph in (1, 2):
        memory.write(vec.TABLE_ADDR[graph], ldpc_tables.code_table(graph))
    model = ldpc_model.JobModel(memory)
    for graph in (1, 2):
        model.run(vec.code_load(graph))
    blocks, _ = vec.transport_block(bg, z, kprime, num_cb, 1, rng)
    stored = []
    for rv, e_list, harq in ((0, [400, 400, 400], 1), (2, [300, 0, 300], 2)):
        stream = []
        for r, block in enumerate(blocks):
            memory.write(vec.CB_ADDR + 16 * r, struct.pack("<I", e_list[r]))
            if e_list[r]:
                sent = vec.rate_match(bg, z, kprime, 0, rv, qm, e_list[r], vec.encode(bg, z, block))
                stream.append(vec.llr_bytes(sent, rng, 2.0))
        memory.write(vec.IN_ADDR, np.concatenate(stream).tobytes())
        if harq == 2:
            memory.write(vec.HARQ_RD_ADDR, memory.read(vec.HARQ_WR_ADDR, num_cb * stride))
        status, cpl = model.run(vec.descriptor(bg, z, kprime, num_cb, rv=rv, qm=qm, harq=harq,
                                               tb_crc16=1))
        expect(status == 0 and cpl.status == OK and cpl.cb_done == num_cb,
               f"code-block group rv {rv}: status {cpl.status}, {cpl.cb_done} blocks decoded")
        stored.append(memory.read(vec.HARQ_WR_ADDR, num_cb * stride))
    first, second = stored
    expect(second[stride:2 * stride] == first[stride:2 * stride],
           "E = 0 block did not write back its stored soft values unchanged")
    expect(second[:stride] != first[:stride], "scheduled block was not combined")
    return 1


# A SLVERR on the HARQ write sets HARQ_INCOMPLETE, and so does one on an LLR read.
def incomplete_case(rng):
    bg, z, kprime, qm = 1, 8, 160, 2
    n, k, ncb, stride = geometry(bg, z, kprime, 0)
    memory = ldpc_model.Memory()
    for graph in (1, 2):
        memory.write(vec.TABLE_ADDR[graph], ldpc_tables.code_table(graph))
    model = ldpc_model.JobModel(memory)
    for graph in (1, 2):
        model.run(vec.code_load(graph))
    memory.write(vec.CB_ADDR, struct.pack("<I", 400))
    memory.write(vec.IN_ADDR, rng.integers(-20, 20, 400).astype(np.int8).tobytes())
    for where, label in ((vec.HARQ_WR_ADDR + 40, "HARQ write"), (vec.IN_ADDR + 100, "LLR read")):
        memory.errors = [(where, where, 2)]
        status, cpl = model.run(vec.descriptor(bg, z, kprime, 1, qm=qm, harq=1))
        expect(cpl.status == SLVERR and cpl.harq_incomplete == 1,
               f"SLVERR on the {label}: status {cpl.status}, HARQ_INCOMPLETE {cpl.harq_incomplete}")
    memory.errors = []
    status, cpl = model.run(vec.descriptor(bg, z, kprime, 1, qm=qm, harq=1))
    expect(cpl.status == OK and cpl.harq_incomplete == 0, "HARQ_INCOMPLETE on a clean job")
    return 1


def main():
    rng = np.random.default_rng(77)
    count = 0
    for bg, z, kprime, ncb, qm, scale in ((1, 8, 160, 0, 2, 0.6), (1, 36, 704, 0, 6, 1.3),
                                          (2, 16, 120, 0, 4, 0.4), (2, 52, 480, 1800, 8, 1.7),
                                          (1, 104, 2000, 6000, 2, 0.9), (2, 384, 3840, 0, 2, 1.0),
                                          (1, 384, 8448, 0, 8, 0.5), (2, 64, 504, 520, 1, 2.2)):
        count += combined_case(bg, z, kprime, ncb, qm, scale, rng)
    print(f"combined rate recovery over rv {RV_ORDER}: {count} code blocks against py3gpp")
    for bg, z, kprime, ncb, qm in ((1, 12, 200, 0, 2), (2, 40, 300, 700, 6)):
        count += saturation_case(bg, z, kprime, ncb, qm, rng)
    print("saturation at both ends and filler")
    unscheduled_case(rng)
    incomplete_case(rng)
    print("code-block group with E = 0 and HARQ_INCOMPLETE")
    if failures:
        print(f"{len(failures)} failures")
        sys.exit(1)
    print("PASS ldpc_check_harq")


if __name__ == "__main__":
    main()
