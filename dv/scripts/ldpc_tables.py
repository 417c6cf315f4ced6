#!/usr/bin/env python3
import argparse
import os
import pathlib
import struct

import numpy as np
from py3gpp.nrDLSCHInfo import getZarray
from py3gpp.nrLDPCEncode import _load_basegraph

MAGIC = 0x4350444C
SHAPE = {1: (46, 68, 316), 2: (42, 52, 197)}


def set_index(z):
    for index, sizes in enumerate(getZarray()):
        if z in sizes:
            return index
    raise ValueError(f"{z} is no lifting size")


def base_matrix(bg, i_ls):
    """Shift values V of 38.212 Tables 5.3.2-2 and 5.3.2-3, -1 where no edge."""
    return _load_basegraph(i_ls, bg).astype(int)


def edge_words(bg, i_ls):
    matrix = base_matrix(bg, i_ls)
    words = []
    for row in range(matrix.shape[0]):
        for col in range(matrix.shape[1]):
            if matrix[row, col] >= 0:
                words.append(row << 24 | col << 16 | int(matrix[row, col]))
    rows, cols, edges = SHAPE[bg]
    if len(words) != edges or matrix.shape != (rows, cols):
        raise ValueError(f"base graph {bg} set {i_ls} has {len(words)} edges")
    return np.array(words, dtype=np.uint32)


def code_table(bg):
    rows, cols, edges = SHAPE[bg]
    header = struct.pack("<8I", MAGIC, bg, edges, rows | cols << 16, 0, 0, 0, 0)
    arrays = b"".join(edge_words(bg, i).astype("<u4").tobytes() for i in range(8))
    return header + arrays


def write_bytes(path, data):
    """Writes through a temporary file and a rename, because tests that run at the same time
    write the same case files again while others are reading them."""
    temporary = path.with_name(f".{path.name}.{os.getpid()}")
    temporary.write_bytes(data)
    os.replace(temporary, path)


def write_file(path, text):
    write_bytes(path, text.encode())


def main():
    parser = argparse.ArgumentParser(description="Write the code tables of both base graphs.")
    parser.add_argument("--out", default="build/ldpcv/tables")
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    for bg in (1, 2):
        table = code_table(bg)
        write_bytes(out / f"code_table_bg{bg}.bin", table)
        words = struct.unpack(f"<{len(table) // 4}I", table)
        write_bytes(out / f"code_table_bg{bg}.hex", "".join(f"{w:08x}\n" for w in words).encode())
        print(f"code_table_bg{bg}: {len(table)} bytes in {out}")


if __name__ == "__main__":
    main()
