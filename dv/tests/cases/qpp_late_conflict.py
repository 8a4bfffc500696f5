#!/usr/bin/env python3

import argparse
import pathlib

import numpy as np

KMAX = 8192
NUM_MAP_MAX = 16


def first_conflicts(size, p, f1, f2, steps, pairs):
    """First step (or pair of steps, as at RADIX = 4) in which two reads name one bank port.

    size is K, or N for couples, f1 and f2 are arrays, and the result has their broadcast
    shape, -1 where no conflict comes within the given steps.
    """
    seg = size // p
    x = np.arange(steps, dtype=np.int64)
    position = np.arange(p, dtype=np.int64)[:, None] * seg + x[None, :]
    f1 = np.asarray(f1, dtype=np.int64)[..., None, None]
    f2 = np.asarray(f2, dtype=np.int64)[..., None, None]
    pi = (f1 * position + f2 * position * position) % size
    if pairs:
        # bank and half of the bank, over the 2P reads of a cycle
        port = (pi // seg) * 2 + pi % 2
        shape = port.shape[:-2] + (p, steps // 2, 2)
        port = np.moveaxis(port.reshape(shape), -1, -2)
        port = port.reshape(port.shape[:-3] + (2 * p, steps // 2))
    else:
        port = pi // seg
    port = np.sort(port, axis=-2)
    clash = np.any(port[..., 1:, :] == port[..., :-1, :], axis=-2)
    return np.where(clash.any(axis=-1), np.argmax(clash, axis=-1), -1)


def reduced(size, p, pairs):
    """First conflict for F1, F2 below 2P over the first 2P steps, enough because the bank
    distance of two segments depends on F1, F2 and the step modulo P only."""
    f = np.arange(2 * p)
    steps = min(size // p, 4 * p)
    return first_conflicts(size, p, f[:, None], f[None, :], steps, pairs)


def literal_check(limit):
    pairs_checked = 0
    for p in range(1, NUM_MAP_MAX + 1):
        for k in range(64, limit + 1, 8):
            if k % p or (k // p) % 8:
                continue
            for size, pair_rule in ((k, False), (k, True), (k // 2, False)):
                short = reduced(size, p, pair_rule)
                wrap = np.arange(size) % (2 * p)
                for f1 in range(size):
                    full = first_conflicts(size, p, f1, np.arange(size), size // p, pair_rule)
                    if not np.array_equal(full, short[f1 % (2 * p), wrap]):
                        raise SystemExit(f"reduced search wrong at K={k} P={p} F1={f1}")
                pairs_checked += size * size
    print(f"literal check up to K = {limit}: {pairs_checked} coefficient pairs agree")


def main():
    parser = argparse.ArgumentParser(
        description="latest first bank conflict of QPP coefficients that are no permutation, "
        "written to qpp_late_conflict.txt beside this script")
    parser.add_argument("--literal", type=int, default=0, metavar="K",
                        help="first check the reduced search against every F1 and F2 up to this K")
    args = parser.parse_args()
    if args.literal:
        literal_check(args.literal)

    rows = []
    print("kind    P  latest  latest(F1 odd, F2 even)  latest pair at RADIX = 4")
    for kind in (0, 1):
        for p in range(1, NUM_MAP_MAX + 1):
            shapes = [k for k in range(64, KMAX + 1, 8) if k % p == 0 and (k // p) % 8 == 0]
            tables = {}
            for k in shapes:
                size = k if kind == 0 else k // 2
                tables[k] = (reduced(size, p, False), reduced(k, p, True) if kind == 0 else None)
            latest = max(int(t[0].max()) for t in tables.values())
            odd_even = max(int(t[0][1::2, 0::2].max()) for t in tables.values())
            pair = max(int(t[1].max()) for t in tables.values()) if kind == 0 else -1
            print(f"{'binary' if kind == 0 else 'DB':6s} {p:2d} {latest:6d} {odd_even:24d} {pair:26d}")
            if p < 3:
                continue
            # the smallest K with the latest conflict, F1 odd and F2 even where that reaches it
            for k in shapes:
                table = tables[k][0]
                if odd_even == latest:
                    table = np.where((np.arange(2 * p)[:, None] % 2 == 1)
                                     & (np.arange(2 * p)[None, :] % 2 == 0), table, -1)
                table[0, :] = -1
                table[:, 0] = -1
                hits = np.argwhere(table == latest)
                if hits.size:
                    f1, f2 = (int(v) for v in hits[0])
                    rows.append((kind, p, k, f1, f2, latest))
                    break

    out = pathlib.Path(__file__).with_suffix(".txt")
    with out.open("w") as table:
        table.write("# kind (0 binary, 1 double-binary), P, K, F1, F2, first conflict step\n")
        for row in rows:
            table.write(" ".join(str(v) for v in row) + "\n")
    print(f"{len(rows)} rows written to {out.name}")


if __name__ == "__main__":
    main()
