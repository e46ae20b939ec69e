#!/usr/bin/env python3
"""Quantile bins of histograms read back from the engine, computed with NumPy.

Input: first line the quantile fractions Q (quantile = Q/65536), then one line
of bin counts per histogram. Output: one line per histogram with, for each
quantile, the bin index or -1 when the histogram is empty.
"""

import sys

import numpy as np


def main():
    with open(sys.argv[1]) as source:
        lines = [line.split() for line in source if line.strip()]
    fractions = [int(value) for value in lines[0]]
    with open(sys.argv[2], "w") as result:
        for line in lines[1:]:
            counts = np.array([int(value) for value in line], dtype=np.int64)
            total = int(counts.sum())
            cumulative = np.cumsum(counts)
            answers = []
            for fraction in fractions:
                if total == 0:
                    answers.append(-1)
                    continue
                target = max(1, -(-total * fraction // 65536))
                answers.append(int(np.searchsorted(cumulative, target, side="left")))
            result.write(" ".join(str(answer) for answer in answers) + "\n")


if __name__ == "__main__":
    main()
