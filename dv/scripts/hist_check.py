#!/usr/bin/env python3
# ============================================================================
# hist_check.py : recompute histograms and quantiles from a testbench dump
# ============================================================================
"""Recomputes every read-back histogram from the samples in a dump.

Dump lines (one record each, fields separated by blanks):
  M gen hist linear shift offset          map of a histogram in a generation
  F k q                                   quantile fraction k
  S bank interval hist gen value          one histogram request
  B bank interval hist bin count          bin read back from the frozen bank
  C bank interval hist count min max sum sumsq_hex
  Q bank interval hist k valid bin        quantile result read back
Exit status 0 when every read-back value equals the recomputation.
"""

import sys
from collections import defaultdict

import numpy as np

BINS = 512
QUANTILE_RESET = [32768, 58982, 64881, 65470]


def bin_of(values, linear, shift, offset):
    x = values.astype(np.int64) - np.int64(offset)
    under = x < 0
    y = np.where(under, 0, x) >> shift
    if linear:
        r = y
    else:
        safe = np.maximum(y, 1)
        e = np.floor(np.log2(safe.astype(np.float64))).astype(np.int64)
        # float log2 can round up just below a power of two
        e = np.where((np.int64(1) << e) > safe, e - 1, e)
        e = np.where((np.int64(1) << (e + 1)) <= safe, e + 1, e)
        log_r = (e - 3) * 16 + ((y >> np.maximum(e - 4, 0)) & 15)
        r = np.where(y < 16, y, log_r)
    bins = np.where(r >= 510, 511, r + 1)
    return np.where(under, 0, bins)


def main(path):
    maps = {}
    fractions = list(QUANTILE_RESET)
    samples = defaultdict(list)
    read_bins = defaultdict(dict)
    read_stats = {}
    read_quantiles = defaultdict(dict)
    with open(path) as dump:
        for line in dump:
            f = line.split()
            if not f:
                continue
            kind = f[0]
            if kind == "M":
                maps[(int(f[1]), int(f[2]))] = (int(f[3]), int(f[4]), int(f[5]))
            elif kind == "F":
                fractions[int(f[1])] = int(f[2])
            elif kind == "S":
                key = (int(f[1]), int(f[2]), int(f[3]))
                samples[key].append((int(f[4]), int(f[5])))
            elif kind == "B":
                key = (int(f[1]), int(f[2]), int(f[3]))
                read_bins[key][int(f[4])] = int(f[5])
            elif kind == "C":
                key = (int(f[1]), int(f[2]), int(f[3]))
                read_stats[key] = (int(f[4]), int(f[5]), int(f[6]), int(f[7]), int(f[8], 16))
            elif kind == "Q":
                key = (int(f[1]), int(f[2]), int(f[3]))
                read_quantiles[key][int(f[4])] = (int(f[5]), int(f[6]))

    errors = 0
    checked = 0
    for key, bins_read in read_bins.items():
        hist = key[2]
        entries = samples.get(key, [])
        counts = np.zeros(BINS, dtype=np.int64)
        values = np.array([v for _, v in entries], dtype=np.int64)
        for gen in sorted({g for g, _ in entries}):
            linear, shift, offset = maps[(gen, hist)]
            chosen = np.array([v for g, v in entries if g == gen], dtype=np.int64)
            counts += np.bincount(bin_of(chosen, linear, shift, offset), minlength=BINS)
        for b, count in bins_read.items():
            if counts[b] != count:
                print(f"hist_check: {key} bin {b}: read {count}, recomputed {counts[b]}")
                errors += 1
        if key in read_stats:
            count, vmin, vmax, vsum, vsumsq = read_stats[key]
            total = int(values.size)
            if count != total or int(counts.sum()) != total:
                print(f"hist_check: {key} count {count}, recomputed {total}, bins {counts.sum()}")
                errors += 1
            if total:
                exact_sum = int(sum(int(v) for v in values)) % (1 << 64)
                exact_sumsq = int(sum(int(v) * int(v) for v in values)) % (1 << 96)
                if vmin != int(values.min()) or vmax != int(values.max()):
                    print(f"hist_check: {key} min/max {vmin}/{vmax}, recomputed {values.min()}/{values.max()}")
                    errors += 1
                if vsum % (1 << 64) != exact_sum or vsumsq != exact_sumsq:
                    print(f"hist_check: {key} sums differ")
                    errors += 1
        cumulative = np.cumsum(counts)
        for k, (valid, b) in read_quantiles.get(key, {}).items():
            total = int(cumulative[-1])
            if total == 0:
                if valid:
                    print(f"hist_check: {key} quantile {k} valid with no samples")
                    errors += 1
                continue
            target = max(1, -(-total * fractions[k] // 65536))
            expected = int(np.searchsorted(cumulative, target, side="left"))
            if not valid or b != expected:
                print(f"hist_check: {key} quantile {k}: read bin {b} valid {valid}, recomputed {expected}")
                errors += 1
        checked += 1

    print(f"hist_check: {checked} histograms recomputed, {errors} differences")
    return 1 if errors or checked == 0 else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
