#!/usr/bin/env python3
"""Write CRC-32 test frames with their FCS from zlib."""
import os
import random
import sys
import zlib

FRAMES = 400


def main():
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    rng = random.Random(20)
    lengths = list(range(1, 25)) + [64, 1500, 2304, 11454]
    lengths += [rng.randint(1, 400) for _ in range(FRAMES - len(lengths))]
    beats = 0
    with open(os.path.join(out, "crc32_vectors.txt"), "w") as f:
        f.write(f"{len(lengths)}\n")
        for length in lengths:
            frame = bytes(rng.getrandbits(8) for _ in range(length))
            count = (length + 7) // 8
            f.write(f"{length} {count} {zlib.crc32(frame):08x}\n")
            for i in range(count):
                chunk = frame[8 * i:8 * i + 8]
                mask = (1 << len(chunk)) - 1
                word = int.from_bytes(chunk.ljust(8, b"\0"), "little")
                f.write(f"{mask:02x} {word:016x}\n")
            beats += count
    print(f"gen: {len(lengths)} frames, {beats} beats")


if __name__ == "__main__":
    main()
