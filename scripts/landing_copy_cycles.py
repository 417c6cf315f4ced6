#!/usr/bin/env python3
import argparse
import sys

SIZES = [
    2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 18, 20, 22, 24, 26, 28, 30, 32, 36, 40,
    44, 48, 52, 56, 60, 64, 72, 80, 88, 96, 104, 112, 120, 128, 144, 160, 176, 192, 208, 224, 240,
    256, 288, 320, 352, 384,
]
ROW = 128  # circular-buffer positions per landing row
LANDING_ROWS = 256


def chunks(z):
    if z <= 128:
        return 1
    if z <= 256:
        return 2
    if z in (320, 352):
        return 4
    return 3


def columns(bg):
    return 68 if bg == 1 else 52


def copy_now(z, bg):
    # One landing row into one pool row per cycle, four columns more at four chunks, two cycles
    # from the start to the first row and from the last row to done.
    extra = 4 if chunks(z) == 4 else 0
    return (columns(bg) + extra) * chunks(z) + 2


def rows_of_column(col, z, ncb):
    base = (col - 2) * z
    if col < 2 or base >= ncb:
        return None
    last = min(base + z, ncb) - 1
    return base // ROW, last // ROW


def copy_rows(z, bg, ncb, keep):
    # Two column registers. Column c is read into one while the pool rows of column c - 1 are
    # written from the other. A register takes landing data from the cycle after the last pool
    # row of its previous column is read out. With keep, the row that a column shares with the
    # previous one is held and rotated again, so only new rows are read.
    c = chunks(z)
    extra = 4 if c == 4 else 0
    write_end = 0
    read_end = 0
    free = [0, 0]
    which = 0
    last_read = None
    for col in range(columns(bg) + extra):
        span = rows_of_column(col, z, ncb) if col < columns(bg) else None
        if span is None:
            write_end += c
            continue
        first, last = span
        reads = last - first + 1
        if keep and last_read == first:
            reads -= 1
        start = max(read_end, free[which] - 2)
        read_end = start + max(reads, 1)
        ready = read_end + 1
        write_end = max(write_end, ready) + c
        free[which] = write_end
        which ^= 1
        last_read = last
    return write_end + 2


def main():
    parser = argparse.ArgumentParser(description="Landing copy cycles per code block at Ncb = N.")
    parser.parse_args()
    status = 0
    print(f"{'BG':>2} {'Z':>4} {'C':>2} {'rows':>5} {'now':>5} {'rows org':>9} {'row kept':>9}")
    for bg in (1, 2):
        for z in SIZES:
            n = (66 if bg == 1 else 50) * z
            rows = -(-n // ROW)
            now = copy_now(z, bg)
            planned = copy_rows(z, bg, n, keep=False)
            kept = copy_rows(z, bg, n, keep=True)
            print(f"{bg:>2} {z:>4} {chunks(z):>2} {rows:>5} {now:>5} {planned:>9} {kept:>9}")
            if rows > LANDING_ROWS:
                print(f"BG{bg} Z = {z}: {rows} landing rows, more than {LANDING_ROWS}", file=sys.stderr)
                status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
