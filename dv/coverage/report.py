#!/usr/bin/env python3
"""Coverage report and check"""
import pathlib
import re
import subprocess
import sys
from collections import defaultdict

LIMIT = 90.0
EXCLUSIONS = pathlib.Path("dv/coverage/exclusions.tsv")
KNOWN = pathlib.Path("dv/known_failures.txt")
CHECKERS = pathlib.Path("dv/chk")
COVER_RE = re.compile(r"(?:\b(\w+)\s*:\s*)?\b(?P<cover>cover)\s+property\b")
LINES_RE = re.compile(r"^(\d+)(?:-(\d+))?$")

errors = []


def error(message):
    print(f"coverage: ERROR {message}", flush=True)
    errors.append(message)


def read_known():
    if not KNOWN.exists():
        return set()
    return {line.split()[0] for line in KNOWN.read_text().splitlines() if line.strip() and not line.startswith("#")}


def measured(name):
    """Unit benches and the top-level tests of both builds run instrumented."""
    if name.startswith(("top_small_", "top_large_")):
        return True
    return not name.startswith(("py_", "top_", "loop_"))


def collect(build, known):
    """Find the data file of every measured test in the last results."""
    results = build / "results.txt"
    if not results.exists():
        error(f"no {results}, run make test COVERAGE=1 first")
        return []
    files = []
    plain = 0
    for line in results.read_text().splitlines():
        words = line.split()
        if len(words) < 2 or words[0] not in ("PASS", "FAIL"):
            error(f"cannot parse result line: {line!r}")
            continue
        name = words[1]
        if not measured(name):
            plain += 1
            continue
        data = build / name / "coverage.dat"
        if data.exists():
            print(f"coverage: data from {name}")
            files.append(data)
        elif name in known:
            print(f"coverage: no data from {name} (known failure)")
        else:
            error(f"no coverage data from {name} ({data}), run make test COVERAGE=1")
    print(f"coverage: {len(files)} measured tests with data, {plain} plain builds and tests not measured")
    return files


def check_format(files):
    """verilator_coverage skips lines it cannot read, so check each input first."""
    for data in files:
        with data.open("rb") as handle:
            for number, line in enumerate(handle, 1):
                if number == 1 and line.startswith(b"# SystemC::Coverage"):
                    continue
                head, _, count = line.rstrip(b"\n").rpartition(b"' ")
                if not head.startswith(b"C '") or not count.isdigit():
                    error(f"cannot parse {data}:{number}: {line[:120]!r}")
                    break


def merge(build, files):
    out = build / "coverage"
    out.mkdir(parents=True, exist_ok=True)
    merged = out / "merged.dat"
    merged.unlink(missing_ok=True)
    print(f"coverage: merging {len(files)} data files with verilator_coverage", flush=True)
    try:
        result = subprocess.run(
            ["verilator_coverage", "--write", str(merged)] + [str(f) for f in files], capture_output=True, text=True
        )
    except FileNotFoundError:
        error("verilator_coverage not found")
        return None
    if result.returncode != 0 or not merged.exists():
        error(f"verilator_coverage failed: {result.stderr.strip()[-400:]}")
        return None
    return merged


def parse(merged):
    """Read every point of the merged file as a dict of its keys and a count."""
    points = []
    for number, line in enumerate(merged.read_text(errors="replace").splitlines(), 1):
        if number == 1 and line.startswith("# SystemC::Coverage"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            error(f"cannot parse {merged}:{number}: {line[:120]!r}")
            continue
        keys = {}
        for field in match.group(1).split("\x01"):
            if not field:
                continue
            if "\x02" not in field:
                error(f"cannot parse key in {merged}:{number}: {field!r}")
                break
            key, value = field.split("\x02", 1)
            keys[key] = value
        else:
            if not all(k in keys for k in ("f", "l", "t")):
                error(f"point without file, line or type at {merged}:{number}")
                continue
            keys["count"] = int(match.group(2))
            points.append(keys)
    return points


def read_exclusions():
    """Each row names a file, a line or line range, and the reason."""
    rows = []
    if not EXCLUSIONS.exists():
        error(f"no {EXCLUSIONS}")
        return rows
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        match = LINES_RE.match(fields[1].strip()) if len(fields) >= 3 else None
        if not match or not fields[2].strip():
            error(f"cannot parse {EXCLUSIONS}:{number}, want file, lines and reason separated by tabs")
            continue
        first = int(match.group(1))
        last = int(match.group(2) or first)
        rows.append({"file": fields[0].strip(), "first": first, "last": last, "reason": fields[2].strip(),
                     "where": f"{EXCLUSIONS}:{number}", "used": 0})
    return rows


def excluded(rows, path, line):
    for row in rows:
        if row["file"] == path and row["first"] <= line <= row["last"]:
            row["used"] += 1
            return True
    return False


def span(point):
    """Source lines of one point, from its S key or its own line."""
    match = LINES_RE.match(point.get("S", ""))
    if not match:
        return [int(point["l"])]
    first = int(match.group(1))
    return range(first, int(match.group(2) or first) + 1)


def relative(path):
    """Source path from the repository root, as the file lists give it."""
    path = path[2:] if path.startswith("./") else path
    if path.startswith("/"):
        try:
            path = str(pathlib.Path(path).resolve().relative_to(pathlib.Path.cwd().resolve()))
        except ValueError:
            pass
    return path


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "rtl"


def code_figures(points, rows):
    """Lines and branches per unit, merged over instances, builds and tests."""
    lines = defaultdict(int)
    branches = defaultdict(int)
    for point in points:
        path = relative(point["f"])
        if not path.startswith("rtl/") or point["t"] not in ("line", "branch"):
            continue
        for line in span(point):
            if not excluded(rows, path, line):
                lines[path, line] = max(lines[path, line], point["count"])
        # Verilator files case items, elsif chains and some if arms as line points
        arm = point["t"] == "branch" or point.get("o") in ("if", "else", "elsif", "case")
        if arm and not excluded(rows, path, int(point["l"])):
            key = (path, int(point["l"]), point.get("n"), point.get("o"))
            branches[key] = max(branches[key], point["count"])
    figures = defaultdict(lambda: [0, 0, 0, 0])
    for (path, _), count in lines.items():
        figures[unit_of(path)][0] += count > 0
        figures[unit_of(path)][1] += 1
    for (path, *_), count in branches.items():
        figures[unit_of(path)][2] += count > 0
        figures[unit_of(path)][3] += 1
    return figures, lines, branches


def write_misses(build, lines, branches):
    missed = build / "coverage" / "missed.txt"
    with missed.open("w") as out:
        for path, line in sorted(k for k, v in lines.items() if v == 0):
            out.write(f"line\t{path}:{line}\n")
        for path, line, column, kind in sorted(k for k, v in branches.items() if v == 0):
            out.write(f"branch\t{path}:{line}:{column}\t{kind}\n")
    print(f"coverage: missed lines and branches listed in {missed}")


def source_covers():
    """Every cover property of the checkers, as (file, line, label)."""
    covers = []
    for path in sorted(CHECKERS.glob("*.sv")):
        text = re.sub(r"//[^\n]*", "", path.read_text())
        for match in COVER_RE.finditer(text):
            line = text.count("\n", 0, match.start("cover")) + 1
            covers.append((str(path), line, match.group(1)))
    return covers


def cover_name(path, line, label):
    return label if label else f"{pathlib.Path(path).stem}_{line}"


def cover_figures(points):
    """Hits of each cover point by checker and label, since two checkers may share a label."""
    hits = defaultdict(int)
    for point in points:
        if point["t"] != "user":
            continue
        label = point.get("o", "")
        label = "" if label == "cover" else label
        path = relative(point["f"])
        hits[path, cover_name(path, int(point["l"]), label)] += point["count"]
    keys = [(path, cover_name(path, line, label)) for path, line, label in source_covers()]
    keys += [key for key in hits if key not in keys]
    shared = defaultdict(int)
    for _, name in keys:
        shared[name] += 1
    table = {}
    for path, name in keys:
        shown = name if shared[name] == 1 else f"{pathlib.Path(path).stem}.{name}"
        table[shown] = hits.get((path, name))
    return table


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    build = pathlib.Path(sys.argv[1] if len(sys.argv) > 1 else "build")
    known = read_known()
    files = collect(build, known)
    print(f"coverage: checking {len(files)} data files", flush=True)
    check_format(files)
    merged = merge(build, files) if files else None
    if merged is None:
        error("no coverage data to report")
        sys.exit(1)
    points = parse(merged)
    rows = read_exclusions()

    # Report lines and branches per unit
    figures, lines, branches = code_figures(points, rows)
    if not figures:
        error("no RTL points in the data")
    misses = []
    print(f"{'unit':<14} {'lines':>15} {'line %':>7} {'branches':>15} {'branch %':>8}")
    total = [0, 0, 0, 0]
    for unit in sorted(figures):
        line_hit, line_all, branch_hit, branch_all = figures[unit]
        total = [a + b for a, b in zip(total, figures[unit])]
        print(f"{unit:<14} {f'{line_hit}/{line_all}':>15} {percent(line_hit, line_all):>7.1f} "
              f"{f'{branch_hit}/{branch_all}':>15} {percent(branch_hit, branch_all):>8.1f}")
        misses += [(f"coverage_line_{unit}", percent(line_hit, line_all)),
                   (f"coverage_branch_{unit}", percent(branch_hit, branch_all))]
    print(f"{'total':<14} {f'{total[0]}/{total[1]}':>15} {percent(total[0], total[1]):>7.1f} "
          f"{f'{total[2]}/{total[3]}':>15} {percent(total[2], total[3]):>8.1f}")
    misses += [("coverage_line_total", percent(total[0], total[1])),
               ("coverage_branch_total", percent(total[2], total[3]))]
    write_misses(build, lines, branches)

    # Check that each exclusion still matches code
    for row in rows:
        if not row["used"]:
            error(f"exclusion {row['where']} ({row['file']}:{row['first']}) matches no point")

    # List the cover points
    print(f"{'cover point':<48} {'hits':>10}")
    covers = cover_figures(points)
    for name, count in sorted(covers.items()):
        print(f"{name:<48} {'not built' if count is None else count:>10}")
    missed = [name for name, figure in misses if figure < LIMIT]
    missed += [f"coverage_cover_{name}" for name, count in covers.items() if not count]

    # Check the figures against the limit and the known failures
    failed = 0
    for name in missed:
        if name in known:
            print(f"coverage: KNOWN {name}")
        else:
            print(f"coverage: FAIL {name}")
            failed += 1
    for name in sorted(n for n in known if n.startswith("coverage_") and n not in missed):
        print(f"coverage: {name} is met, take it out of {KNOWN}")
    print(f"coverage: {len(missed) - failed} known misses, {failed} new misses, {len(errors)} errors")
    sys.exit(1 if failed or errors else 0)


if __name__ == "__main__":
    main()
