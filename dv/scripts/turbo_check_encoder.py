#!/usr/bin/env python3
import pathlib
import sys

import numpy as np
from py3gpp.nrCRCEncode import nrCRCEncode

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import lte_qpp  # noqa: E402
import turbo_model  # noqa: E402

failures = []


def expect(condition, text):
    if not condition:
        failures.append(text)
        print(f"FAIL {text}")


# INDEPENDENT ENCODER
# py3gpp 0.6.0 has no LTE turbo functions, so the reference is written here from 36.212
# section 5.1.3.2: shift registers, the QPP of lte_qpp.py and the tail placement of 5.1.3.2.2.

def constituent(bits):
    """Systematic and parity bits of one RSC encoder, K + 3 each with its termination."""
    registers = [0, 0, 0]
    x, z = [], []
    for u in bits:
        feedback = u ^ registers[1] ^ registers[2]
        x.append(u)
        z.append(feedback ^ registers[0] ^ registers[2])
        registers = [feedback, registers[0], registers[1]]
    for _ in range(3):
        u = registers[1] ^ registers[2]
        x.append(u)
        z.append(registers[0] ^ registers[2])
        registers = [0, registers[0], registers[1]]
    if registers != [0, 0, 0]:
        raise AssertionError("termination left a non-zero state")
    return x, z


def reference_encode(k, bits):
    interleaved = [bits[p] for p in lte_qpp.pi(k)]
    x, z = constituent(list(bits))
    xi, zi = constituent(interleaved)
    d0 = x[:k] + [x[k], z[k + 1], xi[k], zi[k + 1]]
    d1 = z[:k] + [z[k], x[k + 2], zi[k], xi[k + 2]]
    d2 = zi[:k] + [x[k + 1], z[k + 2], xi[k + 1], zi[k + 2]]
    return np.array([d0, d1, d2], dtype=np.uint8)


def main():
    rng = np.random.default_rng(20)

    print("QPP: coefficients and pi of every size against lte_qpp.py")
    for k, f1, f2 in lte_qpp.TABLE:
        expect(turbo_model.qpp(k) == (f1, f2), f"K = {k}: model coefficients {turbo_model.qpp(k)}")
        expect(np.array_equal(turbo_model.pi(k, f1, f2), lte_qpp.pi(k)), f"K = {k}: pi differs")
    expect(all(turbo_model.LIB.abj_model_turbo_qpp(k, None, None) != 0 for k in (0, 39, 44, 6152)),
           "a size outside the table was accepted")

    print("Encoder: every size, two random blocks each, against the NumPy encoder")
    for k in lte_qpp.SIZES:
        for _ in range(2):
            bits = rng.integers(0, 2, k).astype(np.uint8)
            model = turbo_model.encode(k, bits)
            expect(np.array_equal(model, reference_encode(k, bits)), f"K = {k}: streams differ")
    ones = np.ones(40, dtype=np.uint8)
    expect(np.array_equal(turbo_model.encode(40, ones), reference_encode(40, ones)),
           "K = 40, all ones: streams differ")

    print("CRC24A and CRC24B attachment against py3gpp")
    for crc_sel, name in ((turbo_model.CRC_24A, "24A"), (turbo_model.CRC_24B, "24B")):
        for length in (16, 40 - 24, 1000, 6144 - 24):
            payload = rng.integers(0, 2, length).astype(np.uint8)
            model = turbo_model.crc_attach(crc_sel, payload)
            reference = np.asarray(nrCRCEncode(payload.astype(np.int8), name)).reshape(-1)
            expect(np.array_equal(model, reference.astype(np.uint8)),
                   f"CRC{name} over {length} bits differs from py3gpp")
            expect(turbo_model.crc(crc_sel, model) == 0, f"CRC{name}: attached block fails")
            model[length // 2] ^= 1
            expect(turbo_model.crc(crc_sel, model) != 0, f"CRC{name}: flipped bit passes")

    if failures:
        print(f"FAIL turbo_check_encoder: {len(failures)} mismatches")
        return 1
    print("PASS turbo_check_encoder")
    return 0


if __name__ == "__main__":
    sys.exit(main())
