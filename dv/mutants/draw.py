#!/usr/bin/env python3
"""Draw mutant lines of one unit with shuf and append them to the table.

Usage: draw.py UNIT COUNT SEED TEST [control|data|any]. TEST "auto" names the
test after the mutated file.
"""
import pathlib
import re
import subprocess
import sys

TABLE = pathlib.Path("dv/mutants/mutants.tsv")
HEADER = "id\tunit\tfile\tline\tclass\told\tnew\ttest\n"

# Fixed operator list, tried in this order on the drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    ("<=", "<"),  # only outside assignments, see below
    (">=", ">"),
    (" < ", " <= "),
    (" > ", " >= "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " & "),
    ("!", ""),
    ("~", ""),
]
CONTROL = re.compile(r"\b(if|case|default)\b|valid|ready|state|enable|grant|busy|full|empty|push|pop|_req|hit|take|done|start|last|count")
SKIP = re.compile(r"^\s*(//|import|module|endmodule|input|output|localparam|parameter|typedef|`|logic\s+\w+\s*;)")


def mutate(text):
    """Return the first operator change that applies to a code line."""
    code = text.split("//")[0]
    for old, new in OPERATORS:
        if old == "<=" and re.search(r"^\s*\w[\w\[\]\.:]*\s*<=", code):
            continue
        if old == "!" and "!=" in code:
            continue
        if old in code:
            idx = text.index(old)
            return old, text[:idx] + new + text[idx + len(old):]
    return None


def main():
    unit, count, seed, test = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
    wanted = sys.argv[5] if len(sys.argv) > 5 else "any"
    files = sorted(pathlib.Path(f"rtl/{unit}").glob("*.sv"))
    candidates = []
    for path in files:
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if SKIP.match(text) or not text.strip():
                continue
            kind = "control" if CONTROL.search(text) else "data"
            if mutate(text) and wanted in ("any", kind):
                candidates.append(f"{path}:{number}")
    print(f"draw: {unit} has {len(candidates)} candidate lines")
    source = pathlib.Path(f"/tmp/mutant_seed_{seed}")
    source.write_text((seed + "\n") * 100000)
    drawn = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(candidates), capture_output=True, text=True, check=True,
    ).stdout.split()
    if not TABLE.exists():
        TABLE.write_text(HEADER)
    rows = TABLE.read_text().splitlines()[1:]
    next_id = len(rows) + 1
    with TABLE.open("a") as table:
        for item in drawn:
            path, number = item.rsplit(":", 1)
            text = pathlib.Path(path).read_text().splitlines()[int(number) - 1]
            old_op, new_text = mutate(text)
            kind = "control" if CONTROL.search(text) else "data"
            target = pathlib.Path(path).stem if test == "auto" else test
            table.write(f"M{next_id:02d}\t{unit}\t{path}\t{number}\t{kind}\t{text.strip()}\t{new_text.strip()}\t{target}\n")
            print(f"draw: M{next_id:02d} {path}:{number} {kind}")
            next_id += 1


if __name__ == "__main__":
    main()
