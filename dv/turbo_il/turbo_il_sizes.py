#!/usr/bin/env python3
# Writes the LTE sizes of one testbench run as "K f1 f2" lines.
import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "scripts"))
import lte_qpp  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--kmin", type=int, default=0)
    parser.add_argument("--kmax", type=int, default=lte_qpp.SIZES[-1])
    args = parser.parse_args()
    errors = lte_qpp.self_check()
    if errors:
        for line in errors:
            print(f"FAIL {line}")
        return 1
    rows = [row for row in lte_qpp.TABLE if args.kmin <= row[0] <= args.kmax]
    if not rows:
        print(f"FAIL no LTE size between {args.kmin} and {args.kmax}")
        return 1
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    with open(args.out, "w") as out:
        for k, f1, f2 in rows:
            out.write(f"{k} {f1} {f2}\n")
    print(f"{len(rows)} sizes from {rows[0][0]} to {rows[-1][0]} in {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
