#!/usr/bin/env python3
"""Expected CRC states for the CRC matrix testbench, drawn from a fixed seed."""

import argparse
import random
import sys

from crc import Calculator, Configuration

# name, LINE_W, CRC_W, polynomial
SIZES = [
    ("default", 320, 64, 0x42F0E1EBA9EA3693),
    ("formal", 32, 8, 0x07),
]
FLIT_BEATS = {"default": 8, "formal": 2}


def step(width, poly, state, data):
    """State after feeding data to a register at state, no final XOR."""
    calc = Calculator(Configuration(width, poly, state, 0, False, False))
    return calc.checksum(data)


def self_check():
    ones = (1 << 64) - 1
    we = Calculator(Configuration(64, 0x42F0E1EBA9EA3693, ones, ones, False, False))
    smbus = Calculator(Configuration(8, 0x07, 0, 0, False, False))
    checks = [("CRC-64/WE check", we.checksum(b"123456789"), 0x62EC59E3F1A4F00A),
              ("CRC-8/SMBUS check", smbus.checksum(b"123456789"), 0xF4)]

    # the two example flits of the specification, 312 message bytes each
    nop = (0x0FFC0502).to_bytes(8, "little") + bytes(304)
    payload = (0x20180309).to_bytes(8, "little") + bytes(k % 256 for k in range(8, 312))
    checks.append(("NOP example", we.checksum(nop), 0xF3385BC4DC8E334C))
    checks.append(("payload example", we.checksum(payload), 0xDF78E646BA725FE9))

    for name, got, want in checks:
        if got != want:
            sys.exit(f"{name}: crc package gives {got:#x}, expected {want:#x}")


def word_bytes(value, width):
    return value.to_bytes(width // 8, "little")


def flit_lines(out, name, line_w, crc_w, poly, beats):
    """One flit: its beats, the state after each, the final CRC."""
    ones = (1 << crc_w) - 1
    states = []
    state = ones
    for i, beat in enumerate(beats):
        covered = line_w - crc_w if i == len(beats) - 1 else line_w
        state = step(crc_w, poly, state, word_bytes(beat & ((1 << covered) - 1), covered))
        states.append(state)

    # cross-check the chained states against one pass over the message
    whole = Calculator(Configuration(crc_w, poly, ones, ones, False, False))
    flit = sum(beat << (i * line_w) for i, beat in enumerate(beats))
    message_w = line_w * len(beats) - crc_w
    final = whole.checksum(word_bytes(flit & ((1 << message_w) - 1), message_w))
    assert final == state ^ ones
    fields = [f"{b:x}" for b in beats] + [f"{s:x}" for s in states] + [f"{final:x}"]
    out.write(f"F {name} {' '.join(fields)}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--words", type=int, default=200)
    parser.add_argument("--flits", type=int, default=50)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    self_check()
    rng = random.Random(args.seed)

    def draw(width):
        kind = rng.randrange(6)
        if kind == 0:
            return 0
        if kind == 1:
            return (1 << width) - 1
        if kind == 2:
            return 1 << rng.randrange(width)
        return rng.getrandbits(width)

    with open(args.out, "w") as out:
        # single updates at both data widths, from any state
        for name, line_w, crc_w, poly in SIZES:
            for data_w in (line_w, line_w - crc_w):
                for _ in range(args.words):
                    state = draw(crc_w)
                    data = draw(data_w)
                    after = step(crc_w, poly, state, word_bytes(data, data_w))
                    out.write(f"W {name} {data_w} {state:x} {data:x} {after:x}\n")

        # the specification's examples, then random flits
        line_w = SIZES[0][1]
        header = 0x0FFC0502
        flit_lines(out, "default", line_w, 64, SIZES[0][3],
                   [header] + [0] * (FLIT_BEATS["default"] - 1))
        payload = (0x20180309).to_bytes(8, "little") + bytes(k % 256 for k in range(8, 320))
        flit = int.from_bytes(payload, "little")
        flit_lines(out, "default", line_w, 64, SIZES[0][3],
                   [(flit >> (i * line_w)) & ((1 << line_w) - 1)
                    for i in range(FLIT_BEATS["default"])])
        for name, line_w, crc_w, poly in SIZES:
            for _ in range(args.flits):
                beats = [draw(line_w) for _ in range(FLIT_BEATS[name])]
                flit_lines(out, name, line_w, crc_w, poly, beats)
        out.write("E\n")


if __name__ == "__main__":
    main()
