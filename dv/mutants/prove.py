#!/usr/bin/env python3
"""Equivalence proofs of mutants"""

import argparse
import re
import shutil
import subprocess
import sys
from pathlib import Path

TABLE_COLUMNS = ["id", "file", "line", "old", "new", "kind", "operator", "tests", "status"]
PACKAGE = Path("rtl/common/bhr_pkg.sv")
HARNESSES = Path("dv/mutants/harness")
# Partitions proved at a time
JOBS = 2

# Registers of the two designs are matched by name, so a partition between matched registers is
# combinational and a proof of depth 1 covers every cycle. Modules of other units are black boxes,
# the same in both designs, whose inputs are proved equal. The partitions of a module are proved
# together, because a solver run for each bit takes hours on a large unit, and by SMT induction,
# which finishes on the scheduler's step issue where the SAT strategy does not.
CONFIG = """\
[gold]
read_slang {gold} --top {top} {blackboxes}
prep -top {top}

[gate]
read_slang {gate} --top {top} {blackboxes}
prep -top {top}

[collect *]
group *

[strategy smt]
use sby
engine smtbmc yices
depth 1
timeout 600
"""



def find_line(lines, row):
    """The drawn line, or where edits above it moved it: the line with its text nearest to the drawn
    number, if no other line with that text is as near. None when the line is gone."""
    drawn = int(row["line"])
    if drawn <= len(lines) and lines[drawn - 1].strip() == row["old"]:
        return drawn
    matches = sorted((abs(index + 1 - drawn), index + 1) for index, text in enumerate(lines)
                     if text.strip() == row["old"])
    if not matches or (len(matches) > 1 and matches[0][0] == matches[1][0]):
        return None
    return matches[0][1]

def read_table(path):
    rows = []
    for text in Path(path).read_text().split("\n"):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if fields != TABLE_COLUMNS and len(fields) == len(TABLE_COLUMNS):
            rows.append(dict(zip(TABLE_COLUMNS, fields)))
    return rows


def expand(file_list):
    """Source files of a file list, following its -f lines."""
    sources = []
    for text in Path(file_list).read_text().split("\n"):
        entry = text.strip()
        if entry.startswith("-f "):
            sources += [source for source in expand(entry[3:].strip()) if source not in sources]
        elif entry.endswith(".sv") and Path(entry) not in sources:
            sources.append(Path(entry))
    return sources


def unit_sources(path):
    """The design files that the mutated file's unit needs, in file list order, and the top.

    The unit's lint file list brings in the units below it. A module with interface ports cannot be
    the top of the proof, so the unit's lint harness, which flattens them into ports, stands in.
    """
    unit = Path(path).parts[1]
    lint_list = Path("dv") / unit / f"{unit}_lint.f"
    file_list = lint_list if lint_list.exists() else Path("rtl") / unit / f"{unit}.f"
    sources = [PACKAGE]
    for source in expand(file_list):
        if not source.name.endswith("_chk.sv") and source != PACKAGE and source.parts[0] != "dv":
            sources.append(source)
    top = Path(path).stem
    header = Path(path).read_text().split(");", 1)[0]
    if re.search(r"\bbhr_\w+_if\.\w+", header):
        # A harness of the module itself keeps the proof small; the unit's lint harness will do
        own = HARNESSES / f"{top}_proof.sv"
        harness = [own] if own.exists() else [source for source in expand(file_list)
                                               if source.parts[0] == "dv"]
        if not harness:
            return sources, None
        sources.append(harness[0])
        top = harness[0].stem
    return sources, top


def prove(row, out):
    folder = out / row["id"]
    if folder.exists():
        shutil.rmtree(folder)
    (folder / "gold").mkdir(parents=True)
    (folder / "gate").mkdir()
    sources, top = unit_sources(row["file"])
    if top is None:
        print(f"prove {row['id']}: {row['file']} has interface ports and its unit no lint harness")
        return False
    for source in sources:
        shutil.copy2(source, folder / "gold" / source.name)
        shutil.copy2(source, folder / "gate" / source.name)

    # Apply the row to the gate copy
    target = folder / "gate" / Path(row["file"]).name
    lines = target.read_text().split("\n")
    number = find_line(lines, row)
    if number is None:
        print(f"prove {row['id']}: line {row['line']} of {row['file']} no longer reads as in the table")
        return False
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    target.write_text("\n".join(lines))

    # Keep the unit and the harness, black-box the other units. A black box takes the port widths of
    # its default parameters, which would cut off the ports of a wider instance, so only modules
    # without parameters (the FP32 library among them) become black boxes.
    unit_folder = Path(row["file"]).parent
    modules = []
    for source in sources:
        if source.parent == unit_folder or source.parts[0] == "dv":
            continue
        for match in re.finditer(r"^\s*module\s+(\w+)(.*?)\);", source.read_text(), re.M | re.S):
            if not re.search(r"(?<!local)parameter\b", match.group(2)):
                modules.append(match.group(1))
    blackboxes = " ".join(f"--blackboxed-module {name}" for name in modules)
    config = CONFIG.format(gold=" ".join(f"gold/{source.name}" for source in sources),
                           gate=" ".join(f"gate/{source.name}" for source in sources), top=top,
                           blackboxes=blackboxes)
    (folder / f"{row['id']}.eqy").write_text(config)
    print(f"prove {row['id']}: {top} against its mutant, {row['file']}:{number}", flush=True)
    result = subprocess.run(["eqy", "-j", str(JOBS), "-f", f"{row['id']}.eqy", "-d", "work"], cwd=folder,
                            text=True, capture_output=True)
    (folder / "eqy.log").write_text(result.stdout + result.stderr)
    proved = result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout
    if "Resizing cell port" in result.stdout:
        print(f"prove {row['id']}: a black box resized the ports of an instance, so the proof does not count")
        proved = False
    print(f"prove {row['id']}: {'equivalent' if proved else 'NOT proved equivalent'}, "
          f"log {folder / 'eqy.log'}", flush=True)
    return proved


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--out", default="build/mutants/prove")
    parser.add_argument("--ids", nargs="*", help="rows to prove (default every equivalent row)")
    options = parser.parse_args()

    rows = read_table(options.table)
    if options.ids:
        rows = [row for row in rows if row["id"] in options.ids]
    else:
        rows = [row for row in rows if row["status"].startswith("equivalent")]
    if not rows:
        print("prove: no equivalent rows")
        print("0 passed, 0 failed")
        return 0
    out = Path(options.out)
    passed = sum(1 for row in rows if prove(row, out))
    print(f"{passed} passed, {len(rows) - passed} failed")
    return 0 if passed == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
