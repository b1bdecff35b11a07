#!/usr/bin/env python3
"""Exact-match block: H3 matrix expansion and row hash, as fixed in the interface
specification (Hash generator); prints the worked vectors quoted there."""

import random

MASK64 = (1 << 64) - 1
SEED_ADD = 0x9E3779B97F4A7C15
WARMUP = 8
WORDS_PER_ROW = 3
HKEY_W = 142
MAX_ROW_BITS = 14
RESET_SEEDS = [0x243F6A8885A308D3, 0x13198A2E03707344, 0xA4093822299F31D0,
               0x082EFA98EC4E6C89, 0x452821E638D01377]
VALUE_BITS = {0: 32, 1: 128, 2: 20}  # kind -> value bits kept (MSB-aligned)


def rotl(x, r):
    return ((x << r) | (x >> (64 - r))) & MASK64


def words(seed, count):
    """xoroshiro128++ output words W_0.. after the warm-up."""
    s0, s1 = seed, (seed + SEED_ADD) & MASK64
    out = []
    for n in range(WARMUP + count):
        word = (rotl((s0 + s1) & MASK64, 17) + s0) & MASK64
        t = s1 ^ s0
        s0 = rotl(s0, 49) ^ t ^ ((t << 21) & MASK64)
        s1 = rotl(t, 28)
        if n >= WARMUP:
            out.append(word)
    return out


def matrix(seed):
    """Row i as a 142-bit integer: bit j = W[3i + j/64] bit j%64."""
    w = words(seed, WORDS_PER_ROW * MAX_ROW_BITS)
    rows = []
    for i in range(MAX_ROW_BITS):
        row = 0
        for j in range(HKEY_W):
            row |= ((w[WORDS_PER_ROW * i + j // 64] >> (j % 64)) & 1) << j
        rows.append(row)
    return rows


def hkey(kind, table, value):
    """142-bit hash key: kind [141:140], table [139:128], value [127:0] masked."""
    keep = VALUE_BITS[kind]
    value &= ((1 << keep) - 1) << (128 - keep)
    return (kind << 140) | (table << 128) | value


def row(mat, key, em_rows):
    bits = em_rows.bit_length() - 1
    return sum((bin(mat[i] & key).count("1") & 1) << i for i in range(bits))


def gf2_rank(vectors):
    basis = {}  # leading bit -> vector
    for v in vectors:
        while v:
            top = v.bit_length() - 1
            if top not in basis:
                basis[top] = v
                break
            v ^= basis[top]
    return len(basis)


def main():
    demo_seed = 0x0123456789ABCDEF
    print("seed 0x%016X: W_0..W_3 =" % demo_seed)
    for word in words(demo_seed, 4):
        print("  0x%016X" % word)
    print("reset seed 0 (0x%016X): W_0..W_2 =" % RESET_SEEDS[0])
    for word in words(RESET_SEEDS[0], 3):
        print("  0x%016X" % word)
    print("reset seed 0, M row 0 (bits 141..0) = 0x%036X" % matrix(RESET_SEEDS[0])[0])

    keys = [
        ("IPv4 10.1.2.3, table 5", 0, 5, 0x0A010203 << 96),
        ("IPv4 10.1.2.3, table 5, low bits set", 0, 5, (0x0A010203 << 96) | 0xFFFF),
        ("IPv6 2001:db8::1, table 7", 1, 7, 0x20010DB8000000000000000000000001),
        ("label 100000, space 0", 2, 0, 100000 << 108),
    ]
    mats = [matrix(s) for s in RESET_SEEDS]
    demo_mat = matrix(demo_seed)
    for name, kind, table, value in keys:
        key = hkey(kind, table, value)
        print("%s: hkey = 0x%036X" % (name, key))
        for em_rows in (1024, 16384):
            rows = [row(m, key, em_rows) for m in mats]
            print("  EM_ROWS %5d, reset seeds: %s; way 0 after seed 0x%016X: %d" %
                  (em_rows, " ".join("%5d" % r for r in rows), demo_seed,
                   row(demo_mat, key, em_rows)))

    # No key difference may collide under every seed: for each matrix row, the
    # 142 matrix bits over 200 seeds must be linearly independent (a linear
    # expansion in sequence gives rank 64 at most).
    rng = random.Random(1)
    samples = [matrix(rng.getrandbits(64) | 1) for _ in range(200)]
    for i in range(MAX_ROW_BITS):
        assert gf2_rank([m[i] for m in samples]) == HKEY_W, i
    print("GF(2) rank of each matrix row over 200 seeds: %d of %d" % (HKEY_W, HKEY_W))


if __name__ == "__main__":
    main()
