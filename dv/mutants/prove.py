#!/usr/bin/env python3
"""Equivalence proofs of waived mutants"""

import argparse
import shutil
import subprocess
import sys
from pathlib import Path

TABLE_COLUMNS = ["id", "file", "line", "old", "new", "kind", "operator", "tests", "status"]
PACKAGE = Path("rtl/common/bhr_pkg.sv")

# Registers of the two designs are matched by name, so a partition between matched registers is
# combinational and a proof of depth 1 covers every cycle
CONFIG = """\
[gold]
read_slang {gold} --top {top}
prep -top {top}

[gate]
read_slang {gate} --top {top}
prep -top {top}

[strategy sat]
use sat
depth 1
"""


def read_table(path):
    rows = []
    for text in Path(path).read_text().split("\n"):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if fields != TABLE_COLUMNS and len(fields) == len(TABLE_COLUMNS):
            rows.append(dict(zip(TABLE_COLUMNS, fields)))
    return rows


def unit_sources(path):
    """The package and the design files of the mutated file's unit, in file list order."""
    unit = Path(path).parts[1]
    file_list = Path("rtl") / unit / f"{unit}.f"
    sources = [PACKAGE]
    for text in file_list.read_text().split("\n"):
        entry = text.strip()
        if entry.endswith(".sv") and not entry.endswith("_chk.sv") and Path(entry) != PACKAGE:
            sources.append(Path(entry))
    return sources


def prove(row, out):
    folder = out / row["id"]
    if folder.exists():
        shutil.rmtree(folder)
    (folder / "gold").mkdir(parents=True)
    (folder / "gate").mkdir()
    sources = unit_sources(row["file"])
    for source in sources:
        shutil.copy2(source, folder / "gold" / source.name)
        shutil.copy2(source, folder / "gate" / source.name)

    # Apply the row to the gate copy
    target = folder / "gate" / Path(row["file"]).name
    lines = target.read_text().split("\n")
    number = int(row["line"])
    if lines[number - 1].strip() != row["old"]:
        print(f"prove {row['id']}: line {number} of {row['file']} no longer reads as in the table")
        return False
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    target.write_text("\n".join(lines))

    top = Path(row["file"]).stem
    config = CONFIG.format(gold=" ".join(f"gold/{source.name}" for source in sources),
                           gate=" ".join(f"gate/{source.name}" for source in sources), top=top)
    (folder / f"{row['id']}.eqy").write_text(config)
    print(f"prove {row['id']}: {top} against its mutant, {row['file']}:{number}", flush=True)
    result = subprocess.run(["eqy", "-f", f"{row['id']}.eqy", "-d", "work"], cwd=folder, text=True,
                            capture_output=True)
    (folder / "eqy.log").write_text(result.stdout + result.stderr)
    proved = result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout
    print(f"prove {row['id']}: {'equivalent' if proved else 'NOT proved equivalent'}, "
          f"log {folder / 'eqy.log'}", flush=True)
    return proved


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--out", default="build/mutants/prove")
    parser.add_argument("--ids", nargs="*", help="rows to prove (default every waived row)")
    options = parser.parse_args()

    rows = read_table(options.table)
    if options.ids:
        rows = [row for row in rows if row["id"] in options.ids]
    else:
        rows = [row for row in rows if row["status"].startswith("waived")]
    if not rows:
        print("prove: no waived rows")
        print("0 passed, 0 failed")
        return 0
    out = Path(options.out)
    passed = sum(1 for row in rows if prove(row, out))
    print(f"{passed} passed, {len(rows) - passed} failed")
    return 0 if passed == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
