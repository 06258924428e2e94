#!/usr/bin/env python3
"""A QoS data MPDU to the own address with RX_ENABLE clear: no ACK, no
receive data or completion write"""

import os
import sys

import rx_take


def no_receive_writes(out_dir):
    """Receive data and receive completions use write IDs 0 and 2."""
    with open(os.path.join(out_dir, "mem_writes.txt")) as f:
        return [line.split()[1] for line in f if line.startswith("W ") and line.split()[2] in ("0", "2")]


if __name__ == "__main__":
    code = rx_take.check(sys.argv[1], "rx_disabled", acked=[], delivered=[])
    writes = no_receive_writes(sys.argv[1])
    if writes:
        print(f"rx_disabled: ERROR receive writes at cycles {writes[:8]} with RX_ENABLE clear")
        print("FAIL check_rx_disabled writes")
        code = 1
    sys.exit(code)
