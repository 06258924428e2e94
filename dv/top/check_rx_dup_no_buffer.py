#!/usr/bin/env python3
"""SN 3294 dropped twice for lack of a host buffer, then its retry and SN 3295
with buffers free: no ACK for the first two, an ACK and a completion each for
the last two"""

import sys

import rx_take

if __name__ == "__main__":
    sys.exit(rx_take.check(sys.argv[1], "rx_dup_no_buffer", acked=[2, 3], delivered=[2, 3]))
