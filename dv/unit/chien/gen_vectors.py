#!/usr/bin/env python3
"""Locator buffer entries and expected Chien and Forney results for tb_chien."""

import argparse
import os
import random

import galois
import numpy as np

SYM_W = 10
FIELD_POLY = 0x409
LANES = 32
T_MAX = 15
N_MAX = 544
NSYN = 2 * T_MAX
ORDER = (1 << SYM_W) - 1
ROWS = 128
SLOTS = 64

# Timeline of the default build (microarchitecture, Timebase and timeline)
B_MAX = (N_MAX + LANES - 1) // LANES
SYN_DELAY = 4
K_CHIEN = 66
CHIEN_PUSH = 4
LATENCY = 95

# Our own pipeline figures, checked exactly by the testbench
VERDICT_AFTER_LAST = 2
FORNEY_LANES = 4
FORNEY_COMPLETE_AFTER_PICK = 5
GATHER_ROWS = 16

GF = galois.GF(2**SYM_W, irreducible_poly=FIELD_POLY)
ALPHA = GF(2)
ZERO = GF(0)
ONE = GF(1)


def apow(e):
    return ALPHA ** (e % ORDER)


def poly_eval(coeffs, points):
    return galois.Poly(GF([int(c) for c in coeffs]), order="asc")(points)


def poly_mul(a, b):
    size = len(a) + len(b) - 1
    prod = galois.Poly(GF([int(c) for c in a]), order="asc") * galois.Poly(
        GF([int(c) for c in b]), order="asc"
    )
    return list(prod.coefficients(size, order="asc"))


def locator_points(n):
    # X^-1 = alpha^(p - (n - 1)) for every valid position p
    return GF([int(apow(p - (n - 1))) for p in range(n)])


class Word:
    pass


class Generator:
    def __init__(self, seed, fcr):
        self.rng = random.Random(seed)
        self.np_rng = np.random.default_rng(seed)
        self.fcr = fcr
        self.codes = {}
        self.words = []
        self.cycle = 12
        self.seq = 0
        self.row = 0
        self.slot = 0
        self.reset_cycle = 0
        self.reset_length = 0
        self.short_mode = 0
        self.timing = None

    def code(self, t):
        # Shortened codes are the primitive code with a shorter message
        if t not in self.codes:
            self.codes[t] = galois.ReedSolomon(ORDER, ORDER - 2 * t, c=self.fcr, field=GF, alpha=ALPHA)
        return self.codes[t]

    def pick_n(self, t):
        low = LANES * t + 1
        choice = self.rng.random()
        if choice < 0.3:
            return N_MAX
        if choice < 0.5:
            full = [b * LANES for b in range(t + 1, B_MAX + 1) if b * LANES <= N_MAX]
            return self.rng.choice(full)
        return self.rng.randint(low, N_MAX)

    def pick_errata(self, n, t, style):
        special = [0, n - 1] + list(range(n - 2 * t, n))
        if style == "max":
            f = self.rng.choice([0, 0, 1, 2 * t, self.rng.randint(0, 2 * t)])
            e = (2 * t - f) // 2
        else:
            budget = self.rng.randint(0, 2 * t)
            f = self.rng.randint(0, budget)
            e = (budget - f) // 2
        count = e + f
        chosen = set()
        if count and self.rng.random() < 0.5:
            chosen.update(self.rng.sample(special, min(count, self.rng.randint(1, 3))))
        if count and self.rng.random() < 0.2:
            beat = self.rng.randrange((n + LANES - 1) // LANES)
            lanes = [p for p in range(beat * LANES, min(n, beat * LANES + LANES))]
            chosen.update(self.rng.sample(lanes, min(len(lanes), count - len(chosen))))
        while len(chosen) < count:
            chosen.add(self.rng.randrange(n))
        chosen = sorted(chosen)[:count]
        self.rng.shuffle(chosen)
        return sorted(chosen[:e]), sorted(chosen[e:])

    def received(self, n, t, errors, erasures):
        rs = self.code(t)
        message = GF.Random(n - 2 * t, seed=self.np_rng)
        codeword = rs.encode(message)
        pattern = GF.Zeros(n)
        for p in errors:
            pattern[p] = GF(self.rng.randrange(1, ORDER + 1))
        for p in erasures:
            # Some erasures sit on correct symbols
            if self.rng.random() < 0.7:
                pattern[p] = GF(self.rng.randrange(1, ORDER + 1))
        return codeword, codeword + pattern, pattern

    def syndromes(self, n, t, word):
        # Symbol p is the coefficient of degree n - 1 - p
        poly = galois.Poly(word, field=GF)
        points = GF([int(apow(self.fcr + j)) for j in range(2 * t)])
        return list(poly(points))

    def add_iterated(self, t, n, kind="decode", errata=None, gap=0, lim=None):
        w = Word()
        w.iter = 1
        w.t = t
        w.n = n
        w.b = (n + LANES - 1) // LANES
        w.k = w.b
        w.pad = LANES * w.b - n
        if lim is not None:
            w.lim = lim
        else:
            w.lim = self.rng.randint(0, t) if kind == "decode" and self.rng.random() < 0.1 else t
        w.kind = kind
        self.place(w, gap)
        w.slot = self.slot
        self.slot = (self.slot + 1) % SLOTS
        w.written = 1

        if errata is None:
            errors, erasures = self.pick_errata(n, t, self.rng.choice(["max", "max", "any"]))
        else:
            errors, erasures = errata
        codeword, word, pattern = self.received(n, t, errors, erasures)
        zero_check = self.syndromes(n, t, codeword)
        assert all(s == 0 for s in zero_check), "codeword convention"
        syn = self.syndromes(n, t, word)
        positions = sorted(errors + erasures)

        lam = [ONE]
        for p in positions:
            lam = poly_mul(lam, [ONE, apow(n - 1 - p)])
        length = len(positions)
        ok = 1
        if kind == "short_root":
            # Replace one factor by a root on the first or last pad lane, or
            # at a degree past the code
            if w.pad and self.short_mode % 3 == 0:
                degree = -1
            elif w.pad and self.short_mode % 3 == 1:
                degree = n - LANES * w.b
            else:
                degree = self.rng.randint(n, ORDER - 1)
            self.short_mode += 1
            lam = [ONE]
            for p in positions[1:]:
                lam = poly_mul(lam, [ONE, apow(n - 1 - p)])
            lam = poly_mul(lam, [ONE, apow(degree)])
        elif kind == "random_poly":
            while True:
                lam = [GF(self.rng.randrange(ORDER + 1)) for _ in range(length)] + [
                    GF(self.rng.randrange(1, ORDER + 1))
                ]
                if self.has_simple_roots(lam, n):
                    break
        prod = poly_mul(lam, syn)
        high = prod[2 * t :] + [ZERO] * NSYN
        high = high[:NSYN]
        if kind == "bad_ok":
            ok = 0
        if kind == "bad_len":
            length = length + self.rng.choice([-1, 1]) if length else 1

        scale = GF(self.rng.randrange(1, ORDER + 1))
        w.lam = [c * scale for c in lam] + [ZERO] * (NSYN + 1 - len(lam))
        w.high = [c * scale for c in high]
        w.ok = ok
        w.len = length

        w.roots = self.find_roots(w)
        if kind == "decode":
            assert [p for p, _, _ in w.roots] == positions
            for p, omg, odd in w.roots:
                assert self.value(w, p, omg, odd) == pattern[p], "Forney reference"

        good = w.written and w.ok and any(c != 0 for c in w.lam)
        w.verdict = int(bool(good) and len(w.roots) == w.len)
        if kind == "decode":
            assert w.verdict == 1
        if not good:
            w.roots = []
        self.timing_slot(w)
        self.words.append(w)
        return w

    def has_simple_roots(self, lam, n):
        odd = [c if j % 2 else ZERO for j, c in enumerate(lam)]
        points = locator_points(n)
        both = (poly_eval(lam, points) == 0) & (poly_eval(odd, points) == 0)
        return not bool(np.any(both))

    def find_roots(self, w):
        odd = [c if j % 2 else ZERO for j, c in enumerate(w.lam)]
        points = locator_points(w.n)
        lam_values = poly_eval(w.lam, points)
        omg_values = poly_eval(w.high, points)
        odd_values = poly_eval(odd, points)
        return [
            (p, omg_values[p], odd_values[p]) for p in range(w.n) if lam_values[p] == 0
        ]

    def value(self, w, p, omg, odd):
        x = apow(w.n - 1 - p)
        return (x ** -(self.fcr + 2 * w.t)) * omg / odd

    def add_other(self, gap=0):
        w = Word()
        w.iter = 0
        w.t = self.rng.randint(1, T_MAX)
        w.n = self.rng.randint(LANES * w.t + 1, N_MAX)
        w.b = (w.n + LANES - 1) // LANES
        w.k = self.rng.randint(1, w.b)
        w.pad = LANES * w.b - w.n
        w.lim = w.t
        w.kind = "other"
        w.slot = self.rng.randrange(SLOTS)
        self.place(w, gap)
        w.roots = []
        self.words.append(w)

    def add_passed(self, t, n, k, gap):
        # Detect-only, cut or over-erased: no solver slot, no roots
        w = Word()
        w.iter = 0
        w.t = t
        w.n = n
        w.b = (n + LANES - 1) // LANES
        w.k = k
        w.pad = LANES * w.b - n
        w.lim = t
        w.kind = "other"
        w.slot = 0
        self.place(w, gap)
        w.roots = []
        self.words.append(w)

    def place(self, w, gap):
        self.cycle += gap
        w.vts = self.cycle
        w.seq = self.seq
        w.row = self.row
        self.cycle += w.k
        self.seq = (self.seq + 1) % 128
        self.row = (self.row + w.k) % ROWS
        w.rec_cycle = w.vts + w.k - 1 + SYN_DELAY

    def timing_slot(self, w):
        earliest = w.rec_cycle + 2 * w.t + 2
        latest = w.vts + K_CHIEN - 1
        w.write_cycle = latest if self.rng.random() < 0.3 else self.rng.randint(earliest, latest)

    def expected(self):
        pushes = []
        verdicts = []
        for w in self.words:
            if not w.iter:
                continue
            for b in range(w.k):
                beat = [(p, omg, odd) for p, omg, odd in w.roots if p // LANES == b]
                if beat:
                    pushes.append((w.vts + K_CHIEN + b + CHIEN_PUSH, w, b, beat))
            last_push = w.vts + K_CHIEN + w.k - 1 + CHIEN_PUSH
            verdicts.append((last_push + VERDICT_AFTER_LAST, w.vts + LATENCY - 3, w))

        # Forney drain: up to four entries a cycle in order, a gather slot
        # per row in flight, the oldest complete row written each cycle
        entries = []
        for index, (cycle, w, b, beat) in enumerate(pushes):
            for k in range(len(beat)):
                entries.append((cycle + 1, index, k == 0, k == len(beat) - 1))
        complete = {}
        written = {}
        self.slot_stalls = 0
        in_flight = []
        used = 0
        head = 0
        cycle = entries[0][0] if entries else 0
        while len(written) < len(pushes):
            new = 0
            taken = 0
            while taken < FORNEY_LANES and head < len(entries) and entries[head][0] <= cycle:
                _, index, first, last = entries[head]
                if first and used + new >= GATHER_ROWS:
                    self.slot_stalls += 1
                    break
                if first:
                    new += 1
                    in_flight.append(index)
                if last:
                    complete[index] = cycle + FORNEY_COMPLETE_AFTER_PICK
                head += 1
                taken += 1
            drained = 0
            if in_flight and complete.get(in_flight[0], cycle + 1) <= cycle:
                written[in_flight.pop(0)] = cycle + 1
                drained = 1
            used += new - drained
            cycle += 1

        rows = []
        for index, (cycle, w, b, beat) in enumerate(pushes):
            values = [0] * LANES
            for p, omg, odd in beat:
                values[p % LANES] = int(self.value(w, p, omg, odd))
            rows.append((written[index], w.vts + LATENCY + b - 3, w, b, values))
        if self.reset_length:
            # Reset drops whatever the words before it still had to deliver
            def kept(cycle, w):
                return w.rec_cycle >= self.reset_cycle or cycle < self.reset_cycle

            pushes = [item for item in pushes if kept(item[0], item[1])]
            verdicts = [item for item in verdicts if kept(item[0], item[2])]
            rows = [item for item in rows if kept(item[0], item[2])]
        return pushes, verdicts, rows

    def apply_timing(self, pushes, rows):
        # Row writes and occupancies come from the timing analysis, counted
        # from the first push. Our own drain model must agree with it.
        rows_expected, occupancy = self.timing
        if len(rows_expected) != len(pushes):
            raise SystemExit(f"timing file has {len(rows_expected)} rows, the words push {len(pushes)}")
        origin = pushes[0][0]
        timed = []
        for (cycle, w, b, beat), row, (push, write) in zip(pushes, rows, rows_expected):
            if cycle - origin != push:
                raise SystemExit(f"row pushed at {cycle - origin}, the timing file says {push}")
            if row[0] - origin != write:
                raise SystemExit(f"row written at {row[0] - origin} by our model, {write} by the timing file")
            timed.append((origin + write,) + tuple(row[1:]))
        return timed, [(origin + c, q, g) for c, q, g in occupancy]

    def write(self, out):
        os.makedirs(out, exist_ok=True)
        events = []
        for w in self.words:
            events.append(
                (
                    w.rec_cycle,
                    1,
                    [w.seq, w.vts % 256, w.k, w.row, w.n, w.t, w.lim, 0, w.b, w.pad, 0, 0, w.iter, w.slot],
                )
            )
            if w.iter and w.written:
                lb = [w.slot, w.ok, w.len] + [int(c) for c in w.lam] + [int(c) for c in w.high]
                events.append((w.write_cycle, 2, lb))
        events.sort(key=lambda item: (item[0], item[1]))
        with open(os.path.join(out, "events.txt"), "w") as fh:
            for cycle, kind, fields in events:
                fh.write(f"{kind} {cycle} " + " ".join(str(v) for v in fields) + "\n")
            fh.write("0\n")

        pushes, verdicts, rows = self.expected()
        occupancy = []
        if self.timing is not None:
            rows, occupancy = self.apply_timing(pushes, rows)
        with open(os.path.join(out, "occupancy.txt"), "w") as fh:
            for cycle, queue, gather in occupancy:
                fh.write(f"1 {cycle} {queue} {gather}\n")
            fh.write("0\n")
        with open(os.path.join(out, "reset.txt"), "w") as fh:
            fh.write(f"{self.reset_cycle} {self.reset_length}\n")
        with open(os.path.join(out, "pushes.txt"), "w") as fh:
            for cycle, w, b, beat in pushes:
                deadline = w.vts + K_CHIEN + b + CHIEN_PUSH
                fields = [cycle, deadline, (w.row + b) % ROWS, w.t, len(beat)]
                for p, omg, odd in beat:
                    fields += [p % LANES, w.n - 1 - p, int(omg), int(odd)]
                fh.write("1 " + " ".join(str(v) for v in fields) + "\n")
            fh.write("0\n")
        with open(os.path.join(out, "verdicts.txt"), "w") as fh:
            for cycle, deadline, w in verdicts:
                fh.write(f"1 {cycle} {deadline} {w.seq} {w.verdict}\n")
            fh.write("0\n")
        with open(os.path.join(out, "rows.txt"), "w") as fh:
            for cycle, deadline, w, b, values in rows:
                fields = [cycle, deadline, w.vts, b, (w.row + b) % ROWS] + values
                fh.write("1 " + " ".join(str(v) for v in fields) + "\n")
            fh.write("0\n")
        with open(os.path.join(out, "summary.txt"), "w") as fh:
            kinds = {}
            for w in self.words:
                kinds[w.kind] = kinds.get(w.kind, 0) + 1
            fh.write(f"words {len(self.words)} {sorted(kinds.items())}\n")
            fh.write(f"pushes {len(pushes)} rows {len(rows)} verdicts {len(verdicts)}\n")
            slack = min((d - c for c, d, *_ in rows), default=None)
            fh.write(f"least error row slack {slack}, gather slot stalls {self.slot_stalls}\n")
            fh.write(f"last cycle {self.cycle + LATENCY + B_MAX + 8}\n")


def regression(gen, count):
    rng = gen.rng

    # Worst Forney backlog: 30 roots in the last beat, then 30 in the first beat
    last_beat = rng.sample(range(512, 544), 2 * T_MAX)
    first_beat = rng.sample(range(0, 32), 2 * T_MAX)
    gen.add_iterated(T_MAX, N_MAX, errata=([], last_beat))
    gen.add_iterated(T_MAX, N_MAX, errata=([], first_beat))
    gen.add_iterated(T_MAX, N_MAX, errata=(rng.sample(range(0, 32), T_MAX), []), gap=20)
    backlog(gen, 8)

    # A full row followed by single roots fills the gather slots
    gen.add_iterated(T_MAX, N_MAX, errata=([], rng.sample(range(512, 544), 2 * T_MAX)), gap=30)
    singles = [beat * LANES + rng.randrange(LANES) for beat in range(T_MAX)]
    gen.add_iterated(T_MAX, N_MAX, errata=(singles, []))

    # Every t, every failure kind
    for t in range(1, T_MAX + 1):
        for _ in range(3):
            gen.add_iterated(t, gen.pick_n(t), gap=rng.choice([0, 0, 0, 1, 5]))
        gen.add_iterated(t, gen.pick_n(t), errata=([], []))
        for kind in ["short_root", "random_poly", "bad_ok", "bad_len"]:
            n = gen.pick_n(t) if kind != "short_root" else rng.choice([528, 500, 490])
            errors, erasures = gen.pick_errata(n, t, "max")
            if not errors and not erasures:
                errors = [rng.randrange(n)]
            gen.add_iterated(t, n, kind=kind, errata=(errors, erasures), gap=rng.choice([0, 2]))
        gen.add_other(gap=rng.choice([0, 3]))

    regression_words(gen, count)


def backlog(gen, count):
    # t = 15 words of 16 beats, each with 30 erasures spread so that the
    # Forney lanes need 19 groups: eleven rows of 1, two rows of 2, three of 5
    n = 16 * LANES
    for _ in range(count):
        sizes = [1] * 11 + [2] * 2 + [5] * 3
        gen.rng.shuffle(sizes)
        erasures = []
        for beat, size in enumerate(sizes):
            erasures += gen.rng.sample(range(beat * LANES, beat * LANES + LANES), size)
        gen.add_iterated(T_MAX, n, errata=([], sorted(erasures)))


def reset_in_traffic(gen, count):
    # Reset while the last words are in the Chien search and the Forney queue
    regression_words(gen, count)
    last = gen.words[-1]
    gen.add_iterated(T_MAX, N_MAX, errata=([], gen.rng.sample(range(N_MAX), 2 * T_MAX)))
    gen.reset_cycle = last.vts + K_CHIEN + 6
    gen.reset_length = 3

    # The first record after reset arrives in the first cycle out of it
    t = gen.rng.randint(1, T_MAX)
    n = gen.pick_n(t)
    beats = (n + LANES - 1) // LANES
    gen.cycle = gen.reset_cycle + gen.reset_length - beats + 1 - SYN_DELAY
    gen.add_iterated(t, n)
    regression_words(gen, count)


def parse_positions(field, n, line):
    positions = [int(p) for p in field.split(",") if p]
    if any(p < 0 or p >= n for p in positions) or len(set(positions)) != len(positions):
        raise SystemExit(f"bad positions: {line}")
    return positions


def replay(gen, case):
    # One word a line: gap n t limit mode k [err=P,...] [era=Q,...]
    with open(case) as fh:
        for line in fh:
            line = line.split("#")[0].strip()
            if not line:
                continue
            fields = line.split()
            if len(fields) < 6 or fields[4] not in ("correct", "detect"):
                raise SystemExit(f"bad word line: {line}")
            gap, n, t, lim = (int(v) for v in fields[:4])
            k = int(fields[5])
            errors = []
            erasures = []
            for field in fields[6:]:
                if field.startswith("err="):
                    errors = parse_positions(field[4:], n, line)
                elif field.startswith("era="):
                    erasures = parse_positions(field[4:], n, line)
                else:
                    raise SystemExit(f"bad word line: {line}")
            beats = (n + LANES - 1) // LANES
            if not (1 <= t <= T_MAX and 0 <= lim <= t and beats >= t + 1 and n <= N_MAX and 1 <= k <= beats):
                raise SystemExit(f"illegal code: {line}")
            iterated = fields[4] == "correct" and k == beats and len(erasures) <= 2 * t
            if iterated and 2 * len(errors) + len(erasures) > 2 * lim:
                raise SystemExit(f"word beyond its limit: {line}")
            if iterated:
                gen.add_iterated(t, n, errata=(errors, erasures), gap=gap, lim=lim)
            else:
                gen.add_passed(t, n, k, gap)


def read_timing(path):
    rows = []
    occupancy = []
    with open(path) as fh:
        for line in fh:
            fields = line.split("#")[0].split()
            if not fields:
                continue
            if fields[0] == "row" and len(fields) == 4:
                if int(fields[1]) != len(rows):
                    raise SystemExit(f"rows out of order in {path}: {line.strip()}")
                rows.append((int(fields[2]), int(fields[3])))
            elif fields[0] == "occupancy" and len(fields) == 4:
                occupancy.append(tuple(int(v) for v in fields[1:]))
            else:
                raise SystemExit(f"cannot parse {path}: {line.strip()}")
    if not rows or not occupancy:
        raise SystemExit(f"{path} has no rows or no occupancies")
    return rows, occupancy


def repeated_rows(gen, count):
    # Back-to-back t = 15 words of 16 beats with 30 erasures, 15 in beat 0 and
    # one in each later beat: a row every cycle, with a long row in each word
    n = 16 * LANES
    for _ in range(count):
        erasures = gen.rng.sample(range(LANES), 15)
        erasures += [beat * LANES + gen.rng.randrange(LANES) for beat in range(1, 16)]
        gen.add_iterated(T_MAX, n, errata=([], sorted(erasures)), lim=T_MAX)


def regression_words(gen, count):
    rng = gen.rng
    for _ in range(count):
        if rng.random() < 0.1:
            gen.add_other(gap=rng.choice([0, 0, 1]))
        t = rng.randint(1, T_MAX)
        gen.add_iterated(t, gen.pick_n(t), gap=rng.choice([0, 0, 0, 0, 1, 3, 40]))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--fcr", type=int, default=0)
    parser.add_argument("--words", type=int, default=200)
    parser.add_argument("--out", required=True)
    parser.add_argument(
        "--scenario", choices=["regression", "backlog", "reset", "replay", "rows"], default="regression"
    )
    parser.add_argument("--case", help="word file to replay")
    parser.add_argument("--timing", help="row writes and occupancies expected for the word file")
    args = parser.parse_args()

    gen = Generator(args.seed, args.fcr)
    if args.scenario == "replay":
        if not args.case:
            parser.error("--scenario=replay needs --case")
        replay(gen, args.case)
        if args.timing:
            gen.timing = read_timing(args.timing)
    elif args.scenario == "rows":
        repeated_rows(gen, args.words)
    elif args.scenario == "backlog":
        backlog(gen, args.words)
    elif args.scenario == "reset":
        reset_in_traffic(gen, args.words)
    else:
        regression(gen, args.words)
    gen.write(args.out)
    with open(os.path.join(args.out, "summary.txt")) as fh:
        print(fh.read(), end="")


if __name__ == "__main__":
    main()
