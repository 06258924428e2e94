#!/usr/bin/env python3
"""Register map agreement between the C header, the document and the package."""

import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HEADER = ROOT / "sw" / "clm_regs.h"
DOC = ROOT / "doc" / "registers.rst"
PKG = ROOT / "rtl" / "pkg" / "clm_pkg.sv"

failures = []


def check(condition, message):
    if not condition:
        failures.append(message)
        print("  mismatch: " + message)


def parse_header():
    plain = {}
    for match in re.finditer(r"^#define\s+(\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\s*$",
                             HEADER.read_text(), re.M):
        plain[match.group(1)] = int(match.group(2), 0)
    return plain


def header_macro(name, argument):
    """Evaluate a function-like header macro by compiling a tiny C program."""
    source = '#include "%s"\n#include <stdio.h>\nint main(void) { printf("%%u\\n", %s(%d)); return 0; }\n' % (
        HEADER, name, argument)
    with tempfile.TemporaryDirectory() as work:
        c_file = Path(work) / "probe.c"
        binary = Path(work) / "probe"
        c_file.write_text(source)
        subprocess.run(["gcc", "-std=c99", "-Wall", "-Werror", "-O0", "-o", str(binary), str(c_file)],
                       check=True)
        return int(subprocess.run([str(binary)], check=True, capture_output=True, text=True).stdout)


def doc_tables():
    """Return every simple table of the document as lists of row cells."""
    tables = []
    lines = DOC.read_text().splitlines()
    index = 0
    while index < len(lines):
        if re.fullmatch(r"=+(\s+=+)+", lines[index]):
            border = lines[index]
            starts = [m.start() for m in re.finditer(r"=+", border)]
            rows = []
            borders = 1
            index += 1
            while index < len(lines) and borders < 3:
                line = lines[index]
                if line == border or re.fullmatch(r"=+(\s+=+)+", line):
                    borders += 1
                elif line.strip():
                    cells = []
                    for number, start in enumerate(starts):
                        end = starts[number + 1] if number + 1 < len(starts) else None
                        cells.append(line[start:end].strip())
                    rows.append(cells)
                index += 1
            tables.append(rows)
        else:
            index += 1
    return tables


def parse_bits(text):
    if ":" in text:
        high, low = text.split(":")
        return int(low), int(high) - int(low) + 1
    return int(text), 1


def struct_layout(name, source=PKG):
    """Bit positions of a packed struct, flattened one level, with the package's widths and types."""
    text = PKG.read_text() + source.read_text()
    params = {m.group(1): int(m.group(2)) for m in
              re.finditer(r"localparam int unsigned (\w+) = (\d+);", text)}
    enum_widths = {m.group(2): int(m.group(1)) + 1 for m in
                   re.finditer(r"typedef enum logic \[(\d+):0\][^}]*\}\s*(\w+);", text, re.S)}

    def body(type_name):
        match = re.search(r"typedef struct packed \{([^}]*)\}\s*%s;" % type_name, text, re.S)
        return match.group(1)

    def width_of(expr):
        for key, value in params.items():
            expr = re.sub(r"\b%s\b" % key, str(value), expr)
        return eval(expr, {}, {})

    def fields(type_name):
        result = []
        for line in body(type_name).splitlines():
            line = line.split("//")[0].strip().rstrip(";")
            if not line:
                continue
            match = re.match(r"logic(?:\s+signed)?\s*\[([^:]+):0\]\s+(\w+)$", line)
            if match:
                result.append((match.group(2), width_of(match.group(1)) + 1, None))
                continue
            match = re.match(r"logic\s+(\w+)$", line)
            if match:
                result.append((match.group(1), 1, None))
                continue
            match = re.match(r"(\w+)\s+(\w+)$", line)
            if match and match.group(1) in enum_widths:
                result.append((match.group(2), enum_widths[match.group(1)], None))
                continue
            if match:
                inner = fields(match.group(1))
                result.append((match.group(2), sum(f[1] for f in inner), inner))
                continue
            raise ValueError("cannot parse %r in %s" % (line, type_name))
        return result

    layout = {}
    position = 0
    for field, width, inner in reversed(fields(name)):
        if inner:
            inner_position = position
            for sub, sub_width, _ in reversed(inner):
                layout["%s.%s" % (field, sub)] = (inner_position, sub_width)
                inner_position += sub_width
        layout[field] = (position, width)
        position += width
    return layout, position


def main():
    print("test_regs_header: parsing %s" % HEADER.relative_to(ROOT))
    header = parse_header()
    tables = doc_tables()
    print("test_regs_header: %d header values, %d document tables" % (len(header), len(tables)))

    # Compile the header on its own
    with tempfile.TemporaryDirectory() as work:
        probe = Path(work) / "alone.c"
        probe.write_text('#include "%s"\nint main(void) { return 0; }\n' % HEADER)
        subprocess.run(["gcc", "-std=c99", "-Wall", "-Werror", "-fsyntax-only", str(probe)], check=True)
    print("test_regs_header: header compiles")

    # Compare the register summary
    summary = [t for t in tables if t and t[0][:2] == ["offset", "name"]][0][1:]
    indexed = []
    print("test_regs_header: %d registers in the summary" % len(summary))
    doc_names = set()
    for offset_text, name, access, reset, _ in summary:
        offset = int(offset_text, 16)
        match = re.fullmatch(r"(\w+)\((\w)\)", name)
        if match:
            value = header_macro("CLM_REG_" + match.group(1), 0)
            check(value == offset, "%s(0) is 0x%04X in the header, %s in the document" % (name, value, offset_text))
            indexed.append((match.group(1), offset))
            continue
        doc_names.add(name)
        key = "CLM_REG_" + name
        check(key in header, "%s missing from the header" % key)
        if key in header:
            check(header[key] == offset, "%s is 0x%04X in the header, %s in the document"
                  % (name, header[key], offset_text))
        if reset.startswith("0x") and access in ("RW", "W1C"):
            reset_key = "CLM_RESET_" + name
            if reset_value_expected(name, reset):
                check(reset_key in header, "%s missing from the header" % reset_key)
                if reset_key in header:
                    check(header[reset_key] == int(reset, 16), "%s reset differs" % name)
    check(header["CLM_ID_VALUE"] == int(row_of(summary, "ID")[3], 16), "ID value differs")
    check(header["CLM_VERSION_VALUE"] == int(row_of(summary, "VERSION")[3], 16), "VERSION value differs")
    header_names = {k[len("CLM_REG_"):] for k in header if k.startswith("CLM_REG_")}
    check(header_names == doc_names, "registers only on one side: %s" % sorted(header_names ^ doc_names))

    # Registers are aligned and unique
    offsets = [header["CLM_REG_" + n] for n in doc_names]
    check(len(offsets) == len(set(offsets)), "duplicate offsets")
    check(all(o % 4 == 0 and o < 0x1000 for o in offsets), "misaligned or overlapping offset")

    # Compare the strides of the indexed counters with the document
    for name, stride, count in (("CNT_TXOP_WON", 4, 4), ("CNT_COLLISION", 4, 4), ("CNT_RTS_FAIL", 4, 4),
                                ("CNT_RESP_TIMEOUT", 4, 4), ("CNT_FOREIGN", 4, 4), ("CNT_STA_TX_MPDUS", 32, 128),
                                ("CNT_STA_RX_OCTETS", 32, 128)):
        check(name in dict(indexed), "%s missing from the document summary" % name)
        last = header_macro("CLM_REG_" + name, count - 1)
        check(last == dict(indexed).get(name, 0) + stride * (count - 1),
              "%s(%d) is 0x%04X in the header" % (name, count - 1, last))
    station_words = sorted(offset for name, offset in indexed if name.startswith("CNT_STA_"))
    check(station_words == [0x2000 + 4 * k for k in range(7)], "station counter words %s" % station_words)
    print("test_regs_header: %d indexed registers compared" % len(indexed))

    # Compare the build values
    text = DOC.read_text()
    large, small = re.search(r"large build reads\s+(0x[0-9A-F]+) and the small build (0x[0-9A-F]+)", text).groups()
    check(int(large, 16) == header["CLM_BUILD_LARGE_VALUE"], "large BUILD value differs")
    check(int(small, 16) == header["CLM_BUILD_SMALL_VALUE"], "small BUILD value differs")
    for value, streams, small_bit, wide, stations, sessions in (
            (header["CLM_BUILD_LARGE_VALUE"], 4, 0, 1, 128, 256),
            (header["CLM_BUILD_SMALL_VALUE"], 2, 1, 0, 8, 16)):
        fields = (value & 0xF, (value >> 4) & 1, (value >> 5) & 1, (value >> 8) & 0xFF, value >> 16)
        check(fields == (streams, small_bit, wide, stations, sessions), "BUILD fields of 0x%08X" % value)
    print("test_regs_header: summary, resets and build values compared")

    # Compare the entry layouts with the package and the header
    entry_tables = {
        "sta_entry_t": ("CLM_STA_", table_after(tables, "qos")),
        "tx_sess_entry_t": ("CLM_SESS_", table_after(tables, "lifetime_us or hole_timeout_us")),
        "rx_sess_entry_t": ("CLM_SESS_", table_after(tables, "lifetime_us or hole_timeout_us")),
        "ring_entry_t": ("CLM_RING_", table_after(tables, "size_exp")),
    }
    for struct, (prefix, rows) in entry_tables.items():
        layout, total = struct_layout(struct)
        check(total <= 128, "%s is wider than an entry" % struct)
        print("test_regs_header: %s is %d bits" % (struct, total))
        for bits, field, _ in rows:
            low, width = parse_bits(bits)
            name = field.split(" ")[0]
            if name in ("host", "hw", "halted"):
                check(low >= total, "read-only ring field %s overlaps the entry" % field)
            elif name == "lifetime_us" and struct != "ring_entry_t":
                name = "lifetime_us" if struct == "tx_sess_entry_t" else "hole_timeout_us"
                check(layout[name] == (low, width), "%s.%s at %s" % (struct, name, bits))
            else:
                check(layout.get(name) == (low, width), "%s.%s at %s, package says %s"
                      % (struct, name, bits, layout.get(name)))
            timer = "LIFETIME_US" if struct == "ring_entry_t" else "TIMER"
            macro = prefix + {"lifetime_us": timer, "hole_timeout_us": "TIMER", "host": "HOST_INDEX",
                              "hw": "HW_INDEX"}.get(name, name.upper().replace("RATE.", "RATE_"))
            check(header.get(macro + "_LSB") == low and header.get(macro + "_WIDTH") == width,
                  "%s_LSB/_WIDTH differ from %s" % (macro, bits))
    print("test_regs_header: entry layouts compared with clm_pkg")

    # Compare the interrupt bits
    irq_rows = table_after(tables, "TX_CPL")
    for bit, event, _ in irq_rows:
        check(header.get("CLM_IRQ_" + event) == 1 << int(bit), "interrupt bit %s" % event)
    print("test_regs_header: %d interrupt bits compared" % len(irq_rows))

    # Compare the ring numbers
    check(header["CLM_RING_TX_CPL"] == 260 and header["CLM_RING_RX_BUF"] == 261
          and header["CLM_RING_RX_CPL"] == 262, "host ring numbers")
    pkg_rings = {m.group(1): int(m.group(2)) for m in
                 re.finditer(r"localparam logic \[RING_W-1:0\] RING_(\w+) = 9'd(\d+);", PKG.read_text())}
    for name in ("TX_CPL", "RX_BUF", "RX_CPL"):
        check(pkg_rings.get(name) == header["CLM_RING_" + name], "ring %s differs from clm_pkg" % name)
    check(header_macro("CLM_REG_RING_HOST_INDEX", 262) == 0x1830, "last ring offset")
    check(header_macro("CLM_REG_RING_HOST_INDEX", 4) == 0x1020, "first session ring offset")
    print("test_regs_header: ring numbers and offsets compared with clm_pkg")

    check_ecc_fields(header, tables)

    rtl_failures = check_rtl(header)
    if failures or rtl_failures:
        print("FAIL test_regs_header: %d mismatches" % (len(failures) + rtl_failures))
        sys.exit(1)
    print("PASS test_regs_header")


def check_ecc_fields(header, tables):
    """Compare the staging ECC field tables with the header, the package record and the RTL view."""
    prefixes = {"ECC_LOG": "CLM_ECC_LOG_", "ECC_LOG_SYNDROME": "CLM_ECC_", "ECC_COUNTS": "CLM_ECC_",
                "ECC_LOST": "CLM_ECC_", "ECC_INJECT": "CLM_ECC_INJECT_"}
    rows = [row for rows in tables for row in rows if len(row) == 4 and row[0] in prefixes]
    check(sorted({row[0] for row in rows}) == sorted(prefixes), "ECC field tables missing in the document")
    fields = {}
    for register, bits, field, _ in rows:
        low, width = parse_bits(bits)
        fields[(register, field)] = (low, width)
        macro = prefixes[register] + field
        if width == 1 and macro in header:
            check(header[macro] == 1 << low, "%s is 0x%08X, document says bit %d" % (macro, header[macro], low))
        else:
            mask = ((1 << width) - 1) << low
            check(header.get(macro + "_SHIFT") == low and header.get(macro + "_MASK") == mask,
                  "%s_SHIFT/_MASK differ from %s" % (macro, bits))
    print("test_regs_header: %d staging ECC fields compared with the header" % len(rows))

    # Record fields against stg_err_log_t, and the syndrome halves against its width
    record, _ = struct_layout("stg_err_log_t")
    for name in ("word", "rx", "scrub", "uncorrectable", "written"):
        check(fields.get(("ECC_LOG", name.upper()), (None, None))[1] == record[name][1],
              "ECC_LOG %s is not as wide as stg_err_log_t.%s" % (name.upper(), name))
    syndrome_low = fields.get(("ECC_LOG_SYNDROME", "SYNDROME_LOW"), (0, 0))
    syndrome_high = fields.get(("ECC_LOG_SYNDROME", "SYNDROME_HIGH"), (0, 0))
    check(syndrome_low[0] == 0 and syndrome_high[0] == syndrome_low[1]
          and syndrome_low[1] + syndrome_high[1] == record["syndrome"][1], "syndrome halves of ECC_LOG_SYNDROME")

    # Log register view in the RTL
    view, total = struct_layout("log_word_t", ROOT / "rtl" / "regs" / "clm_regs_ecc.sv")
    check(total == 32, "log_word_t is %d bits" % total)
    for (register, field), position in fields.items():
        if register == "ECC_LOG":
            check(view.get(field.lower()) == position, "ECC_LOG %s is %s in the RTL, %s in the document"
                  % (field, view.get(field.lower()), position))
    print("test_regs_header: ECC_LOG compared with stg_err_log_t and the RTL register view")


def reset_value_expected(name, reset):
    return name not in ("TSF_LO", "TSF_HI") and not name.startswith("TBL_") and not name.startswith("IRQ_STATUS") \
        and not name.startswith("IRQ_MASK")


def row_of(rows, name):
    return [r for r in rows if r[1] == name][0]


def table_after(tables, first_field):
    for rows in tables:
        for number, row in enumerate(rows):
            if len(row) > 1 and row[1] == first_field:
                return rows[number:]
    raise ValueError("no table starting with " + first_field)


def check_rtl(header):
    """Compare the register map's decode constants with the header."""
    rtl = ROOT / "rtl" / "regs" / "clm_regs_pkg.sv"
    print("test_regs_header: parsing %s" % rtl.relative_to(ROOT))
    text = rtl.read_text()
    consts = {m.group(1): int(m.group(2), 16) for m in
              re.finditer(r"localparam logic \[[^\]]+\] (\w+) = \d+'h([0-9A-Fa-f_]+);", text)}
    bad = 0

    def same(what, got, want):
        nonlocal bad
        if got != want:
            bad += 1
            print("  mismatch: %s is %s in the RTL, %s in the header" % (what, got, want))

    addresses = {k[len("ADDR_"):]: v for k, v in consts.items() if k.startswith("ADDR_")}
    plain = {k[len("CLM_REG_"):]: v for k, v in header.items() if k.startswith("CLM_REG_")}
    same("register names", sorted(set(addresses) - {"RING_BASE", "CNT_AC_BASE", "CNT_STA_BASE"}),
         sorted(plain))
    for name, value in plain.items():
        same("ADDR_" + name, addresses.get(name), value)
    same("ADDR_RING_BASE", addresses.get("RING_BASE"), header_macro("CLM_REG_RING_HOST_INDEX", 0))
    same("ADDR_CNT_AC_BASE", addresses.get("CNT_AC_BASE"), header_macro("CLM_REG_CNT_TXOP_WON", 0))
    same("ADDR_CNT_STA_BASE", addresses.get("CNT_STA_BASE"), header_macro("CLM_REG_CNT_STA_TX_MPDUS", 0))
    sta_stride = int(re.search(r"CNT_STA_STRIDE = (\d+);", text).group(1))
    same("CNT_STA_STRIDE", sta_stride,
         header_macro("CLM_REG_CNT_STA_TX_MPDUS", 1) - header_macro("CLM_REG_CNT_STA_TX_MPDUS", 0))
    stride = int(re.search(r"RING_STRIDE = (\d+);", text).group(1))
    same("RING_STRIDE", stride, header_macro("CLM_REG_RING_HOST_INDEX", 1) - header_macro("CLM_REG_RING_HOST_INDEX", 0))
    same("ID_VALUE", consts.get("ID_VALUE"), header["CLM_ID_VALUE"])
    same("VERSION_VALUE", consts.get("VERSION_VALUE"), header["CLM_VERSION_VALUE"])
    resets = {k[len("RESET_"):]: v for k, v in consts.items() if k.startswith("RESET_")}
    for name, value in resets.items():
        same("RESET_" + name, value, header.get("CLM_RESET_" + name))
    for key, value in header.items():
        if key.startswith("CLM_RESET_") and value != 0:
            same(key, resets.get(key[len("CLM_RESET_"):]), value)
    bits = {m.group(1): int(m.group(2)) for m in
            re.finditer(r"localparam int unsigned IRQ_(\w+) = (\d+);", text)}
    for key, value in header.items():
        if key.startswith("CLM_IRQ_") and key[len("CLM_IRQ_"):] in bits:
            same(key, 1 << bits[key[len("CLM_IRQ_"):]], value)
    print("test_regs_header: %d addresses, %d reset values and %d interrupt bits compared with the RTL"
          % (len(addresses), len(resets), len(bits) - 1))
    return bad


if __name__ == "__main__":
    main()
