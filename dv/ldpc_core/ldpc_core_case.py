#!/usr/bin/env python3
"""Writes one core test case (a sequence of jobs and code blocks) into a build folder."""
import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "scripts"))
import ldpc_model  # noqa: E402
import ldpc_tables  # noqa: E402
import ldpc_vectors  # noqa: E402

LLR_MAX = 31
CRC_24B = ldpc_model.CRC_24B


def block(bg, z, maxit=8, stop_syn=1, snr_db=1.2, seed=1, **extra):
    """One code block. A block that starts no new job reuses the edge list before it."""
    spec = {"bg": bg, "z": z, "maxit": maxit, "stop_syn": stop_syn, "snr_db": snr_db,
            "seed": seed, "layers": 0, "offset": 1, "order": None, "stop_crc": 0,
            "new_job": 1, "error": 0, "reset_after": 0, "reset_word": 0, "overlap": 0,
            "flip_deg1": False, "override": 0, "landed": 0}
    spec.update(extra)
    return spec


# Blocks run in list order. overlap: the job setup and the landing of this block run while
# the block before it decodes. reset_after: reset this many cycles into the decode.
# reset_word: reset while the table word of this index is offered, with the landing buffer full.
# override: the turbo side uses the shared memories before the job, and the landing buffer is
# filled by read-modify-write and read back.
# landed: columns landed from column 2 (0 for all); the LLRs of the others are 0.
CASES = {
    "bg1": [block(1, 384, snr_db=1.2, seed=1)],
    "bg2": [block(2, 384, snr_db=0.2, seed=2)],
    "z36": [block(2, 36, maxit=10, snr_db=0.5, seed=3)],
    "order": [block(1, 64, maxit=6, snr_db=1.5, seed=4, order="chain")],
    "deg1": [block(2, 36, maxit=10, snr_db=None, seed=5, flip_deg1=True)],
    "util": [block(1, 384, maxit=3, stop_syn=0, seed=6)],
    "util_order": [block(1, 384, maxit=3, stop_syn=0, seed=6, order="late")],
    "layers": [block(1, 96, maxit=6, snr_db=2.0, seed=7, layers=12),
               block(2, 52, maxit=5, stop_syn=0, snr_db=3.0, seed=8, layers=4),
               block(1, 20, maxit=4, stop_syn=0, snr_db=1.0, seed=9, layers=46, order="late")],
    "order_errors": [block(1, 64, order="bad_index", error=1),
                     block(1, 64, order="alias_index", error=1),
                     block(1, 64, order="repeat", error=1),
                     block(2, 36, order="extra_repeat", error=1),
                     block(2, 36, order="missing", error=1),
                     block(1, 64, layers=10, order="undecoded", error=1),
                     block(2, 36, order="split", error=1),
                     block(1, 64, layers=10, order="chain", maxit=4, seed=10)],
    "reset": [block(1, 64, seed=24, reset_word=100),
              block(1, 384, maxit=8, stop_syn=0, seed=11, reset_after=700),
              block(2, 120, maxit=6, snr_db=0.8, seed=12)],
    "two_cb": [block(1, 64, maxit=6, snr_db=1.5, seed=13),
               block(1, 64, maxit=6, snr_db=1.0, seed=14, new_job=0),
               block(2, 36, maxit=8, snr_db=0.5, seed=15),
               block(1, 288, maxit=3, stop_syn=0, seed=16)],
    "crc_stop": [block(1, 128, maxit=12, stop_syn=0, stop_crc=1, snr_db=1.1, seed=17),
                 block(2, 64, maxit=12, stop_syn=1, stop_crc=1, snr_db=0.6, seed=18)],
    "two_jobs": [block(1, 64, maxit=5, snr_db=1.5, seed=19),
                 block(1, 64, maxit=5, snr_db=1.5, seed=20, new_job=0, overlap=1),
                 block(2, 208, maxit=5, snr_db=0.6, seed=21, overlap=1),
                 block(1, 36, maxit=4, stop_syn=0, seed=22, order="late", overlap=1),
                 block(2, 384, maxit=2, stop_syn=0, seed=23, overlap=1)],
    "four": [block(1, 320, maxit=8, snr_db=1.2, seed=27),
             block(1, 352, maxit=8, snr_db=1.2, seed=28),
             block(2, 352, maxit=8, snr_db=0.4, seed=29),
             block(2, 320, maxit=3, stop_syn=0, seed=30, override=1),
             block(1, 352, maxit=4, stop_syn=0, seed=31, layers=12, override=1),
             block(1, 352, maxit=4, stop_syn=0, seed=38, landed=40),
             block(2, 320, maxit=4, stop_syn=0, seed=39, landed=9)],
    "four_mix": [block(1, 384, maxit=4, snr_db=1.2, seed=32),
                 block(1, 352, maxit=6, stop_syn=1, stop_crc=1, snr_db=1.1, seed=33),
                 block(1, 352, maxit=6, snr_db=1.1, seed=34, new_job=0),
                 block(2, 384, maxit=4, snr_db=0.4, seed=35),
                 block(2, 320, maxit=4, snr_db=0.4, seed=36, order="late"),
                 block(1, 64, maxit=4, snr_db=1.5, seed=37),
                 block(1, 384, maxit=3, stop_syn=0, seed=40, landed=30)],
    "override": [block(1, 64, maxit=6, snr_db=1.5, seed=25, override=1),
                 block(2, 384, maxit=3, stop_syn=0, seed=26, override=1)],
}


def rows_of(words):
    rows = {}
    for index, word in enumerate(words):
        rows.setdefault(int(word) >> 24 & 0x3F, []).append((index, int(word) >> 16 & 0x7F))
    return [rows[r] for r in sorted(rows)]


def chain_order(rows):
    """Each row ends on a column that the next row reads first."""
    out = []
    for n, row in enumerate(rows):
        prev = {col for _, col in rows[n - 1]} if n else set()
        nxt = {col for _, col in rows[n + 1]} if n + 1 < len(rows) else set()
        head = [e for e in row if e[1] in prev][:1]
        tail = [e for e in row if e[1] in nxt and e not in head][:1]
        middle = [e for e in row if e not in head and e not in tail]
        out.append(head + middle + tail)
    return out


def late_order(rows):
    """Columns shared with the previous row are read last, those shared with the next first."""
    out = []
    prev_pos = {}
    for n, row in enumerate(rows):
        nxt = {col for _, col in rows[n + 1]} if n + 1 < len(rows) else set()

        def key(e, nxt=nxt, prev_pos=prev_pos):
            if e[1] in prev_pos:
                return (2, prev_pos[e[1]])
            return (0, e[1]) if e[1] in nxt else (1, e[1])
        ordered = sorted(row, key=key)
        prev_pos = {col: k for k, (_, col) in enumerate(ordered)}
        out.append(ordered)
    return out


def order_table(kind, words, decoded_rows, num_edges):
    """Edge indices of the decoded rows, in the order named by kind."""
    rows = [r for r in rows_of(words) if (int(words[r[0][0]]) >> 24 & 0x3F) < decoded_rows]
    if kind == "late":
        sequence = [e for row in late_order(rows) for e, _ in row]
    else:
        sequence = [e for row in chain_order(rows) for e, _ in row]
    # alias_index and extra_repeat keep every edge of the decoded rows in place, so only their
    # own check can fail. The aliased index names a valid edge in its low nine bits.
    if kind == "bad_index":
        sequence[7] = num_edges
    elif kind == "alias_index":
        sequence[7] += 512
    elif kind == "repeat":
        sequence[20] = sequence[3]
    elif kind == "extra_repeat":
        sequence.insert(4, sequence[3])
    elif kind == "missing":
        sequence = sequence[:-1]
    elif kind == "undecoded":
        sequence.append(rows_of(words)[decoded_rows][0][0])
    elif kind == "split":
        # The first two edges of row 0 move behind row 1.
        first = len(rows[0])
        second = first + len(rows[1])
        sequence = sequence[2:second] + sequence[:2] + sequence[second:]
    return sequence


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", choices=sorted(CASES))
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    lines = [f"{len(CASES[args.case])}\n"]

    for index, spec in enumerate(CASES[args.case]):
        bg, z = spec["bg"], spec["z"]
        rng = np.random.default_rng(spec["seed"])
        rows, cols, num_edges = ldpc_tables.SHAPE[bg]
        words = ldpc_tables.edge_words(bg, ldpc_tables.set_index(z))
        k = (22 if bg == 1 else 10) * z
        decoded_rows = spec["layers"] or rows

        if spec["stop_crc"]:
            info = ldpc_vectors.attach_crc(rng.integers(0, 2, k - 24), CRC_24B)
        else:
            info = rng.integers(0, 2, k)
        codeword = ldpc_vectors.encode(bg, z, info)
        if not ldpc_vectors.syndrome_ok(bg, z, codeword):
            sys.exit("encoder produced an invalid codeword")
        llr = ldpc_vectors.llr_bytes(codeword, rng, spec["snr_db"], scale=1.0).astype(int)
        llr = np.clip(llr, -LLR_MAX, LLR_MAX)
        llr[:2 * z] = 0
        if spec["landed"]:
            llr[(spec["landed"] + 2) * z:] = 0
        if spec["flip_deg1"]:
            # One degree-1 bit arrives weak and with the wrong sign.
            bit = (cols - 1) * z + 5
            llr[bit] = 3 if codeword[bit] else -3

        sequence = []
        if spec["order"]:
            sequence = order_table(spec["order"], words, decoded_rows, num_edges)

        fields = [bg, z, spec["layers"], spec["maxit"], spec["stop_syn"], spec["stop_crc"],
                  spec["offset"], num_edges, len(sequence), k, spec["new_job"], spec["error"],
                  spec["reset_after"], spec["reset_word"], spec["overlap"], spec["override"],
                  spec["landed"]]
        lines.append(" ".join(str(f) for f in fields) + "\n")
        write_file = ldpc_vectors.write_file
        write_file(out / f"edges{index}.hex", "".join(f"{int(w):08x}\n" for w in words))
        write_file(out / f"order{index}.hex", "".join(f"{e:04x}\n" for e in sequence) or "0000\n")
        write_file(out / f"llr{index}.hex", "".join(f"{v & 0xFF:02x}\n" for v in llr))
        write_file(out / f"code{index}.hex", "".join(f"{int(b)}\n" for b in codeword))

    ldpc_vectors.write_file(out / "params.txt", "".join(lines))


if __name__ == "__main__":
    main()
