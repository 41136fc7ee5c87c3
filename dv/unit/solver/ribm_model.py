#!/usr/bin/env python3
"""Key-equation engine model, self-check against galois, and solver test vectors."""

import argparse
import random
import sys

SYM_W = 10
FIELD_POLY = 0x409
T_MAX = 15
NSYN = 2 * T_MAX
LANES = 32
N_MAX = 544
CELLS = 2 * NSYN + 1
ORDER = (1 << SYM_W) - 1

# Log and antilog tables
EXP = [0] * (2 * ORDER)
LOG = [0] * (ORDER + 1)
_value = 1
for _i in range(ORDER):
    EXP[_i] = _value
    LOG[_value] = _i
    _value <<= 1
    if _value >> SYM_W:
        _value ^= FIELD_POLY
for _i in range(ORDER, 2 * ORDER):
    EXP[_i] = EXP[_i - ORDER]


def mul(a, b):
    if a == 0 or b == 0:
        return 0
    return EXP[LOG[a] + LOG[b]]


def inv(a):
    return EXP[(ORDER - LOG[a]) % ORDER]


def apow(e):
    return EXP[e % ORDER]


def poly_eval(coeffs, x):
    acc = 0
    for c in reversed(coeffs):
        acc = mul(acc, x) ^ c
    return acc


def poly_mul(a, b):
    out = [0] * (len(a) + len(b) - 1)
    for i, ai in enumerate(a):
        if ai:
            for j, bj in enumerate(b):
                out[i + j] ^= mul(ai, bj)
    return out


def degree(coeffs):
    for i in range(len(coeffs) - 1, -1, -1):
        if coeffs[i]:
            return i
    return -1


def syndromes(errors, t, fcr):
    """errors: {degree: value}. Returns NSYN entries, j >= 2t computed too."""
    out = []
    for j in range(NSYN):
        acc = 0
        for d, v in errors.items():
            acc ^= mul(v, apow(d * (fcr + j)))
        out.append(acc)
    return out


def ribm(syn, eras, t, f):
    """The engine as built: f erasure steps, then 2t - f riBM steps."""
    delta = [0] * CELLS
    for j in range(2 * t):
        delta[j] = syn[j]
    delta[NSYN + 2 * t] = 1
    theta = list(delta)
    gamma = 1
    k = 0
    length = 0

    for r in range(2 * t):
        if r < f:
            x = eras[r]
            delta = [delta[i + 1] ^ mul(x, delta[i]) for i in range(CELLS - 1)] + [mul(x, delta[-1])]
            theta = list(delta)
            length += 1
        else:
            d0 = delta[0]
            shifted = delta[1:] + [0]
            new = [mul(gamma, shifted[i]) ^ mul(d0, theta[i]) for i in range(CELLS)]
            if d0 and k >= 0:
                theta = shifted
                gamma = d0
                length += k + 1
                k = -k - 1
            else:
                k += 1
            delta = new

    assert 2 * length == 2 * t + f - k
    return delta[NSYN:], delta[:NSYN], length


def verdict(lam, omg, length, f, limit):
    ok = degree(lam) == length and 2 * length - f <= 2 * limit
    return ok


def massey(seq):
    """Textbook Berlekamp-Massey with field inversion."""
    c = [1]
    b = [1]
    length = 0
    m = 1
    bd = 1
    for n in range(len(seq)):
        d = seq[n]
        for i in range(1, length + 1):
            if i < len(c):
                d ^= mul(c[i], seq[n - i])
        if d == 0:
            m += 1
            continue
        scale = mul(d, inv(bd))
        shifted = [0] * m + [mul(scale, v) for v in b]
        new = [0] * max(len(c), len(shifted))
        for i, v in enumerate(c):
            new[i] ^= v
        for i, v in enumerate(shifted):
            new[i] ^= v
        if 2 * length <= n:
            b = c
            bd = d
            length = n + 1 - length
            m = 1
        else:
            m += 1
        c = new
    return c, length


def reference_locator(syn, eras, t, f):
    """Errata locator from Forney syndromes and Massey, independent of the engine."""
    gamma = [1]
    for x in eras[:f]:
        gamma = poly_mul(gamma, [1, x])
    modified = poly_mul(gamma, syn[: 2 * t])[: 2 * t]
    sigma, sigma_len = massey(modified[f : 2 * t])
    lam = poly_mul(gamma, sigma)
    return lam, f + sigma_len


def same_up_to_scale(a, b):
    size = max(len(a), len(b))
    a = a + [0] * (size - len(a))
    b = b + [0] * (size - len(b))
    pivot = degree(b)
    if pivot < 0:
        return degree(a) < 0
    if a[pivot] == 0:
        return False
    return all(mul(a[i], b[pivot]) == mul(b[i], a[pivot]) for i in range(size))


def error_values(lam, omg, t, fcr, n):
    """Roots over the code's degrees and their values by the evaluator relation."""
    odd = [c if i % 2 else 0 for i, c in enumerate(lam)]
    found = {}
    for d in range(n):
        x_inv = apow(-d)
        if poly_eval(lam, x_inv) == 0:
            num = mul(apow(-d * (fcr + 2 * t)), poly_eval(omg, x_inv))
            den = poly_eval(odd, x_inv)
            found[d] = mul(num, inv(den)) if den else None
    return found


def key_equation_holds(lam, omg, syn, t):
    prod = poly_mul(lam, syn[: 2 * t])
    prod += [0] * (2 * t + NSYN - len(prod))
    return prod[2 * t : 2 * t + NSYN] == omg


class Word:
    """One syndrome record with its expected solver result."""

    def __init__(self, n, t, limit, errors, erased, fcr, gap=0, iterate=True):
        self.n = n
        self.t = t
        self.limit = limit
        self.beats = (n + LANES - 1) // LANES
        self.gap = gap
        self.errors = errors
        self.f = len(erased)
        self.iterate = iterate and self.f <= 2 * t
        self.syn = syndromes(errors, t, fcr)
        self.eras = [apow(d) for d in erased] + [0] * (NSYN - len(erased))
        if self.iterate:
            self.lam, self.omg, self.length = ribm(self.syn, self.eras, t, self.f)
            self.ok = verdict(self.lam, self.omg, self.length, self.f, limit)
        else:
            self.lam, self.omg, self.length, self.ok = [0] * (NSYN + 1), [0] * NSYN, 0, False


def make_word(rng, n, t, limit, e, f, fcr, gap=0, iterate=True):
    degrees = rng.sample(range(n), e + f)
    errors = {}
    for d in degrees[:e]:
        errors[d] = rng.randrange(1, ORDER + 1)
    erased = degrees[e:]
    # Orders erasures by word position, highest degree first
    erased.sort(reverse=True)
    for d in erased:
        value = rng.randrange(0, ORDER + 1) if rng.random() < 0.8 else 0
        if value:
            errors[d] = value
    return Word(n, t, limit, errors, erased, fcr, gap, iterate)


def legal_n(rng, t):
    return rng.randrange(LANES * t + 1, N_MAX + 1)


def check_word(w, fcr, strict):
    """Checks the engine output of one word against ground truth and Massey."""
    if not w.iterate:
        return
    ref_lam, ref_len = reference_locator(w.syn, w.eras, w.t, w.f)
    assert same_up_to_scale(w.lam, ref_lam), "locator differs from Massey"
    assert ref_len == w.length, "length differs from Massey"
    assert key_equation_holds(w.lam, w.omg, w.syn, w.t), "evaluator relation fails"
    assert degree(w.omg) < degree(w.lam) or degree(w.omg) < 0
    e = len([d for d in w.errors if apow(d) not in w.eras[: w.f]])
    if 2 * e + w.f <= 2 * w.t:
        found = error_values(w.lam, w.omg, w.t, fcr, w.n)
        erased = {d for d in range(w.n) if apow(d) in w.eras[: w.f]}
        expected_roots = set(w.errors) | erased
        assert set(found) == expected_roots, "roots differ from the errata"
        assert len(found) == w.length
        for d in found:
            assert found[d] == w.errors.get(d, 0), "error value differs"
        if strict:
            assert w.ok == (2 * e + w.f <= 2 * w.limit)


def parent_code(codes, galois, gf, t, fcr):
    # Shortened codes are taken from the full-length code, alpha = x
    key = (t, fcr)
    if key not in codes:
        codes[key] = galois.ReedSolomon(ORDER, ORDER - 2 * t, c=fcr, field=gf, alpha=gf(2))
    return codes[key]


def selftest(seed):
    import galois
    import numpy as np

    gf = galois.GF(2**SYM_W, irreducible_poly=FIELD_POLY)
    rng = random.Random(seed)
    codes = {}
    count = 0
    for fcr in (0, 1):
        for t in range(1, T_MAX + 1):
            cases = [(e, f) for f in range(2 * t + 1) for e in [(2 * t - f) // 2]]
            cases += [(rng.randrange(0, t + 1), 0) for _ in range(3)]
            if t == T_MAX:
                cases += [(14, 2), (7, 16), (0, 30), (15, 0)]
            for e, f in cases:
                if 2 * e + f > 2 * t:
                    continue
                n = rng.choice([LANES * t + 1, N_MAX, legal_n(rng, t)])
                rs = parent_code(codes, galois, gf, t, fcr)
                msg = gf.Random(n - 2 * t, seed=rng.randrange(1 << 30))
                code = rs.encode(msg)
                w = make_word(rng, n, t, t, e, f, fcr)
                received = code.copy()
                for d, v in w.errors.items():
                    received[n - 1 - d] ^= gf(v)
                # Syndromes from the whole received word, in our degree order
                poly = galois.Poly(received, field=gf)
                syn = [int(poly(gf.primitive_element ** (fcr + j))) for j in range(2 * t)]
                assert syn == w.syn[: 2 * t], "syndrome convention differs from galois"
                check_word(w, fcr, strict=True)
                mask = np.zeros(n, dtype=bool)
                for d in range(n):
                    mask[n - 1 - d] = apow(d) in w.eras[: w.f]
                decoded = rs.decode(received, erasures=mask, output="codeword")
                fixed = received.copy()
                for d, v in error_values(w.lam, w.omg, t, fcr, n).items():
                    fixed[n - 1 - d] ^= gf(v)
                assert np.array_equal(fixed, code) and np.array_equal(decoded, code)
                count += 1

    # Beyond the radius: verdict and root count against galois
    passed_ok_failed_roots = 0
    agreed = 0
    for fcr in (0, 1):
        for t in range(1, T_MAX + 1):
            for extra in range(1, 9):
                n = N_MAX if t > 1 else rng.choice([N_MAX, 64])
                rs = parent_code(codes, galois, gf, t, fcr)
                e = min(t + extra, n)
                w = make_word(rng, n, t, t, e, 0, fcr)
                check_word(w, fcr, strict=False)
                received = gf.Zeros(n)
                for d, v in w.errors.items():
                    received[n - 1 - d] ^= gf(v)
                _, corrected = rs.decode(received, output="codeword", errors=True)
                roots = error_values(w.lam, w.omg, t, fcr, n)
                ours = w.ok and len(roots) == w.length and None not in roots.values()
                if w.ok and not ours:
                    passed_ok_failed_roots += 1
                assert ours == (corrected >= 0), "verdict differs from galois"
                agreed += 1

    review = review_word(0)
    print(f"selftest seed {seed}: {count} decodable words match galois, {agreed} beyond the radius agree "
          f"({passed_ok_failed_roots} rejected only by the root count)")
    print(f"review vector: syndromes {review.syn[:4]}, L {review.length}, deg lambda {degree(review.lam)}, "
          f"ok {review.ok}")
    assert not review.ok


def review_word(fcr):
    errors = {544 - 1 - p: v for p, v in zip((3, 100, 200, 543), (850, 876, 791, 812))}
    w = Word(544, 2, 2, errors, [], fcr)
    return w


def write_stream(path, words, seq_ids):
    with open(path, "w") as out:
        for seq, w in zip(seq_ids, words):
            fields = [seq, w.t, w.limit, w.f, w.beats, w.gap, int(w.iterate), w.length, int(w.ok)]
            out.write(" ".join(f"{v:x}" for v in fields))
            for group in (w.syn, w.eras, w.lam, w.omg):
                out.write(" " + " ".join(f"{v:x}" for v in group))
            out.write("\n")


def generate(seed, fcr, erasures, path):
    rng = random.Random(seed)
    words = []
    seq_ids = []

    def add(seq, w):
        words.append(w)
        seq_ids.append(seq)

    def pattern(t, limit, n, gap=0, iterate=True):
        if erasures:
            f = rng.randrange(0, 2 * t + 1)
        else:
            f = 0
        roll = rng.random()
        if roll < 0.15:
            e = min(t + rng.randrange(1, 9), n - f)
        elif roll < 0.3:
            e = rng.randrange(0, (2 * t - f) // 2 + 1)
        else:
            e = (2 * t - f) // 2
        return make_word(rng, n, t, limit, e, f, fcr, gap, iterate)

    # Sequence 0: every t and f, random lengths and limits
    add(0, review_word(fcr))
    for t in range(1, T_MAX + 1):
        for f in range(2 * t + 1) if erasures else [0]:
            n = legal_n(rng, t)
            limit = t if rng.random() < 0.7 else rng.randrange(0, t + 1)
            e = (2 * t - f) // 2
            if rng.random() < 0.15:
                e = min(t + rng.randrange(1, 9), n - f)
            add(0, make_word(rng, n, t, limit, e, f, fcr, rng.choice([0, 0, 0, 1, 3])))
        for _ in range(4):
            n = legal_n(rng, t)
            add(0, make_word(rng, n, t, t, min(t + rng.randrange(1, 9), n), 0, fcr))
        add(0, pattern(t, t, legal_n(rng, t), 2, iterate=False))

    # Sequences 1 to 3: worst cases for the issue policy
    gap = 200
    for n, t in [(512, 15), (512, 15), (288, 8), (512, 15)]:
        add(1, pattern(t, t, n, gap))
        gap = 0
    gap = 200
    for n, t in [(480, 14), (480, 14), (256, 7)] + [(64, 1)] * 24:
        add(2, pattern(t, t, n, gap))
        gap = 0
    add(3, pattern(15, 15, 544, 200))
    add(3, pattern(9, 9, 384, 0))
    add(3, pattern(15, 15, 544, 0))
    add(3, pattern(9, 9, 384, 0))

    # Sequence 4: random code switches at line rate with gaps
    gap = 200
    for _ in range(400):
        t = rng.randrange(1, T_MAX + 1) if rng.random() < 0.6 else rng.choice([1, 2, 14, 15])
        n = legal_n(rng, t) if rng.random() < 0.7 else LANES * t + 1
        limit = t if rng.random() < 0.8 else rng.randrange(0, t + 1)
        iterate = rng.random() > 0.08
        add(4, pattern(t, limit, n, gap, iterate))
        gap = 0 if rng.random() < 0.8 else rng.randrange(1, 6)

    # Sequence 5: traffic with a reset in the middle
    gap = 200
    for _ in range(40):
        t = rng.randrange(1, T_MAX + 1)
        add(5, pattern(t, t, legal_n(rng, t), gap))
        gap = rng.choice([0, 0, 0, 2])

    # Sequence 6: the latest locator write found for two engines, (beats, t)
    gap = 200
    for beats, t in [(11, 10), (17, 15), (11, 10), (16, 15), (15, 14), (5, 4), (17, 15), (13, 4), (10, 9), (14, 7),
                     (14, 13), (13, 12)]:
        add(6, pattern(t, t, beats * LANES, gap))
        gap = 0

    for w in words:
        check_word(w, fcr, strict=False)
    write_stream(path, words, seq_ids)
    print(f"{len(words)} words written to {path}")


def read_case(path, seed, fcr, out):
    """Vectors for the words of a replay case file, one word a line:
    gap n t limit mode k [err=P,...] [era=Q,...], with positions p = 32*beat + lane."""
    rng = random.Random(seed)
    words = []
    with open(path) as src:
        for number, line in enumerate(src, 1):
            fields = line.split("#", 1)[0].split()
            if not fields:
                continue
            try:
                gap, n, t, limit = (int(v) for v in fields[:4])
                mode, k = fields[4], int(fields[5])
                lists = {"err": [], "era": []}
                for option in fields[6:]:
                    name, _, values = option.partition("=")
                    lists[name] = [int(v) for v in values.split(",")]
                beats = (n + LANES - 1) // LANES
                if mode not in ("correct", "detect") or not 1 <= k <= beats or not 1 <= t <= T_MAX:
                    raise ValueError
                if set(lists) != {"err", "era"} or not all(0 <= p < n for p in lists["err"] + lists["era"]):
                    raise ValueError
            except (ValueError, IndexError):
                sys.exit(f"{path}:{number}: cannot parse: {line.strip()}")
            errors = {n - 1 - p: rng.randrange(1, ORDER + 1) for p in lists["err"]}
            erased = sorted((n - 1 - p for p in set(lists["era"])), reverse=True)
            for d in erased:
                if d not in errors:
                    value = rng.randrange(0, ORDER + 1)
                    if value:
                        errors[d] = value
            w = Word(n, t, limit, errors, erased, fcr, gap, iterate=(mode == "correct" and k == beats))
            # A cut word takes the input for its k beats only. Ingress keeps
            # the first NSYN erasures and saturates F at NSYN + 1.
            w.beats = k
            w.eras = w.eras[:NSYN]
            w.f = min(w.f, NSYN + 1)
            words.append(w)
    for w in words:
        check_word(w, fcr, strict=False)
    write_stream(out, words, [0] * len(words))
    print(f"{len(words)} words of {path} written to {out}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--selftest", action="store_true")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--fcr", type=int, default=0)
    parser.add_argument("--no-erasures", action="store_true")
    parser.add_argument("--words", help="replay case file to turn into vectors")
    parser.add_argument("--out")
    args = parser.parse_args()
    if args.selftest:
        selftest(args.seed)
    if args.out and args.words:
        read_case(args.words, args.seed, args.fcr, args.out)
    elif args.out:
        generate(args.seed, args.fcr, not args.no_erasures, args.out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
