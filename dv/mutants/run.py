#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test."""
import pathlib
import shutil
import subprocess
import sys
import tempfile

TABLE = pathlib.Path("dv/mutants/mutants.tsv")


def main():
    build = pathlib.Path(sys.argv[1]).resolve()
    units = set(sys.argv[2:])
    rows = [line.split("\t") for line in TABLE.read_text().splitlines()[1:] if line.strip()]
    killed = survived = invalid = 0
    for ident, unit, path, number, kind, old, new, test in rows:
        if units and unit not in units:
            continue
        work = pathlib.Path(tempfile.mkdtemp(prefix=f"mut_{ident}_", dir=build))
        for part in ("rtl", "dv", "Makefile"):
            src = pathlib.Path(part)
            (shutil.copytree if src.is_dir() else shutil.copy)(src, work / part)
        target = work / path
        lines = target.read_text().splitlines(keepends=True)
        line = lines[int(number) - 1]
        if line.strip() != old:
            print(f"mutant {ident}: line {path}:{number} no longer matches, row must leave the table")
            invalid += 1
            continue
        lines[int(number) - 1] = line.replace(old, new)
        target.write_text("".join(lines))
        result = subprocess.run(
            ["dv/scripts/run_one.sh", "build", test], cwd=work, capture_output=True, text=True
        )
        verdict = result.stdout.strip().splitlines()[-1] if result.stdout.strip() else "FAIL (no output)"
        if "(build" in verdict or "vector generator" in verdict:
            print(f"mutant {ident}: does not build, row must leave the table ({verdict})")
            invalid += 1
        elif verdict.startswith("FAIL"):
            print(f"mutant {ident}: killed by {test}")
            killed += 1
        else:
            print(f"mutant {ident}: SURVIVED {test} ({kind}) {path}:{number}")
            survived += 1
        shutil.rmtree(work, ignore_errors=True)
    print(f"mutants: {killed} killed, {survived} survived, {invalid} invalid")
    sys.exit(1 if survived or invalid else 0)


if __name__ == "__main__":
    main()
