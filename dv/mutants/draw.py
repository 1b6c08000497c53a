#!/usr/bin/env python3
"""Draw the mutant table: 30 one-line faults across the units, half in control logic.

The lines are drawn once with shuf on a fixed random source; each line takes the
first operator of OPERATORS that changes it. Later draws only append rows.
"""
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
UNITS = ["setup", "bin", "list", "walk", "rast", "order", "tile", "axi"]
TESTS = {"setup": "unit_setup", "order": "unit_order", "tile": "unit_tile"}
EXTRA = {"setup": ["tn_mul18.v"], "order": ["tn_blend.v"], "tile": ["tn_zs_test.v"]}
PER_CLASS = 15
HIGHEST_DRAWN = 43

# (name, pattern, replacement), applied to the code part of the line
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("ge_to_gt", r">=", ">"),
    ("lt_to_le", r"(?<![<])<(?![<=])", "<="),
    ("drop_not", r"!(?!=)", ""),
    ("plus_to_minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus_to_plus", r"(?<![-])-(?![-:>])", "+"),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("bit_and_to_or", r"(?<![&])&(?![&])", "|"),
    ("xor_to_or", r"\^", "|"),
]

CONTROL = re.compile(r"\b(if|case|valid|ready|state|busy|full|empty|last|done|grant|pending|count)\b")
DECL = re.compile(r"^\s*(input|output|wire|reg|localparam|parameter|module|endmodule|genvar|integer|`include|//)")


def mutate(code, pattern, replacement):
    """Apply the operator at its first match outside bit selects and replications."""
    for match in re.finditer(pattern, code):
        before = code[:match.start()]
        if before.count("[") > before.count("]") or before.count("{") > before.count("}"):
            continue
        return code[:match.start()] + re.sub(pattern, replacement, match.group(0)) + code[match.end():]
    return None


def candidates(unit):
    rows = []
    paths = sorted((ROOT / "rtl").glob(f"tn_{unit}*.v")) + [ROOT / "rtl" / name for name in EXTRA.get(unit, [])]
    for path in paths:
        for number, text in enumerate(path.read_text().splitlines(), 1):
            code = text.split("//")[0]
            if not code.strip() or DECL.match(text) or "assert" in code:
                continue
            if "rst_n" in code:
                continue
            for name, pattern, replacement in OPERATORS:
                new_code = mutate(code, pattern, replacement)
                if new_code is not None:
                    new = new_code + (text[len(code):] if "//" in text else "")
                    kind = "control" if CONTROL.search(code) else "data"
                    rows.append((unit, path.relative_to(ROOT), number, kind, name, text, new))
                    break
    return rows


def shuffled(lines, seed):
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"], capture_output=True).stdout
    source_file = ROOT / "build/mutants/random_source"
    source_file.parent.mkdir(parents=True, exist_ok=True)
    source_file.write_bytes(source)
    out = subprocess.run(["shuf", f"--random-source={source_file}"],
                         input="\n".join(lines), capture_output=True, text=True, check=True)
    return out.stdout.splitlines()


def existing_rows():
    if not TABLE.exists():
        return []
    lines = [line for line in TABLE.read_text().splitlines() if not line.startswith("#")]
    return [line.split("\t") for line in lines[1:] if line.strip()]


def main():
    if TABLE.exists() and "--append" not in sys.argv:
        sys.exit("mutants.tsv exists; rows are only appended (--append)")
    rows = existing_rows()
    taken = {(row[2], row[6]) for row in rows}
    wanted = {"control": PER_CLASS - sum(row[4] == "control" for row in rows),
              "data": PER_CLASS - sum(row[4] == "data" for row in rows)}
    pool = [row for unit in UNITS for row in candidates(unit)
            if (str(row[1]), row[5].strip()) not in taken]
    keyed = {f"{i:05d}": row for i, row in enumerate(pool)}
    chosen = []
    for kind in ("control", "data"):
        if wanted[kind] <= 0:
            continue
        keys = [k for k, row in keyed.items() if row[3] == kind]
        picked, units_seen = [], {}
        seed = (20261220 if kind == "control" else 20261221) + len(rows)
        for key in shuffled(keys, seed):
            unit = keyed[key][0]
            # spread the draw so that no unit takes more than a quarter
            if units_seen.get(unit, 0) >= PER_CLASS // 4 + 1:
                continue
            units_seen[unit] = units_seen.get(unit, 0) + 1
            if len(picked) >= wanted[kind]:
                break
            picked.append(keyed[key])
        chosen += picked
    # numbers are never reused, so a new row starts after every row ever drawn
    start = 1 + max([int(row[0][1:]) for row in rows] + [HIGHEST_DRAWN])
    with TABLE.open("a") as table:
        if start == 1:
            table.write("id\tunit\tfile\tline\tclass\toperator\told\tnew\ttest\n")
        for offset, (unit, path, number, kind, name, old, new) in enumerate(chosen):
            test = TESTS.get(unit, "top")
            table.write(f"M{start + offset:02d}\t{unit}\t{path}\t{number}\t{kind}\t{name}\t"
                        f"{old.strip()}\t{new.strip()}\t{test}\n")


if __name__ == "__main__":
    main()
