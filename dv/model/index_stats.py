#!/usr/bin/env python3
# =============================================================================
# index_stats.py
# Chi-square checks of the skew index function
# =============================================================================

import argparse
import math
import os
import sys
import time

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv", "unit", "perm"))

import gen_vectors as spec  # noqa: E402

WIDTH = spec.WIDTH
MASK = np.uint64(spec.MASK)

# Sets per skew of the full and the 128 KB builds
SET_COUNTS = (2048, 128)

# Coarse grid of the independence test, groups per skew
GRID = 16

FAMILY_ALPHA = 0.01

# -----------------------------------------------------------------------------
# Chi-square distribution
# -----------------------------------------------------------------------------


def log_gamma(a):
    return math.lgamma(a)


def lower_gamma_series(a, x):
    term = 1.0 / a
    total = term
    n = 0
    while abs(term) > abs(total) * 1e-15 and n < 100000:
        n += 1
        term *= x / (a + n)
        total += term
    return total * math.exp(-x + a * math.log(x) - log_gamma(a))


# Upper tail by Lentz's continued fraction, used where the series is slow
def upper_gamma_fraction(a, x):
    tiny = 1e-300
    b = x + 1.0 - a
    c = 1.0 / tiny
    d = 1.0 / b
    h = d
    for i in range(1, 100000):
        an = -i * (i - a)
        b += 2.0
        d = an * d + b
        d = tiny if abs(d) < tiny else d
        c = b + an / c
        c = tiny if abs(c) < tiny else c
        d = 1.0 / d
        step = d * c
        h *= step
        if abs(step - 1.0) < 1e-15:
            break
    return h * math.exp(-x + a * math.log(x) - log_gamma(a))


def chi2_upper(df, x):
    """Probability that a chi-square variable of df degrees exceeds x."""
    if x <= 0:
        return 1.0
    a = df / 2.0
    half = x / 2.0
    if half < a + 1.0:
        return 1.0 - lower_gamma_series(a, half)
    return upper_gamma_fraction(a, half)


def chi2_critical(df, alpha):
    """Value exceeded with probability alpha, by bisection."""
    low = 0.0
    high = df + 20.0 * math.sqrt(2.0 * df) + 100.0
    for _ in range(200):
        mid = 0.5 * (low + high)
        if chi2_upper(df, mid) > alpha:
            low = mid
        else:
            high = mid
    return 0.5 * (low + high)


def uniform_statistic(counts):
    expected = counts.sum() / counts.size
    return float(((counts - expected) ** 2).sum() / expected)


def independence_statistic(table):
    total = table.sum()
    expected = np.outer(table.sum(axis=1), table.sum(axis=0)) / total
    return float(((table - expected) ** 2 / expected).sum())

# -----------------------------------------------------------------------------
# Index function on arrays
# -----------------------------------------------------------------------------


# Four S-boxes at once: 12-bit groups through one table
SBOX12 = np.array([sum(spec.SBOX[(v >> (3 * j)) & 7] << (3 * j) for j in range(4))
                   for v in range(1 << 12)], dtype=np.uint64)


def rotl(values, amount):
    amount %= WIDTH
    if amount == 0:
        return values
    return ((values << np.uint64(amount)) | (values >> np.uint64(WIDTH - amount))) & MASK


def sbox_layer(values):
    result = np.zeros_like(values)
    for shift in (0, 12, 24, 36):
        group = (values >> np.uint64(shift)) & np.uint64(0xFFF)
        result |= SBOX12[group] << np.uint64(shift)
    return result & MASK


def perm_array(key, tweak, inputs):
    values = inputs.astype(np.uint64) & MASK
    for rnd in range(spec.ROUNDS):
        values ^= np.uint64(spec.round_key(key, tweak, rnd))
        values = sbox_layer(values)
        values = values ^ rotl(values, spec.LIN_A) ^ rotl(values, spec.LIN_B)
    return values


def self_check(rng):
    keys = rng.integers(0, 1 << 63, size=64, dtype=np.uint64) * np.uint64(2) + np.uint64(1)
    for key in keys:
        tweak = int(rng.integers(0, 256))
        inputs = rng.integers(0, 1 << WIDTH, size=64, dtype=np.uint64)
        outputs = perm_array(int(key), tweak, inputs)
        for x, y in zip(inputs, outputs):
            if spec.perm(int(key), tweak, int(x)) != int(y):
                return f"array form differs at key {int(key):016x} x {int(x):011x}"
    return None

# -----------------------------------------------------------------------------
# Address streams
# -----------------------------------------------------------------------------


def addresses(pattern, count, rng):
    if pattern == "sequential":
        base = int(rng.integers(0, 1 << WIDTH))
        return (np.uint64(base) + np.arange(count, dtype=np.uint64)) & MASK
    if pattern == "random":
        return rng.integers(0, 1 << WIDTH, size=count, dtype=np.uint64)
    if pattern == "page_stride":
        # One line in every 4 KB page
        base = int(rng.integers(0, 1 << WIDTH))
        return (np.uint64(base) + np.arange(count, dtype=np.uint64) * np.uint64(64)) & MASK
    raise ValueError(pattern)


PATTERNS = ("sequential", "random", "page_stride")

# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------


def main():
    parser = argparse.ArgumentParser(description="Chi-square checks of the skew index function")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=1 << 18, help="addresses per case")
    parser.add_argument("--keys", type=int, default=3, help="key pairs")
    args = parser.parse_args()

    start = time.time()
    rng = np.random.default_rng(args.seed)
    error = self_check(rng)
    if error:
        print(f"FAIL index_stats: {error}")
        return 1

    # Random pairs, then a random key beside each key that differs from it by
    # a word of period two, which a schedule adding the high key word in every
    # round would map to the same function
    key_pairs = [(0, 1)]
    for _ in range(args.keys - 1):
        key_pairs.append(tuple(int(k) for k in rng.integers(0, 1 << 63, size=2, dtype=np.uint64)
                               * np.uint64(2) + np.uint64(1)))
    base = int(rng.integers(0, 1 << 63, dtype=np.uint64)) * 2 + 1
    period_two = [(base, base ^ diff) for diff in spec.PERIOD_TWO_KEYS]
    key_pairs += period_two
    domains = (0x00, 0x5A, 0xFF)

    cases = []
    for pair_number, pair in enumerate(key_pairs):
        for domain in domains:
            for pattern in PATTERNS:
                cases.append((pair_number, pair, domain, pattern))

    # Three tests per case and size, and one equal-index count per case and
    # size of a period-two pair, share the family-wise level
    equal_tests = len(period_two) * len(domains) * len(PATTERNS) * len(SET_COUNTS)
    tests = len(cases) * len(SET_COUNTS) * 3 + equal_tests
    alpha = FAMILY_ALPHA / tests
    dfs = {f"uniform {sets}": sets - 1 for sets in SET_COUNTS}
    dfs["independence"] = (GRID - 1) ** 2
    dfs["equal index"] = 1
    critical = {name: chi2_critical(df, alpha) for name, df in dfs.items()}
    print(f"index_stats: {len(cases)} cases of {args.count} addresses, seed {args.seed}, "
          f"{tests} tests at {alpha:.3g} each ({FAMILY_ALPHA:g} family-wise)")
    for name, df in dfs.items():
        print(f"  critical value {name:14s} df {df:5d}: {critical[name]:.2f}")

    failures = 0
    worst = {}
    equal_counts = []
    for pair_number, (key0, key1), domain, pattern in cases:
        inputs = addresses(pattern, args.count, rng)
        outputs = [perm_array(key0, domain, inputs), perm_array(key1, domain, inputs)]
        for sets in SET_COUNTS:
            index = [(y & np.uint64(sets - 1)).astype(np.int64) for y in outputs]
            results = []
            for skew in range(2):
                counts = np.bincount(index[skew], minlength=sets)
                results.append((f"skew {skew}", uniform_statistic(counts), sets - 1,
                                critical[f"uniform {sets}"]))
            group = sets // GRID
            table = np.zeros((GRID, GRID), dtype=np.int64)
            np.add.at(table, (index[0] // group, index[1] // group), 1)
            results.append(("joint", independence_statistic(table), (GRID - 1) ** 2,
                            critical["independence"]))

            # Addresses that take the same set under both keys, against the
            # 1/sets of two unrelated functions
            if (key0, key1) in period_two:
                same = int(np.count_nonzero(index[0] == index[1]))
                expected = args.count / sets
                statistic = (same - expected) ** 2 / (expected * (1.0 - 1.0 / sets))
                results.append(("same", statistic, 1, critical["equal index"]))
                equal_counts.append(same / args.count)
            label = f"keys {pair_number} domain {domain:02x} {pattern:11s} sets {sets:4d}"
            line = "  ".join(f"{name} {value:8.1f}" for name, value, _, _ in results)
            bad = [name for name, value, _, limit in results if value > limit]
            print(f"  {'FAIL' if bad else 'ok  '} {label}  {line}")
            failures += len(bad)
            for name, value, df, limit in results:
                ratio = value / limit
                key = (sets, name)
                worst[key] = max(worst.get(key, 0.0), ratio)

    for (sets, name), ratio in sorted(worst.items()):
        print(f"  largest statistic over critical value, sets {sets:4d} {name}: {ratio:.3f}")
    print(f"  period-two key pairs: {len(equal_counts)} tests, largest fraction of equal "
          f"indices {max(equal_counts):.5f}")
    if len(equal_counts) != equal_tests:
        print(f"FAIL index_stats: {len(equal_counts)} equal-index tests run, {equal_tests} planned")
        return 1
    print(f"index_stats: {tests - failures} of {tests} tests below the critical value, "
          f"{time.time() - start:.1f} s")
    if failures:
        print(f"FAIL index_stats: {failures} tests above the critical value")
        return 1
    print("PASS index_stats")
    return 0


if __name__ == "__main__":
    sys.exit(main())
