#!/usr/bin/env python3
"""Bucket-line vectors for the engine port bench, from zlib's CRC-32."""

import random
import sys
import zlib

LINE_ADDR_BITS = 34
COUNT = 64
SEED = 20261


def main(path):
    rng = random.Random(SEED)
    rows = []
    for n in range(COUNT):
        key16 = n % 2
        key = bytes(rng.getrandbits(8) for _ in range(16))
        log2_buckets = rng.choice([0, 1, 5, 10, 16, 20, 24, 31])
        base_line = rng.getrandbits(LINE_ADDR_BITS)
        if n % 8 == 7:
            base_line = (1 << LINE_ADDR_BITS) - 1 - rng.getrandbits(4)
        width = 16 if key16 else 8
        crc = zlib.crc32(key[:width]) & 0xFFFFFFFF
        index = crc & ((1 << log2_buckets) - 1)
        line = (base_line + index) & ((1 << LINE_ADDR_BITS) - 1)
        # key bytes as a 128-bit word, byte 0 least significant
        key_word = int.from_bytes(key, "little")
        rows.append(f"{key16:x} {log2_buckets:02x} {base_line:09x} {key_word:032x} {line:09x}")
    with open(path, "w", encoding="ascii") as out:
        out.write("\n".join(rows) + "\n")


if __name__ == "__main__":
    main(sys.argv[1] if len(sys.argv) > 1 else "port_crc_vectors.txt")
