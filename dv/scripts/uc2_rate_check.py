#!/usr/bin/env python3
"""Compare measured uncorrectable-word counts with the binomial tail."""

import argparse
import csv
import math
import sys

from scipy.stats import binom


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("results", help="CSV written by the uc2_rate test")
    parser.add_argument("--sigmas", type=float, default=3.0)
    args = parser.parse_args()

    try:
        with open(args.results, newline="") as handle:
            rows = list(csv.DictReader(handle))
    except OSError as error:
        print(f"FAIL cannot read {args.results}: {error}")
        return 1
    if not rows:
        print(f"FAIL {args.results} holds no results")
        return 1

    # A word is uncorrectable when more than t of its n symbols are hit. We
    # ignore miscorrection, which is below 1e-10 per word at t = 15.
    failures = 0
    print(" mean      n   t  words  measured  expected  sigma  deviation")
    for row in rows:
        mean = float(row["mean"])
        n = int(row["n"])
        t = int(row["t"])
        words = int(row["words"])
        measured = int(row["uncorrectable"])
        tail = binom.sf(t, n, mean / n)
        expected = words * tail
        sigma = math.sqrt(words * tail * (1.0 - tail))
        deviation = (measured - expected) / sigma if sigma > 0 else float("inf")
        verdict = "ok" if abs(deviation) <= args.sigmas and words > 0 else "FAIL"
        if verdict != "ok":
            failures += 1
        print(f"{mean:5.1f} {n:6d} {t:3d} {words:6d} {measured:9d} {expected:9.1f} {sigma:6.1f} "
              f"{deviation:+9.2f}  {verdict}")

    print(f"{len(rows) - failures} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
