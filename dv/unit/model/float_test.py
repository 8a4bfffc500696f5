#!/usr/bin/env python3
"""Self-tests of the float model."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model", "float"))
import hk_float  # noqa: E402

# tutorial Example 1, Table 1: u, state (a_k-1 a_k-2), a_k, next state, x, z
TABLE1 = [
    (0, 0b00, 0, 0b00, 0, 0),
    (1, 0b00, 1, 0b10, 1, 1),
    (0, 0b01, 1, 0b10, 0, 0),
    (1, 0b01, 0, 0b00, 1, 1),
    (0, 0b10, 1, 0b11, 0, 1),
    (1, 0b10, 0, 0b01, 1, 0),
    (0, 0b11, 0, 0b01, 0, 1),
    (1, 0b11, 1, 0b11, 1, 0),
]

results = []


def check(name, ok):
    results.append((name, bool(ok)))
    if not ok:
        print(f"FAIL {name}")


def test_table1():
    code = hk_float.Code(64, nu=2, fb=0b111, ff=0b101, f1=7, f2=16, crc_len=0)
    ok = all(code.next_state[s, u] == nxt and code.parity[s, u] == z and nxt >> 1 == a
             for u, s, a, nxt, _, z in TABLE1)
    check("table1", ok)


def test_permutation(rng):
    ok = True
    for k in rng.choice(np.arange(64, 8193, 8), size=40):
        k = int(k)
        rad = 1
        for prime in range(2, k + 1):
            if k % prime == 0 and all(prime % d for d in range(2, int(prime ** 0.5) + 1)):
                rad *= prime
        f1 = 1
        while True:
            f1 = 2 * int(rng.integers(0, k // 2)) + 1
            if np.gcd(f1, k) == 1:
                break
        f2 = rad * int(rng.integers(0, (k - 1) // rad + 1))
        code = hk_float.Code(k, f1=f1, f2=f2, crc_len=0)
        ok &= np.array_equal(np.sort(code.pi), np.arange(k))
    check("qpp permutation", ok)


def test_crc():
    text = [int(b) for ch in b"123456789" for b in format(ch, "08b")]
    check("crc16 check value", hk_float.crc_remainder(text, 0x1021, 16) == 0x31C3)
    check("crc24 check value", hk_float.crc_remainder(text, 0x864CFB, 24) == 0xCDE703)
    check("crc32 check value", hk_float.crc_remainder(text, 0x04C11DB7, 32) == 0x89A1897F)


def test_rate_matching(rng):
    ok = True
    for _ in range(6):
        k = 8 * int(rng.integers(8, 400))
        nu = int(rng.integers(2, 5))
        code = hk_float.Code(k, nu=nu, fb=(1 << nu) | 1, ff=0b1, term=int(rng.integers(0, 2)),
                             filler=8 * int(rng.integers(0, 3)), crc_len=0,
                             perm=[int(v) for v in rng.permutation(32)])
        w = code.circular(code.encode(code.make_block(rng.integers(0, 2, k - code.filler))))
        nonnull = np.flatnonzero(w >= 0)
        code.k0 = int(rng.integers(0, code.ncb))
        code.e = 2 * nonnull.size + 5
        _, pos = code.transmit(w)
        order = np.roll(nonnull, -np.searchsorted(nonnull, code.k0))
        ok &= np.array_equal(pos, np.resize(order, code.e))
    check("rate matching order and repetition", ok)


def test_noiseless(rng):
    ok = True
    for nu, fb, ff in ((2, 0b111, 0b101), (3, 0b1011, 0b1101), (4, 0b10011, 0b11101)):
        for term in (0, 1):
            code = hk_float.Code(256, nu=nu, fb=fb, ff=ff, term=term, f1=15, f2=32, filler=16,
                                 crc_len=16, crc_poly=0x1021,
                                 perm=[int(v) for v in rng.permutation(32)])
            payloads = hk_float.random_payloads(code, 4, rng)
            blocks = np.array([code.make_block(p) for p in payloads])
            images = np.zeros((4, code.ncb))
            for b, u in enumerate(blocks):
                bits, pos = code.transmit(code.circular(code.encode(u)))
                images[b, pos] = 8.0 * (1 - 2 * bits)
            hd, half = code.decode(*code.load(images), max_half=8, stop_crc=True)
            ok &= np.array_equal(hd, blocks) and np.all(half == 1)
    check("noiseless decode", ok)


def test_awgn(rng):
    code = hk_float.Code(1024)
    code.labels = [0, 1, 3, 2] + list(range(4, 16))
    errors, _ = hk_float.simulate_frames(code, 40, 2.5, rng, max_half=16)
    check("awgn at 2.5 dB decodes every frame", errors == 0)


def main():
    rng = np.random.default_rng(5)
    test_table1()
    test_permutation(rng)
    test_crc()
    test_rate_matching(rng)
    test_noiseless(rng)
    test_awgn(rng)
    passed = sum(ok for _, ok in results)
    print(f"{passed} passed, {len(results) - passed} failed")
    return 0 if passed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
