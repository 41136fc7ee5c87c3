#!/usr/bin/env python3
"""CRC vectors for the link testbench, drawn from a fixed seed."""

import argparse
import random

from crc import Calculator, Configuration

WE_POLY = 0x42F0E1EBA9EA3693
WE_CHECK = 0x62EC59E3F1A4F00A

# Build sizes: line width, beats per flit, CRC width and polynomial
SIZES = [(320, 8, 64, WE_POLY), (32, 2, 8, 0x07)]


def calculator(width, poly):
    config = Configuration(
        width=width,
        polynomial=poly,
        init_value=(1 << width) - 1,
        final_xor_value=(1 << width) - 1,
        reverse_input=False,
        reverse_output=False,
    )
    return Calculator(config)


def header(kind, init_seen, req_valid, req_kind, seq, ack, req_seq, seq_w):
    return (kind | init_seen << 2 | req_valid << 3 | req_kind << 4 | seq << 8
            | ack << (8 + seq_w) | req_seq << (8 + 2 * seq_w))


def message_bytes(message, msg_bits):
    return message.to_bytes(msg_bits // 8, "little")


def spec_examples(calc):
    """The two example flits of the interface specification, default size."""
    msg_bits = 320 * 8 - 64
    nop = header(2, 0, 0, 0, 5, 1023, 0, 10)
    payload = header(1, 0, 1, 0, 3, 6, 2, 10)
    assert nop == 0x0FFC0502 and payload == 0x20180309
    body = payload
    for k in range(8, 312):
        body |= (k % 256) << (8 * k)
    examples = [(nop, 0xF3385BC4DC8E334C), (body, 0xDF78E646BA725FE9)]
    for message, expected in examples:
        got = calc.checksum(message_bytes(message, msg_bits))
        if got != expected:
            raise SystemExit(f"crc package gives {got:016x} for an example, spec {expected:016x}")
    return examples


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=64)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    we = calculator(64, WE_POLY)
    check = we.checksum(b"123456789")
    if check != WE_CHECK:
        raise SystemExit(f"crc package check value {check:016x}, CRC-64/WE is {WE_CHECK:016x}")
    examples = spec_examples(we)

    with open(args.out, "w") as out:
        for line_w, beats, crc_w, poly in SIZES:
            calc = calculator(crc_w, poly)
            msg_bits = line_w * beats - crc_w
            digits = msg_bits // 4
            out.write(f"size {line_w} {beats} {crc_w}\n")
            if crc_w == 64:
                out.write(f"check {b'123456789'.hex()} {check:016x}\n")
                for message, crc in examples:
                    out.write(f"flit {message:0{digits}x} {crc:016x}\n")
            for index in range(args.count):
                kind = index % 4
                if kind == 0:
                    message = rng.getrandbits(msg_bits)
                elif kind == 1:
                    message = 1 << rng.randrange(msg_bits)
                elif kind == 2:
                    message = (1 << msg_bits) - 1 - (1 << rng.randrange(msg_bits))
                else:
                    message = rng.getrandbits(min(64, msg_bits))
                crc = calc.checksum(message_bytes(message, msg_bits))
                out.write(f"flit {message:0{digits}x} {crc:0{crc_w // 4}x}\n")


if __name__ == "__main__":
    main()
