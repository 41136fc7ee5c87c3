#!/usr/bin/env python3
"""Flits for the receive check testbench, some corrupted, each with its CRC verdict."""

import argparse
import random

from crc import Calculator, Configuration

# LINE_W, FLIT_BEATS, SEQ_W, CRC_W, polynomial
SIZES = {
    "default": (320, 8, 10, 64, 0x42F0E1EBA9EA3693),
    "formal": (32, 2, 4, 8, 0x07),
}
HDR_SEQ = 8


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--size", choices=sorted(SIZES), default="default")
    parser.add_argument("--flits", type=int, default=3000)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    line_w, flit_beats, seq_w, crc_w, poly = SIZES[args.size]
    ones = (1 << crc_w) - 1
    calc = Calculator(Configuration(crc_w, poly, ones, ones, False, False))
    we = Calculator(Configuration(64, 0x42F0E1EBA9EA3693, (1 << 64) - 1, (1 << 64) - 1,
                                  False, False))
    if we.checksum(b"123456789") != 0x62EC59E3F1A4F00A:
        raise SystemExit("crc package fails the CRC-64/WE check value")

    flit_w = line_w * flit_beats
    message_w = flit_w - crc_w
    hdr_w = min(64, line_w)
    rng = random.Random(args.seed)

    def crc_of(flit):
        message = (flit & ((1 << message_w) - 1)).to_bytes(message_w // 8, "little")
        return calc.checksum(message)

    # the specification's two example flits lead at the default size
    examples = []
    if args.size == "default":
        nop = 0x0FFC0502
        payload = (0x20180309).to_bytes(8, "little") + bytes(k % 256 for k in range(8, 312))
        for flit, crc in ((nop, 0xF3385BC4DC8E334C),
                          (int.from_bytes(payload, "little"), 0xDF78E646BA725FE9)):
            if crc_of(flit) != crc:
                raise SystemExit("crc package disagrees with an example flit")
            examples.append(flit | crc << message_w)

    def write_flit(out, flit):
        crc_ok = int(crc_of(flit) == flit >> message_w)
        beats = [(flit >> (b * line_w)) & ((1 << line_w) - 1) for b in range(flit_beats)]
        out.write(f"{crc_ok} " + " ".join(f"{b:x}" for b in beats) + "\n")

    with open(args.out, "w") as out:
        out.write(f"{len(examples) + args.flits}\n")
        for flit in examples:
            write_flit(out, flit)
        for _ in range(args.flits):
            kind = rng.choices([1, 2, 3, 0], weights=[70, 15, 10, 5])[0]
            fields = [rng.getrandbits(seq_w) for _ in range(3)]
            header = kind | (rng.getrandbits(3) << 2)
            for i, value in enumerate(fields):
                header |= value << (HDR_SEQ + i * seq_w)
            payload = rng.getrandbits(message_w)
            if rng.randrange(8) == 0:
                payload = 0 if rng.randrange(2) else (1 << message_w) - 1
            flit = (payload & ~((1 << hdr_w) - 1)) | header
            flit &= (1 << message_w) - 1
            flit |= crc_of(flit) << message_w

            # corrupt some, anywhere in the flit including the CRC field
            damage = rng.choices(["none", "bit", "bits", "burst", "crc"],
                                 weights=[60, 15, 10, 10, 5])[0]
            if damage == "bit":
                flit ^= 1 << rng.randrange(flit_w)
            elif damage == "bits":
                for _ in range(rng.randint(2, 6)):
                    flit ^= 1 << rng.randrange(flit_w)
            elif damage == "burst":
                length = rng.randint(2, crc_w)
                start = rng.randrange(flit_w - length + 1)
                flit ^= (rng.getrandbits(length) | 1) << start
            elif damage == "crc":
                flit ^= rng.randint(1, ones) << message_w

            write_flit(out, flit)


if __name__ == "__main__":
    main()
