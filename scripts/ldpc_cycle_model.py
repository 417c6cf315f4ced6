#!/usr/bin/env python3
"""Cycle model of the LDPC core schedule for BG1 at Z = 384.

The base graph comes from py3gpp at run time. The model follows the core's
pipeline: one edge read per cycle, a record prefetch from another bank, and a
write buffer that drains up to two rows per cycle to banks left idle by reads.
"""
import argparse
import sys

try:
    from py3gpp.nrLDPCEncode import _load_basegraph
except ImportError:
    sys.exit("py3gpp is required (pip install py3gpp==0.6.0)")

BANKS = 4
POOL_ROWS = 512


def base_graph(bg):
    bm = _load_basegraph(0, bg)
    rows, cols = bm.shape
    return [[(c, int(bm[r, c])) for c in range(cols) if bm[r, c] >= 0] for r in range(rows)]


def chunking(z):
    if z in (320, 352):
        return 4
    return (z + 127) // 128


class Core:
    """One decode of the core, cycle by cycle."""

    def __init__(self, layers, z, bg, args):
        self.layers = layers
        self.c = chunking(z)
        self.z = z
        self.core_cols = 26 if bg == 1 else 14
        self.args = args
        ncols = 68 if bg == 1 else 52
        self.rec_base = ncols * self.c

    def bank(self, addr):
        if self.args.hash:
            return (addr ^ (addr >> 2) ^ (addr >> 4)) % BANKS
        return addr % BANKS

    def col_addr(self, col, m):
        return col * self.c + m

    def stream(self, iterations):
        """Reads in issue order: (iteration, sub-layer, first, last, addr, core)."""
        out = []
        for it in range(iterations):
            sub = 0
            for layer in self.layers:
                for chunk in range(self.c):
                    for k, (col, shift) in enumerate(layer):
                        s = shift % self.z
                        m = (chunk + s) % self.c
                        out.append((it, sub, k == 0, k == len(layer) - 1,
                                    self.col_addr(col, m), col < self.core_cols))
                    sub += 1
        return out

    def run(self, iterations):
        a = self.args
        reads = self.stream(iterations)
        nsub = len(self.layers) * self.c
        marked = set()
        wbuf = []            # [ready_cycle, addr, seq]
        pending = []         # sub-layers waiting for their write phase
        wphase = None        # [sub-layer edges left (addrs), next cycle]
        fifo = 0
        rec_have = {}        # (it, sub) -> rows fetched
        rec_reserved = 0
        seq = 0
        t = 0
        idx = 0
        edge = hazard = bank = fifo_stall = 0
        last_write = 0
        while idx < len(reads) or wbuf or pending or wphase:
            busy = set()
            awaited = None

            # issue
            if idx < len(reads):
                it, sub, first, last, addr, core = reads[idx]
                ok = True
                kind = None
                if first and it > 0 and rec_have.get((it, sub), 0) < 2:
                    ok, kind = False, "bank"
                if ok and core and addr in marked:
                    ok, kind = False, "hazard"
                    awaited = addr
                if ok and fifo >= a.fifo:
                    ok, kind = False, "fifo"
                if ok and last and (len(wbuf) + rec_reserved + 3 > a.wbuf or rec_reserved >= 4):
                    ok, kind = False, "bank"
                if ok:
                    busy.add(self.bank(addr))
                    if core:
                        marked.add(addr)
                    if last:
                        rec_reserved += 2
                    fifo += 1
                    edge += 1
                    idx += 1
                    if first:
                        cur = [addr if core else None]
                    else:
                        cur.append(addr if core else None)
                    if last:
                        pending.append([t + a.depth, cur, (it, sub)])
                elif kind == "hazard":
                    hazard += 1
                elif kind == "fifo":
                    fifo_stall += 1
                else:
                    bank += 1

            # record prefetch for the next sub-layer that needs one
            j = idx
            while j < len(reads) and not reads[j][2]:
                j += 1
            for jj in (j,):
                if jj < len(reads):
                    it, sub = reads[jj][0], reads[jj][1]
                    have = rec_have.get((it, sub), 0)
                    if it > 0 and have < 2:
                        raddr = self.rec_base + 2 * sub + have
                        b = self.bank(raddr)
                        if b not in busy and raddr not in marked:
                            busy.add(b)
                            marked.add(raddr)
                            rec_have[(it, sub)] = have + 1

            # write buffer drain
            cand = sorted((w for w in wbuf if w[0] <= t), key=lambda w: (w[1] != awaited, w[2]))
            drained = 0
            for w in cand:
                if drained == 2:
                    break
                b = self.bank(w[1])
                if b in busy:
                    continue
                busy.add(b)
                wbuf.remove(w)
                marked.discard(w[1])
                drained += 1
                last_write = t

            # check-node write phase
            if wphase is None and pending and pending[0][0] <= t:
                start, addrs, key = pending.pop(0)
                it, sub = key
                wphase = [addrs, key]
                rec_reserved -= 2
                for r in range(2):
                    wbuf.append([t + 1, self.rec_base + 2 * sub + r, seq])
                    seq += 1
            if wphase is not None:
                addrs = wphase[0]
                if len(wbuf) + rec_reserved < a.wbuf:
                    addr = addrs.pop(0)
                    fifo -= 1
                    if addr is not None:
                        wbuf.append([t + 1, addr, seq])
                        seq += 1
                    if not addrs:
                        wphase = None
            t += 1
            if t > 100 * len(reads) + 1000:
                raise RuntimeError(f"no progress at cycle {t}, read {idx} of {len(reads)}")
        cycles = last_write + 1
        return dict(cycles=cycles, edge=edge, hazard=hazard, bank=bank, fifo=fifo_stall,
                    util=edge / cycles)


def computed_order(layers, z, c):
    """Edges shared with the previous layer go last, those shared with the next go first."""
    out = []
    prev_pos = {}
    for n, layer in enumerate(layers):
        nxt = {col for col, _ in layers[n + 1]} if n + 1 < len(layers) else set()

        def key(e):
            col = e[0]
            if col in prev_pos:
                return (2, prev_pos[col])
            if col in nxt:
                return (0, col)
            return (1, col)
        ordered = sorted(layer, key=key)
        prev_pos = {col: k for k, (col, _) in enumerate(ordered)}
        out.append(ordered)
    return out


def main():
    p = argparse.ArgumentParser(description=__doc__)
    p.add_argument("--bg", type=int, default=1)
    p.add_argument("--z", type=int, default=384)
    p.add_argument("--iterations", type=int, default=4)
    p.add_argument("--depth", type=int, default=6, help="cycles from a last read to the first write")
    p.add_argument("--wbuf", type=int, default=8, help="write buffer rows")
    p.add_argument("--fifo", type=int, default=32, help="Q FIFO rows")
    p.add_argument("--hash", action="store_true", help="hashed bank index instead of addr mod 4")
    a = p.parse_args()
    natural = base_graph(a.bg)
    c = chunking(a.z)
    edges = sum(len(l) for l in natural)
    print(f"BG{a.bg} Z={a.z} C={c} edges={edges} edge cycles per iteration={edges * c}")
    print(f"pipeline depth {a.depth}, write buffer {a.wbuf}, Q FIFO {a.fifo}, "
          f"bank index {'hashed' if a.hash else 'addr mod 4'}")
    print(f"{'order':10} {'cycles/it':>9} {'edge':>6} {'hazard':>6} {'bank':>6} {'fifo':>6} {'util':>7}")
    for name, layers in (("natural", natural), ("computed", computed_order(natural, a.z, c))):
        r = Core(layers, a.z, a.bg, a).run(a.iterations)
        n = a.iterations
        print(f"{name:10} {r['cycles'] / n:9.1f} {r['edge'] / n:6.0f} {r['hazard'] / n:6.1f} "
              f"{r['bank'] / n:6.1f} {r['fifo'] / n:6.1f} {100 * r['util']:6.1f}%")
    print("target: 85.0% edge cycles")


if __name__ == "__main__":
    main()
