#!/usr/bin/env python3
"""Register list for the register block test, from the C header and the document."""

import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
HEADER = ROOT / "sw" / "clm_regs.h"
DOC = ROOT / "doc" / "registers.rst"

# Bits that keep a written value, from the field tables of the document
WRITABLE = {
    "OWN_ADDR_LO": 0xFFFFFFFF, "OWN_ADDR_HI": 0x0000FFFF,
    "BSSID_LO": 0xFFFFFFFF, "BSSID_HI": 0x0000FFFF,
    "CTRL": 0x00000007, "BASIC_RATES": 0x000000FF, "RTS_THRESHOLD": 0x0000FFFF,
    "RETRY_LIMIT": 0x0000FFFF, "MAX_MPDUS": 0x0000007F,
    "ACK_TIMEOUT": 0x0000FFFF, "BA_TIMEOUT": 0x0000FFFF, "BAR_TIMEOUT": 0x0000FFFF,
    "EIFS": 0x0000FFFF, "RX_BUF_SIZE": 0x0000FFFF, "DRR_QUANTUM": 0x0000FFFF,
    "EDCA_BK": 0xFFFF0FFF, "EDCA_BE": 0xFFFF0FFF, "EDCA_VI": 0xFFFF0FFF, "EDCA_VO": 0xFFFF0FFF,
    "RING_LIFETIME_BK": 0x0000FFFF, "RING_LIFETIME_BE": 0x0000FFFF,
    "RING_LIFETIME_VI": 0x0000FFFF, "RING_LIFETIME_VO": 0x0000FFFF,
    "ECC_SCRUB": 0x0000FFFF,
    "TBL_TABLE": 0x00000007, "TBL_INDEX": 0x000003FF,
    "TBL_DATA0": 0xFFFFFFFF, "TBL_DATA1": 0xFFFFFFFF, "TBL_DATA2": 0xFFFFFFFF, "TBL_DATA3": 0xFFFFFFFF,
    "IRQ_MASK": 0x0000003F, "IRQ_COAL_TX": 0xFFFF00FF, "IRQ_COAL_RX": 0xFFFF00FF,
}


def main():
    outdir = Path(sys.argv[1])
    outdir.mkdir(parents=True, exist_ok=True)
    header = {m.group(1): int(m.group(2), 0) for m in
              re.finditer(r"^#define\s+(\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\s*$", HEADER.read_text(), re.M)}
    rows = []
    for line in DOC.read_text().splitlines():
        match = re.match(r"^(0x[0-9A-F]{4})\s+(\w+)\s+(RO|RW|W1C|WO|RC|POP)\s+(\S+)", line)
        if match:
            rows.append(match.groups())
    print("gen: %d registers in the document summary" % len(rows))
    for build in ("large", "small"):
        write(outdir / ("regs_%s.txt" % build), rows, header, build)


def write(path, rows, header, build):
    with open(path, "w") as out:
        for offset, name, access, reset in rows:
            offset_value = header["CLM_REG_" + name]
            assert offset_value == int(offset, 16), name
            if name == "BUILD":
                reset_value = header["CLM_BUILD_%s_VALUE" % build.upper()]
            else:
                reset_value = int(reset, 16)
            mask = WRITABLE.get(name, 0)
            kind = {"RO": 0, "RW": 1, "W1C": 2, "WO": 3, "RC": 4, "POP": 5}[access]
            # Skip the TSF words, which read the live counter
            check_reset = 0 if name in ("TSF_LO", "TSF_HI") else 1
            out.write("%x %d %x %x %d %s\n" % (offset_value, kind, reset_value, mask, check_reset, name))
    print("gen: register list written to %s" % path)


if __name__ == "__main__":
    main()
