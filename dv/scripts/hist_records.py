#!/usr/bin/env python3
# ============================================================================
# hist_records.py : recompute histograms and quantiles from DMA records
# ============================================================================
"""Rebuilds every frozen histogram from the DMA records of its interval.

Dump lines (fields separated by blanks):
  M gen hist linear shift offset          map of a histogram in a generation
  H source hist                           histogram of a source
  F k q                                   quantile fraction k
  R ring number source gen interval latency   one DMA record
  C interval hist count min max sum sumsq_hex
  B interval hist bin count               bin read from the frozen bank
  Q interval hist k valid bin             quantile result read back
The lines may come in any order, because records are dumped as the host
reads them and the maps only at the end. Exit status 0 when every value read
back equals the recomputation.
"""

import sys
from collections import defaultdict

import numpy as np

BINS = 512


def bin_of(values, linear, shift, offset):
    x = values.astype(np.int64) - np.int64(offset)
    under = x < 0
    y = np.where(under, 0, x) >> np.int64(shift)
    if linear:
        r = y
    else:
        e = np.zeros_like(y)
        for bit in range(1, 40):
            e = np.where(y >= (np.int64(1) << bit), bit, e)
        log_r = (e - 3) * 16 + ((y >> np.maximum(e - 4, 0)) & 15)
        r = np.where(y < 16, y, log_r)
    return np.where(under, 0, np.where(r >= 510, 511, r + 1))


def main(path):
    maps = {}
    hist_of = {}
    fractions = {}
    raw_records = []
    stats = {}
    bins = defaultdict(dict)
    quantiles = defaultdict(dict)
    with open(path) as dump:
        for line in dump:
            f = line.split()
            if not f:
                continue
            kind, v = f[0], f[1:]
            if kind == "M":
                maps[(int(v[0]), int(v[1]))] = (int(v[2]), int(v[3]), int(v[4]))
            elif kind == "H":
                hist_of[int(v[0])] = int(v[1])
            elif kind == "F":
                fractions[int(v[0])] = int(v[1])
            elif kind == "R":
                raw_records.append(tuple(int(x) for x in v[2:6]))
            elif kind == "C":
                stats[(int(v[0]), int(v[1]))] = tuple(int(x) for x in v[2:6]) + (int(v[6], 16),)
            elif kind == "B":
                bins[(int(v[0]), int(v[1]))][int(v[2])] = int(v[3])
            elif kind == "Q":
                quantiles[(int(v[0]), int(v[1]))][int(v[2])] = (int(v[3]), int(v[4]))

    errors = 0
    checked = 0

    # Records by frozen interval and histogram
    records = defaultdict(list)
    for source, gen, interval, latency in raw_records:
        if source in hist_of:
            records[(interval, hist_of[source])].append((gen, latency))
    for key in sorted(set(records) - set(bins)):
        print(f"hist_records: interval {key[0]} hist {key[1]}: {len(records[key])} records, bank not dumped")
        errors += 1

    for key, read in sorted(bins.items()):
        hist = key[1]
        entries = records.get(key, [])
        values = np.array([lat for _, lat in entries], dtype=np.int64)
        counts = np.zeros(BINS, dtype=np.int64)
        for gen in sorted({g for g, _ in entries}):
            if (gen, hist) not in maps:
                print(f"hist_records: interval {key[0]} hist {hist}: no map for gen {gen}")
                errors += 1
                continue
            linear, shift, offset = maps[(gen, hist)]
            chosen = np.array([lat for g, lat in entries if g == gen], dtype=np.int64)
            counts += np.bincount(bin_of(chosen, linear, shift, offset), minlength=BINS)
        for b in range(BINS):
            if read.get(b, -1) != counts[b]:
                print(f"hist_records: interval {key[0]} hist {hist} bin {b}: read {read.get(b)}, records give {counts[b]}")
                errors += 1
        if key not in stats or len(quantiles.get(key, {})) != 4:
            print(f"hist_records: interval {key[0]} hist {hist}: statistics or quantiles not dumped")
            errors += 1
            continue
        count, vmin, vmax, vsum, vsumsq = stats[key]
        if count != values.size:
            print(f"hist_records: interval {key[0]} hist {hist}: count {count}, {values.size} records")
            errors += 1
        if values.size:
            exact_sum = sum(int(x) for x in values) % (1 << 64)
            exact_sumsq = sum(int(x) * int(x) for x in values) % (1 << 96)
            if vmin != int(values.min()) or vmax != int(values.max()):
                print(f"hist_records: interval {key[0]} hist {hist}: min/max {vmin}/{vmax}, records {values.min()}/{values.max()}")
                errors += 1
            if vsum % (1 << 64) != exact_sum or vsumsq != exact_sumsq:
                print(f"hist_records: interval {key[0]} hist {hist}: sums differ from the records")
                errors += 1
        cumulative = np.cumsum(counts)
        for k, (valid, b) in sorted(quantiles.get(key, {}).items()):
            total = int(cumulative[-1])
            if total == 0:
                if valid:
                    print(f"hist_records: interval {key[0]} hist {hist}: quantile {k} valid with no records")
                    errors += 1
                continue
            target = max(1, -(-total * fractions[k] // 65536))
            expected = int(np.searchsorted(cumulative, target, side="left"))
            if not valid or b != expected:
                print(f"hist_records: interval {key[0]} hist {hist}: quantile {k} read {b} valid {valid}, records give {expected}")
                errors += 1
        print(f"hist_records: interval {key[0]} hist {hist}: {values.size} records")
        checked += 1

    print(f"hist_records: {checked} histograms recomputed, {errors} differences")
    return 1 if errors or checked == 0 else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
