#!/usr/bin/env python3
"""Write the delimiter CRC-8 of every 16-bit delimiter head."""
import os
import sys

# Zero-length padding delimiter, the octets 00 00 14 4E seen between VHT MPDUs
KNOWN = {0x0000: 0x14}


def crc8_delimiter(head):
    """CRC-8 x^8+x^2+x+1 over B0..B15, B0 first, register preset to ones.

    The register is inverted at the end and sent c7 first, so c7 lands in
    bit 0 of the CRC octet.
    """
    reg = [1] * 8  # reg[7] is c7
    for i in range(16):
        bit = (head >> i) & 1
        feedback = reg[7] ^ bit
        reg = [feedback, reg[0] ^ feedback, reg[1] ^ feedback] + reg[2:7]
    octet = 0
    for k in range(8):
        octet |= (1 - reg[7 - k]) << k
    return octet


def main():
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    for head, octet in KNOWN.items():
        got = crc8_delimiter(head)
        if got != octet:
            print(f"FAIL gen: known delimiter {head:04x} gives {got:02x}, not {octet:02x}")
            sys.exit(1)
    with open(os.path.join(out, "crc8_vectors.txt"), "w") as f:
        for head in range(1 << 16):
            f.write(f"{crc8_delimiter(head):02x}\n")
    print("gen: 65536 delimiter heads written")


if __name__ == "__main__":
    main()
