#!/usr/bin/env python3
"""Mutant runner behind make mutants"""

import argparse
import concurrent.futures
import glob
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from collections import Counter, defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).parent))
sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
from run_tests import read_known_issues  # noqa: E402
import prove  # noqa: E402

TABLE_COLUMNS = ["id", "file", "line", "old", "new", "kind", "operator", "tests", "status"]
MAX_WAIVERS = 2
COPIED = ["Makefile", "tools", "include", "rtl", "dv"]
RUN_LINE = re.compile(r"^\[\s*\d+/\d+\] (PASS|FAIL|KNOWN) (\S+) seed (\S+) [\d.]+ s(?: \((.*)\))?$")

# Results that count against the run
NOT_RUN = ("build error", "line gone", "timed out", "error")


def read_table(path):
    rows = []
    for number, text in enumerate(Path(path).read_text().split("\n"), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if fields == TABLE_COLUMNS:
            continue
        if len(fields) != len(TABLE_COLUMNS):
            sys.exit(f"mutants: line {number} of {path} has {len(fields)} fields, "
                     f"not {len(TABLE_COLUMNS)}")
        row = dict(zip(TABLE_COLUMNS, fields))
        row["line"] = int(row["line"])
        row["unit"] = Path(row["file"]).parts[1]
        row["runs"] = []
        for item in row["tests"].split():
            name, _, seeds = item.partition(":")
            row["runs"].append((name, seeds.split(",")))
        rows.append(row)
    return rows


def read_kills(path):
    """Killing run of each row in an earlier run: id to (test, seed, seconds)."""
    kills = {}
    if path and Path(path).is_file():
        for text in Path(path).read_text().split("\n"):
            fields = text.split("\t")
            if text.startswith("#") or len(fields) != 4 or fields[0] == "id":
                continue
            kills[fields[0]] = (fields[1], fields[2], fields[3])
    return kills


def write_kills(path, kills):
    Path(path).write_text(
        "# Killing run of each mutant row, written by dv/mutants/run.py into build/mutants/kills.tsv\n"
        "# and copied here. make mutants runs a row's killing run first, and its other runs only if that one\n"
        "# passes. Rows are started longest first by their seconds.\n"
        "id\ttest\tseed\tseconds\n"
        + "".join(f"{name}\t{test}\t{seed}\t{seconds}\n" for name, (test, seed, seconds) in sorted(kills.items())))


def ordered_runs(row, kill):
    """The row's runs, one seed each, with its recorded killing run first where the row still lists it."""
    runs = [(name, seed) for name, seeds in row["runs"] for seed in seeds]
    if kill and (kill[0], kill[1]) in runs:
        runs.remove((kill[0], kill[1]))
        runs.insert(0, (kill[0], kill[1]))
    return [(name, [seed]) for name, seed in runs]


def read_tests(path):
    tests = {}
    for text in Path(path).read_text().split("\n"):
        fields = [field.strip() for field in text.split("\t")]
        if len(fields) == 5 and fields[0]:
            name, file_list, top, params, seeds = fields
            tests[name] = {"file_list": file_list, "top": top, "params": params.split()}
    return tests


# File list of every declared test, filled in by main
FILE_LISTS = {}


def fragment_of(test):
    """The tests.mk that declares a test, or else the one beside the test's file list, for tests
    that a make template declares."""
    for fragment in Path("dv").glob("*/tests.mk"):
        if re.search(rf"^TESTS\s*\+=\s*{re.escape(test)}\s*$", fragment.read_text(), re.M):
            return fragment
    if test in FILE_LISTS:
        fragment = Path(FILE_LISTS[test]).parent / "tests.mk"
        if fragment.exists():
            return fragment
    return None


def child_environment():
    # Keep the caller's make options out of the nested make
    environment = dict(os.environ)
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES"):
        environment.pop(name, None)
    return environment


def copy_tree(folder, tests):
    """Copy the sources into folder, keeping only the fragments that declare the tests."""
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    ignore = shutil.ignore_patterns("__pycache__", "*.vcd", "*.fst")
    for item in COPIED:
        source = Path(item)
        if source.is_dir():
            shutil.copytree(source, folder / item, ignore=ignore)
        elif source.exists():
            shutil.copy2(source, folder / item)
    keep = {fragment_of(test) for test in tests}
    for fragment in (folder / "dv").glob("*/tests.mk"):
        if fragment.relative_to(folder) not in keep:
            fragment.unlink()
    for fragment in (folder / "rtl").glob("*/lint.mk"):
        fragment.unlink()


def build_check(folder, tests, names, elab, log):
    """Elaborate the bench of every named test, each bench and parameter set once, in the simulator;
    returns the failing test or None."""
    benches = {}
    for name in names:
        test = tests[name]
        benches.setdefault((test["file_list"], test["top"], tuple(test["params"])), name)
    for name in benches.values():
        test = tests[name]
        command = (elab.replace("{file_list}", test["file_list"]).replace("{top}", test["top"])
                   .replace("{params}", " ".join(test["params"])))
        result = subprocess.run(["bash", "-c", command], cwd=folder, text=True, capture_output=True)
        log.write(f"$ {command}\n{result.stdout}{result.stderr}\n")
        if result.returncode != 0:
            return name
    return None


def run_tests(folder, runs, timeout, jobs, log):
    """Run tests in folder with make test, one at a time in the given order, up to the first failing
    run; returns a list of (test, seed, failure or None). Each run ends at its first error, which
    fails it as every later error would, because a mutant can print millions of them."""
    results = []
    for name, seeds in runs:
        command = ["make", "--no-print-directory", "-C", str(folder), "test", f"TESTS={name}",
                   f"{name}_SEEDS={' '.join(seeds)}", "BUILD=out", f"JOBS={jobs}",
                   f"TEST_TIMEOUT={timeout}", "TEST_ERROR_LIMIT=1"]
        log.write(f"$ {' '.join(command)}\n")
        log.flush()
        try:
            result = subprocess.run(command, text=True, capture_output=True, env=child_environment(),
                                    timeout=timeout * (len(seeds) + 1) + 120)
        except subprocess.TimeoutExpired:
            results.append((name, "-", "timed out in make"))
            continue
        log.write(result.stdout + result.stderr + "\n")
        found = 0
        for text in result.stdout.split("\n"):
            match = RUN_LINE.match(text.strip())
            if match and match.group(2) == name:
                found += 1
                failure = None if match.group(1) == "PASS" else (match.group(4) or "failed")
                results.append((name, match.group(3), failure))
        if found != len(seeds):
            results.append((name, "-", f"error: {found} of {len(seeds)} runs reported by make test"))
        if any(failure for _, _, failure in results):
            break
    return results


def run_baseline(folder, runs, timeout, jobs, log):
    """Run every listed seed of every test in one make test on jobs cores; returns a list of (test,
    seed, failure or None)."""
    command = ["make", "--no-print-directory", "-C", str(folder), "test", f"TESTS={' '.join(sorted(runs))}",
               *(f"{name}_SEEDS={' '.join(seeds)}" for name, seeds in sorted(runs.items())),
               "BUILD=out", f"JOBS={jobs}", f"TEST_TIMEOUT={timeout}", "TEST_ERROR_LIMIT=1"]
    log.write(f"$ {' '.join(command)}\n")
    log.flush()
    total = sum(len(seeds) for seeds in runs.values())
    try:
        result = subprocess.run(command, text=True, capture_output=True, env=child_environment(),
                                timeout=timeout * (total + 1) + 120)
    except subprocess.TimeoutExpired:
        return [(name, seed, "timed out in make") for name, seeds in runs.items() for seed in seeds]
    log.write(result.stdout + result.stderr + "\n")
    reported = {}
    for text in result.stdout.split("\n"):
        match = RUN_LINE.match(text.strip())
        if match and match.group(2) in runs:
            reported[(match.group(2), match.group(3))] = (
                None if match.group(1) == "PASS" else (match.group(4) or "failed"))
    return [(name, seed, reported.get((name, seed), "error: not reported by make test"))
            for name, seeds in runs.items() for seed in seeds]


def judge(results):
    """Result of one mutant: killed, survived or one of NOT_RUN, with the deciding run."""
    for name, seed, failure in results:
        if failure is None:
            continue
        if "timed out" in failure:
            return "timed out", name, seed, failure
        if failure.startswith("pre-step") or failure.startswith("error"):
            return "error", name, seed, failure
        return "killed", name, seed, failure
    passed = sum(1 for _, _, failure in results if failure is None)
    return "survived", "", "", f"{passed} runs passed"


def run_mutant(row, tests, options, times, runs):
    """Apply the row to a copy and run its tests; times gets the seconds of the build and the runs."""
    start = time.monotonic()
    folder = Path(options.out) / row["id"]
    names = [name for name, _ in row["runs"]]
    copy_tree(folder, names)
    with open(folder / "mutant.log", "w") as log:
        target = folder / row["file"]
        lines = target.read_text().split("\n")
        number = prove.find_line(lines, row)
        if number is None:
            return "line gone", "", "", f"line {row['line']} of {row['file']} no longer reads as in the table"
        old_line = lines[number - 1]
        indent = old_line[:len(old_line) - len(old_line.lstrip())]
        lines[number - 1] = indent + row["new"]
        target.write_text("\n".join(lines))
        log.write(f"{row['file']}:{number} (drawn at line {row['line']})\n- {old_line}\n+ {lines[number - 1]}\n")

        failing = build_check(folder, tests, names, options.elab, log)
        times["build"] = time.monotonic() - start
        if failing:
            return ("build error", failing, "",
                    "the simulator does not build the mutated bench, see mutant.log")
        start = time.monotonic()
        results = run_tests(folder, runs, options.timeout, 1, log)
        times["runs"] = time.monotonic() - start
    return judge(results)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", required=True)
    parser.add_argument("--tests", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=float, default=300)
    parser.add_argument("--elab", required=True,
                        help="build command with {file_list}, {top} and {params} in it")
    parser.add_argument("--ids", nargs="*", help="run only these rows")
    parser.add_argument("--checker", help="equivalence checker command for the proofs, with {folder}, "
                        "{top} and {sources} in it")
    parser.add_argument("--known", help="known-issues list; a survivor named there is counted apart")
    parser.add_argument("--passed", nargs="*", default=[], help="results files (or patterns) of earlier "
                        "make test runs of the same sources, whose passing runs the baseline does not repeat")
    parser.add_argument("--record", help="recorded proofs, taken where their key still matches")
    parser.add_argument("--kills", help="killing runs of an earlier run, each row's run first")
    parser.add_argument("--proof-inputs", nargs="*", default=[],
                        help="files the checker reads beside the sources, part of a proof's key")
    parser.add_argument("--checker-versions", default="", help="versions of the checker's tools")
    options = parser.parse_args()

    rows = read_table(options.table)
    tests = read_tests(options.tests)
    FILE_LISTS.update({name: test["file_list"] for name, test in tests.items()})
    if options.ids:
        rows = [row for row in rows if row["id"] in options.ids]
    out = Path(options.out)
    out.mkdir(parents=True, exist_ok=True)

    # Check the table before running anything
    problems = []
    waived = [row for row in read_table(options.table) if row["status"].startswith("waived")]
    if len(waived) > MAX_WAIVERS:
        problems.append(f"{len(waived)} rows are waived, more than {MAX_WAIVERS}")
    for row in rows:
        if row["status"] != "live" and not re.match(r"(waived|equivalent): \S", row["status"]):
            problems.append(f"{row['id']}: status '{row['status']}' is not live, or waived or "
                            f"equivalent with a reason")
        for name, seeds in row["runs"]:
            if name not in tests:
                problems.append(f"{row['id']}: test {name} is not declared")
            elif fragment_of(name) is None:
                problems.append(f"{row['id']}: no dv/*/tests.mk declares {name}")
            if not seeds or not all(seeds):
                problems.append(f"{row['id']}: test {name} has no seeds")
    if not rows:
        problems.append("no rows to run")
    if problems:
        for problem in problems:
            print(f"mutants: {problem}")
        print("0 passed, 1 failed")
        return 1

    # Proofs on record, taken only where the key of the present sources matches
    record = prove.read_record(options.record)
    versions = ""
    on_record = set()
    if record and any(row["status"].startswith("equivalent") for row in rows):
        versions = prove.tool_versions(options.checker_versions)
        on_record = {row["id"] for row in rows if row["status"].startswith("equivalent")
                     and record.get(row["id"], ("",))[0] == prove.proof_key(row, options.proof_inputs, versions)}
        print(f"mutants: {len(record)} proofs on record in {options.record}, {len(on_record)} of them "
              f"for the present sources", flush=True)
    kills = read_kills(options.kills)
    if kills:
        print(f"mutants: {len(kills)} killing runs on record in {options.kills}, each run first", flush=True)

    # Mutants, in parallel
    print(f"mutants: {len(rows)} mutants on {options.jobs} jobs, folders in {out}", flush=True)
    lock = threading.Lock()
    outcomes = {}
    durations = {}
    started = time.monotonic()

    def work(row):
        begin = time.monotonic()
        times = {"build": 0.0, "runs": 0.0, "proof": 0.0}
        try:
            if row["id"] in on_record:
                # A proof of the same sources settles the row, so its runs are skipped
                lines = Path(row["file"]).read_text().split("\n")
                if prove.find_line(lines, row) is None:
                    outcome = ("line gone", "", "", f"line {row['line']} of {row['file']} no longer reads "
                               "as in the table")
                else:
                    outcome = ("equivalent", "", "", f"proof on record for the same sources "
                               f"({record[row['id']][1]} s when recorded), runs skipped")
            else:
                outcome = run_mutant(row, tests, options, times, ordered_runs(row, kills.get(row["id"])))
            # An equivalent row holds only while its proof passes, a waived one on its reason
            if outcome[0] == "survived" and row["status"].startswith("equivalent"):
                proof_start = time.monotonic()
                if prove.prove(row, out / "prove", options.checker):
                    outcome = ("equivalent", "", "", outcome[3] + ", proved equivalent")
                else:
                    outcome = ("survived", "", "", outcome[3] + ", equivalence proof failed")
                times["proof"] = time.monotonic() - proof_start
            elif outcome[0] == "survived" and row["status"].startswith("waived"):
                outcome = ("waived", "", "", outcome[3] + ", " + row["status"])
        except Exception as error:  # a crash of the runner is a row that cannot run
            outcome = ("error", "", "", f"runner crashed: {error!r}")
        with lock:
            outcomes[row["id"]] = outcome
            durations[row["id"]] = (times, time.monotonic() - begin)
            result, name, seed, detail = outcome
            word = result.upper()
            by = f" by {name} seed {seed}" if result == "killed" else ""
            print(f"[{len(outcomes):3d}/{len(rows)}] {word} {row['id']} {row['kind']} {row['operator']} "
                  f"{row['file']}:{row['line']}{by} ({detail}) {durations[row['id']][1]:.0f} s: build "
                  f"{times['build']:.0f} s, runs {times['runs']:.0f} s, proof {times['proof']:.0f} s",
                  flush=True)

    # Start the rows that need a proof first, because their proofs take longest, then the longest rows
    # of the last run
    def order(row):
        proof = row["status"].startswith("equivalent") and row["id"] not in on_record
        seconds = float(kills[row["id"]][2]) if row["id"] in kills else float("inf")
        return (not proof, row["id"] in on_record, -seconds)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        list(pool.map(work, sorted(rows, key=order)))

    # Rerun each killing run on an unmutated copy, since a kill means nothing where the test already
    # fails. Runs that an earlier make test of the same sources passed are not repeated.
    needed = defaultdict(set)
    for name, seed in {outcome[1:3] for outcome in outcomes.values() if outcome[0] == "killed"}:
        needed[name].add(seed)
    files = sorted({path for pattern in options.passed for path in glob.glob(pattern)})
    if files and needed:
        passed = {tuple(line.split("\t")[:2]) for path in files for line in Path(path).read_text().splitlines()
                  if line.split("\t")[2:3] == ["PASS"]}
        killing = sum(len(seeds) for seeds in needed.values())
        for name in list(needed):
            needed[name] = {seed for seed in needed[name] if (name, seed) not in passed}
            if not needed[name]:
                del needed[name]
        print(f"mutants: {killing} runs killed mutants, {killing - sum(len(seeds) for seeds in needed.values())} "
              f"of them passed in {len(files)} results files of the same sources", flush=True)
    baseline = out / "baseline"
    if needed:
        print(f"mutants: baseline of {sum(len(seeds) for seeds in needed.values())} killing runs of "
              f"{len(needed)} tests on the unmutated copy in {baseline}", flush=True)
        baseline_start = time.monotonic()
        copy_tree(baseline, list(needed))
        with open(baseline / "baseline.log", "w") as log:
            failing = build_check(baseline, tests, sorted(needed), options.elab, log)
            runs = {name: sorted(seeds, key=lambda seed: (len(seed), seed)) for name, seeds in needed.items()}
            results = [] if failing else run_baseline(baseline, runs, options.timeout, options.jobs, log)
        good = {(name, seed) for name, seed, failure in results if failure is None}
        if failing:
            print(f"mutants: the simulator does not build the unmutated bench of {failing}")
        for name, seed, failure in results:
            if failure:
                print(f"mutants: baseline {name} seed {seed} failed ({failure})")
        for identifier, (result, name, seed, detail) in list(outcomes.items()):
            if result == "killed" and seed in needed.get(name, ()) and (name, seed) not in good:
                outcomes[identifier] = ("error", name, seed, f"the unmutated design fails or did not run "
                                        f"{name} seed {seed} too, log {baseline / 'baseline.log'}")
        print(f"mutants: baseline {len(good)} of {sum(len(seeds) for seeds in needed.values())} runs passed, "
              f"{time.monotonic() - baseline_start:.0f} s", flush=True)

    # Killing runs for the next run
    for identifier, (result, name, seed, detail) in outcomes.items():
        if result == "killed":
            kills[identifier] = (name, seed, f"{durations[identifier][1]:.0f}")
        else:
            kills.pop(identifier, None)
    write_kills(out / "kills.tsv", kills)

    # Results table
    with open(out / "results.tsv", "w") as stream:
        stream.write("id\tunit\tfile\tline\tkind\toperator\tresult\ttest\tseed\tseconds\tbuild_s\t"
                     "runs_s\tproof_s\tdetail\n")
        for row in rows:
            result, name, seed, detail = outcomes[row["id"]]
            times, seconds = durations[row["id"]]
            stream.write(f"{row['id']}\t{row['unit']}\t{row['file']}\t{row['line']}\t{row['kind']}\t"
                         f"{row['operator']}\t{result}\t{name}\t{seed}\t{seconds:.0f}\t"
                         f"{times['build']:.0f}\t{times['runs']:.0f}\t{times['proof']:.0f}\t{detail}\n")

    # Summary
    per_unit = defaultdict(Counter)
    totals = Counter()
    passed = failed = 0
    known = read_known_issues(options.known) if options.known else {}
    for row in rows:
        result = outcomes[row["id"]][0]
        if result == "survived" and row["id"] in known:
            result = "known"
            print(f"mutants: {row['id']} survived, a known issue: {known[row['id']]}")
        per_unit[row["unit"]][result] += 1
        totals[result] += 1
        if result in ("killed", "equivalent", "waived", "known"):
            passed += 1
        else:
            failed += 1
            if result == "survived":
                print(f"mutants: {row['id']} survived: {row['file']}:{row['line']} {row['new']}")
            else:
                print(f"mutants: {row['id']} {result}: {outcomes[row['id']][3]}")
    for unit, counts in per_unit.items():
        others = ", ".join(f"{counts[name]} {name}" for name in NOT_RUN if counts[name])
        print(f"mutants {unit}: {counts['killed']} killed, {counts['survived']} survived, "
              f"{counts['equivalent']} equivalent, {counts['waived']} waived"
              + (f", {others}" if others else ""))
    not_run = sum(totals[name] for name in NOT_RUN)
    print(f"mutants: {totals['killed']} killed, {totals['survived']} survived, "
          f"{totals['equivalent']} equivalent, {totals['waived']} waived, "
          f"{totals['known']} known issues, {not_run} could not run, {time.monotonic() - started:.0f} s, results in {out / 'results.tsv'}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
