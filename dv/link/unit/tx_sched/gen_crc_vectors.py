#!/usr/bin/env python3
"""CRC reference vectors for the transmit scheduler testbench, from a fixed seed."""

import argparse
import random
import sys

from crc import Calculator, Configuration

# name, LINE_W, FLIT_BEATS, CRC_W, polynomial
SIZES = [
    ("default", 320, 8, 64, 0x42F0E1EBA9EA3693),
    ("formal", 32, 2, 8, 0x07),
]


def calculator(width, poly):
    ones = (1 << width) - 1
    return Calculator(Configuration(width, poly, ones, ones, False, False))


def self_check():
    we = calculator(64, 0x42F0E1EBA9EA3693)
    nop = (0x0FFC0502).to_bytes(8, "little") + bytes(304)
    payload = (0x20180309).to_bytes(8, "little") + bytes(k % 256 for k in range(8, 312))
    checks = [("CRC-64/WE check", we.checksum(b"123456789"), 0x62EC59E3F1A4F00A),
              ("NOP example", we.checksum(nop), 0xF3385BC4DC8E334C),
              ("payload example", we.checksum(payload), 0xDF78E646BA725FE9)]
    for name, got, want in checks:
        if got != want:
            sys.exit(f"{name}: crc package gives {got:#x}, expected {want:#x}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=40)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    self_check()
    rng = random.Random(args.seed)
    with open(args.out, "w") as out:
        # One line a message: size name, message bits, message as a number
        # whose byte k is message byte k, and the CRC.
        for name, line_w, beats, crc_w, poly in SIZES:
            message_w = line_w * beats - crc_w
            calc = calculator(crc_w, poly)
            for index in range(args.count):
                kind = index % 4
                if kind == 0:
                    value = 0
                elif kind == 1:
                    value = (1 << message_w) - 1
                elif kind == 2:
                    value = 1 << rng.randrange(message_w)
                else:
                    value = rng.getrandbits(message_w)
                got = calc.checksum(value.to_bytes(message_w // 8, "little"))
                out.write(f"{name} {message_w} {value:x} {got:x}\n")


if __name__ == "__main__":
    main()
