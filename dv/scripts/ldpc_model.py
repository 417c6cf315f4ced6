import argparse
import ctypes
import pathlib
import subprocess
import sys

import numpy as np

import ldpc_tables

ROOT = pathlib.Path(__file__).resolve().parents[2]
SOURCE = ROOT / "dv" / "model" / "abj_model_ldpc.c"
HEADER = ROOT / "dv" / "model" / "abj_model_ldpc.h"
BUILD = ROOT / "build" / "ldpcv"
LIBRARY = BUILD / "libabj_model_ldpc.so"

CRC_NONE, CRC_24A, CRC_24B, CRC_16 = 0, 1, 2, 3
EORDER, EMEM = -2, -5
SHAPE = {1: {"rows": 46, "cols": 68, "sys": 22, "edges": 316},
         2: {"rows": 42, "cols": 52, "sys": 10, "edges": 197}}


class CbArgs(ctypes.Structure):
    _fields_ = [("bg", ctypes.c_int), ("z", ctypes.c_int), ("kprime", ctypes.c_int),
                ("layers", ctypes.c_int), ("offset", ctypes.c_int), ("maxit", ctypes.c_int),
                ("stop_syn", ctypes.c_int), ("stop_crc", ctypes.c_int),
                ("crc_type", ctypes.c_int), ("edges", ctypes.POINTER(ctypes.c_uint32)),
                ("num_edges", ctypes.c_int), ("order", ctypes.POINTER(ctypes.c_uint16)),
                ("order_len", ctypes.c_int)]


class CbResult(ctypes.Structure):
    _fields_ = [("iterations", ctypes.c_int), ("syndrome_weight", ctypes.c_int),
                ("crc_ok", ctypes.c_int)]


class RrArgs(ctypes.Structure):
    _fields_ = [("bg", ctypes.c_int), ("z", ctypes.c_int), ("kprime", ctypes.c_int),
                ("ncb", ctypes.c_int), ("rv", ctypes.c_int), ("qm", ctypes.c_int),
                ("e", ctypes.c_int)]


READ_FN = ctypes.CFUNCTYPE(ctypes.c_int, ctypes.c_void_p, ctypes.c_uint64,
                           ctypes.POINTER(ctypes.c_uint8), ctypes.c_uint32)
WRITE_FN = ctypes.CFUNCTYPE(ctypes.c_int, ctypes.c_void_p, ctypes.c_uint64,
                            ctypes.POINTER(ctypes.c_uint8), ctypes.c_uint32)


class ModelState(ctypes.Structure):
    _fields_ = [("table_addr", ctypes.c_uint64 * 2), ("table_valid", ctypes.c_int * 2),
                ("read", READ_FN), ("write", WRITE_FN), ("user", ctypes.c_void_p)]


class Completion(ctypes.Structure):
    _fields_ = [("status", ctypes.c_int), ("opcode", ctypes.c_int), ("tag", ctypes.c_uint32),
                ("tb_crc_ok", ctypes.c_int), ("cb_crc_all", ctypes.c_int),
                ("harq_incomplete", ctypes.c_int), ("cb_done", ctypes.c_int),
                ("iterations", ctypes.c_int), ("max_iterations", ctypes.c_int),
                ("syndrome_weight", ctypes.c_uint32)]


def _load():
    BUILD.mkdir(parents=True, exist_ok=True)
    newest = max(SOURCE.stat().st_mtime, HEADER.stat().st_mtime)
    if not LIBRARY.exists() or LIBRARY.stat().st_mtime < newest:
        subprocess.run(["cc", "-std=c99", "-O2", "-Wall", "-Wextra", "-fPIC", "-shared",
                        str(SOURCE), "-o", str(LIBRARY), "-lm"], check=True)
    lib = ctypes.CDLL(str(LIBRARY))
    lib.abj_model_crc.restype = ctypes.c_uint32
    return lib


LIB = _load()


def _ptr(array, ctype):
    return array.ctypes.data_as(ctypes.POINTER(ctype))


def set_index(z):
    return LIB.abj_model_ldpc_set_index(z)


def chunks(z):
    c, l, m = ctypes.c_int(), ctypes.c_int(), ctypes.c_int()
    if LIB.abj_model_ldpc_chunks(z, ctypes.byref(c), ctypes.byref(l), ctypes.byref(m)) != 0:
        raise ValueError(f"no lifting size {z}")
    return c.value, l.value, m.value


def k0(bg, z, ncb, rv):
    return LIB.abj_model_ldpc_k0(bg, z, ncb, rv)


def crc(crc_type, bits):
    bits = np.ascontiguousarray(bits, dtype=np.uint8)
    return LIB.abj_model_crc(crc_type, _ptr(bits, ctypes.c_uint8), len(bits))


def rate_recover(bg, z, kprime, ncb, rv, qm, llr_in, harq_old=None):
    """Soft values of circular-buffer positions 0..N-1."""
    llr_in = np.ascontiguousarray(llr_in, dtype=np.int8)
    n = (SHAPE[bg]["cols"] - 2) * z
    soft = np.zeros(n, dtype=np.int8)
    args = RrArgs(bg, z, kprime, ncb, rv, qm, len(llr_in))
    old = None
    if harq_old is not None:
        harq_old = np.ascontiguousarray(harq_old, dtype=np.int8)
        old = _ptr(harq_old, ctypes.c_int8)
    status = LIB.abj_model_ldpc_rate_recover(ctypes.byref(args), _ptr(llr_in, ctypes.c_int8),
                                             old, _ptr(soft, ctypes.c_int8))
    if status != 0:
        raise ValueError(f"rate recovery refused the arguments ({status})")
    return soft


def codeword_llr(bg, z, kprime, ncb, soft):
    soft = np.ascontiguousarray(soft, dtype=np.int8)
    llr = np.zeros(SHAPE[bg]["cols"] * z, dtype=np.int8)
    args = RrArgs(bg, z, kprime, ncb, 0, 1, 0)
    if LIB.abj_model_ldpc_codeword_llr(ctypes.byref(args), _ptr(soft, ctypes.c_int8),
                                       _ptr(llr, ctypes.c_int8)) != 0:
        raise ValueError("codeword_llr refused the arguments")
    return llr


def landing_image(bg, z, llr):
    llr = np.ascontiguousarray(llr, dtype=np.int8)
    rows = np.zeros((SHAPE[bg]["cols"] - 2) * 4 * 128, dtype=np.int8)
    count = LIB.abj_model_ldpc_landing_image(bg, z, _ptr(llr, ctypes.c_int8),
                                             _ptr(rows, ctypes.c_int8))
    if count < 0:
        raise ValueError("landing_image refused the arguments")
    return rows[:count * 128].reshape(count, 128)


def _cb_args(bg, z, kprime, edges, layers, offset, maxit, stop_syn, stop_crc, crc_type, order):
    edges = np.ascontiguousarray(edges, dtype=np.uint32)
    args = CbArgs(bg, z, kprime, layers, offset, maxit, stop_syn, stop_crc, crc_type,
                  _ptr(edges, ctypes.c_uint32), len(edges), None, 0)
    keep = [edges]
    if order is not None:
        order = np.ascontiguousarray(order, dtype=np.uint16)
        args.order = _ptr(order, ctypes.c_uint16)
        args.order_len = len(order)
        keep.append(order)
    return args, keep


def decode(bg, z, kprime, llr, edges, layers=0, offset=1, maxit=8, stop_syn=1, stop_crc=0,
           crc_type=CRC_NONE, order=None):
    """Fixed-point decode: (status, hard, post, iterations, weight, crc_ok)."""
    args, keep = _cb_args(bg, z, kprime, edges, layers, offset, maxit, stop_syn, stop_crc,
                          crc_type, order)
    llr = np.ascontiguousarray(llr, dtype=np.int8)
    bits = SHAPE[bg]["cols"] * z
    hard = np.zeros(bits, dtype=np.uint8)
    post = np.zeros(bits, dtype=np.int8)
    result = CbResult()
    status = LIB.abj_model_ldpc_decode_cb(ctypes.byref(args), _ptr(llr, ctypes.c_int8),
                                          _ptr(hard, ctypes.c_uint8), _ptr(post, ctypes.c_int8),
                                          ctypes.byref(result))
    del keep
    return status, hard, post, result.iterations, result.syndrome_weight, result.crc_ok


def decode_float(bg, z, kprime, llr, edges, offset, layers=0, maxit=8, stop_syn=1,
                 stop_crc=0, crc_type=CRC_NONE, order=None):
    """Floating-point decode: (status, hard, iterations, weight, crc_ok)."""
    args, keep = _cb_args(bg, z, kprime, edges, layers, 0, maxit, stop_syn, stop_crc,
                          crc_type, order)
    llr = np.ascontiguousarray(llr, dtype=np.float64)
    hard = np.zeros(SHAPE[bg]["cols"] * z, dtype=np.uint8)
    result = CbResult()
    status = LIB.abj_model_ldpc_decode_cb_float(ctypes.byref(args),
                                                _ptr(llr, ctypes.c_double),
                                                ctypes.c_double(offset),
                                                _ptr(hard, ctypes.c_uint8), ctypes.byref(result))
    del keep
    return status, hard, result.iterations, result.syndrome_weight, result.crc_ok


class Memory:
    """Sparse byte memory. Unwritten bytes read 0."""

    def __init__(self):
        self.data = {}
        self.errors = []  # (first, last, resp) ranges that answer with an error

    def write(self, addr, payload):
        for i, byte in enumerate(bytes(payload)):
            self.data[addr + i] = byte

    def read(self, addr, length):
        return bytes(self.data.get(addr + i, 0) for i in range(length))

    def response(self, addr, length):
        for first, last, resp in self.errors:
            if addr <= last and addr + length - 1 >= first:
                return resp
        return 0


class JobModel:
    """Job-level model over a Memory."""

    def __init__(self, memory):
        self.memory = memory
        self.writes = []
        self.reads = []

        def read(_user, addr, data, length):
            self.reads.append((addr, length))
            resp = self.memory.response(addr, length)
            if resp:
                return resp
            ctypes.memmove(data, self.memory.read(addr, length), length)
            return 0

        def write(_user, addr, data, length):
            resp = self.memory.response(addr, length)
            if resp:
                return resp
            payload = ctypes.string_at(data, length)
            self.memory.write(addr, payload)
            self.writes.append((addr, payload))
            return 0

        self._read = READ_FN(read)
        self._write = WRITE_FN(write)
        self.state = ModelState()
        LIB.abj_model_ldpc_init(ctypes.byref(self.state), self._read, self._write, None)

    def run(self, descriptor):
        desc = (ctypes.c_uint8 * 64).from_buffer_copy(bytes(descriptor))
        cpl = Completion()
        self.writes = []
        self.reads = []
        status = LIB.abj_model_ldpc_job(ctypes.byref(self.state), desc, ctypes.byref(cpl))
        return status, cpl

    @staticmethod
    def pack(cpl, queue, index):
        entry = (ctypes.c_uint8 * 32)()
        LIB.abj_model_ldpc_cpl_pack(ctypes.byref(cpl), queue, index, entry)
        return bytes(entry)


def _read_hex_bytes(path):
    values = [int(line, 16) for line in pathlib.Path(path).read_text().split()]
    return np.array(values, dtype=np.uint8).view(np.int8)


def main():
    parser = argparse.ArgumentParser(description="Run the LDPC model on one code block.")
    parser.add_argument("--bg", type=int, required=True, choices=(1, 2))
    parser.add_argument("--z", type=int, required=True)
    parser.add_argument("--kprime", type=int, required=True)
    parser.add_argument("--ncb", type=int, default=0)
    parser.add_argument("--rv", type=int, default=0)
    parser.add_argument("--qm", type=int, default=2)
    parser.add_argument("--layers", type=int, default=0)
    parser.add_argument("--offset", type=int, default=1)
    parser.add_argument("--maxit", type=int, default=8)
    parser.add_argument("--stop-syn", type=int, default=1)
    parser.add_argument("--stop-crc", type=int, default=0)
    parser.add_argument("--crc", type=int, default=CRC_24B, help="0 none, 1 24A, 2 24B, 3 16")
    parser.add_argument("--channel", help="channel LLR bytes in hex, one per line, E of them")
    parser.add_argument("--llr", help="codeword LLRs in hex, one per line, cols*Z of them")
    parser.add_argument("--hard", help="write the hard bits here")
    args = parser.parse_args()

    if args.channel:
        soft = rate_recover(args.bg, args.z, args.kprime, args.ncb, args.rv, args.qm,
                            _read_hex_bytes(args.channel))
        llr = codeword_llr(args.bg, args.z, args.kprime, args.ncb, soft)
    elif args.llr:
        llr = _read_hex_bytes(args.llr)
    else:
        parser.error("give --channel or --llr")
    edges = ldpc_tables.edge_words(args.bg, ldpc_tables.set_index(args.z))
    status, hard, _, iterations, weight, crc_ok = decode(
        args.bg, args.z, args.kprime, llr, edges, layers=args.layers, offset=args.offset,
        maxit=args.maxit, stop_syn=args.stop_syn, stop_crc=args.stop_crc, crc_type=args.crc)
    if status != 0:
        sys.exit(f"model refused the arguments ({status})")
    if args.hard:
        pathlib.Path(args.hard).write_text("".join(f"{b}\n" for b in hard))
    print(f"iterations {iterations} syndrome_weight {weight} crc_ok {crc_ok}")


if __name__ == "__main__":
    main()
