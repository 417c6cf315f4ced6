import ctypes
import os
import pathlib
import subprocess

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
SOURCE = ROOT / "dv" / "model" / "abj_model_turbo.c"
HEADER = ROOT / "dv" / "model" / "abj_model_turbo.h"
BUILD = ROOT / "build" / "turbo-verif" / "lib"
LIBRARY = BUILD / "libabj_model_turbo.so"

CRC_NONE, CRC_24A, CRC_24B = 0, 1, 2


class Cfg(ctypes.Structure):
    _fields_ = [("k", ctypes.c_int), ("f1", ctypes.c_int), ("f2", ctypes.c_int),
                ("ext_scale", ctypes.c_int), ("segments", ctypes.c_int), ("window", ctypes.c_int)]


class Step(ctypes.Structure):
    _fields_ = [("position", ctypes.c_int), ("row", ctypes.c_int), ("lane", ctypes.c_int),
                ("ls", ctypes.c_int), ("lp", ctypes.c_int), ("la", ctypes.c_int),
                ("e", ctypes.c_int), ("le", ctypes.c_int), ("llr", ctypes.c_int),
                ("hard", ctypes.c_int)]


class StepFloat(ctypes.Structure):
    _fields_ = [("position", ctypes.c_int), ("row", ctypes.c_int), ("lane", ctypes.c_int),
                ("ls", ctypes.c_double), ("lp", ctypes.c_double), ("la", ctypes.c_double),
                ("e", ctypes.c_double), ("le", ctypes.c_double), ("llr", ctypes.c_double),
                ("hard", ctypes.c_int)]


class Args(ctypes.Structure):
    _fields_ = [("k", ctypes.c_int), ("f1", ctypes.c_int), ("f2", ctypes.c_int),
                ("ext_scale", ctypes.c_int), ("stop_crc", ctypes.c_int), ("maxit", ctypes.c_int),
                ("crc_sel", ctypes.c_int)]


class Result(ctypes.Structure):
    _fields_ = [("iterations", ctypes.c_int), ("crc_ok", ctypes.c_int)]


def _load():
    BUILD.mkdir(parents=True, exist_ok=True)
    newest = max(SOURCE.stat().st_mtime, HEADER.stat().st_mtime)
    if not LIBRARY.exists() or LIBRARY.stat().st_mtime < newest:
        # Build under a private name and rename, so that parallel users never load a half file.
        partial = BUILD / f"libabj_model_turbo.{os.getpid()}.so"
        subprocess.run(["cc", "-std=c99", "-O2", "-Wall", "-Wextra", "-fPIC", "-shared",
                        str(SOURCE), "-o", str(partial), "-lm"], check=True)
        os.replace(partial, LIBRARY)
    lib = ctypes.CDLL(str(LIBRARY))
    lib.abj_model_turbo_crc.restype = ctypes.c_uint32
    lib.abj_model_turbo_new.restype = ctypes.c_void_p
    lib.abj_model_turbo_free.argtypes = [ctypes.c_void_p]
    return lib


LIB = _load()


def _ptr(array, ctype):
    return array.ctypes.data_as(ctypes.POINTER(ctype))


def qpp(k):
    f1, f2 = ctypes.c_int(), ctypes.c_int()
    if LIB.abj_model_turbo_qpp(k, ctypes.byref(f1), ctypes.byref(f2)) != 0:
        raise ValueError(f"K = {k} is no LTE size")
    return f1.value, f2.value


def pi(k, f1, f2):
    return np.array([LIB.abj_model_turbo_pi(k, f1, f2, i) for i in range(k)])


def crc(crc_sel, bits):
    bits = np.ascontiguousarray(bits, dtype=np.uint8)
    return LIB.abj_model_turbo_crc(crc_sel, _ptr(bits, ctypes.c_uint8), len(bits))


def crc_attach(crc_sel, payload):
    bits = np.zeros(len(payload) + 24, dtype=np.uint8)
    bits[:len(payload)] = payload
    if LIB.abj_model_turbo_crc_attach(crc_sel, _ptr(bits, ctypes.c_uint8), len(bits)) != 0:
        raise ValueError("bad CRC select")
    return bits


def encode(k, bits, f1=None, f2=None):
    """Streams d(0), d(1), d(2) as a (3, K + 4) array of bits."""
    if f1 is None:
        f1, f2 = qpp(k)
    bits = np.ascontiguousarray(bits, dtype=np.uint8)
    streams = np.zeros((3, k + 4), dtype=np.uint8)
    status = LIB.abj_model_turbo_encode(k, f1, f2, _ptr(bits, ctypes.c_uint8),
                                        _ptr(streams[0], ctypes.c_uint8),
                                        _ptr(streams[1], ctypes.c_uint8),
                                        _ptr(streams[2], ctypes.c_uint8))
    if status != 0:
        raise ValueError(f"encode status {status}")
    return streams


def decode(k, streams, maxit=8, ext_scale=0, stop_crc=0, crc_sel=0, f1=None, f2=None):
    """Fixed point. streams: (3, K + 4) signed bytes. Returns hard bits, iterations, crc_ok."""
    if f1 is None:
        f1, f2 = qpp(k)
    data = np.ascontiguousarray(np.asarray(streams).reshape(-1), dtype=np.int8)
    hard = np.zeros(k, dtype=np.uint8)
    out = np.zeros(k // 8, dtype=np.uint8)
    result = Result()
    status = LIB.abj_model_turbo_decode(ctypes.byref(Args(k, f1, f2, ext_scale, stop_crc, maxit,
                                                          crc_sel)),
                                        _ptr(data, ctypes.c_int8), _ptr(out, ctypes.c_uint8),
                                        _ptr(hard, ctypes.c_uint8), ctypes.byref(result))
    if status != 0:
        raise ValueError(f"decode status {status}")
    return hard, result.iterations, result.crc_ok


def decode_float(k, streams, maxit=8, ext_scale=0, stop_crc=0, crc_sel=0, f1=None, f2=None):
    if f1 is None:
        f1, f2 = qpp(k)
    data = np.ascontiguousarray(np.asarray(streams, dtype=float).reshape(-1))
    hard = np.zeros(k, dtype=np.uint8)
    out = np.zeros(k // 8, dtype=np.uint8)
    result = Result()
    status = LIB.abj_model_turbo_decode_float(
        ctypes.byref(Args(k, f1, f2, ext_scale, stop_crc, maxit, crc_sel)),
        _ptr(data, ctypes.c_double), _ptr(out, ctypes.c_uint8), _ptr(hard, ctypes.c_uint8),
        ctypes.byref(result))
    if status != 0:
        raise ValueError(f"decode status {status}")
    return hard, result.iterations, result.crc_ok


class Block:
    """Step-wise access to one block, fixed point unless real is set."""

    def __init__(self, k, streams, ext_scale=0, segments=0, window=0, real=False, f1=None,
                 f2=None):
        if f1 is None:
            f1, f2 = qpp(k)
        self.k = k
        self.real = real
        self.handle = ctypes.c_void_p(LIB.abj_model_turbo_new())
        cfg = Cfg(k, f1, f2, ext_scale, segments, window)
        streams = np.asarray(streams)
        if real:
            self._data = [np.ascontiguousarray(s, dtype=float) for s in streams]
            status = LIB.abj_model_turbo_init_float(self.handle, ctypes.byref(cfg),
                                                    *[_ptr(s, ctypes.c_double)
                                                      for s in self._data])
        else:
            self._data = [np.ascontiguousarray(s, dtype=np.int8) for s in streams]
            status = LIB.abj_model_turbo_init(self.handle, ctypes.byref(cfg),
                                              *[_ptr(s, ctypes.c_int8) for s in self._data])
        if status != 0:
            raise ValueError(f"init status {status}")
        self.m = LIB.abj_model_turbo_m(self.handle)
        self.segments = k // self.m

    def __del__(self):
        if getattr(self, "handle", None):
            LIB.abj_model_turbo_free(self.handle)

    def half(self):
        return LIB.abj_model_turbo_half_iteration(self.handle)

    def le(self, decoder):
        if self.real:
            values = np.zeros(self.k)
            LIB.abj_model_turbo_get_le_float(self.handle, decoder, _ptr(values, ctypes.c_double))
        else:
            values = np.zeros(self.k, dtype=np.int32)
            LIB.abj_model_turbo_get_le(self.handle, decoder, _ptr(values, ctypes.c_int))
        return values

    def hard(self):
        bits = np.zeros(self.k, dtype=np.uint8)
        LIB.abj_model_turbo_get_hard(self.handle, _ptr(bits, ctypes.c_uint8))
        return bits

    def step(self, siso, t):
        step = StepFloat() if self.real else Step()
        getter = LIB.abj_model_turbo_get_step_float if self.real else LIB.abj_model_turbo_get_step
        if getter(self.handle, siso, t, ctypes.byref(step)) != 0:
            raise IndexError((siso, t))
        return {name: getattr(step, name) for name, _ in step._fields_}

    def steps(self):
        """Per-step records in decoder step order k = j*M + t."""
        return [self.step(j, t) for j in range(self.segments) for t in range(self.m)]

    def spread(self):
        spread, rel = ctypes.c_int64(), ctypes.c_int64()
        LIB.abj_model_turbo_spread(self.handle, ctypes.byref(spread), ctypes.byref(rel))
        return spread.value, rel.value
