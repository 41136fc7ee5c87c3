#!/usr/bin/env python3
"""Cross-check vectors for the reference model, with expectations from galois and reedsolo.

Usage: gen_vectors.py --seed SEED --count COUNT --out OUTFILE   (COUNT words for each FCR)
"""

import argparse
import itertools
import multiprocessing
import sys

import galois
import numpy as np
import reedsolo

SYM_W = 10
FIELD_POLY = 0x409
LANES = 32
T_MAX = 15
N_MAX = 544

GF = galois.GF(2**SYM_W, irreducible_poly=FIELD_POLY)
ALPHA = GF(2)
ORDER = 2**SYM_W - 1

KINDS = [
    ("clean", 4),
    ("within", 22),
    ("exact_t", 14),
    ("one_beat", 10),
    ("edges", 10),
    ("erasures", 12),
    ("limit", 8),
    ("beyond", 15),
    ("over_f", 5),
]


def pick_code(rng):
    roll = rng.random()
    if roll < 0.35:
        n, t = N_MAX, T_MAX
    elif roll < 0.65:
        n, t = N_MAX, int(rng.integers(1, T_MAX + 1))
    elif roll < 0.75:
        n, t = 528, 7
    else:
        # Shortened, mostly with a partial last beat
        t = int(rng.integers(1, T_MAX + 1))
        n = int(rng.integers(LANES * t + 1, N_MAX + 1))
        if n % LANES == 0 and rng.random() < 0.8:
            n -= int(rng.integers(1, LANES))
            n = max(n, LANES * t + 1)
    return n, t


def nonzero_values(rng, count):
    return [int(v) for v in rng.integers(1, ORDER + 1, count)]


def make_pattern(rng, kind, n, t):
    """Returns (limit, {position: error value}, erased positions)."""
    nsym = 2 * t
    limit = t if rng.random() < 0.8 else int(rng.integers(0, t + 1))
    errors = {}
    erased = []

    def place(positions, values):
        for p, v in zip(positions, values):
            errors[int(p)] = v

    def erase(count, exclude=()):
        free = np.setdiff1d(np.arange(n), np.array(list(exclude), dtype=int))
        chosen = [int(p) for p in rng.choice(free, count, replace=False)]
        for p in chosen:
            # Half of the erasures sit on correct symbols
            if rng.random() < 0.5:
                errors[p] = int(rng.integers(1, ORDER + 1))
        return chosen

    if kind == "clean":
        if rng.random() < 0.5:
            erased = erase(int(rng.integers(1, nsym + 1)))
    elif kind == "within":
        f = int(rng.integers(0, nsym + 1))
        e = int(rng.integers(0, (nsym - f) // 2 + 1))
        pos = rng.choice(n, e, replace=False)
        place(pos, nonzero_values(rng, e))
        erased = erase(f, exclude=pos)
    elif kind == "exact_t":
        place(rng.choice(n, t, replace=False), nonzero_values(rng, t))
    elif kind == "one_beat":
        beats = (n + LANES - 1) // LANES
        beat = int(rng.integers(0, beats))
        lanes = np.arange(beat * LANES, min(n, beat * LANES + LANES))
        e = min(t, len(lanes))
        place(rng.choice(lanes, e, replace=False), nonzero_values(rng, e))
    elif kind == "edges":
        edges = sorted({0, n - 1, int(rng.integers(n - nsym, n))})
        if 2 * len(edges) <= nsym:
            rest = np.setdiff1d(np.arange(n), edges)
            extra = rng.choice(rest, int(rng.integers(0, t - len(edges) + 1)), replace=False)
            pos = edges + [int(p) for p in extra]
            place(pos, nonzero_values(rng, len(pos)))
        else:
            # Too few parity symbols for three errors, so the edges are erased instead
            erased = edges[:nsym]
            place(erased, nonzero_values(rng, len(erased)))
    elif kind == "erasures":
        f = int(rng.integers(0, nsym + 1))
        e = (nsym - f) // 2
        pos = rng.choice(n, e, replace=False)
        place(pos, nonzero_values(rng, e))
        erased = erase(f, exclude=pos)
    elif kind == "limit":
        limit = int(rng.integers(0, t))
        f = int(rng.integers(0, nsym + 1))
        e = int(rng.integers(0, (nsym - f) // 2 + 1))
        pos = rng.choice(n, e, replace=False)
        place(pos, nonzero_values(rng, e))
        erased = erase(f, exclude=pos)
    elif kind == "beyond":
        e = t + int(rng.integers(1, 9))
        f = 0 if rng.random() < 0.7 else int(rng.integers(1, nsym + 1))
        pos = rng.choice(n, e, replace=False)
        place(pos, nonzero_values(rng, e))
        erased = erase(f, exclude=pos)
    elif kind == "over_f":
        f = nsym + int(rng.integers(1, 5))
        e = int(rng.integers(0, 3))
        pos = rng.choice(n, e, replace=False)
        place(pos, nonzero_values(rng, e))
        erased = erase(f, exclude=pos)
    else:
        raise ValueError(kind)
    return limit, errors, sorted(erased)


def syndromes(word, fcr, t):
    poly = galois.Poly(GF(word), field=GF)
    points = ALPHA ** np.arange(fcr, fcr + 2 * t)
    return poly(points).view(np.ndarray).tolist()


def within_radius(rx, cand, erased, radius):
    """2e' + f <= radius, with e' the changed positions outside the erasures."""
    changed = np.nonzero(np.asarray(rx) != np.asarray(cand))[0]
    outside = len(set(int(p) for p in changed) - set(erased))
    return 2 * outside + len(erased) <= radius


_codecs = {}


def reedsolo_decode(job):
    fcr, t, rx, erased = job
    key = (fcr, t)
    if key not in _codecs:
        _codecs[key] = reedsolo.RSCodec(
            nsym=2 * t, nsize=ORDER, fcr=fcr, prim=FIELD_POLY, generator=2, c_exp=SYM_W
        )
    try:
        _, full, _ = _codecs[key].decode(list(rx), erase_pos=list(erased) or None)
        return [int(x) for x in full]
    except (reedsolo.ReedSolomonError, ZeroDivisionError, IndexError, ValueError):
        return None


_codes = {}


def galois_code(fcr, t):
    if (fcr, t) not in _codes:
        _codes[(fcr, t)] = galois.ReedSolomon(ORDER, ORDER - 2 * t, c=fcr, field=GF)
    return _codes[(fcr, t)]


def galois_decode(job):
    """Errors and erasures on a batch of one code, each word padded to N_MAX with leading zeros."""
    fcr, t, words, erasures = job
    rx = np.zeros((len(words), N_MAX), dtype=int)
    er = np.zeros((len(words), N_MAX), dtype=bool)
    for i, (word, erased) in enumerate(zip(words, erasures)):
        pad = N_MAX - len(word)
        rx[i, pad:] = word
        er[i, [pad + p for p in erased]] = True
    out, count = galois_code(fcr, t).decode(GF(rx), erasures=er, output="codeword", errors=True)
    out = out.view(np.ndarray)
    results = []
    for i, word in enumerate(words):
        pad = N_MAX - len(word)
        # A correction landing in the padding has no codeword of the shorter code behind it
        if count[i] < 0 or np.any(out[i, :pad] != 0):
            results.append(None)
        else:
            results.append(out[i, pad:].tolist())
    return results


# Small field, where the nearest codeword can be found by exhaustive search
SMALL_W = 4
SMALL_POLY = 0x13
SMALL_LANES = 4
SMALL_T_MAX = 2
SMALL_ORDER = 2**SMALL_W - 1
SMALL_EXP = [0] * (2 * SMALL_ORDER)
SMALL_LOG = [0] * (SMALL_ORDER + 1)
_x = 1
for _i in range(SMALL_ORDER):
    SMALL_EXP[_i] = SMALL_EXP[_i + SMALL_ORDER] = _x
    SMALL_LOG[_x] = _i
    _x <<= 1
    if _x & (SMALL_ORDER + 1):
        _x ^= SMALL_POLY


def small_mul(a, b):
    return 0 if a == 0 or b == 0 else SMALL_EXP[SMALL_LOG[a] + SMALL_LOG[b]]


def small_solve(rows, rhs):
    """Solves rows * x = rhs by elimination, or returns None when inconsistent."""
    m = [row + [r] for row, r in zip(rows, rhs)]
    cols = len(rows[0])
    pivot_row = 0
    pivots = []
    for col in range(cols):
        sel = next((r for r in range(pivot_row, len(m)) if m[r][col]), None)
        if sel is None:
            continue
        m[pivot_row], m[sel] = m[sel], m[pivot_row]
        scale = SMALL_EXP[SMALL_ORDER - SMALL_LOG[m[pivot_row][col]]]
        m[pivot_row] = [small_mul(v, scale) for v in m[pivot_row]]
        for r in range(len(m)):
            if r != pivot_row and m[r][col]:
                factor = m[r][col]
                m[r] = [v ^ small_mul(factor, w) for v, w in zip(m[r], m[pivot_row])]
        pivots.append(col)
        pivot_row += 1
    if any(row[-1] for row in m[pivot_row:]):
        return None
    x = [0] * cols
    for r, col in enumerate(pivots):
        x[col] = m[r][-1]
    return x


def small_nearest(rx, erased, fcr, t, limit):
    """The codeword within 2e' + f <= 2*limit of rx, or None, by trying every error support."""
    n = len(rx)
    f = len(erased)
    if f > 2 * limit:
        return None
    synd = small_syndromes(rx, fcr, t)
    others = [p for p in range(n) if p not in erased]
    found = None
    for support in itertools.combinations(others, min((2 * limit - f) // 2, len(others))):
        positions = list(erased) + list(support)
        rows = [[SMALL_EXP[((fcr + j) * (n - 1 - p)) % SMALL_ORDER] for p in positions]
                for j in range(2 * t)]
        values = small_solve(rows, synd)
        if values is None:
            continue
        cand = list(rx)
        for p, v in zip(positions, values):
            cand[p] ^= v
        if found is not None and cand != found:
            sys.exit("two codewords within the radius")
        found = cand
    return found


def small_syndromes(word, fcr, t):
    n = len(word)
    out = []
    for j in range(2 * t):
        acc = 0
        for p, v in enumerate(word):
            if v:
                acc ^= SMALL_EXP[(SMALL_LOG[v] + (fcr + j) * (n - 1 - p)) % SMALL_ORDER]
        out.append(acc)
    return out


def small_vectors(rng, count):
    field = galois.GF(2**SMALL_W, irreducible_poly=SMALL_POLY)
    vectors = []
    for fcr in (0, 1):
        codes = {t: galois.ReedSolomon(SMALL_ORDER, SMALL_ORDER - 2 * t, c=fcr, field=field)
                 for t in range(1, SMALL_T_MAX + 1)}
        for _ in range(count):
            t = int(rng.integers(1, SMALL_T_MAX + 1))
            n = int(rng.integers(SMALL_LANES * t + 1, SMALL_ORDER + 1))
            limit = t if rng.random() < 0.6 else int(rng.integers(0, t + 1))
            e = int(rng.integers(0, t + 4))
            f = min(int(rng.integers(0, 2 * t + 2)), n - e)
            message = [int(x) for x in rng.integers(0, SMALL_ORDER + 1, n - 2 * t)]
            cw = codes[t].encode(field(message)).view(np.ndarray).tolist()
            chosen = [int(p) for p in rng.choice(n, e + f, replace=False)]
            erased = sorted(chosen[:f])
            errors = {p: int(rng.integers(0, SMALL_ORDER + 1)) for p in erased}
            errors.update({p: int(rng.integers(1, SMALL_ORDER + 1)) for p in chosen[f:]})
            errors = {p: v for p, v in errors.items() if v}
            rx = list(cw)
            for p, v in errors.items():
                rx[p] ^= v
            if small_syndromes(cw, fcr, t) != [0] * (2 * t):
                sys.exit("small-field encoder gives a non-codeword")
            points = field(2) ** np.arange(fcr, fcr + 2 * t)
            synd = galois.Poly(field(rx))(points).view(np.ndarray).tolist()
            if synd != small_syndromes(rx, fcr, t):
                sys.exit("small-field syndromes disagree with galois")
            best = small_nearest(rx, erased, fcr, t, limit) if f <= 2 * t else None
            vectors.append(dict(kind="small", fcr=fcr, n=n, t=t, limit=limit, sym_w=SMALL_W,
                                poly=SMALL_POLY, message=message, errors=errors, erased=erased,
                                codeword=cw, received=rx, syndromes=synd,
                                output=best if best is not None else rx,
                                corrected=best is not None))
    return vectors


def main():
    parser = argparse.ArgumentParser(description="reference model cross-check vectors")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--count", type=int, default=2000, help="words for each FCR")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    seed, count, outfile = args.seed, args.count, args.out
    rng = np.random.default_rng(seed)
    names = [name for name, _ in KINDS]
    weights = np.array([w for _, w in KINDS], dtype=float)
    weights /= weights.sum()

    # Draw every word first, so the results do not depend on the worker count
    vectors = []
    for fcr in (0, 1):
        for _ in range(count):
            kind = names[int(rng.choice(len(names), p=weights))]
            n, t = pick_code(rng)
            limit, errors, erased = make_pattern(rng, kind, n, t)
            message = [int(x) for x in rng.integers(0, ORDER + 1, n - 2 * t)]
            vectors.append(dict(kind=kind, fcr=fcr, n=n, t=t, limit=limit, sym_w=SYM_W,
                                poly=FIELD_POLY, message=message, errors=errors, erased=erased))

    # Encoders must agree
    groups = {}
    for index, vec in enumerate(vectors):
        groups.setdefault((vec["fcr"], vec["t"]), []).append(index)
    for (fcr, t), members in groups.items():
        code = galois_code(fcr, t)
        codec = reedsolo.RSCodec(nsym=2 * t, nsize=ORDER, fcr=fcr, prim=FIELD_POLY,
                                 generator=2, c_exp=SYM_W)
        for index in members:
            vec = vectors[index]
            cw = code.encode(GF(vec["message"])).view(np.ndarray).tolist()
            cw_rs = [int(x) for x in codec.encode(vec["message"])]
            if cw != cw_rs:
                sys.exit(f"encoders disagree on word {index}")
            vec["codeword"] = cw
            rx = list(cw)
            for p, v in vec["errors"].items():
                rx[p] ^= v
            vec["received"] = rx

    # Decoders, limited to 2t erasures because neither library takes more
    decodable = [i for i, v in enumerate(vectors) if len(v["erased"]) <= 2 * v["t"]]
    decodable_set = set(decodable)
    batches = []
    for (fcr, t), members in groups.items():
        members = [i for i in members if i in decodable_set]
        for first in range(0, len(members), 25):
            batches.append(members[first:first + 25])
    gal_jobs = [(vectors[b[0]]["fcr"], vectors[b[0]]["t"], [vectors[i]["received"] for i in b],
                 [vectors[i]["erased"] for i in b]) for b in batches]
    rso_jobs = [(vectors[i]["fcr"], vectors[i]["t"], vectors[i]["received"], vectors[i]["erased"])
                for i in decodable]
    # Compile the decoder once here rather than in every worker
    galois_decode((0, 1, [[0] * N_MAX], [[0]]))
    with multiprocessing.Pool() as pool:
        gal = {}
        for batch, res in zip(batches, pool.map(galois_decode, gal_jobs, chunksize=1)):
            gal.update(zip(batch, res))
        rso = dict(zip(decodable, pool.map(reedsolo_decode, rso_jobs, chunksize=16)))

    # Expected verdict. A library result counts only as a codeword within 2e' + f <= 2t
    # of the received word, and there is at most one such codeword. Within capacity both
    # libraries must return the sent word. Beyond it, a checked result from either library
    # proves that the codeword exists, and when neither finds one we take it that none
    # exists, because both are bounded-distance decoders up to 2t. The code's limit is
    # applied last, so a codeword between 2*limit and 2t leaves the word uncorrected.
    disagree = 0
    for index, vec in enumerate(vectors):
        n, t, fcr = vec["n"], vec["t"], vec["fcr"]
        rx, cw, erased = vec["received"], vec["codeword"], vec["erased"]
        found = []
        for lib in (gal.get(index), rso.get(index)):
            if lib is not None and not any(syndromes(lib, fcr, t)) and \
                    within_radius(rx, lib, erased, 2 * t):
                found.append(lib)
            else:
                found.append(None)
        if within_radius(rx, cw, erased, 2 * t) and found != [cw, cw]:
            sys.exit(f"a library missed word {index} within capacity")
        if found[0] is not None and found[1] is not None and found[0] != found[1]:
            sys.exit(f"libraries return different codewords on word {index}")
        if (found[0] is None) != (found[1] is None):
            disagree += 1
        best = found[0] if found[0] is not None else found[1]
        corrected = best is not None and within_radius(rx, best, erased, 2 * vec["limit"])
        vec["syndromes"] = syndromes(rx, fcr, t)
        vec["output"] = best if corrected else rx
        vec["corrected"] = corrected

    vectors += small_vectors(rng, max(100, count // 4))
    names.append("small")

    with open(outfile, "w") as out:
        for index, vec in enumerate(vectors):
            t = vec["t"]
            rx, result = vec["received"], vec["output"]
            diff = [(p, rx[p] ^ result[p]) for p in range(vec["n"]) if rx[p] != result[p]]
            bits = sum(bin(x).count("1") for _, x in diff)
            out.write(f"vector {index} {vec['kind']}\n")
            out.write(f"field {vec['sym_w']} {vec['poly']}\n")
            out.write(f"code {vec['fcr']} {vec['n']} {t} {vec['limit']}\n")
            out.write(f"message {len(vec['message'])} {' '.join(map(str, vec['message']))}\n")
            out.write(f"parity {2 * t} {' '.join(map(str, vec['codeword'][-2 * t:]))}\n")
            errors = sorted(vec["errors"].items())
            out.write(f"errors {len(errors)}" + "".join(f" {p} {v}" for p, v in errors) + "\n")
            out.write(f"erasures {len(vec['erased'])}" +
                      "".join(f" {p}" for p in vec["erased"]) + "\n")
            out.write(f"syndromes {2 * t} {' '.join(map(str, vec['syndromes']))}\n")
            detect = int(any(vec["syndromes"]))
            out.write(f"result {int(vec['corrected'])} {len(diff)} {bits} {detect}\n")
            out.write(f"output {len(diff)}" + "".join(f" {p} {x}" for p, x in diff) + "\n")
            out.write("end\n")

    counts = {}
    for vec in vectors:
        key = (vec["kind"], vec["corrected"])
        counts[key] = counts.get(key, 0) + 1
    print(f"{len(vectors)} vectors to {outfile}, libraries disagree on {disagree}")
    for name in names:
        print(f"  {name:9s} corrected {counts.get((name, True), 0):5d}"
              f"  uncorrectable {counts.get((name, False), 0):5d}")


if __name__ == "__main__":
    main()
