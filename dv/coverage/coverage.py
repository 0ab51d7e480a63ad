#!/usr/bin/env python3
"""Line and branch coverage of the RTL under Verilator."""

import argparse
import concurrent.futures
import os
import re
import select
import shlex
import signal
import subprocess
import sys
import threading
import time
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
from run_tests import judge, read_known_issues, run_logged  # noqa: E402

GOAL = 90.0
BUILDS = {"full": "rtl/bhr_full.f", "sort": "rtl/bhr_sort.f"}
RECORD = re.compile(r"^C '(.*)' (\d+)\s*$")
PROCEDURAL = re.compile(r"\b(always\w*|initial|function|task)\b")
MODULE = re.compile(r"^\s*module\b", re.MULTILINE)
ERROR_LINE = re.compile(r"^%Error|error:|\*\*\*|Killed")

# Keep the generated functions small enough to compile. The DFG optimizer folds the age matrix of
# the sort-only bin manager (256 lists) into one expression that gcc needs 14 GB to compile, so it is
# turned off, and long functions are split. The model compiles at -O1, because -Os takes several
# times longer for no faster run. Verilation and the C++ compile run as two steps, because the
# first is single-threaded and the second shares the job tokens.
VERILATOR_FLAGS = [
    "--cc",
    "--exe",
    "--main",
    "--timing",
    "--assert",
    "--coverage-line",
    "--coverage-user",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "-fno-dfg",
    "--output-split-cfuncs",
    "1000",
]
LONG_FUNCTION = 50000


class JobServer:
    """Job tokens in a pipe that every C++ compile shares with the runs, as make's jobserver."""

    def __init__(self, total, memory_gb):
        self.read_fd, self.write_fd = os.pipe()
        os.write(self.write_fd, b"+" * max(1, total))
        self.memory_gb = memory_gb
        self.held = 0
        self.lock = threading.Lock()

    def take(self):
        # Wait for free memory too, unless nothing else holds a token
        while self.held and available_gb() < self.memory_gb:
            time.sleep(5)
        token = b""
        while not token:
            # Make sets the shared pipe non-blocking, so wait for a token with select
            select.select([self.read_fd], [], [], 5)
            try:
                token = os.read(self.read_fd, 1)
            except BlockingIOError:
                pass
        with self.lock:
            self.held += 1
        return token

    def give(self, token):
        with self.lock:
            self.held -= 1
        os.write(self.write_fd, token)

    def run(self, command, log_path, timeout, share=False):
        """Run a command on one token; with share, a make draws more tokens from the pipe."""
        token = self.take()
        try:
            if not share:
                return run_logged(command, log_path, timeout)
            environment = dict(os.environ,
                               MAKEFLAGS=f" -j --jobserver-auth={self.read_fd},{self.write_fd}")
            return run_logged_with(command, log_path, timeout, environment,
                                   (self.read_fd, self.write_fd))
        finally:
            self.give(token)


def run_logged_with(command, log_path, timeout, environment, pass_fds):
    start = time.monotonic()
    with open(log_path, "w") as log:
        log.write(f"$ {command}\n")
        log.flush()
        process = subprocess.Popen(["bash", "-c", command], stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True, env=environment, pass_fds=pass_fds)
        try:
            code = process.wait(timeout=timeout if timeout > 0 else None)
            timed_out = False
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
            timed_out = True
    return code, timed_out, time.monotonic() - start


def available_gb():
    for line in Path("/proc/meminfo").read_text().splitlines():
        if line.startswith("MemAvailable:"):
            return int(line.split()[1]) / 2**20
    return float("inf")


def read_manifest(path):
    tests = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip():
            continue
        # Make puts a space between the items of a foreach
        fields = line.lstrip(" ").split("\t")
        if fields[0] != "test" or len(fields) != 9:
            sys.exit(f"coverage: cannot read line {number} of {path}")
        name, file_list, top, seeds, timeout, args, pre, random_init = (
            field.strip() for field in fields[1:])
        tests.append({
            "name": name,
            "file_list": file_list,
            "top": top,
            "seed": seeds.split()[0] if seeds.split() else "",
            "timeout": float(timeout or 0),
            "args": args,
            "pre": pre,
            "random_init": random_init,
        })
    return tests


def split_args(text):
    """Split a test's arguments into parameters of the build and plusargs of the run."""
    tokens = shlex.split(text)
    parameters = []
    plusargs = []
    index = 0
    while index < len(tokens):
        token = tokens[index]
        if token == "-G" and index + 1 < len(tokens):
            parameters.append(tokens[index + 1])
            index += 1
        elif token.startswith("-G") and len(token) > 2:
            parameters.append(token[2:])
        elif token.startswith("+"):
            plusargs.append(token)
        else:
            raise ValueError(f"argument {token!r} is neither -G nor a plusarg")
        index += 1
    return tuple(parameters), plusargs


def flatten(file_list, seen_lists=None):
    """Expand a file list into options and sources, each source once."""
    seen_lists = seen_lists or set()
    if file_list in seen_lists:
        raise ValueError(f"{file_list} includes itself")
    seen_lists.add(file_list)
    if not Path(file_list).is_file():
        raise ValueError(f"file list {file_list} does not exist")
    options = []
    sources = []
    tokens = []
    for line in Path(file_list).read_text().splitlines():
        line = line.split("//")[0].strip()
        if line and not line.startswith("#"):
            tokens.extend(line.split())
    index = 0
    while index < len(tokens):
        token = tokens[index]
        if token == "-f" and index + 1 < len(tokens):
            nested_options, nested_sources = flatten(tokens[index + 1], seen_lists)
            options.extend(item for item in nested_options if item not in options)
            sources.extend(item for item in nested_sources if item not in sources)
            index += 1
        elif token.startswith("+incdir+") or token.startswith("+define+"):
            if token not in options:
                options.append(token)
        elif token.startswith("-") or token.startswith("+"):
            raise ValueError(f"option {token!r} in {file_list} is not understood")
        else:
            if not Path(token).is_file():
                raise ValueError(f"{token} in {file_list} does not exist")
            if token not in sources:
                sources.append(token)
        index += 1
    return options, sources


def plan_builds(tests, out):
    """Group the tests into builds of one file list, top and parameter set."""
    builds = {}
    problems = {}
    for test in tests:
        name = test["name"]
        if not (test["file_list"] and test["top"] and test["seed"]):
            problems[name] = f"{name}_F, {name}_TOP and {name}_SEEDS must all be set"
            continue
        try:
            parameters, plusargs = split_args(test["args"])
            options, sources = flatten(test["file_list"])
        except ValueError as error:
            problems[name] = str(error)
            continue
        test["plusargs"] = plusargs
        key = (test["file_list"], test["top"], parameters)
        if key not in builds:
            directory = out / "obj" / name
            builds[key] = {
                "name": name,
                "directory": directory,
                "binary": directory / f"V{test['top']}",
                "makefile": f"V{test['top']}.mk",
                "top": test["top"],
                "size": sum(Path(source).stat().st_size for source in sources),
                "command": ["verilator", *VERILATOR_FLAGS, *options, *sources,
                            "--top-module", test["top"],
                            *[f"-G{parameter}" for parameter in parameters],
                            "--Mdir", str(directory)],
                "tests": [],
            }
        builds[key]["tests"].append(name)
        test["build"] = key
    return builds, problems


def write_compile_settings(directory, top):
    """Compile at -O1, and the files holding a function too long for that at -O0."""
    lines = ["OPT_FAST = -O1"]
    for source in sorted(directory.glob("*.cpp")):
        if source.stat().st_size < 4_000_000:
            continue
        longest = length = 0
        inside = False
        with open(source, errors="replace") as handle:
            for line in handle:
                if line.startswith("}"):
                    longest = max(longest, length)
                    inside = False
                elif inside:
                    length += 1
                elif line.rstrip().endswith(") {") and not line[0].isspace():
                    inside = True
                    length = 0
        # Take the plain header, because the precompiled one is built at -O1
        if longest > LONG_FUNCTION:
            lines.append(f"{source.stem}.o: OPT_FAST = -O0")
            lines.append(f"{source.stem}.o: VK_PCH_I_FAST = -include V{top}__pch.h")
    path = directory / "coverage_settings.mk"
    path.write_text("\n".join(lines) + "\n")
    return path.name, len(lines) - 1


def check_failure(log_path):
    """Name the check that stopped a run, when a check of the testbench or a checker did."""
    text = Path(log_path).read_text(errors="replace")
    verdicts = re.findall(r"\b(PASS|FAIL)", text)
    errors = [line.strip() for line in text.splitlines()
              if line.startswith(("%Error", "%Fatal", "[")) and "Assertion failed" in line
              or line.startswith("%Fatal")]
    detail = f", {errors[0]}" if errors else ""
    if verdicts and verdicts[-1] == "FAIL":
        return "testbench reported FAIL" + detail
    if errors:
        return "check failed" + detail
    return None


def first_errors(log_path, count=3):
    lines = Path(log_path).read_text(errors="replace").splitlines()
    errors = [line.strip()[:160] for line in lines if ERROR_LINE.search(line)]
    return errors[:count] or [line.strip()[:160] for line in lines[-count:]]


def parse_lines(spec):
    lines = set()
    for part in spec.split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_points(path):
    points = []
    for line in Path(path).read_text(errors="replace").splitlines():
        if line.startswith("#") or not line.strip():
            continue
        match = RECORD.match(line)
        if not match:
            raise ValueError(f"cannot read coverage record {line[:80]!r} in {path}")
        fields = {}
        for item in match.group(1).split("\x01"):
            if "\x02" in item:
                key, value = item.split("\x02", 1)
                fields[key] = value
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


def is_design_file(path):
    return path.startswith("rtl/") and path.endswith(".sv") and not path.endswith("_chk.sv")


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


RETURN = re.compile(r"\breturn\b")
FUNCTION_END = re.compile(r"^\s*endfunction\b")


def source_lines(file_name, cache={}):
    if file_name not in cache:
        path = Path(file_name)
        cache[file_name] = path.read_text(errors="replace").splitlines() if path.is_file() else []
    return cache[file_name]


def function_lines(file_name, name):
    """Lines from the header of a function to its endfunction."""
    header = re.compile(rf"^\s*function\b.*\b{re.escape(name)}\s*\(")
    text = source_lines(file_name)
    for index, line in enumerate(text):
        if header.search(line):
            for last in range(index, len(text)):
                if FUNCTION_END.search(text[last]):
                    return set(range(index + 1, last + 2))
    return None


def read_exclusions(path):
    """Each entry names a file, its lines, one of its functions or a rule, then '#' and the reason."""
    entries = []
    if not Path(path).exists():
        return entries, [f"exclusion file {path} does not exist"]
    problems = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        target, _, reason = text.partition("#")
        target = target.strip()
        entry = {"line": number, "target": target, "file": None, "lines": None, "rule": None,
                 "reason": reason.strip(), "points": 0}
        if not entry["reason"]:
            problems.append(f"{path} line {number}: exclusion without a reason")
            continue
        if target == "return-arms":
            entry["rule"] = target
            entries.append(entry)
            continue
        file_name, _, spec = target.partition(":")
        entry["file"] = file_name
        if not Path(file_name).is_file():
            problems.append(f"{path} line {number}: {file_name} does not exist")
            continue
        if spec.startswith("function "):
            entry["lines"] = function_lines(file_name, spec.split()[1])
            if entry["lines"] is None:
                problems.append(f"{path} line {number}: no {spec} in {file_name}")
                continue
        elif spec:
            try:
                entry["lines"] = parse_lines(spec)
            except ValueError:
                problems.append(f"{path} line {number}: cannot read lines {spec!r}")
                continue
        entries.append(entry)
    return entries, problems


def excluded(entries, point):
    """The first entry that excludes a point, which it then counts."""
    anchor = point["lines"] or {point["line"]}
    for entry in entries:
        if entry["rule"] == "return-arms":
            text = source_lines(point["file"])
            hit = point["count"] == 0 and point["comment"] != "block" and any(
                RETURN.search(text[number - 1]) for number in point["lines"]
                if 0 < number <= len(text))
        else:
            hit = entry["file"] == point["file"] and (entry["lines"] is None
                                                      or bool(anchor & entry["lines"]))
        if hit:
            entry["points"] += 1
            return entry
    return None


def measure(points, exclusions):
    """Count lines and branches per unit, merging every instance of a source point."""
    merged = {}
    for point in points:
        file_name = os.path.normpath(point.get("f", ""))
        if not is_design_file(file_name) or point.get("t") not in ("line", "branch"):
            continue
        key = (file_name, point.get("l"), point.get("n"), point.get("t"), point.get("o"))
        if key not in merged:
            lines = parse_lines(point.get("S", ""))
            merged[key] = {"file": file_name, "type": point["t"], "comment": point.get("o", ""),
                           "line": int(point.get("l", 0)), "lines": lines, "count": 0}
        merged[key]["count"] += point["count"]

    # A line ran when every block holding it ran, or, holding only a conditional operator, either arm
    blocks = defaultdict(list)
    arms = defaultdict(list)
    branches = []
    for point in merged.values():
        if excluded(exclusions, point):
            continue
        if point["type"] == "branch":
            branches.append(point)
        for number in point["lines"]:
            holders = arms if point["comment"].startswith("cond_") else blocks
            holders[(point["file"], number)].append(point["count"] > 0)
    line_state = {position: all(blocks[position]) if blocks[position] else any(arms[position])
                  for position in set(blocks) | set(arms)}

    units = defaultdict(lambda: {"lines": 0, "lines_hit": 0, "branches": 0, "branches_hit": 0,
                                 "files": set()})
    missed = defaultdict(list)
    for (file_name, number), hit in line_state.items():
        unit = units[unit_of(file_name)]
        unit["files"].add(file_name)
        unit["lines"] += 1
        unit["lines_hit"] += hit
        if not hit:
            missed[file_name].append((number, "line", ""))
    for point in branches:
        unit = units[unit_of(point["file"])]
        unit["files"].add(point["file"])
        unit["branches"] += 1
        unit["branches_hit"] += point["count"] > 0
        if point["count"] == 0:
            missed[point["file"]].append((point["line"], "branch", point["comment"]))
    return units, missed, {point["file"] for point in merged.values()}


def cover_points(points):
    """Cover properties and covergroup bins, whatever file declares them."""
    merged = {}
    for point in points:
        if point.get("t") not in ("user", "covergroup"):
            continue
        name = point.get("h", "") if point["t"] == "covergroup" else point.get("o", "")
        key = (os.path.normpath(point.get("f", "")), point.get("l"), point["t"], name)
        merged[key] = merged.get(key, 0) + point["count"]
    return merged


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--manifest", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--build-timeout", type=float, default=3600)
    parser.add_argument("--memory-per-job", type=float, default=2.0,
                        help="GB of free memory that a job needs before it starts")
    parser.add_argument("--enforce", action="store_true",
                        help="also fail when a build is below the goal and not a known issue")
    parser.add_argument("--skip", default="",
                        help="tests not run, by name prefix, separated by spaces")
    parser.add_argument("--report-only", action="store_true",
                        help="report the data of the last run without building or running")
    options = parser.parse_args()

    start = time.monotonic()
    out = Path(options.out)
    for folder in ("obj", "runs", "logs"):
        (out / folder).mkdir(parents=True, exist_ok=True)

    prefixes = tuple(options.skip.split())
    declared = read_manifest(options.manifest)
    tests = [test for test in declared if not (prefixes and test["name"].startswith(prefixes))]
    options.skipped = " ".join(test["name"] for test in declared if test not in tests)
    known = read_known_issues(options.known)
    exclusions, exclusion_problems = read_exclusions(options.exclusions)
    if not tests:
        print("coverage: no tests declared")
        print("coverage: 0 passed, 1 failed")
        return 1
    if options.report_only:
        return report(tests, load_results(out, tests), known, exclusions, exclusion_problems,
                      options, out, start)
    for stale in (out / "runs").glob("*.dat"):
        stale.unlink()
    builds, problems = plan_builds(tests, out)
    version = subprocess.run(["verilator", "--version"], capture_output=True, text=True)
    print(f"coverage: {version.stdout.strip() or 'verilator not found'}")
    print(f"coverage: {len(tests)} tests in {len(builds)} builds on {options.jobs} jobs, "
          f"first seed of each, logs in {out / 'logs'}")

    jobs = JobServer(options.jobs, options.memory_per_job)
    lock = threading.Lock()
    counters = {"builds": 0, "runs": 0}
    results = {}

    def say(text):
        with lock:
            print(text, flush=True)

    def build(key):
        try:
            return build_steps(key)
        except Exception as error:  # noqa: BLE001
            return f"build raised {error!r}"

    def build_steps(key):
        item = builds[key]
        log_path = out / "logs" / f"build_{item['name']}.log"
        compile_log = out / "logs" / f"compile_{item['name']}.log"
        code, timed_out, seconds = jobs.run(shlex.join(item["command"]), log_path,
                                            options.build_timeout)
        if code == 0 and not timed_out:
            settings, slow_files = write_compile_settings(item["directory"], item["top"])
            if slow_files:
                say(f"[build] {item['name']}: {slow_files // 2} files with long functions "
                    "compile at -O0")
            command = shlex.join(["make", "-C", str(item["directory"]), "-f", item["makefile"],
                                  "-f", settings, "default"])
            code, timed_out, more = jobs.run(command, compile_log, options.build_timeout - seconds,
                                             share=True)
            seconds += more
            log_path = compile_log
        with lock:
            counters["builds"] += 1
            finished = counters["builds"]
        if timed_out or code != 0 or not item["binary"].is_file():
            reason = (f"build timed out after {options.build_timeout:.0f} s" if timed_out
                      else f"build failed, {'; '.join(first_errors(log_path))}")
            say(f"[build {finished:2d}/{len(builds)}] FAIL {item['name']} {seconds:.0f} s "
                f"({', '.join(item['tests'])}), log {log_path}")
            return reason
        say(f"[build {finished:2d}/{len(builds)}] done {item['name']} {seconds:.0f} s "
            f"({len(item['tests'])} tests)")
        return None

    def run_test(test, build_futures):
        name = test["name"]
        if name in problems:
            return problems[name], 0.0
        if test["pre"]:
            code, timed_out, seconds = jobs.run(test["pre"], out / "logs" / f"pre_{name}.log",
                                                test["timeout"])
            if timed_out or code != 0:
                return "pre-step " + (judge(out / "logs" / f"pre_{name}.log", code, timed_out,
                                            test["timeout"]) or "failed"), seconds
        build_failure = build_futures[test["build"]].result()
        if build_failure:
            return build_failure, 0.0
        data = out / "runs" / f"{name}.dat"
        command = shlex.join([str(builds[test["build"]]["binary"]),
                              f"+verilator+seed+{test['seed']}",
                              f"+verilator+coverage+file+{data}", *test["plusargs"]])
        log_path = out / "logs" / f"run_{name}.log"
        code, timed_out, seconds = jobs.run(command, log_path, test["timeout"])
        failure = judge(log_path, code, timed_out, test["timeout"])
        if failure is None and not data.is_file():
            failure = "no coverage data written"
        if failure and not timed_out:
            failure = check_failure(log_path) or failure
        return failure, seconds

    def finish(test, build_futures):
        try:
            failure, seconds = run_test(test, build_futures)
        except Exception as error:  # noqa: BLE001
            failure, seconds = f"runner raised {error!r}", 0.0
        name = test["name"]
        if failure is None:
            word = "PASS"
        elif name in known and failure.startswith(("testbench reported FAIL", "check failed")):
            word = "KNOWN"
        else:
            word = "FAIL"
        with lock:
            counters["runs"] += 1
            results[name] = (word, failure)
            detail = f" ({failure})" if failure else ""
            print(f"[run {counters['runs']:3d}/{len(tests)}] {word} {name} seed {test['seed']} "
                  f"{seconds:.1f} s{detail}", flush=True)

    order = sorted(builds, key=lambda key: -builds[key]["size"])
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(builds) or 1) as build_pool, \
            concurrent.futures.ThreadPoolExecutor(max_workers=len(tests)) as run_pool:
        build_futures = {key: build_pool.submit(build, key) for key in order}
        run_futures = [run_pool.submit(finish, test, build_futures) for test in tests]
        for future in run_futures:
            future.result()

    with open(out / "results.tsv", "w") as handle:
        for test in tests:
            word, failure = results[test["name"]]
            handle.write(f"{test['name']}\t{word}\t{failure or ''}\n")
    return report(tests, results, known, exclusions, exclusion_problems, options, out, start)


def load_results(out, tests):
    """Results of the last run, for a report without new runs."""
    results = {}
    path = out / "results.tsv"
    if not path.is_file():
        sys.exit(f"coverage: {path} does not exist, run make coverage first")
    for line in path.read_text().splitlines():
        name, word, failure = line.split("\t")
        results[name] = (word, failure or None)
    missing = [test["name"] for test in tests if test["name"] not in results]
    if missing:
        sys.exit(f"coverage: no result for {', '.join(missing)} in {path}")
    return results


def builds_of(test):
    """The shipped builds whose code a test runs: one for a build-specific bench, else both.

    A bench of a unit that takes the build as a parameter runs the full build when it sets none, and
    such tests are named *_full.
    """
    words = re.split(r"[_./]", f"{test['name']} {Path(test['file_list']).name}")
    if re.search(r"BUILD\w*=1\b", test["args"]) or "sort" in words:
        return ["sort"]
    if re.search(r"BUILD\w*=0\b", test["args"]) or "full" in words:
        return ["full"]
    return list(BUILDS)


def merge_runs(names, out, label):
    """Merge the data of the named runs into one file and read its points."""
    merged_path = out / f"merged_{label}.dat"
    if merged_path.exists():
        merged_path.unlink()
    if not names:
        return []
    merge_log = out / "logs" / f"merge_{label}.log"
    inputs = [str(out / "runs" / f"{name}.dat") for name in names]
    code, _, _ = run_logged(shlex.join(["verilator_coverage", "--write", str(merged_path), *inputs]),
                            merge_log, 600)
    if code != 0 or not merged_path.is_file():
        raise RuntimeError(f"merging the data of {label} failed, log {merge_log}")
    return read_points(merged_path)


def build_files(build):
    _, sources = flatten(BUILDS[build])
    return {os.path.normpath(source) for source in sources if is_design_file(source)}


def report(tests, results, known, exclusions, exclusion_problems, options, out, start):
    passed = [test["name"] for test in tests if results[test["name"]][0] == "PASS"]
    failed = [test for test in tests if results[test["name"]][0] == "FAIL"]
    known_failed = [test for test in tests if results[test["name"]][0] == "KNOWN"]
    lines = [
        "code: non-blank lines of the design files; lines: lines inside a procedural block or a "
        "conditional operator, reached of measured; branches: arms of if, case and ?:, taken of "
        "measured",
    ]
    misses = []
    all_points = []
    for build in BUILDS:
        names = [name for name in passed
                 if build in builds_of(next(test for test in tests if test["name"] == name))]
        try:
            points = merge_runs(names, out, build)
        except RuntimeError as error:
            print(f"coverage: {error}")
            print(f"coverage: {len(passed)} passed, {len(tests) - len(passed)} failed")
            return 1
        all_points.extend(points)
        files = build_files(build)
        units, missed, measured_files = measure(
            [point for point in points if os.path.normpath(point.get("f", "")) in files],
            exclusions)
        code_lines = defaultdict(int)
        for file_name in files:
            code_lines[unit_of(file_name)] += sum(
                1 for line in source_lines(file_name)
                if line.strip() and not line.strip().startswith("//"))
        lines.append("")
        lines.append(f"build {build} ({BUILDS[build]}), {len(names)} passing runs")
        lines.append(f"{'unit':<8} {'code':>6} {'lines':>13} {'line %':>7} {'branches':>13} "
                     f"{'branch %':>8}")
        total = {"code": 0, "lines": 0, "lines_hit": 0, "branches": 0, "branches_hit": 0}
        for name in sorted(code_lines):
            unit = dict(units.get(name, {"lines": 0, "lines_hit": 0, "branches": 0,
                                         "branches_hit": 0}))
            unit["code"] = code_lines[name]
            for field in total:
                total[field] += unit[field]
            lines.append(row(name, unit))
        lines.append(row("total", total))
        line_pct = percent(total["lines_hit"], total["lines"])
        branch_pct = percent(total["branches_hit"], total["branches"])
        figure = f"lines {line_pct:.1f}%, branches {branch_pct:.1f}%"
        # A file of the list with no points at all is not instantiated by any run of the build
        absent = sorted(file_name for file_name in files - measured_files
                        if MODULE.search("\n".join(source_lines(file_name)))
                        and PROCEDURAL.search("\n".join(source_lines(file_name))))
        if absent:
            lines.append(f"in the file list but instantiated by no passing run: {', '.join(absent)}")
        if line_pct >= GOAL and branch_pct >= GOAL:
            lines.append(f"build {build}: {figure}, goal {GOAL:.0f}% met")
        else:
            name = f"coverage_{build}"
            listed = known.get(name)
            verdict = f"known issue ({listed})" if listed else "missed"
            lines.append(f"build {build}: {figure}, goal {GOAL:.0f}% {verdict}")
            if not listed:
                misses.append(build)
        with open(out / f"missed_{build}.txt", "w") as handle:
            for file_name in sorted(missed):
                for number, kind, comment in sorted(missed[file_name]):
                    handle.write(f"{file_name}:{number} {kind} {comment}".rstrip() + "\n")

    # Annotated design sources of both builds
    design_data = out / "design.dat"
    with open(design_data, "w") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for label in BUILDS:
            path = out / f"merged_{label}.dat"
            for line in (path.read_text(errors="replace").splitlines() if path.exists() else []):
                match = RECORD.match(line)
                if match and "\x01f\x02" in line:
                    file_name = match.group(1).split("\x01f\x02", 1)[1].split("\x01", 1)[0]
                    if is_design_file(os.path.normpath(file_name)):
                        handle.write(line + "\n")
    run_logged(shlex.join(["verilator_coverage", "--annotate", str(out / "annotated"),
                           "--annotate-min", "1", str(design_data)]),
               out / "logs" / "annotate.log", 600)

    for entry in exclusions:
        if not entry["points"]:
            exclusion_problems.append(f"{options.exclusions} line {entry['line']}: "
                                      f"{entry['target']} matches no coverage point")
    covers = cover_points(all_points)
    lines.append("")
    if covers:
        hit = sum(1 for count in covers.values() if count > 0)
        lines.append(f"cover points: {hit} of {len(covers)} hit")
        for (file_name, line, kind, name), count in sorted(covers.items()):
            lines.append(f"  {'hit   ' if count else 'MISSED'} {file_name}:{line} {name} "
                         f"({kind}, {count})")
    else:
        lines.append("cover points: none, no passing run declares a cover property or covergroup")
    lines.append(f"exclusions: {len(exclusions)} entries from {options.exclusions}, points summed "
                 "over the builds")
    for entry in exclusions:
        lines.append(f"  {entry['target']}: {entry['points']} points ({entry['reason']})")
    if options.skipped:
        lines.append(f"not run: {options.skipped} (the checker variants of unit benches, whose "
                     "design code the unit tests run)")

    (out / "summary.txt").write_text("\n".join(lines) + "\n")
    print("coverage: line and branch coverage of rtl/ per shipped build, checkers excluded, first "
          "seed of each test")
    for line in lines:
        print(line)
    print(f"coverage: summary in {out / 'summary.txt'}, missed points in {out}/missed_*.txt, "
          f"annotated sources in {out / 'annotated'}")
    for test in known_failed:
        print(f"known issue {test['name']}: failed under Verilator ({known[test['name']]}), "
              "its data is not merged")
    for test in failed:
        print(f"failed {test['name']}: {results[test['name']][1]}")
    for problem in exclusion_problems:
        print(f"coverage: {problem}")
    for build in misses:
        print(f"coverage: build {build} misses the {GOAL:.0f}% goal and is not a known issue")
    print(f"coverage: run time {time.monotonic() - start:.0f} s")
    failures = len(failed) + len(exclusion_problems) + (len(misses) if options.enforce else 0)
    print(f"coverage: {len(passed)} passed, {len(failed)} failed")
    return 1 if failures else 0


def row(name, unit):
    line_pct = percent(unit["lines_hit"], unit["lines"])
    branch_pct = percent(unit["branches_hit"], unit["branches"])
    return (f"{name:<8} {unit['code']:>6} {unit['lines_hit']:>6}/{unit['lines']:<6} "
            f"{line_pct:>6.1f}% {unit['branches_hit']:>6}/{unit['branches']:<6} {branch_pct:>7.1f}%")


if __name__ == "__main__":
    sys.exit(main())
