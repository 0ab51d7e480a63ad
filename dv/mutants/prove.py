#!/usr/bin/env python3
"""Equivalence proofs of mutants"""

import argparse
import hashlib
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

TABLE_COLUMNS = ["id", "file", "line", "old", "new", "kind", "operator", "tests", "status"]
PACKAGE = Path("rtl/common/bhr_pkg.sv")
HARNESSES = Path("dv/mutants/harness")
# Partitions proved at a time, on the cores that this process may use
JOBS = len(os.sched_getaffinity(0))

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

# The same register-matched proof with the equivalence passes of Yosys, for a design on which eqy
# stops with an internal error of the tool. Every module but the mutated one and its harness becomes a
# black box at its elaborated widths. The passes merge the two copies of each black box, so its inputs
# are proved equal and its outputs are shared, and only the mutated module's own logic is compared.
EQUIV_SCRIPT = """\
read_slang {gold} --top {top} --best-effort-hierarchy {blackboxes}
prep -top {top}
blackbox * {top} %d {module} %d {module}$* %d
flatten
memory_map
opt_clean
rename {top} gold
design -stash gold
read_slang {gate} --top {top} --best-effort-hierarchy {blackboxes}
prep -top {top}
blackbox * {top} %d {module} %d {module}$* %d
flatten
memory_map
opt_clean
rename {top} gate
design -copy-from gold -as gold gold
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 1
equiv_induct
equiv_status -assert
"""

# A mutant that differs from the design only in states never reached after reset is proved on a
# miter of the two modules, reset in the first cycle, at the sizes of the module's harness. Every
# register of both copies powers up at zero, so that the registers that have no reset start equal in
# both. ABC's dprove matches the registers of the two copies by induction on the reachable states and
# proves what is left, so the proof is not bounded. It answers equivalent, not equivalent or undecided,
# and only the first passes.
MITER_SCRIPT = """\
read_slang {sources} --top {top} {blackboxes}
prep -top {top}
flatten
memory_map
opt -fast
setundef -init -zero
async2sync
setundef -undriven -anyseq
opt -full
techmap
opt -fast
simplemap
dffunmap
aigmap
opt_clean
stat
write_aiger -I -B -zinit miter.aig
"""
# A miter of pipelines whose compared outputs depend only on the inputs of the last PROOF_WINDOW cycles,
# whatever the state, names that window in the harness. dprove gave no answer on the box tester's bracket
# and sort stages within its time, where SAT sweeping of the unrolled window (&cec) proved them.
WINDOW = re.compile(r"^\s*localparam\s+int\s+PROOF_WINDOW\s*=\s*(\d+)\s*;", re.M)
WINDOW_TIMEOUT = 1800
FROM_RESET = "equivalent: from reset"
BY_REGISTERS = "equivalent: register for register"
MACRO_SWITCH = "BHR_USE_MACROS"
CHECKER_TIMEOUT = 1500
RECORD_COLUMNS = ["id", "key", "seconds"]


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
    the top of the proof, so the unit's lint harness, which flattens them into ports, stands in. A
    harness of the module itself, where one exists, stands in for any module, to keep the proof small.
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
    own = HARNESSES / f"{top}_proof.sv"
    if own.exists():
        sources.append(own)
        return sources, own.stem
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


def apply_row(row, target):
    """Write the row's new text over its line in target; the line number, or None when it is gone."""
    lines = target.read_text().split("\n")
    number = find_line(lines, row)
    if number is None:
        return None
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    target.write_text("\n".join(lines))
    return number


def black_boxes(sources, unit_folder):
    """Modules of other units that take no parameters. A black box takes the port widths of its
    default parameters, which would cut off the ports of a wider instance."""
    modules = []
    for source in sources:
        if source.parent == unit_folder or source.parts[0] == "dv":
            continue
        for match in re.finditer(r"^\s*module\s+(\w+)(.*?)\);", source.read_text(), re.M | re.S):
            if not re.search(r"(?<!local)parameter\b", match.group(2)):
                modules.append(match.group(1))
    return " ".join(f"--blackboxed-module {name}" for name in modules)


def proof_key(row, inputs=(), versions=""):
    """SHA-256 of everything a proof of the row reads: the row, the unit's sources and harnesses, the
    prover scripts, the checker's own inputs and the tools' versions."""
    sources, top = unit_sources(row["file"])
    module = Path(row["file"]).stem
    digest = hashlib.sha256()
    for field in ("file", "old", "new", "status"):
        digest.update(f"{field}\t{row[field]}\n".encode())
    digest.update(f"top\t{top}\n".encode())

    # Hash the checker's inputs by content alone, because they lie below the build folder
    named = [(str(path), path) for path in (*sources, HARNESSES / f"{module}_miter.sv")]
    for name, path in [*named, *((f"input {index}", Path(path)) for index, path in enumerate(inputs))]:
        digest.update(f"file\t{name}\t{path.is_file()}\n".encode())
        if path.is_file():
            digest.update(path.read_bytes())
    for script in (CONFIG, EQUIV_SCRIPT, MITER_SCRIPT):
        digest.update(script.encode())
    digest.update(versions.encode())
    return digest.hexdigest()


def tool_versions(checker_versions=""):
    """Versions of the open provers, and of the checker as make gives them."""
    text = checker_versions
    for command in (["yosys", "-V"], ["eqy", "--version"], ["yosys-abc", "-q", "version"]):
        try:
            result = subprocess.run(command, text=True, capture_output=True, timeout=60)
            text += result.stdout + result.stderr
        except (OSError, subprocess.TimeoutExpired):
            text += f"{command[0]} did not run\n"
    return text


def read_record(path):
    """Recorded proofs, by row id: (key, seconds)."""
    record = {}
    if path and Path(path).is_file():
        for text in Path(path).read_text().split("\n"):
            fields = text.split("\t")
            if text.startswith("#") or fields == RECORD_COLUMNS or len(fields) != len(RECORD_COLUMNS):
                continue
            record[fields[0]] = (fields[1], fields[2])
    return record


def write_record(path, record):
    rows = sorted(record.items())
    Path(path).write_text(
        "# Equivalence proofs of mutants, written by dv/mutants/prove.py --record. make mutants takes a\n"
        "# row's proof from here only while the key, a SHA-256 of every file, script and tool version that\n"
        "# the proof reads, is unchanged, and proves the row again otherwise.\n"
        + "\t".join(RECORD_COLUMNS) + "\n"
        + "".join(f"{name}\t{key}\t{seconds}\n" for name, (key, seconds) in rows))


def run_logged(command, folder, log_name, timeout=None):
    """Run a prover in folder and keep its output; None when it ran out of time."""
    try:
        result = subprocess.run(command, cwd=folder, text=True, capture_output=True, timeout=timeout)
    except subprocess.TimeoutExpired as expired:
        (folder / log_name).write_text(f"{expired.stdout or ''}{expired.stderr or ''}\ntimed out\n")
        return None
    (folder / log_name).write_text(result.stdout + result.stderr)
    return result


def prove_checker(row, folder, sources, top, number, checker):
    """The equivalence checker on the mutant's synthesized netlist against the design's reference;
    True, False, or None where it gave no answer or could not run."""
    command = (checker.replace("{folder}", str(folder.resolve())).replace("{top}", top)
               .replace("{sources}", " ".join(source.name for source in sources)))
    print(f"prove {row['id']}: {top} against its mutant with the equivalence checker, "
          f"{row['file']}:{number}", flush=True)
    result = run_logged(["bash", "-c", command], folder, "checker.log", timeout=CHECKER_TIMEOUT)
    if result is None or result.returncode not in (0, 1):
        code = "ran out of time" if result is None else f"exit {result.returncode}"
        print(f"prove {row['id']}: the equivalence checker gave no answer ({code})", flush=True)
        return None
    return result.returncode == 0


def prove_registers(row, folder, sources, top, number, blackboxes):
    """Register-matched proof with eqy, or with the Yosys equivalence passes when eqy errs or runs
    out of time. A row whose status asks for it goes to the equivalence passes at once."""
    gold = " ".join(f"gold/{source.name}" for source in sources)
    gate = " ".join(f"gate/{source.name}" for source in sources)
    if row["status"].startswith(BY_REGISTERS):
        print(f"prove {row['id']}: {top} against its mutant with the Yosys equivalence passes, "
              f"{row['file']}:{number}", flush=True)
        return prove_passes(row, folder, gold, gate, top, blackboxes)
    config = CONFIG.format(gold=gold, gate=gate, top=top, blackboxes=blackboxes)
    (folder / f"{row['id']}.eqy").write_text(config)
    print(f"prove {row['id']}: {top} against its mutant, {row['file']}:{number}", flush=True)
    result = run_logged(["eqy", "-j", str(JOBS), "-f", f"{row['id']}.eqy", "-d", "work"], folder, "eqy.log")
    if result is not None and "Resizing cell port" in result.stdout:
        print(f"prove {row['id']}: a black box resized the ports of an instance, so the proof does not count")
        return False, "eqy.log"
    if result is not None and result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout:
        return True, "eqy.log"

    # Prove again with the equivalence passes where eqy itself failed or ran out of time on a
    # partition, but never where it found a partition unequal
    unproved = re.findall(r"Could not prove equivalence of partition .*: (\w+)", result.stdout) if result else []
    errored = result is not None and "encountered an error" in result.stdout and not unproved
    undecided = bool(unproved) and all(reason == "timeout" for reason in unproved)
    if not (errored or undecided):
        return False, "eqy.log"
    print(f"prove {row['id']}: eqy {'stopped on an error of the tool' if errored else 'ran out of time'}, "
          f"proving with the Yosys equivalence passes", flush=True)
    return prove_passes(row, folder, gold, gate, top, blackboxes)


def prove_passes(row, folder, gold, gate, top, blackboxes):
    """Register-matched proof with the Yosys equivalence passes."""
    (folder / "equiv.ys").write_text(EQUIV_SCRIPT.format(gold=gold, gate=gate, top=top, blackboxes=blackboxes,
                                                         module=Path(row["file"]).stem))
    result = run_logged(["yosys", "-l", "equiv.log", "-q", "equiv.ys"], folder, "equiv.out", timeout=1800)
    if result is None:
        return False, "equiv.log"
    log = (folder / "equiv.log").read_text() if (folder / "equiv.log").exists() else ""
    if "Resizing cell port" in log:
        print(f"prove {row['id']}: a black box resized the ports of an instance, so the proof does not count")
        return False, "equiv.log"
    proved = result.returncode == 0 and re.search(r"Found \d+ \$equiv cells .*\n.*Of those cells \d+ are proven and 0 are unproven", log) is not None
    return proved, "equiv.log"


def prove_from_reset(row, folder, sources, number, blackboxes):
    """Miter of the design and the mutant from reset, proved by PDR in the module's harness."""
    module = Path(row["file"]).stem
    harness = HARNESSES / f"{module}_miter.sv"
    if not harness.exists():
        print(f"prove {row['id']}: no miter harness {harness} for a proof from reset")
        return False, None
    files = []
    for source in sources:
        if source.name == Path(row["file"]).name:
            for side in ("gold", "gate"):
                text = (folder / side / source.name).read_text()
                text, count = re.subn(rf"^(\s*module\s+){module}\b", rf"\g<1>{module}_{side}", text,
                                      count=1, flags=re.M)
                if count != 1:
                    print(f"prove {row['id']}: module {module} not found in {row['file']}")
                    return False, None
                (folder / f"{module}_{side}.sv").write_text(text)
                files.append(f"{module}_{side}.sv")
        else:
            shutil.copy2(source, folder / source.name)
            files.append(source.name)
    shutil.copy2(harness, folder / harness.name)
    files.append(harness.name)
    top = harness.stem
    (folder / "miter.ys").write_text(MITER_SCRIPT.format(sources=" ".join(files), top=top,
                                                         blackboxes=blackboxes))
    print(f"prove {row['id']}: {top} from reset, {row['file']}:{number}", flush=True)
    result = run_logged(["yosys", "-q", "-l", "miter.log", "miter.ys"], folder, "miter.out", timeout=900)
    if result is None or result.returncode != 0 or not (folder / "miter.aig").exists():
        return False, "miter.log"
    if "Resizing cell port" in (folder / "miter.log").read_text():
        print(f"prove {row['id']}: a black box resized the ports of an instance, so the proof does not count")
        return False, "miter.log"

    # The harness assumes nothing, and dprove would not honour a constraint, so the file must hold none
    header = (folder / "miter.aig").read_bytes().split(b"\n", 1)[0].split()
    if len(header) < 7 or int(header[6]) == 0 or (len(header) > 7 and int(header[7]) != 0):
        print(f"prove {row['id']}: the miter has no assertion or has a constraint, so it proves nothing")
        return False, "miter.log"
    window = WINDOW.search(harness.read_text())
    if window:
        return prove_window(folder, int(window.group(1)), int(header[6])), "window.log"
    result = run_logged(["yosys-abc", "-c", "read_aiger miter.aig; print_stats; dprove -v"], folder,
                        "dprove.log", timeout=1200)
    return result is not None and "Networks are equivalent" in result.stdout, "dprove.log"


def prove_window(folder, frames, asserts):
    """BMC of the first frames from reset, then the asserts of the last frame of as many frames unrolled
    from any state, proved as a combinational miter. Together they cover every cycle."""
    script = (f"read_aiger miter.aig; print_stats; bmc3 -F {frames}; frames -F {frames}; comb; "
              f"cone -O {(frames - 1) * asserts} -R {asserts}; orpos; print_stats; &get; &cec -m -v")
    result = run_logged(["yosys-abc", "-c", script], folder, "window.log", timeout=WINDOW_TIMEOUT)
    if result is None:
        return False
    bounded = re.search(rf"^(No output asserted in {frames} frames|Explored all reachable states)",
                        result.stdout, re.M)
    verdicts = re.findall(r"^Networks are (.*?)\.", result.stdout, re.M)
    return bounded is not None and bool(verdicts) and verdicts[-1].startswith("equivalent")


def prove(row, out, checker=None):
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
    number = apply_row(row, folder / "gate" / Path(row["file"]).name)
    if number is None:
        print(f"prove {row['id']}: line {row['line']} of {row['file']} no longer reads as in the table")
        return False

    # Keep the unit and the harness, black-box the other units
    blackboxes = black_boxes(sources, Path(row["file"]).parent)
    # The checker reads the RAM wrappers with their macros, so it never proves a mutant of a wrapper.
    # Where it gives no answer, the open provers decide.
    proved = None
    if row["status"].startswith(FROM_RESET):
        # An AIGER file cannot hold a black box, so the miter reads every module whole
        proved, log = prove_from_reset(row, folder, sources, number, "")
    elif checker and not row["status"].startswith(BY_REGISTERS) and MACRO_SWITCH not in Path(row["file"]).read_text():
        proved, log = prove_checker(row, folder, sources, top, number, checker), "checker.log"
    if proved is None:
        proved, log = prove_registers(row, folder, sources, top, number, blackboxes)
    where = f", log {folder / log}" if log else ""
    print(f"prove {row['id']}: {'equivalent' if proved else 'NOT proved equivalent'}{where}", flush=True)
    return proved


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--out", default="build/mutants/prove")
    parser.add_argument("--ids", nargs="*", help="rows to prove (default every equivalent row)")
    parser.add_argument("--checker", help="equivalence checker command with {folder}, {top} and {sources}")
    parser.add_argument("--record", help="write each passing proof with its key to this file")
    parser.add_argument("--inputs", nargs="*", default=[], help="files the checker reads beside the sources")
    parser.add_argument("--versions", default="", help="versions of the checker's tools")
    options = parser.parse_args()

    rows = read_table(options.table)
    if options.ids:
        rows = [row for row in rows if row["id"] in options.ids]
    else:
        rows = [row for row in rows if row["status"].startswith("equivalent")]
    if not rows:
        print("prove: no equivalent rows, so nothing was proved")
        return 0
    out = Path(options.out)
    record = read_record(options.record)
    versions = tool_versions(options.versions) if options.record else ""
    passed = 0
    for row in rows:
        start = time.monotonic()
        proved = prove(row, out, options.checker)
        passed += proved
        if options.record:
            record.pop(row["id"], None)
            if proved:
                record[row["id"]] = (proof_key(row, options.inputs, versions),
                                     f"{time.monotonic() - start:.0f}")
            write_record(options.record, record)
    print(f"{passed} passed, {len(rows) - passed} failed")
    return 0 if passed == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
