#!/usr/bin/env python3
"""Write codewords and the syndrome of every bit flip from the SECDED reference."""
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))
import secded  # noqa: E402

WORDS = 200


def main():
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    rng = random.Random(72)
    words = [0, 0xFFFFFFFF] + [rng.getrandbits(32) for _ in range(WORDS - 2)]
    with open(os.path.join(out, "secded_vectors.txt"), "w") as f:
        f.write(f"{len(words)}\n")
        for syn in secded.BIT_SYNDROMES:
            f.write(f"{syn:02x}\n")
        for word in words:
            f.write(f"{word:08x} {secded.encode(word):010x}\n")

    # Check the reference itself: every single flip corrects, every double is caught
    for word in words[:20]:
        code = secded.encode(word)
        for i in range(39):
            data, corr, unc, _ = secded.decode(code ^ (1 << i))
            assert data == word and corr and not unc
            for k in range(i + 1, 39):
                _, corr, unc, _ = secded.decode(code ^ (1 << i) ^ (1 << k))
                assert unc and not corr
    print(f"gen: {len(words)} words, reference checked")


if __name__ == "__main__":
    main()
