#!/usr/bin/env python3
"""Write random CRC-32 and CRC-32C vectors for the CRC testbench."""

import argparse
import os
import random
import zlib

CRC32C_POLY = 0x82F63B78
WIDTHS = (40, 64)


def crc32c(data: bytes) -> int:
    crc = 0xFFFFFFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (CRC32C_POLY if crc & 1 else 0)
    return crc ^ 0xFFFFFFFF


def edge_values(width: int) -> list:
    values = [0, (1 << width) - 1]
    values += [1 << bit for bit in range(width)]
    return values


def main() -> None:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--count", type=int, default=1000, help="random vectors per width")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    # Check the bitwise CRC-32C against the catalogue check value before using it
    if crc32c(b"123456789") != 0xE3069283:
        raise SystemExit("CRC-32C model fails its check value")

    rng = random.Random(args.seed)
    os.makedirs(os.path.dirname(args.out) or ".", exist_ok=True)
    lines = 0
    # Write beside the target and rename, so that runs sharing a file never read it half written
    part = f"{args.out}.{os.getpid()}.part"
    with open(part, "w", encoding="ascii") as out:
        for width in WIDTHS:
            values = edge_values(width) + [rng.getrandbits(width) for _ in range(args.count)]
            for value in values:
                data = value.to_bytes(width // 8, "little")
                out.write(f"{width} {value:x} {zlib.crc32(data):08x} {crc32c(data):08x}\n")
                lines += 1
    os.replace(part, args.out)
    print(f"crc_vectors: wrote {lines} vectors to {args.out} (seed {args.seed})")


if __name__ == "__main__":
    main()
