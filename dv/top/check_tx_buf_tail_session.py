#!/usr/bin/env python3
"""Protected session MPDUs from buffers at arbitrary addresses, nonzero octets past every buffer"""

import sys

import buffer_tail

if __name__ == "__main__":
    sys.exit(buffer_tail.main("tx_buf_tail_session"))
