#!/usr/bin/env python3
"""Write data words and their codewords from the SECDED reference."""
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))
import secded  # noqa: E402

RANDOM_WORDS = 2000


def main():
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    rng = random.Random(39)
    words = [0, 0xFFFFFFFF] + [1 << j for j in range(32)]
    words += [rng.getrandbits(32) for _ in range(RANDOM_WORDS)]
    with open(os.path.join(out, "secded_vectors.txt"), "w") as f:
        f.write(f"{len(words)}\n")
        for word in words:
            f.write(f"{word:08x} {secded.encode(word):010x}\n")
    print(f"gen: {len(words)} words")


if __name__ == "__main__":
    main()
