#!/usr/bin/env python3
"""Test runner behind make test."""

import argparse
import concurrent.futures
import os
import re
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

VERDICT = re.compile(r"\b(PASS|FAIL)")

# Line that a testbench prints when its first reset ends
RESET_MARK = re.compile(r"^\S+: first reset ended at time \d+$")

# Kinds of simulator report: a violation counts only after the first reset ends, an assertion or
# error always, a note never, and a line of report shape that matches no other kind is unknown. The
# line of kind violation_cap gives how many violations of one statement the simulator prints.
REPORT_KINDS = ("violation", "assertion", "error", "note", "report", "violation_cap")


def read_manifest(path):
    tests = {}
    runs = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip():
            continue
        # Make puts a space between the items of a foreach
        fields = line.lstrip(" ").split("\t")
        if fields[0] == "test" and len(fields) == 6:
            name, file_list, top, timeout, pre = fields[1:]
            tests[name] = {
                "file_list": file_list.strip(),
                "top": top.strip(),
                "timeout": float(timeout or 0),
                "pre": pre.strip(),
            }
        elif fields[0] == "run" and len(fields) == 4:
            runs.append((fields[1], fields[2].strip(), fields[3]))
        else:
            sys.exit(f"test: cannot read line {number} of {path}")
    return tests, runs


def read_known_issues(path):
    known = {}
    if not Path(path).exists():
        return known
    for line in Path(path).read_text().splitlines():
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        name, _, reason = text.partition("#")
        known[name.strip()] = reason.strip() or "no reason given"
    return known


def read_reports(path):
    """Read the simulator's report forms: a kind and a regular expression a line."""
    patterns = []
    cap = None
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        kind, _, pattern = line.partition("\t")
        if kind not in REPORT_KINDS or not pattern:
            sys.exit(f"test: cannot read line {number} of {path}")
        if kind == "violation_cap":
            if not pattern.isdigit():
                sys.exit(f"test: line {number} of {path} gives no number")
            cap = int(pattern)
            continue
        try:
            patterns.append((kind, re.compile(pattern)))
        except re.error as error:
            sys.exit(f"test: line {number} of {path}: {error}")
    for kind in ("violation", "assertion", "report"):
        if not any(found == kind for found, _ in patterns):
            sys.exit(f"test: {path} gives no pattern for kind {kind}")
    if cap is None or "site" not in next(p for k, p in patterns if k == "violation").groupindex:
        sys.exit(f"test: {path} gives no violation_cap, or no site group in the violation pattern")
    return patterns, cap


def scan_reports(log_path, patterns, cap):
    """Count the reports of a log that fail a run, and find its verdict.

    Returns the verdict, the count and first line of each kind of report that fails the run, and
    whether the testbench marked the end of its first reset. Violations ahead of the mark are not
    counted, and without a mark every violation counts. A statement whose violations reached the
    simulator's cap before the mark may have violated again unseen, so it counts as a failure.
    """
    verdict = None
    counted = {}
    early_sites = {}
    reset_ended = False
    with open(log_path, errors="replace") as log:
        for number, line in enumerate(log, 1):
            text = line.rstrip("\n")
            match = VERDICT.search(text)
            if match:
                verdict = match.group(1)
            if not reset_ended and RESET_MARK.match(text):
                reset_ended = True
                counted.pop("violation", None)
                for site, count in early_sites.items():
                    if count >= cap:
                        counted.setdefault("silenced", [0, number, site])[0] += 1
                continue
            kind = match = None
            for candidate, pattern in patterns:
                match = pattern.search(text)
                if match:
                    kind = candidate
                    break
            if kind is None or kind == "note":
                continue
            if kind == "violation" and not reset_ended:
                site = match.group("site")
                early_sites[site] = early_sites.get(site, 0) + 1
            if kind in counted:
                counted[kind][0] += 1
            else:
                counted[kind] = [1, number, text.strip()[:200]]
    return verdict, counted, reset_ended


def describe_reports(counted, reset_ended):
    """Say which reports fail a run, by kind, with the first of each."""
    words = {"violation": "unique or priority violations", "assertion": "assertion reports",
             "error": "error reports", "report": "unknown simulator reports",
             "silenced": "statements silenced by the simulator's cap on violations during reset"}
    parts = []
    for kind in ("report", "violation", "silenced", "assertion", "error"):
        if kind in counted:
            count, number, text = counted[kind]
            after = ""
            if kind == "violation":
                after = " after the first reset" if reset_ended else " (no reset mark, so all count)"
            parts.append(f"{count} {words[kind]}{after}, first at line {number}: {text}")
    return "; ".join(parts)


def run_command(command, log_path, timeout, slots):
    """Run one shell command in its own process group and log everything it prints."""
    with slots:
        return run_logged(command, log_path, timeout)


def run_logged(command, log_path, timeout):
    start = time.monotonic()
    with open(log_path, "w") as log:
        log.write(f"$ {command}\n")
        log.flush()
        process = subprocess.Popen(
            ["bash", "-c", command],
            stdout=log,
            stderr=subprocess.STDOUT,
            start_new_session=True,
        )
        try:
            code = process.wait(timeout=timeout if timeout > 0 else None)
            timed_out = False
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
            timed_out = True
    return code, timed_out, time.monotonic() - start


def judge(log_path, code, timed_out, timeout, reports=None):
    if timed_out:
        return f"timed out after {timeout:.0f} s"
    if reports:
        verdict, counted, reset_ended = scan_reports(log_path, *reports)
        reports = describe_reports(counted, reset_ended)
    else:
        verdict = None
        reports = ""
        with open(log_path, errors="replace") as log:
            for line in log:
                match = VERDICT.search(line)
                if match:
                    verdict = match.group(1)
    if code != 0:
        return f"exit code {code}" + (f"; {reports}" if reports else "")
    if reports:
        return reports
    if verdict is None:
        return "no PASS line"
    if verdict == "FAIL":
        return "testbench reported FAIL"
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--manifest", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--covered", help="runs (test and seed) that make coverage runs instead")
    parser.add_argument("--reports", help="the simulator's report forms, a kind and a pattern a line")
    options = parser.parse_args()

    tests, runs = read_manifest(options.manifest)
    reports = read_reports(options.reports) if options.reports else None

    # Leave to make coverage the runs that it makes under Verilator, assertions on
    if options.covered:
        if not Path(options.covered).is_file():
            print(f"test: {options.covered} does not exist, so no run can be left to make coverage")
            print("0 passed, 1 failed")
            return 1
        covered = {tuple(line.split("\t")[:2]) for line in Path(options.covered).read_text().splitlines()
                   if line.strip()}
        left = [(name, seed) for name, seed, _ in runs if (name, seed) in covered]
        runs = [run for run in runs if (run[0], run[1]) not in covered]
        for name in [name for name in tests if not any(run[0] == name for run in runs)]:
            if any(test == name for test, _ in left):
                del tests[name]
        print(f"test: {len(left)} runs are left to make coverage ({options.covered}), "
              f"{len(runs)} runs remain")
        if left and not tests:
            print("test: every run is left to make coverage, so this target ran nothing")
            return 0
    known = read_known_issues(options.known)
    out = Path(options.out)
    if not tests:
        print("test: no tests declared")
        print("0 passed, 1 failed")
        return 1

    # Refuse tests whose declaration is incomplete
    problems = {}
    seeds = {name: [seed for test, seed, _ in runs if test == name] for name in tests}
    for name, test in tests.items():
        missing = [field for field in ("file_list", "top") if not test[field]]
        if missing or not seeds[name]:
            problems[name] = f"{name}_F, {name}_TOP and {name}_SEEDS must all be set"
        elif not Path(test["file_list"]).is_file():
            problems[name] = f"file list {test['file_list']} does not exist"

    total_runs = sum(max(1, len(seeds[name])) for name in tests)
    print(f"test: {total_runs} runs of {len(tests)} tests on {options.jobs} jobs, logs in {out}")

    lock = threading.Lock()
    slots = threading.Semaphore(max(1, options.jobs))
    results = {name: [] for name in tests}
    finished = [0]

    def report(name, seed, failure, seconds):
        with lock:
            finished[0] += 1
            results[name].append((seed, failure))
            if failure is None:
                word = "PASS"
            elif name in known:
                word = "KNOWN"
            else:
                word = "FAIL"
            detail = f" ({failure})" if failure else ""
            print(f"[{finished[0]:3d}/{total_runs}] {word} {name} seed {seed}"
                  f" {seconds:.1f} s{detail}", flush=True)
            if len(results[name]) == max(1, len(seeds[name])):
                passed = sum(1 for _, result in results[name] if result is None)
                print(f"test {name}: {passed} of {len(results[name])} seeds passed", flush=True)

    def run_test(name):
        test = tests[name]
        test_dir = out / name
        test_dir.mkdir(parents=True, exist_ok=True)
        if name in problems:
            for seed in seeds[name] or ["-"]:
                report(name, seed, problems[name], 0.0)
            return
        if test["pre"]:
            code, timed_out, seconds = run_command(
                test["pre"], test_dir / "pre.log", test["timeout"], slots)
            if timed_out or code != 0:
                failure = "pre-step " + (judge(test_dir / "pre.log", code, timed_out,
                                               test["timeout"]) or "failed")
                for seed in seeds[name]:
                    report(name, seed, failure, seconds)
                return
        commands = [(seed, command) for test_name, seed, command in runs if test_name == name]
        with concurrent.futures.ThreadPoolExecutor(max_workers=len(commands)) as pool:
            futures = {}
            for seed, command in commands:
                log_path = test_dir / f"seed_{seed}.log"
                futures[pool.submit(run_command, command, log_path, test["timeout"], slots)] = (
                    seed, log_path)
            for future in concurrent.futures.as_completed(futures):
                seed, log_path = futures[future]
                code, timed_out, seconds = future.result()
                report(name, seed, judge(log_path, code, timed_out, test["timeout"], reports),
                       seconds)

    # Start every test at once and let the job slots pace the simulations
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(tests)) as pool:
        list(pool.map(run_test, tests))

    # Summary, also written for the coverage report
    with open(out / "results.tsv", "w") as handle:
        for name, outcomes in results.items():
            for seed, failure in outcomes:
                verdict = "PASS" if failure is None else "KNOWN" if name in known else "FAIL"
                handle.write(f"{name}\t{seed}\t{verdict}\t{failure or ''}\n")
    passed = failed = known_failures = 0
    for name, outcomes in results.items():
        test_failures = [(seed, failure) for seed, failure in outcomes if failure]
        passed += len(outcomes) - len(test_failures)
        if name in known:
            known_failures += len(test_failures)
            if test_failures:
                print(f"known issue {name}: {len(test_failures)} runs failed ({known[name]})")
            else:
                print(f"known issue {name}: every run passed, so its entry in "
                      f"{options.known} can go")
        else:
            failed += len(test_failures)
            for seed, failure in test_failures:
                print(f"failed {name} seed {seed}: {failure}, log {out / name}")
    if known_failures:
        print(f"{known_failures} runs of known issues failed and are not counted")
    if passed or failed:
        print(f"{passed} passed, {failed} failed")
    else:
        print("no run was counted, so none passed or failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
