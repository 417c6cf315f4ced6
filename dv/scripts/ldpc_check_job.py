#!/usr/bin/env python3
import pathlib
import struct
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import ldpc_model  # noqa: E402
import ldpc_tables  # noqa: E402
import ldpc_vectors as vec  # noqa: E402

OK, DESC_ERROR, SLVERR, DECERR, NO_CODE_TABLE, TABLE_ERROR = 0, 1, 5, 6, 7, 8
failures = []


def expect(condition, text):
    if not condition:
        failures.append(text)
        print(f"FAIL {text}")


def fresh_memory():
    memory = ldpc_model.Memory()
    for bg in (1, 2):
        memory.write(vec.TABLE_ADDR[bg], ldpc_tables.code_table(bg))
    return memory


def loaded_model(memory):
    model = ldpc_model.JobModel(memory)
    for bg in (1, 2):
        status, cpl = model.run(vec.code_load(bg))
        expect(status == 0 and cpl.status == OK, f"CODE_LOAD of BG{bg}")
    return model


def patch(desc, offset, value, fmt="<I"):
    desc = bytearray(desc)
    struct.pack_into(fmt, desc, offset, value)
    return bytes(desc)


def set_bits(desc, word_offset, shift, width, value):
    word = struct.unpack_from("<I", desc, word_offset)[0]
    mask = (1 << width) - 1
    return patch(desc, word_offset, (word & ~(mask << shift)) | (value & mask) << shift)


# CODE TABLES AND OPCODES

def check_code_load():
    memory = fresh_memory()
    model = ldpc_model.JobModel(memory)
    desc = vec.descriptor(2, 15, 120, 3, qm=2)
    status, cpl = model.run(desc)
    expect(cpl.status == NO_CODE_TABLE and not model.reads and not model.writes,
           f"LDPC without a code table: status {cpl.status}")

    # BG2 descriptor pointing at the BG1 table
    bad = patch(vec.code_load(2), 0x10, vec.TABLE_ADDR[1], "<Q")
    status, cpl = model.run(bad)
    expect(cpl.status == TABLE_ERROR, f"mismatched header: status {cpl.status}")
    status, cpl = model.run(desc)
    expect(cpl.status == NO_CODE_TABLE, "failed CODE_LOAD registered a table")

    for word, value in ((0, 0x4350444D), (2, 198), (3, 42 | 53 << 16), (5, 1)):
        memory.write(vec.TABLE_ADDR[2] + 4 * word, struct.pack("<I", value))
        status, cpl = model.run(vec.code_load(2))
        expect(cpl.status == TABLE_ERROR, f"header word {word} changed: status {cpl.status}")
        memory.write(vec.TABLE_ADDR[2], ldpc_tables.code_table(2)[:32])
    status, cpl = model.run(vec.code_load(2))
    expect(cpl.status == OK and not model.writes, "CODE_LOAD after the header was restored")

    # Every valid opcode runs
    every = loaded_model(fresh_memory())
    for name, d in (("LDPC", desc), ("LDPC HARQ 1", vec.descriptor(2, 15, 120, 3, harq=1)),
                    ("LDPC HARQ 2", vec.descriptor(2, 15, 120, 3, harq=2))):
        status, cpl = every.run(d)
        expect(status == 0 and cpl.status == OK, f"{name}: model {status}, status {cpl.status}")
    turbo = struct.pack("<IIIIQQ", 2 | 1 << 20 | 6 << 21 | 1 << 26, 7, 6144, 263 | 480 << 16,
                        0x1000, 0x2000) + bytes(32)
    status, cpl = every.run(turbo)
    expect(status == -1 and not every.reads and not every.writes,
           f"TURBO left to the turbo model: model {status}, status {cpl.status}")
    status, cpl = every.run(patch(turbo, 8, 6100))
    expect(cpl.status == DESC_ERROR, f"TURBO with K 6100: status {cpl.status}")
    print("code tables and every opcode")


# DESCRIPTOR CHECKS

def check_descriptor_errors():
    model = loaded_model(fresh_memory())
    base = vec.descriptor(1, 12, 25, 8, qm=2)
    status, cpl = model.run(base)
    expect(cpl.status == OK, f"K' = 2Z + 1 with eight code blocks: status {cpl.status}")
    cases = {
        "opcode 0": patch(base, 0, 0),
        "opcode 4": set_bits(base, 0, 0, 8, 4),
        "Z 17": set_bits(base, 8, 0, 9, 17),
        "QM 3": set_bits(base, 0, 11, 4, 3),
        "MAXIT 0": set_bits(base, 0, 21, 5, 0),
        "NUM_CB 0": set_bits(base, 12, 16, 8, 0),
        "HARQ 3": set_bits(base, 0, 15, 2, 3),
        "K' 2Z": set_bits(base, 8, 16, 14, 24),
        "K' above K": set_bits(base, 8, 16, 14, 22 * 12 + 1),
        "NCB below K - 2Z": set_bits(base, 12, 0, 16, 20 * 12 - 1),
        "NCB above N": set_bits(base, 12, 0, 16, 66 * 12 + 1),
        "LAYERS 3": set_bits(base, 12, 24, 8, 3),
        "LAYERS 47": set_bits(base, 12, 24, 8, 47),
        "output not whole bytes": set_bits(base, 12, 16, 8, 7),
    }
    for field in range(6):
        cases[f"address field {field} bit 48"] = patch(base, 0x14 + 8 * field, 1 << 16)

    # K' of L_CB = 24 or less with more than one code block, at lifting sizes where 2Z + 1 <= 24
    def small(z, kprime, num_cb, bg=1):
        desc = set_bits(set_bits(base, 8, 0, 9, z), 8, 16, 14, kprime)
        return set_bits(set_bits(desc, 12, 16, 8, num_cb), 0, 8, 1, bg - 1)
    for z, kprime, num_cb, bg in ((11, 24, 2, 1), (11, 23, 8, 1), (8, 24, 2, 1), (8, 24, 255, 1),
                                  (8, 20, 2, 1), (2, 8, 2, 1), (4, 24, 2, 2), (2, 20, 2, 2),
                                  (8, 25, 2, 1)):
        cases[f"Z {z} K' {kprime} with {num_cb} code blocks, BG{bg}"] = small(z, kprime, num_cb, bg)
    for name, desc in cases.items():
        status, cpl = model.run(desc)
        expect(cpl.status == DESC_ERROR and not model.reads and not model.writes,
               f"{name}: status {cpl.status}, {len(model.reads)} reads")
    limits = {"NCB = K - 2Z": set_bits(base, 12, 0, 16, 20 * 12),
              "NCB = N": set_bits(base, 12, 0, 16, 66 * 12),
              "LAYERS 4": set_bits(base, 12, 24, 8, 4),
              "LAYERS 46": set_bits(base, 12, 24, 8, 46),
              "Z 8 K' 28 with two code blocks": small(8, 28, 2),
              "Z 8 K' 25 with eight code blocks": small(8, 25, 8),
              "Z 8 K' 24 with one code block": small(8, 24, 1),
              "Z 4 K' 28 with two code blocks, BG2": small(4, 28, 2, 2)}
    for name, desc in limits.items():
        status, cpl = model.run(desc)
        expect(cpl.status == OK, f"{name}: status {cpl.status}")
    print(f"descriptor checks: {len(cases)} errors and {len(limits) + 1} limits")


# DECODED JOBS

def unpack_cpl(entry):
    words = struct.unpack("<8I", entry)
    return {"tag": words[0], "status": words[1] & 0xFF, "queue": words[1] >> 8 & 3,
            "opcode": words[1] >> 16 & 0xFF, "tb_crc_ok": words[1] >> 24 & 1,
            "cb_crc_all": words[1] >> 25 & 1, "index": words[2] & 0xFFFF,
            "cb_done": words[2] >> 16, "iterations": words[3] & 0xFFFF,
            "max_iterations": words[3] >> 16 & 0xFF, "weight": words[4],
            "perf": words[5:]}


def check_decoded_job():
    rng = np.random.default_rng(9)
    bg, z, kprime, num_cb, qm = 2, 15, 120, 3, 2
    e = [600, 0, 600]
    memory = fresh_memory()
    blocks, tb = vec.transport_block(bg, z, kprime, num_cb, 1, rng)
    stream = []
    for r, block in enumerate(blocks):
        memory.write(vec.CB_ADDR + 16 * r, struct.pack("<IIII", e[r], 0xDEADBEEF, 7, 7))
        if e[r]:
            sent = vec.rate_match(bg, z, kprime, 0, 0, qm, e[r], vec.encode(bg, z, block))
            stream.append(vec.llr_bytes(sent, rng, 8.0))
    memory.write(vec.IN_ADDR, np.concatenate(stream).tobytes())
    out_bytes = num_cb * (kprime - 24) // 8
    memory.write(vec.OUT_ADDR - 1, bytes([0xAA] * (out_bytes + 2)))
    model = loaded_model(memory)
    desc = vec.descriptor(bg, z, kprime, num_cb, qm=qm, tb_crc16=1, tag=0x55, maxit=6)
    status, cpl = model.run(desc)
    entry = unpack_cpl(ldpc_model.JobModel.pack(cpl, 2, 9))
    expect(status == 0 and entry["status"] == OK, f"skip job: status {entry['status']}")
    expect(entry["cb_done"] == 2 and entry["tb_crc_ok"] == 0 and entry["cb_crc_all"] == 0,
           f"skip job flags {entry}")
    expect((entry["tag"], entry["queue"], entry["opcode"], entry["index"]) == (0x55, 2, 1, 9),
           "completion header fields")
    expect(entry["perf"] == (0, 0, 0), "performance words are not modelled")

    # Skipped block: result word 0 and its own bytes untouched
    words = [struct.unpack("<4I", memory.read(vec.CB_ADDR + 16 * r, 16)) for r in range(num_cb)]
    expect(words[1][1] == 0 and words[0][1] >> 31 and words[2][1] >> 31, "result word 1 DONE")
    expect(all(w[0] == e[r] and w[2:] == (7, 7) for r, w in enumerate(words)),
           "words 0, 2 and 3 of the code-block table changed")
    expect(sum(w[1] & 0x1F for w in words) == entry["iterations"], "iterations summed")
    out = memory.read(vec.OUT_ADDR - 1, out_bytes + 2)
    expect(out[0] == 0xAA and out[-1] == 0xAA, "bytes outside the output written")
    bits = np.concatenate([blocks[0][:96], np.zeros(96, np.uint8), blocks[2][:96]])
    expected = np.packbits(bits)
    for b in range(out_bytes):
        if 12 <= b < 24:
            expect(out[1 + b] == 0xAA, f"byte {b} of the skipped block written")
        else:
            expect(out[1 + b] == expected[b], f"output byte {b}: {out[1 + b]:02x} "
                                              f"expected {expected[b]:02x}")

    # Every block present: the output is the transport block and its CRC passes
    memory.write(vec.CB_ADDR + 16, struct.pack("<I", 600))
    sent = vec.rate_match(bg, z, kprime, 0, 0, qm, 600, vec.encode(bg, z, blocks[1]))
    memory.write(vec.IN_ADDR + 600, vec.llr_bytes(sent, rng, 8.0).tobytes())
    memory.write(vec.IN_ADDR + 1200, np.concatenate(stream)[600:].tobytes())
    status, cpl = model.run(desc)
    out = memory.read(vec.OUT_ADDR, out_bytes)
    expect(cpl.status == OK and cpl.tb_crc_ok and cpl.cb_crc_all and cpl.cb_done == 3,
           "full transport block")
    expect(out == np.packbits(tb).tobytes(), "output bytes differ from the transport block")

    # A bad order table ends the job before any LLR read
    edges = ldpc_tables.edge_words(bg, ldpc_tables.set_index(z))
    order = np.arange(len(edges), dtype="<u2")
    order[5] = order[4]
    memory.write(vec.ORDER_ADDR, order.tobytes())
    status, cpl = model.run(vec.descriptor(bg, z, kprime, num_cb, qm=qm, tb_crc16=1,
                                           order_addr=vec.ORDER_ADDR))
    llr_reads = [r for r in model.reads if r[0] >= vec.IN_ADDR]
    expect(cpl.status == DESC_ERROR and not llr_reads and not model.writes,
           f"repeated edge in the order table: status {cpl.status}")
    order[5] = 5

    # Rows that are not contiguous: the last edge of the first row moved behind the second row.
    # Only the edge array and the order table are read, and nothing is written.
    rows = [int(w) >> 24 & 0x3F for w in edges]
    first_row = [e for e in order if rows[e] == rows[order[0]]]
    second_row = [e for e in order if rows[e] == rows[order[len(first_row)]]]
    split = np.concatenate([first_row[:-1], second_row, first_row[-1:],
                            order[len(first_row) + len(second_row):]]).astype("<u2")
    memory.write(vec.ORDER_ADDR, split.tobytes())
    status, cpl = model.run(vec.descriptor(bg, z, kprime, num_cb, qm=qm, tb_crc16=1,
                                           order_addr=vec.ORDER_ADDR))
    table_lo = vec.TABLE_ADDR[bg]
    table_hi = table_lo + len(ldpc_tables.code_table(bg))
    stray = [r for r in model.reads if not (table_lo <= r[0] and r[0] + r[1] <= table_hi) and
             not (vec.ORDER_ADDR <= r[0] and r[0] + r[1] <= vec.ORDER_ADDR + 2 * len(order))]
    expect(cpl.status == DESC_ERROR and not stray and not model.writes,
           f"rows not contiguous in the order table: status {cpl.status}, reads {stray}")
    memory.write(vec.ORDER_ADDR, order.tobytes())
    status, cpl = model.run(vec.descriptor(bg, z, kprime, num_cb, qm=qm, tb_crc16=1,
                                           order_addr=vec.ORDER_ADDR))
    expect(cpl.status == OK and cpl.tb_crc_ok, "row order given as a table")

    # AXI errors after the first code block has decoded: CB_DONE is 0 in a stopped job's entry
    for resp, code in ((2, SLVERR), (3, DECERR)):
        memory.errors = [(vec.IN_ADDR + 700, vec.IN_ADDR + 700, resp)]
        status, cpl = model.run(desc)
        expect(status == ldpc_model.EMEM and cpl.status == code and cpl.cb_done == 0,
               f"AXI response {resp}: status {cpl.status}")
        memory.errors = [(vec.CB_ADDR + 16 * 2 + 4, vec.CB_ADDR + 16 * 2 + 4, resp)]
        status, cpl = model.run(desc)
        expect(status == ldpc_model.EMEM and cpl.status == code and cpl.cb_done == 0 and
               cpl.iterations == 0 and not cpl.tb_crc_ok,
               f"AXI response {resp} on the last result: status {cpl.status}, CB_DONE {cpl.cb_done}")
    memory.errors = []
    print("decoded jobs: skipped block, transport block, order table, AXI errors")


def check_harq():
    rng = np.random.default_rng(3)
    bg, z, kprime, qm = 1, 8, 160, 2
    memory = fresh_memory()
    blocks, _ = vec.transport_block(bg, z, kprime, 1, 1, rng)
    codeword = vec.encode(bg, z, blocks[0])
    e = 400
    first = vec.llr_bytes(vec.rate_match(bg, z, kprime, 0, 0, qm, e, codeword), rng, 0.0)
    memory.write(vec.CB_ADDR, struct.pack("<I", e))
    memory.write(vec.IN_ADDR, first.tobytes())
    model = loaded_model(memory)
    status, cpl = model.run(vec.descriptor(bg, z, kprime, 1, qm=qm, harq=1, tb_crc16=1))
    expect(cpl.status == OK, f"HARQ first transmission: status {cpl.status}")

    ncb = 66 * z
    soft = ldpc_model.rate_recover(bg, z, kprime, 0, 0, qm, first).astype(int)
    soft[kprime - 2 * z:20 * z] = 0
    bits = ((soft[:ncb, None] & 0x3F) >> np.arange(6)) & 1
    packed = np.packbits(bits.reshape(-1), bitorder="little").tobytes()
    expect(memory.read(vec.HARQ_WR_ADDR, len(packed)) == packed, "HARQ buffer contents")

    # Combine: the stored buffer plus a second copy of rv 2
    memory.write(vec.HARQ_RD_ADDR, packed)
    second = vec.llr_bytes(vec.rate_match(bg, z, kprime, 0, 2, qm, e, codeword), rng, 0.0)
    memory.write(vec.IN_ADDR, second.tobytes())
    status, cpl = model.run(vec.descriptor(bg, z, kprime, 1, qm=qm, rv=2, harq=2, tb_crc16=1))
    new = ldpc_model.rate_recover(bg, z, kprime, 0, 2, qm, second).astype(int)
    combined = np.clip(soft + new, -31, 31)
    combined[kprime - 2 * z:20 * z] = 0
    bits = ((combined[:ncb, None] & 0x3F) >> np.arange(6)) & 1
    packed = np.packbits(bits.reshape(-1), bitorder="little").tobytes()
    expect(cpl.status == OK and memory.read(vec.HARQ_WR_ADDR, len(packed)) == packed,
           "HARQ combined buffer")
    print("HARQ: first transmission and combine")


def main():
    check_code_load()
    check_descriptor_errors()
    check_decoded_job()
    check_harq()
    if failures:
        print(f"{len(failures)} failures")
        sys.exit(1)
    print("PASS ldpc_check_job")


if __name__ == "__main__":
    main()
