#!/usr/bin/env python3
import ctypes
import pathlib
import struct
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
SOURCES = [ROOT / "dv" / "model" / name for name in
           ("abj_model_fe.c", "abj_model_ldpc.c", "abj_model_enc.c", "abj_model_turbo.c")]
BUILD = ROOT / "build" / "order"
LIBRARY = BUILD / "libabj_model_fe.so"

RING_BASE = 0x0300_0000
CPL_BASE = 0x0310_0000
DESC_ERROR = 1
READY_AFTER = 5  # cycles from the last descriptor beat to ready, at the earliest
READY_LATEST = 15  # the same, at the latest


def load():
    headers = list((ROOT / "dv" / "model").glob("*.h")) + [ROOT / "sw" / "include" / "abj_regs.h"]
    newest = max(p.stat().st_mtime for p in SOURCES + headers)
    BUILD.mkdir(parents=True, exist_ok=True)
    if not LIBRARY.exists() or LIBRARY.stat().st_mtime < newest:
        subprocess.run(["cc", "-std=c99", "-O2", "-Wall", "-Wextra", "-fPIC", "-shared",
                        "-I", str(ROOT / "sw" / "include"), "-I", str(ROOT / "dv" / "model"),
                        *map(str, SOURCES), "-o", str(LIBRARY), "-lm"], check=True)
    lib = ctypes.CDLL(str(LIBRARY))
    lib.abj_mem_write8.argtypes = [ctypes.c_int64, ctypes.c_int]
    lib.abj_model_fetch_beat.argtypes = [ctypes.c_int, ctypes.c_int64, ctypes.c_int, ctypes.c_int64]
    lib.abj_model_cpl_write.argtypes = [ctypes.c_int, ctypes.c_int64, ctypes.c_int, ctypes.c_int64, ctypes.c_int64]
    lib.abj_model_job_start.argtypes = [ctypes.c_int, ctypes.c_int, ctypes.c_int, ctypes.c_int64]
    return lib


def outcome(lib):
    """What the model made of the starts: fail on a mismatch, open when a start was left unjudged,
    else judged."""
    if lib.abj_model_errors():
        return "fail"
    return "open" if lib.abj_model_ambiguous(0) else "judged"


class Engine:
    """The port events of one instance, as the testbench reports them to the front-end model."""

    def __init__(self, lib, priorities):
        self.lib = lib
        self.posted = [0] * 4
        self.started = [0] * 4
        self.prod = 0
        lib.abj_mem_init(1)
        lib.abj_model_reset(0)
        for q, priority in enumerate(priorities):
            self.reg(0x100 + 0x20 * q, RING_BASE + 0x1000 * q)
            self.reg(0x108 + 0x20 * q, 4)
            self.reg(0x114 + 0x20 * q, 1 | priority << 4)
        self.reg(0x040, CPL_BASE)
        self.reg(0x048, 4)
        self.reg(0x054, 1)
        lib.abj_model_set_order_check(0, 1)

    def reg(self, addr, value):
        self.lib.abj_model_reg_write(0, addr, value, 0xF)

    def write(self, addr, data):
        for i, byte in enumerate(data):
            self.lib.abj_mem_write8(addr + i, byte)

    # An LDPC descriptor with every field 0 completes DESC_ERROR and needs no engine.
    def post_failing(self, q, last_beat):
        index = self.posted[q]
        tag = 0x7100 + 0x10 * q + index
        self.write(RING_BASE + 0x1000 * q + 64 * index, struct.pack("<II", 1, tag) + bytes(56))
        self.posted[q] += 1
        self.reg(0x10C + 0x20 * q, self.posted[q])
        for half in range(2):
            self.lib.abj_model_fetch_beat(0, RING_BASE + 0x1000 * q + 64 * index + 32 * half, 0,
                                          last_beat - 1 + half)
        return tag

    def start(self, q, cycle):
        self.lib.abj_model_job_start(0, q, self.started[q], cycle)
        self.started[q] += 1

    # Entry of the oldest open job of ring q, B response taken at the given cycle
    def entry(self, q, index, tag, cycle):
        addr = CPL_BASE + 32 * (self.prod % 16)
        self.write(addr, struct.pack("<8I", tag, DESC_ERROR | q << 8 | 1 << 16, index, 0, 0, 0, 0, 0))
        self.prod += 1
        return self.lib.abj_model_cpl_write(0, addr, 0, cycle - 20, cycle)


def held_slots(lib, gap, first):
    """Three failing descriptors of ring 0 hold the decode side's slots. Ring 1 (priority 1) has a
    failing descriptor fetched long before, ring 2 (priority 3) one whose last beat is taken at a.
    The first held entry's B response is taken at s = a + gap, and ring `first` starts 3 cycles
    later."""
    engine = Engine(lib, (0, 1, 3, 0))
    tags = [engine.post_failing(0, 100 + 10 * k) for k in range(3)]
    for k in range(3):
        engine.start(0, 120 + 10 * k)
    engine.post_failing(1, 300)
    a = 1000
    engine.post_failing(2, a)
    s = a + gap
    engine.entry(0, 0, tags[0], s)
    engine.start(first, s + 3)
    return outcome(lib)


def ready_start(lib, delay):
    """One failing descriptor started `delay` cycles after its last beat, with every slot free."""
    engine = Engine(lib, (0, 0, 0, 0))
    engine.post_failing(0, 500)
    engine.start(0, 500 + delay)
    return outcome(lib)


def chained_start(lib, lead):
    """Ring 0 (priority 2) starts two jobs on slots freed at s and s + 1. The second pick comes
    at s + 1 or later, a cycle after the first. Ring 1 (priority 3) has its last beat taken
    `lead` cycles before s, so it is ready from s - lead + 5 on and surely from s - lead + 15."""
    engine = Engine(lib, (2, 3, 0, 0))
    tags = [engine.post_failing(2, 100 + 10 * k) for k in range(3)]
    for k in range(3):
        engine.start(2, 120 + 10 * k)
    engine.post_failing(0, 200)
    engine.post_failing(0, 210)
    s = 1000
    engine.post_failing(1, s - lead)
    engine.entry(2, 0, tags[0], s)
    engine.entry(2, 1, tags[1], s + 1)
    engine.start(0, s + 3)
    engine.start(0, s + 5)
    return outcome(lib)


def own_entry(lib, gap):
    """Ring 0 (priority 2) holds one decode slot and ring 1 (priority 3) two, the older of which
    ended at its start. That older entry's B response is taken at s and frees the slot. Ring 1's
    head has its last beat taken at a = s - gap, ring 0's head long before, and ring 0 starts
    3 cycles after s."""
    engine = Engine(lib, (2, 3, 0, 0))
    engine.post_failing(0, 100)
    engine.start(0, 110)
    tags = [engine.post_failing(1, 200 + 10 * k) for k in range(2)]
    engine.start(1, 220)
    engine.start(1, 230)
    engine.post_failing(0, 300)
    s = 1000
    engine.post_failing(1, s - gap)
    engine.entry(1, 0, tags[0], s)
    engine.start(0, s + 3)
    return outcome(lib)


def main():
    lib = load()
    cases = []

    # A head passed before its earliest ready cycle, or inside the ten cycles that read data of
    # running jobs can add, leaves the start open. From READY_LATEST on the pass is a mismatch.
    for gap in (3, 4, READY_AFTER, 6, READY_LATEST - 1, READY_LATEST, 40):
        cases.append((f"held slots, s - a = {gap}, ring 1 first", held_slots(lib, gap, 1),
                      "fail" if gap >= READY_LATEST else "open"))
    for gap in (5, 6, READY_LATEST - 1, READY_LATEST, 40):
        cases.append((f"held slots, s - a = {gap}, ring 2 first", held_slots(lib, gap, 2), "judged"))

    for delay in (0, READY_AFTER - 1, READY_AFTER, 8, READY_LATEST - 1):
        cases.append((f"start {delay} cycles after the last beat", ready_start(lib, delay),
                      "fail" if delay < READY_AFTER else "judged"))

    # The second pick is a cycle after the first, so the head is passed at lead and lead + 1.
    for lead in (3, 4, 5, READY_LATEST - 2, READY_LATEST - 1, READY_LATEST):
        cases.append((f"two starts on freed slots, ring 1 beat {lead} cycles before s", chained_start(lib, lead),
                      "fail" if lead >= READY_LATEST - 1 else "open"))

    for gap in (4, READY_AFTER, READY_LATEST - 1, READY_LATEST):
        cases.append((f"slot freed by the passed ring's own entry, s - a = {gap}", own_entry(lib, gap),
                      "fail" if gap >= READY_LATEST else "open"))

    wrong = 0
    for name, seen, expected in cases:
        print(f"{'ok  ' if seen == expected else 'FAIL'} {name}: {seen}, expected {expected}")
        wrong += seen != expected
    if wrong:
        print(f"{wrong} of {len(cases)} order cases wrong")
        sys.exit(1)
    print(f"PASS order_check ({len(cases)} cases)")


if __name__ == "__main__":
    main()
