#!/usr/bin/env python3
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import ldpc_model  # noqa: E402
import ldpc_tables  # noqa: E402
import ldpc_vectors  # noqa: E402

SHAPE = ldpc_model.SHAPE
NOISELESS_SIZES = {1: (2, 12, 36, 72, 104, 144, 240, 320, 352, 384),
                   2: (5, 14, 60, 96, 176, 288, 384)}
failures = []


def expect(condition, text):
    if not condition:
        failures.append(text)
        print(f"FAIL {text}")


# INDEPENDENT LAYERED DECODER

def reference_decode(bg, z, kprime, llr, edges, layers=0, offset=1, maxit=8, stop_syn=1,
                     stop_crc=0, crc_type=0, order=None, fixed=True):
    """Layered offset min-sum, vectorized over the Z equations of a row."""
    rows = layers or SHAPE[bg]["rows"]
    cols = SHAPE[bg]["cols"]
    row_of = (edges >> 24) & 0x3F
    col_of = (edges >> 16) & 0x7F
    shift_of = (edges & 0x1FF) % z
    decoded = np.nonzero(row_of < rows)[0]
    degree = np.bincount(col_of[decoded], minlength=cols)
    if order is None:
        schedule = [sorted((e for e in decoded if row_of[e] == r), key=lambda e: col_of[e])
                    for r in range(rows)]
    else:
        schedule, current = [], None
        for e in order:
            if row_of[e] != current:
                schedule.append([])
                current = row_of[e]
            schedule[-1].append(int(e))
    bits_of = {int(e): col_of[e] * z + (np.arange(z) + shift_of[e]) % z for e in decoded}
    llr = np.asarray(llr, dtype=float)
    post = llr.copy()
    message = {int(e): np.zeros(z) for e in decoded}
    clip_post = 127.0 if fixed else np.inf
    clip_mag = 31.0 if fixed else np.inf

    iterations = 0
    while True:
        iterations += 1
        weight, changed = 0, False
        for row in schedule:
            q_rows, parity = [], np.zeros(z, dtype=bool)
            for e in row:
                bits = bits_of[e]
                if degree[col_of[e]] > 1:
                    q_rows.append(np.clip(post[bits] - message[e], -clip_post, clip_post))
                    parity ^= post[bits] < 0
                else:
                    q_rows.append(llr[bits].copy())
                    parity ^= (llr[bits] + message[e]) < 0
            q = np.array(q_rows)
            magnitude = np.minimum(np.abs(q), clip_mag)
            ranked = np.argsort(magnitude, axis=0, kind="stable")
            lanes = np.arange(z)
            min1 = magnitude[ranked[0], lanes]
            min2 = magnitude[ranked[1], lanes]
            sign_all = np.bitwise_xor.reduce(q < 0, axis=0)
            weight += int(parity.sum())
            for k, e in enumerate(row):
                size = np.maximum(np.where(ranked[0] == k, min2, min1) - offset, 0)
                new = np.where(sign_all ^ (q[k] < 0), -size, size)
                message[e] = new
                if degree[col_of[e]] > 1:
                    bits = bits_of[e]
                    updated = np.clip(q[k] + new, -clip_post, clip_post)
                    changed |= bool(np.any((updated < 0) != (post[bits] < 0)))
                    post[bits] = updated
        core = np.repeat(degree > 1, z)
        hard = np.where(core, post < 0, llr < 0).astype(np.uint8)
        crc_ok = crc_type != 0 and ldpc_model.crc(crc_type, hard[:kprime]) == 0
        if (stop_syn and weight == 0 and not changed) or (stop_crc and crc_ok) or iterations >= maxit:
            return hard, np.where(core, post, llr), iterations, weight, int(crc_ok)


# CASES

def noisy_block(bg, z, kprime, rng, snr_db, e_factor=1.2, scale=4.0):
    info = ldpc_vectors.attach_crc(rng.integers(0, 2, kprime - 24), ldpc_model.CRC_24B)
    codeword = ldpc_vectors.encode(bg, z, info)
    n = (SHAPE[bg]["cols"] - 2) * z
    e = int(n * e_factor) // 2 * 2
    sent = ldpc_vectors.rate_match(bg, z, kprime, 0, 0, 2, e, codeword)
    channel = ldpc_vectors.llr_bytes(sent, rng, snr_db, scale)
    soft = ldpc_model.rate_recover(bg, z, kprime, 0, 0, 2, channel)
    return codeword, ldpc_model.codeword_llr(bg, z, kprime, 0, soft)


def check_noiseless(rng):
    count = 0
    for bg, sizes in NOISELESS_SIZES.items():
        for z in sizes:
            k = SHAPE[bg]["sys"] * z
            kprime = max(2 * z + 1, 25, k - int(rng.integers(0, z + 1)))
            kprime = min(kprime, k)
            info = ldpc_vectors.attach_crc(rng.integers(0, 2, kprime - 24), ldpc_model.CRC_24B)
            codeword = ldpc_vectors.encode(bg, z, info)
            expect(ldpc_vectors.syndrome_ok(bg, z, codeword), f"encoder bg {bg} z {z}")
            llr = np.where(codeword == 1, -20, 20).astype(np.int8)
            llr[:2 * z] = 0
            edges = ldpc_tables.edge_words(bg, ldpc_tables.set_index(z))
            status, hard, _, iterations, weight, crc_ok = ldpc_model.decode(
                bg, z, kprime, llr, edges, maxit=10, crc_type=ldpc_model.CRC_24B)
            name = f"noiseless bg {bg} z {z} kprime {kprime}"
            expect(status == 0, f"{name}: status {status}")
            expect(weight == 0 and crc_ok == 1, f"{name}: weight {weight} crc {crc_ok}")
            expect(iterations <= 3, f"{name}: {iterations} iterations")
            expect(np.array_equal(hard[:k], codeword[:k]), f"{name}: systematic bits differ")
            count += 1
    print(f"noiseless: {count} code blocks")


def random_order(bg, z, edges, layers, rng):
    rows = layers or SHAPE[bg]["rows"]
    order = []
    for row in rng.permutation(rows):
        members = [e for e in range(len(edges)) if (edges[e] >> 24) & 0x3F == row]
        order.extend(int(e) for e in rng.permutation(members))
    return np.array(order, dtype=np.uint16)


def check_against_reference(rng):
    count = 0
    setups = [(1, 12, 0.5), (1, 36, 1.5), (2, 10, 0.0), (2, 52, 1.0), (1, 7, 3.0)]
    for bg, z, snr in setups:
        edges = ldpc_tables.edge_words(bg, ldpc_tables.set_index(z))
        k = SHAPE[bg]["sys"] * z
        for offset in range(4):
            layers = (0, SHAPE[bg]["rows"] // 2, 4)[offset % 3]
            scale = 4.0 if offset < 2 else 12.0
            kprime = k - int(rng.integers(0, z))
            _, llr = noisy_block(bg, z, kprime, rng, snr, scale=scale)
            order = random_order(bg, z, edges, layers, rng) if offset % 2 else None
            args = dict(layers=layers, offset=offset, maxit=6, stop_syn=1, stop_crc=offset == 3,
                        crc_type=ldpc_model.CRC_24B, order=order)
            status, hard, post, iterations, weight, crc_ok = ldpc_model.decode(
                bg, z, kprime, llr, edges, **args)
            ref = reference_decode(bg, z, kprime, llr, edges, **args)
            name = f"fixed bg {bg} z {z} offset {offset} layers {layers}"
            expect(status == 0, f"{name}: status {status}")
            expect(np.array_equal(hard, ref[0]), f"{name}: hard bits differ")
            expect(np.array_equal(post.astype(float), ref[1]), f"{name}: posteriors differ")
            expect((iterations, weight, crc_ok) == ref[2:],
                   f"{name}: model {(iterations, weight, crc_ok)} reference {ref[2:]}")

            real = llr.astype(float) + rng.uniform(-0.4, 0.4, len(llr)) * (llr != 0)
            status, hard, iterations, weight, crc_ok = ldpc_model.decode_float(
                bg, z, kprime, real, edges, offset * 0.25, **{a: args[a] for a in args
                                                              if a != "offset"})
            ref = reference_decode(bg, z, kprime, real, edges, fixed=False,
                                   **{**args, "offset": offset * 0.25})
            name = f"float bg {bg} z {z} offset {offset * 0.25} layers {layers}"
            expect(status == 0 and np.array_equal(hard, ref[0]), f"{name}: hard bits differ")
            expect((iterations, weight, crc_ok) == ref[2:],
                   f"{name}: model {(iterations, weight, crc_ok)} reference {ref[2:]}")
            count += 2
    print(f"reference decoder: {count} decodes compared")


def check_edge_order(rng):
    bg, z = 2, 24
    edges = ldpc_tables.edge_words(bg, ldpc_tables.set_index(z))
    kprime = 10 * z
    _, llr = noisy_block(bg, z, kprime, rng, 0.5)
    natural = np.array([e for r in range(SHAPE[bg]["rows"]) for e in range(len(edges))
                        if (edges[e] >> 24) & 0x3F == r], dtype=np.uint16)
    shuffled = []
    for r in range(SHAPE[bg]["rows"]):
        members = [int(e) for e in natural if (edges[e] >> 24) & 0x3F == r]
        shuffled.extend(rng.permutation(members))
    a = ldpc_model.decode(bg, z, kprime, llr, edges, maxit=5, order=natural)
    b = ldpc_model.decode(bg, z, kprime, llr, edges, maxit=5, order=np.array(shuffled))
    expect(np.array_equal(a[1], b[1]) and np.array_equal(a[2], b[2]) and a[3:] == b[3:],
           "edge order within a row changed the result")

    row_of = (edges >> 24) & 0x3F
    head = np.array([e for e in natural if row_of[e] < 20], dtype=np.uint16)
    outside = next(e for e in natural if row_of[e] == 20)
    split = int(np.sum(row_of <= 1))
    bad_orders = {
        "repeated edge": (np.concatenate([natural[:-1], natural[:1]]), 0),
        "short table": (natural[:-1], 0),
        "row split": (np.concatenate([natural[1:split], natural[:1], natural[split:]]), 0),
        "undecoded row": (np.concatenate([head[:-1], [outside]]), 20),
        "edge out of range": (np.concatenate([natural[:-1], [len(edges)]]), 0),
    }
    for name, (order, layers) in bad_orders.items():
        status = ldpc_model.decode(bg, z, kprime, llr, edges, layers=layers,
                                   order=order.astype(np.uint16))[0]
        expect(status == -2, f"order table with {name}: status {status}, expected -2")
    print("order tables: within-row order and 5 invalid tables")


def check_degree_one(rng):
    bg, z = 1, 36
    edges = ldpc_tables.edge_words(bg, ldpc_tables.set_index(z))
    kprime = 22 * z
    info = ldpc_vectors.attach_crc(rng.integers(0, 2, kprime - 24), ldpc_model.CRC_24B)
    codeword = ldpc_vectors.encode(bg, z, info)
    column = 40
    for magnitude, offset in ((20, 1), (31, 1)):
        llr = np.where(codeword == 1, -20, 20).astype(np.int8)
        llr[:2 * z] = 0
        bit = column * z + 5
        llr[bit] = magnitude if codeword[bit] else -magnitude
        _, _, _, iterations, weight, _ = ldpc_model.decode(bg, z, kprime, llr, edges,
                                                           offset=offset, maxit=8)
        ref = reference_decode(bg, z, kprime, llr, edges, offset=offset, maxit=8)
        name = f"wrong-sign degree-1 LLR {magnitude} offset {offset}"
        expect((iterations, weight) == ref[2:4], f"{name}: model differs from reference")
        if magnitude < 31:
            expect(weight == 0 and iterations <= 3,
                   f"{name}: {iterations} iterations weight {weight}")
        else:
            # |R| is at most 31 - OFFSET, so LLR + R stays negative and the
            # syndrome stop cannot fire. The model keeps the specified rule.
            print(f"NOTE {name}: {iterations} iterations, final weight {weight}")


def check_crc(rng):
    for crc_type in (ldpc_model.CRC_24A, ldpc_model.CRC_24B, ldpc_model.CRC_16):
        for length in (1, 7, 40, 333, 8424):
            bits = rng.integers(0, 2, length)
            full = ldpc_vectors.attach_crc(bits, crc_type)
            parity = int("".join(str(b) for b in full[length:]), 2)
            expect(ldpc_model.crc(crc_type, bits) == parity, f"CRC {crc_type} of {length} bits")
            expect(ldpc_model.crc(crc_type, full) == 0, f"CRC {crc_type} remainder")
    print("CRC: three polynomials against py3gpp")


def main():
    rng = np.random.default_rng(77)
    check_crc(rng)
    check_noiseless(rng)
    check_against_reference(rng)
    check_edge_order(rng)
    check_degree_one(rng)
    if failures:
        print(f"{len(failures)} failures")
        sys.exit(1)
    print("PASS ldpc_check_decode")


if __name__ == "__main__":
    main()
