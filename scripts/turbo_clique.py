#!/usr/bin/env python3
# Conflict-graph, bank-mapping and network analysis of the turbo interleaver over all LTE sizes.
import argparse
import itertools
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "dv", "scripts"))
import lte_qpp  # noqa: E402

P = 8
STAGES = 3

# "Architecture for Collision-Free Communication Using Relaxation Technique", Table 2,
# block lengths that support the barrel shifter for P = 8.
REFERENCE_BARREL_P8 = (416, 480, 800, 1600, 2240, 3520, 3584, 4608, 4480)


def access_groups(k, f1, f2):
    """Natural positions read in one cycle, per decoder and step."""
    m = k // P
    pi = lte_qpp.pi(k, f1, f2)
    for t in range(m):
        yield 1, t, [t + j * m for j in range(P)]
    for t in range(m):
        yield 2, t, [pi[t + j * m] for j in range(P)]


def has_clique(adjacency, node, size):
    """True when a clique of the given size contains node."""

    def grow(clique, candidates):
        if len(clique) >= size:
            return True
        if len(clique) + len(candidates) < size:
            return False
        for index, other in enumerate(candidates):
            rest = [c for c in candidates[index + 1:] if c in adjacency[other]]
            if grow(clique + [other], rest):
                return True
        return False

    return grow([node], sorted(adjacency[node]))


def clique_test(k, groups):
    """Fast clique detection: a row of at most P entries rules out a clique of P + 1."""
    adjacency = [set() for _ in range(k)]
    for _, _, group in groups:
        for x, y in itertools.combinations(group, 2):
            adjacency[x].add(y)
            adjacency[y].add(x)
    widest = max(len(row) + 1 for row in adjacency)
    searched = 0
    found = False
    for node in range(k):
        if len(adjacency[node]) + 1 <= P:
            continue
        searched += 1
        if has_clique(adjacency, node, P + 1):
            found = True
            break
    return widest, searched, found


def stage_pairs(bit):
    return [(p, p | (1 << bit)) for p in range(P) if not p & (1 << bit)]


def apply_stage(order, bit, setting):
    """order[p] is the item on lane p; setting has one bit per switch of the stage."""
    order = list(order)
    for index, (low, high) in enumerate(stage_pairs(bit)):
        if setting >> index & 1:
            order[low], order[high] = order[high], order[low]
    return order


def butterfly_maps():
    """Lane maps of every setting: scatter sends SISO j to lane q[j], gather takes q[j] to SISO j."""
    scatter = set()
    gather = set()
    for settings in itertools.product(range(1 << (P // 2)), repeat=STAGES):
        lanes = list(range(P))
        for bit in range(STAGES):
            lanes = apply_stage(lanes, bit, settings[bit])
        dest = [0] * P
        for lane, siso in enumerate(lanes):
            dest[siso] = lane
        scatter.add(tuple(dest))
        lanes = list(range(P))
        for bit in reversed(range(STAGES)):
            lanes = apply_stage(lanes, bit, settings[bit])
        gather.add(tuple(lanes))
    return scatter, gather


def decode_switches(q0, a, b):
    """Switch settings as the network derives them from (q0, a, b), one bit per lane and stage."""
    lane = [(q0 + a * j + b * j * j) % P for j in range(4)]
    flip_low = q0 & 1
    flip_mid = [lane[0] >> 1 & 1, lane[1] >> 1 & 1]
    flip_high = [lane[j] >> 2 & 1 for j in range(4)]
    swap = [[0] * P for _ in range(STAGES)]
    for p in range(P):
        low = (p & 1) ^ flip_low
        mid = (p >> 1 & 1) ^ flip_mid[low]
        swap[0][p] = flip_low
        swap[1][p] = flip_mid[low]
        swap[2][p] = flip_high[mid << 1 | low]
    return swap


def run_network(swap, scatter):
    """dest[j] for scatter, src[j] for gather."""
    lanes = list(range(P))
    for bit in (range(STAGES) if scatter else reversed(range(STAGES))):
        lanes = [lanes[p ^ (1 << bit)] if swap[bit][p] else lanes[p] for p in range(P)]
    if not scatter:
        return tuple(lanes)
    dest = [0] * P
    for lane, siso in enumerate(lanes):
        dest[siso] = lane
    return tuple(dest)


def analyse(k, f1, f2, scatter_maps, gather_maps):
    m = k // P
    groups = list(access_groups(k, f1, f2))
    result = {"k": k, "errors": []}
    errors = result["errors"]

    widest, searched, found = clique_test(k, groups)
    result["widest"] = widest
    result["searched"] = searched
    if found:
        errors.append(f"a clique of {P + 1} accesses exists")

    rotation = True
    for decoder, t, group in groups:
        banks = [x // m for x in group]
        rows = {x % m for x in group}
        if len(set(banks)) != P:
            errors.append(f"decoder {decoder} step {t}: banks {banks} collide")
        if len(rows) != 1:
            errors.append(f"decoder {decoder} step {t}: rows {sorted(rows)} differ")
        lanes = tuple(banks)
        if decoder == 2:
            q0 = lanes[0]
            a = (f1 + 2 * f2 * t) % P
            b = (f2 * m) % P
            formula = tuple((q0 + a * j + b * j * j) % P for j in range(P))
            if formula != lanes:
                errors.append(f"step {t}: lanes {lanes}, (q0 + a j + b j^2) mod 8 gives {formula}")
            if lanes not in scatter_maps or lanes not in gather_maps:
                errors.append(f"step {t}: lanes {lanes} not routable on the butterfly")
            swap = decode_switches(q0, a, b)
            if run_network(swap, True) != lanes or run_network(swap, False) != lanes:
                errors.append(f"step {t}: the switch decode of ({q0}, {a}, {b}) misroutes {lanes}")
        if any((lanes[j] - lanes[0]) % P != j for j in range(P)):
            rotation = False
    result["rotation"] = rotation
    return result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sizes", type=int, nargs="*", help="K values, default all 188")
    args = parser.parse_args()
    sizes = args.sizes or list(lte_qpp.SIZES)

    scatter_maps, gather_maps = butterfly_maps()
    patterns = {
        tuple(map(tuple, decode_switches(q0, a, b)))
        for q0, a, b in itertools.product(range(P), repeat=3)
    }
    shared = 1 << (1 + 2 + 4)

    failed = 0
    rotations = []
    widest = 0
    searched = 0
    for k in sizes:
        f1, f2 = lte_qpp.coefficients(k)
        result = analyse(k, f1, f2, scatter_maps, gather_maps)
        widest = max(widest, result["widest"])
        searched += result["searched"]
        if result["rotation"]:
            rotations.append(k)
        if result["errors"]:
            failed += 1
            for line in result["errors"][:5]:
                print(f"FAIL K = {k}: {line}")

    print(f"sizes: {len(sizes)}, P = {P}, bank = position div K/8, row = position mod K/8")
    print(f"conflict graph of both decoders: widest row {widest} entries, "
          f"{searched} rows searched for a clique of {P + 1}")
    print(f"butterfly: {len(scatter_maps)} scatter and {len(gather_maps)} gather lane maps, "
          f"the control decode reaches {len(patterns)} of {shared} switch patterns")
    print(f"sizes not conflict-free or not routable: {failed}, relaxation switches needed: {failed}")
    print(f"plain barrel shifter (rotation of 8 lanes) serves {len(rotations)} sizes: "
          + " ".join(map(str, rotations)))
    reference = sorted(REFERENCE_BARREL_P8)
    print("reference Table 2, P = 8: " + " ".join(map(str, reference)))
    only_here = [k for k in rotations if k not in reference]
    only_there = [k for k in reference if k not in rotations]
    print("served here, not in the reference list: " + (" ".join(map(str, only_here)) or "none"))
    print("in the reference list, not served here: " + (" ".join(map(str, only_there)) or "none"))

    if len(patterns) != shared:
        print(f"FAIL the control decode reaches only {len(patterns)} switch patterns")
        failed += 1
    if failed:
        print(f"FAIL turbo_clique: {failed} problems")
        return 1
    print(f"PASS turbo_clique: {len(sizes)} sizes conflict-free and routable on the butterfly")
    return 0


if __name__ == "__main__":
    sys.exit(main())
