#!/usr/bin/env python3
"""Seal the peer's MPDUs for a crypto test with the reference model"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model import crypto  # noqa: E402


def main(in_path, out_path):
    count = crypto.seal_records(in_path, out_path)
    print(f"crypto_peer: sealed {count} MPDUs")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1], sys.argv[2]))
