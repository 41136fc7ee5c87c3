#!/usr/bin/env python3
"""Design-time checks of the lane block's line code, read from the RTL's
include file: framing symbol distance, sync word self-overlap, the sync word
against every label's PRBS and the framing lane, and the label code."""

import argparse
import itertools
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]


def read_defs(path):
    text = path.read_text()
    values = {}
    for name, body in re.findall(r"localparam\s+(?:integer\s+)?(?:\[[^\]]*\]\s+)?(\w+)\s*=\s*([^;]+);", text):
        match = re.fullmatch(r"\s*\d*'([hd])([0-9A-Fa-f_]+)\s*", body)
        if match:
            values[name] = int(match.group(2).replace("_", ""), 16 if match.group(1) == "h" else 10)
        elif re.fullmatch(r"\s*\d+\s*", body):
            values[name] = int(body)
    return values


def weight(value):
    return bin(value).count("1")


def prbs_bits(seed, count, tap, width):
    state = seed
    bits = []
    for _ in range(count):
        bit = ((state >> (width - 1)) ^ (state >> (tap - 1))) & 1
        state = ((state << 1) | bit) & ((1 << width) - 1)
        bits.append(bit)
    return bits


def label_word(label):
    inverse = ~label & 0x3F
    parity = weight(label) & 1
    return label | (inverse << 6) | (label << 12) | (parity << 18) | ((parity ^ 1) << 19)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--defs", default=str(ROOT / "rtl/include/acf_lane_defs.vh"))
    parser.add_argument("--period", type=int, default=2048)
    parser.add_argument("--lanes", type=int, default=35, help="labels to check")
    args = parser.parse_args()

    defs = read_defs(pathlib.Path(args.defs))
    lane_w = defs["LANE_W"]
    sync = defs["SYNC_WORD"]
    sync_w = 2 * lane_w
    tolerance = defs["SYNC_TOLERANCE_RESET"]
    symbols = {name: defs[name] for name in ("SYM_TRAIN", "SYM_IDLE", "SYM_DATA", "SYM_DATA_SOC")}
    failures = 0
    checks = 0

    def check(ok, text):
        nonlocal failures, checks
        checks += 1
        if not ok:
            failures += 1
        print(("ok    " if ok else "FAIL  ") + text)

    # Framing symbols
    for (name_a, a), (name_b, b) in itertools.combinations(symbols.items(), 2):
        check(weight(a ^ b) >= 6, f"distance {name_a} {name_b} = {weight(a ^ b)} (at least 6)")

    # Sync word against itself shifted by 1 to lane_w - 1 bits
    bits = [(sync >> i) & 1 for i in range(sync_w)]
    for shift in range(1, lane_w):
        overlap = sync_w - shift
        mismatch = sum(bits[i] != bits[i + shift] for i in range(overlap))
        check(mismatch > 4, f"sync shifted by {shift}: {mismatch} of {overlap} overlapping bits differ (more than 4)")

    # Sync word against the framing lane's symbol stream at every offset
    worst = sync_w
    for a, b, c in itertools.product(symbols.values(), repeat=3):
        stream = a | (b << lane_w) | (c << 2 * lane_w)
        for offset in range(lane_w):
            worst = min(worst, weight(((stream >> offset) & ((1 << sync_w) - 1)) ^ sync))
    check(worst > tolerance, f"sync against framing symbol streams: distance {worst} (more than {tolerance})")

    # Sync word against every label's PRBS over one period
    beats = args.period - defs["MARKER_BEATS"]
    found = []
    for label in range(args.lanes):
        seed = (1 << (defs["PRBS_W"] - 1)) | (label << 16) | defs["PRBS_SEED_LOW"]
        stream = prbs_bits(seed, beats * lane_w, defs["PRBS_TAP"], defs["PRBS_W"])
        value = int("".join(map(str, reversed(stream))), 2)
        for position in range(len(stream) - sync_w + 1):
            if (value >> position) & ((1 << sync_w) - 1) == sync:
                found.append((label, position))
    check(not found, f"sync word in no label's PRBS at period {args.period}, labels 0 to {args.lanes - 1}"
          + (f": found at {found}" if found else ""))

    # Label code: distance 4 or more detects 3 bit errors
    words = [label_word(label) for label in range(64)]
    distance = min(weight(a ^ b) for a, b in itertools.combinations(words, 2))
    check(distance >= 4, f"label code distance {distance} (at least 4)")

    # Sync word against the marker's label beats shifted in by 1 to 2 * lane_w bits
    worst = sync_w
    for label in range(args.lanes):
        marker = sync | (label_word(label) << sync_w)
        for offset in range(1, sync_w + 1):
            worst = min(worst, weight(((marker >> offset) & ((1 << sync_w) - 1)) ^ sync))
    check(worst > 0, f"sync word not repeated inside any marker: distance {worst}")

    print(f"{checks - failures} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
