#!/usr/bin/env python3
"""Protected A-MSDUs with their own DA and SA per subframe, nonzero octets past every buffer"""

import sys

import buffer_tail

if __name__ == "__main__":
    sys.exit(buffer_tail.main("tx_buf_tail_amsdu"))
