#!/usr/bin/env python3
"""CRC vectors for the link layer's unit and top-level testbenches, from a fixed seed.

The file holds one section per build size, each opened by a size record, and
ends with an end record. Every record is one line that starts with its name,
and a testbench reads the records it needs and skips the rest. Numbers are hex
except the sizes and data widths.

  size LINE_W FLIT_BEATS CRC_W
  check TEXT CRC                     CRC of the ASCII string 123456789
  flit MESSAGE CRC                   a flit without its CRC field, and its CRC
  word DATA_W STATE DATA NEXT        one register update from STATE, no final XOR
  chain BEAT... STATE... CRC         a sealed flit, the register after each beat
  line GOOD BEAT...                  a flit as received, perhaps damaged, and
                                     whether its CRC field matches
  end

A message's byte k is bits 8k+7 down to 8k of the number written.
"""

import argparse
import random
import sys

from crc import Calculator, Configuration

WE_POLY = 0x42F0E1EBA9EA3693
CHECK_TEXT = b"123456789"

# Published check value of CRC-64/WE, and of CRC-8/SMBUS, which has the
# formal size's polynomial with a zero initial value and final XOR
WE_CHECK = 0x62EC59E3F1A4F00A
SMBUS_CHECK = 0xF4

# Check value of the formal size's CRC-8 (polynomial 0x07, initial value and
# final XOR all ones). We know of no published value for this CRC, so we
# confirm it below with a bit-serial register as well as with the package.
FORMAL_CHECK = 0x04

# name, LINE_W, FLIT_BEATS, SEQ_W, CRC_W, polynomial
SIZES = [
    ("default", 320, 8, 10, 64, WE_POLY),
    ("formal", 32, 2, 4, 8, 0x07),
]

HDR_SEQ = 8


def calculator(width, poly, init, final_xor):
    config = Configuration(width, poly, init, final_xor, False, False)
    return Calculator(config, optimized=True)


def link_crc(width, poly):
    ones = (1 << width) - 1
    return calculator(width, poly, ones, ones)


def bit_serial(width, poly, data):
    """The link CRC bit by bit from its definition, for the self-check."""
    top = 1 << (width - 1)
    mask = (1 << width) - 1
    state = mask
    for byte in data:
        for i in range(7, -1, -1):
            feedback = bool(state & top) ^ ((byte >> i) & 1)
            state = ((state << 1) & mask) ^ (poly if feedback else 0)
    return state ^ mask


def spec_examples():
    """The two example messages of the interface specification, default size."""
    nop = (0x0FFC0502).to_bytes(8, "little") + bytes(304)
    payload = (0x20180309).to_bytes(8, "little") + bytes(k % 256 for k in range(8, 312))
    return [(int.from_bytes(nop, "little"), 0xF3385BC4DC8E334C),
            (int.from_bytes(payload, "little"), 0xDF78E646BA725FE9)]


def self_check():
    checks = [
        ("CRC-64/WE check value", link_crc(64, WE_POLY).checksum(CHECK_TEXT), WE_CHECK),
        ("CRC-8/SMBUS check value", calculator(8, 0x07, 0, 0).checksum(CHECK_TEXT), SMBUS_CHECK),
        ("formal CRC-8 check value", link_crc(8, 0x07).checksum(CHECK_TEXT), FORMAL_CHECK),
        ("formal CRC-8 bit by bit", bit_serial(8, 0x07, CHECK_TEXT), FORMAL_CHECK),
    ]
    we = link_crc(64, WE_POLY)
    for index, (message, crc) in enumerate(spec_examples()):
        checks.append((f"example flit {index}", we.checksum(message.to_bytes(312, "little")), crc))
    for name, got, want in checks:
        if got != want:
            sys.exit(f"{name}: {got:#x}, expected {want:#x}; the crc package cannot be trusted")


class Size:
    def __init__(self, name, line_w, flit_beats, seq_w, crc_w, poly):
        self.name = name
        self.line_w = line_w
        self.flit_beats = flit_beats
        self.seq_w = seq_w
        self.crc_w = crc_w
        self.poly = poly
        self.ones = (1 << crc_w) - 1
        self.flit_w = line_w * flit_beats
        self.message_w = self.flit_w - crc_w
        self.calc = link_crc(crc_w, poly)

    def crc(self, message):
        return self.calc.checksum(message.to_bytes(self.message_w // 8, "little"))

    def step(self, state, data, data_w):
        """Register after data_w bits of data from state, no final XOR."""
        calc = calculator(self.crc_w, self.poly, state, 0)
        return calc.checksum(data.to_bytes(data_w // 8, "little"))

    def seal(self, message):
        return message | self.crc(message) << self.message_w

    def beats(self, flit):
        mask = (1 << self.line_w) - 1
        return [(flit >> (b * self.line_w)) & mask for b in range(self.flit_beats)]


def draw(rng, width):
    """Zero, all ones, one bit, or random, the last most often."""
    kind = rng.randrange(6)
    if kind == 0:
        return 0
    if kind == 1:
        return (1 << width) - 1
    if kind == 2:
        return 1 << rng.randrange(width)
    return rng.getrandbits(width)


def message_of(rng, index, width):
    kind = index % 6
    if kind == 0:
        return 0
    if kind == 1:
        return (1 << width) - 1
    if kind == 2:
        return 1 << rng.randrange(width)
    if kind == 3:
        return (1 << width) - 1 - (1 << rng.randrange(width))
    if kind == 4:
        return rng.getrandbits(min(64, width))
    return rng.getrandbits(width)


def write_chain(out, size, message):
    """A sealed flit with the register after each beat, checked against one pass."""
    flit = size.seal(message)
    beats = size.beats(flit)
    states = []
    state = size.ones
    for i, beat in enumerate(beats):
        covered = size.line_w - size.crc_w if i == len(beats) - 1 else size.line_w
        state = size.step(state, beat & ((1 << covered) - 1), covered)
        states.append(state)
    final = state ^ size.ones
    if final != size.crc(message):
        sys.exit(f"{size.name}: beat-by-beat CRC {final:#x} differs from one pass")
    fields = [f"{b:x}" for b in beats] + [f"{s:x}" for s in states] + [f"{final:x}"]
    out.write(f"chain {' '.join(fields)}\n")


def received_flit(rng, size):
    """A flit with a plausible header, sealed, then damaged or not, and whether
    its CRC field still matches."""
    kind = rng.choices([1, 2, 3, 0], weights=[70, 15, 10, 5])[0]
    header = kind | rng.getrandbits(3) << 2
    for i in range(3):
        header |= rng.getrandbits(size.seq_w) << (HDR_SEQ + i * size.seq_w)
    header_w = min(64, size.line_w)
    payload = rng.getrandbits(size.message_w)
    if rng.randrange(8) == 0:
        payload = 0 if rng.randrange(2) else (1 << size.message_w) - 1
    message = (payload & ~((1 << header_w) - 1) | header) & ((1 << size.message_w) - 1)
    sent_crc = size.crc(message)
    flit = message | sent_crc << size.message_w

    # anywhere in the flit, the CRC field included
    damage = rng.choices(["none", "bit", "bits", "burst", "crc"], weights=[60, 15, 10, 10, 5])[0]
    if damage == "bit":
        flit ^= 1 << rng.randrange(size.flit_w)
    elif damage == "bits":
        for _ in range(rng.randint(2, 6)):
            flit ^= 1 << rng.randrange(size.flit_w)
    elif damage == "burst":
        length = rng.randint(2, size.crc_w)
        start = rng.randrange(size.flit_w - length + 1)
        flit ^= (rng.getrandbits(length) | 1) << start
    elif damage == "crc":
        flit ^= rng.randint(1, size.ones) << size.message_w
    received = flit & ((1 << size.message_w) - 1)
    crc = sent_crc if received == message else size.crc(received)
    return flit, int(crc == flit >> size.message_w)


def write_size(out, rng, size, args):
    out.write(f"size {size.line_w} {size.flit_beats} {size.crc_w}\n")
    out.write(f"check {CHECK_TEXT.hex()} {size.calc.checksum(CHECK_TEXT):x}\n")

    digits = size.message_w // 4
    examples = spec_examples() if size.name == "default" else []
    for message, crc in examples:
        out.write(f"flit {message:0{digits}x} {crc:x}\n")
    for index in range(args.flits):
        message = message_of(rng, index, size.message_w)
        out.write(f"flit {message:0{digits}x} {size.crc(message):x}\n")

    for data_w in (size.line_w, size.line_w - size.crc_w):
        for _ in range(args.words):
            state = draw(rng, size.crc_w)
            data = draw(rng, data_w)
            after = size.step(state, data, data_w)
            out.write(f"word {data_w} {state:x} {data:x} {after:x}\n")

    if args.chains:
        for message, _ in examples:
            write_chain(out, size, message)
    for _ in range(args.chains):
        write_chain(out, size, draw(rng, size.message_w))

    received = []
    if args.lines:
        received = [(size.seal(message), 1) for message, _ in examples]
    received += [received_flit(rng, size) for _ in range(args.lines)]
    for flit, good in received:
        out.write(f"line {good} {' '.join(f'{b:x}' for b in size.beats(flit))}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--flits", type=int, default=64, help="flit records per size")
    parser.add_argument("--words", type=int, default=0,
                        help="word records per size and data width")
    parser.add_argument("--chains", type=int, default=0, help="random chain records per size")
    parser.add_argument("--lines", type=int, default=0, help="random line records per size")
    parser.add_argument("--size", choices=[size[0] for size in SIZES],
                        help="write this size only (both by default)")
    args = parser.parse_args()

    self_check()
    rng = random.Random(args.seed)
    with open(args.out, "w") as out:
        for size in SIZES:
            if args.size in (None, size[0]):
                write_size(out, rng, Size(*size), args)
        out.write("end\n")


if __name__ == "__main__":
    main()
