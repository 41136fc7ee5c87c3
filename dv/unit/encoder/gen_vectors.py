#!/usr/bin/env python3
"""Expected codewords for the encoder testbench, drawn from a fixed seed."""

import argparse
import random

import galois
import numpy as np

SYM_W = 10
LANES = 32
T_MAX = 15
N_MAX = 544
FIELD_POLY = 0x409


def legal_codes():
    return [(n, t) for t in range(1, T_MAX + 1) for n in range(LANES * t + 1, N_MAX + 1)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--fcr", type=int, default=0)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--words", type=int, default=400)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    field = galois.GF(2**SYM_W, irreducible_poly=FIELD_POLY)
    order = 2**SYM_W - 1
    coders = {
        t: galois.ReedSolomon(order, order - 2 * t, c=args.fcr, field=field)
        for t in range(1, T_MAX + 1)
    }

    # every legal code once, then random picks weighted to the full length
    codes = legal_codes()
    plan = list(codes)
    rng.shuffle(plan)
    for _ in range(args.words):
        t = rng.randint(1, T_MAX)
        n = N_MAX if rng.randrange(2) else rng.randint(LANES * t + 1, N_MAX)
        plan.append((n, t))

    # A shortened codeword is the full-length one with leading zeros, so
    # each t is encoded in one batch of messages padded to N_MAX - 2t.
    messages = []
    for n, t in plan:
        kind = rng.randrange(4)
        if kind == 0:
            body = [0] * (n - 2 * t)
        elif kind == 1:
            body = [order] * (n - 2 * t)
        else:
            body = [rng.randrange(order + 1) for _ in range(n - 2 * t)]
        messages.append([0] * (N_MAX - n) + body)

    codewords = [None] * len(plan)
    for t in range(1, T_MAX + 1):
        rows = [i for i, (_, word_t) in enumerate(plan) if word_t == t]
        if not rows:
            continue
        batch = field(np.array([messages[i] for i in rows], dtype=int))
        encoded = coders[t].encode(batch)
        for row, i in enumerate(rows):
            codewords[i] = encoded[row][N_MAX - plan[i][0]:]

    with open(args.out, "w") as out:
        out.write(f"{len(plan)}\n")
        for (n, t), codeword in zip(plan, codewords):
            assert len(codeword) == n
            symbols = " ".join(f"{int(s):03x}" for s in codeword)
            out.write(f"{n} {t} {symbols}\n")


if __name__ == "__main__":
    main()
