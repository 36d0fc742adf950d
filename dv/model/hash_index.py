# -----------------------------------------------------------------------------
# hash_index.py : bucket index of a hash-table key
# -----------------------------------------------------------------------------

import zlib

LINE_ADDR_MASK = (1 << 34) - 1


def key_bytes(key, key16):
    return key.to_bytes(16 if key16 else 8, "little")


def head_line(key, key16, base_line, log2_buckets):
    crc = zlib.crc32(key_bytes(key, key16))
    return (base_line + (crc & ((1 << log2_buckets) - 1))) & LINE_ADDR_MASK
