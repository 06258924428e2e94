#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test."""
import os
import pathlib
import shutil
import subprocess
import sys
import tempfile
import time
from concurrent.futures import ThreadPoolExecutor

TABLE = pathlib.Path("dv/mutants/mutants.tsv")
WAIVERS = pathlib.Path("dv/mutants/waivers.tsv")
EQUIVALENT = pathlib.Path("dv/mutants/equivalent.tsv")


def line_matches(row):
    """Check that the row's line still holds its old text."""
    ident, unit, path, number, kind, old, new, test = row
    lines = pathlib.Path(path).read_text().splitlines()
    return int(number) <= len(lines) and lines[int(number) - 1].strip() == old


def run_mutant(build, row):
    """Apply one mutant to a copy of the tree and run its test."""
    ident, unit, path, number, kind, old, new, test = row
    if not line_matches(row):
        return "invalid", f"mutant {ident}: line {path}:{number} no longer matches, row must leave the table"
    work = pathlib.Path(tempfile.mkdtemp(prefix=f"mut_{ident}_", dir=build))
    try:
        for part in ("rtl", "dv", "doc", "sw", "Makefile"):
            src = pathlib.Path(part)
            (shutil.copytree if src.is_dir() else shutil.copy)(src, work / part)
        target = work / path
        lines = target.read_text().splitlines(keepends=True)
        lines[int(number) - 1] = lines[int(number) - 1].replace(old, new)
        target.write_text("".join(lines))
        # Time the build and run of the row, CPU summed over every process it waits for
        start = time.monotonic()
        log = work / "run_one.out"
        with open(log, "w") as out:
            # A bench stops at its first error here, because any error kills the mutant
            child = subprocess.Popen(["dv/scripts/run_one.sh", "build", test], cwd=work, stdout=out,
                                     stderr=subprocess.STDOUT, env=dict(os.environ, STOP_ON_ERROR="1"))
            _, status, usage = os.wait4(child.pid, 0)
            child.returncode = os.waitstatus_to_exitcode(status)
        cost = f"{time.monotonic() - start:.0f} s, {usage.ru_utime + usage.ru_stime:.0f} CPU-s"
        stdout = log.read_text()
        verdict = stdout.strip().splitlines()[-1] if stdout.strip() else "FAIL (no output)"
        if "(build" in verdict or "vector generator" in verdict:
            return "invalid", f"mutant {ident}: does not build, row must leave the table ({verdict}, {cost})"
        if verdict.startswith("FAIL"):
            return "killed", f"mutant {ident}: killed by {test} ({cost})"
        return "survived", f"mutant {ident}: SURVIVED {test} ({kind}) {path}:{number} ({cost})"
    finally:
        shutil.rmtree(work, ignore_errors=True)


def main():
    build = pathlib.Path(sys.argv[1]).resolve()
    build.mkdir(parents=True, exist_ok=True)
    jobs = int(sys.argv[2])
    units = set(sys.argv[3:])
    rows = [line.split("\t") for line in TABLE.read_text().splitlines()[1:] if line.strip()]
    rows = [row for row in rows if not units or row[1] in units]
    waived = {line.split("\t")[0] for line in WAIVERS.read_text().splitlines()[1:] if line.strip()}
    if len(waived) > 2:
        print("mutants: more than two waivers")
        sys.exit(1)
    proofs = dict(line.split("\t")[:2] for line in EQUIVALENT.read_text().splitlines()[1:] if line.strip())
    counts = {"killed": 0, "survived": 0, "invalid": 0, "waived": 0, "proved": 0}

    # Settle rows with an equivalence proof or a waiver without simulating them. The proof
    # decides the first, and the second is a survivor by its waiver, so a run adds nothing.
    decided = [row for row in rows if row[0] in proofs or row[0] in waived]
    rows = [row for row in rows if row not in decided]
    for row in decided:
        ident, path, number = row[0], row[2], row[3]
        if not line_matches(row):
            print(f"mutant {ident}: line {path}:{number} no longer matches, row must leave the table", flush=True)
            counts["invalid"] += 1
        elif ident in proofs:
            proof = subprocess.run(["yosys", "-q", "-s", proofs[ident]], capture_output=True, text=True)
            if proof.returncode == 0:
                print(f"mutant {ident}: not simulated, proved equivalent by {proofs[ident]}", flush=True)
                counts["proved"] += 1
            else:
                print(f"mutant {ident}: equivalence proof {proofs[ident]} failed", flush=True)
                counts["survived"] += 1
        else:
            print(f"mutant {ident}: not simulated, waived in dv/mutants/waivers.tsv", flush=True)
            counts["waived"] += 1

    with ThreadPoolExecutor(max_workers=jobs) as pool:
        for row, (outcome, message) in zip(rows, pool.map(lambda row: run_mutant(build, row), rows)):
            print(message, flush=True)
            counts[outcome] += 1
    print(f"mutants: {counts['killed']} killed, {counts['survived']} survived, "
          f"{counts['proved']} proved equivalent, {counts['waived']} waived, {counts['invalid']} invalid")
    sys.exit(1 if counts["survived"] or counts["invalid"] else 0)


if __name__ == "__main__":
    main()
