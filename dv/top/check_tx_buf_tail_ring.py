#!/usr/bin/env python3
"""Frames of a category ring in two buffers each, nonzero octets past every buffer"""

import sys

import buffer_tail

if __name__ == "__main__":
    sys.exit(buffer_tail.main("tx_buf_tail_ring"))
