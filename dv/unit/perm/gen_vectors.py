#!/usr/bin/env python3
# =============================================================================
# gen_vectors.py
# Reference vectors for the keyed index permutation
# =============================================================================
"""Compute P(K, T, X) as doc/interface.rst section 5.1 defines it.

The script first checks that the S-box is a permutation and that the linear
layer has full rank over GF(2), then writes the vector file read by the perm
and index testbench. Every line holds five hexadecimal fields:

  0 KEY  TWEAK X   Y      permutation vector, Y = P(KEY, TWEAK, X)
  1 KEY0 KEY1  KEYG 0     key set of the index test
  2 DOM  ADDR  Y0   Y1    index vector, Ys = P(KEYs, DOM, ADDR)
"""

import argparse
import random
import sys

WIDTH = 42
MASK = (1 << WIDTH) - 1
ROUNDS = 6

ROUND_CONSTANTS = [
    0x2B7E151628A,
    0x0ED2A6ABF71,
    0x158809CF4F3,
    0x243F6A8885A,
    0x308D313198A,
    0x2E0370734A4,
]
SBOX = [1, 0, 3, 4, 2, 6, 7, 5]
ROT_KEY_LO = 7
ROT_KEY_HI = 13
ROT_TWEAK = 5
LIN_A = 7
LIN_B = 19


def rotl(value, amount):
    amount %= WIDTH
    return ((value << amount) | (value >> (WIDTH - amount))) & MASK


def tweak_spread(tweak):
    spread = tweak & 0x3
    for _ in range(5):
        spread = (spread << 8) | tweak
    return spread


def key_high(key):
    top22 = (key >> 42) & ((1 << 22) - 1)
    top20 = (key >> 44) & ((1 << 20) - 1)
    return (top22 << 20) | top20


# The high key word enters the even rounds only
def round_key(key, tweak, rnd):
    value = (rotl(key & MASK, ROT_KEY_LO * rnd)
             ^ rotl(tweak_spread(tweak), ROT_TWEAK * rnd)
             ^ ROUND_CONSTANTS[rnd])
    if rnd % 2 == 0:
        value ^= rotl(key_high(key), ROT_KEY_HI * rnd)
    return value


# Key differences that cancel when the high key word enters every round
PERIOD_TWO_KEYS = [0x5555555555555555, 0xAAAAAAAAAAAAAAAA, 0xFFFFFFFFFFFFFFFF]


def schedule_column(key_bit):
    """Key-dependent part of the six round keys for one key bit, as one integer."""
    column = 0
    for rnd in range(ROUNDS):
        column |= (round_key(1 << key_bit, 0, rnd) ^ round_key(0, 0, rnd)) << (WIDTH * rnd)
    return column


def sbox_layer(value):
    result = 0
    for j in range(WIDTH // 3):
        result |= SBOX[(value >> (3 * j)) & 0x7] << (3 * j)
    return result


def linear_layer(value):
    return value ^ rotl(value, LIN_A) ^ rotl(value, LIN_B)


def perm(key, tweak, value):
    for rnd in range(ROUNDS):
        value ^= round_key(key, tweak, rnd)
        value = sbox_layer(value)
        value = linear_layer(value)
    return value


def gf2_rank(rows, width=WIDTH):
    rank = 0
    rows = list(rows)
    for bit in range(width):
        pivot = next((i for i in range(rank, len(rows)) if rows[i] >> bit & 1), None)
        if pivot is None:
            continue
        rows[rank], rows[pivot] = rows[pivot], rows[rank]
        for i in range(len(rows)):
            if i != rank and rows[i] >> bit & 1:
                rows[i] ^= rows[rank]
        rank += 1
    return rank


def self_check():
    errors = []
    if sorted(SBOX) != list(range(8)):
        errors.append("S-box is not a permutation")
    columns = [linear_layer(1 << i) for i in range(WIDTH)]
    rank = gf2_rank(columns)
    if rank != WIDTH:
        errors.append(f"linear layer rank {rank}, expected {WIDTH}")
    if tweak_spread(0xFF) != MASK or key_high(1 << 63) != (1 << 41) | (1 << 19):
        errors.append("tweak spread or high key word is misformed")

    # Small bijection check: 2^12 inputs that differ in their low bits map to
    # distinct outputs.
    outputs = {perm(0x0123456789ABCDEF, 0x5A, x) for x in range(1 << 12)}
    if len(outputs) != 1 << 12:
        errors.append("permutation collides on 4096 inputs")

    # Every key bit changes the round keys in its own way, so no two keys
    # share the six round keys
    rank = gf2_rank([schedule_column(i) for i in range(64)], ROUNDS * WIDTH)
    if rank != 64:
        errors.append(f"key schedule rank {rank}, expected 64")

    # Keys that differ by a period-two word give different functions
    for key in (0, 0x0123456789ABCDEF):
        for diff in PERIOD_TWO_KEYS:
            if all(perm(key, 0, x) == perm(key ^ diff, 0, x) for x in range(16)):
                errors.append(f"keys {key:016x} and {key ^ diff:016x} give the same function")
    return errors


def corner_values(rng):
    keys = [0, (1 << 64) - 1, 1, 1 << 63, 0x5555555555555555, 0xAAAAAAAAAAAAAAAA]
    tweaks = [0x00, 0xFF, 0x01, 0x80]
    inputs = [0, MASK, 1, 1 << 41, 0x15555555555, 0x2AAAAAAAAAA]
    triples = []
    for key in keys:
        for tweak in tweaks:
            triples.append((key, tweak, rng.choice(inputs)))
    for x in inputs:
        triples.append((0, 0, x))
        triples.append(((1 << 64) - 1, 0xFF, x))

    # A random key beside the three keys that differ from it by a period-two
    # word, each at the same tweak and input
    key = rng.getrandbits(64)
    for _ in range(4):
        tweak = rng.getrandbits(8)
        x = rng.getrandbits(WIDTH)
        triples.append((key, tweak, x))
        for diff in PERIOD_TWO_KEYS:
            triples.append((key ^ diff, tweak, x))
    return triples


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default="dv/tests/cases/perm_vectors.txt")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=200)
    parser.add_argument("--index-count", type=int, default=64)
    args = parser.parse_args()

    errors = self_check()
    for error in errors:
        print(f"FAIL gen_vectors: {error}", file=sys.stderr)
    if errors:
        return 1

    rng = random.Random(args.seed)
    triples = corner_values(rng)
    for _ in range(args.count):
        triples.append((rng.getrandbits(64), rng.getrandbits(8), rng.getrandbits(WIDTH)))

    index_keys = [rng.getrandbits(64) for _ in range(3)]
    index_pairs = [(rng.getrandbits(8), rng.getrandbits(WIDTH)) for _ in range(args.index_count)]

    lines = [f"# Generated by dv/unit/perm/gen_vectors.py --seed {args.seed} "
             f"--count {args.count} --index-count {args.index_count}, do not edit"]
    for key, tweak, x in triples:
        lines.append(f"0 {key:016x} {tweak:02x} {x:011x} {perm(key, tweak, x):011x}")
    lines.append(f"1 {index_keys[0]:016x} {index_keys[1]:016x} {index_keys[2]:016x} 0")
    for dom, addr in index_pairs:
        outputs = [perm(index_keys[s], dom, addr) for s in range(2)]
        lines.append(f"2 {dom:02x} {addr:011x} {outputs[0]:011x} {outputs[1]:011x}")

    with open(args.out, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"PASS gen_vectors: {len(triples)} permutation and "
          f"{len(index_pairs)} index vectors in {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
