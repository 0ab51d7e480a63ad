#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the RTL under Verilator."""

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
from run_tests import judge, read_known_issues  # noqa: E402

GOAL = 90.0
BUILDS = {"full": "rtl/bhr_full.f", "sort": "rtl/bhr_sort.f"}
PLAN = "doc/verification.rst"
PLAN_BUILDS = {"both": ("full", "sort"), "full": ("full",), "sort-only": ("sort",)}
COVER_DIR = Path("dv/coverage")
RECORD = re.compile(r"^C '(.*)' (\d+)\s*$")
FILE_FIELD = re.compile("\x01f\x02([^\x01']*)")
PROCEDURAL = re.compile(r"\b(always\w*|initial|function|task)\b")
MODULE = re.compile(r"^\s*module\s+(\w+)", re.MULTILINE)
BIND = re.compile(r"^\s*bind\s+(\w+)", re.MULTILINE)
LABEL = re.compile(r"^\s*(\w+)\s*:\s*cover\s+property\b", re.MULTILINE)
ERROR_LINE = re.compile(r"^%Error|error:|\*\*\*|Killed")
RETURN = re.compile(r"\breturn\b")
FUNCTION_END = re.compile(r"^\s*endfunction\b")

# Keep the generated functions small enough to compile. The DFG optimizer folds the age matrix of
# the sort-only bin manager (256 lists) into one expression that gcc needs 14 GB to compile, so it is
# turned off, and long functions are split. The model compiles at -O1, because -Os takes several
# times longer for no faster run. Verilation and the C++ compile run as two steps, because the
# first is single-threaded and the second shares the job tokens.
VERILATOR_FLAGS = [
    "--cc", "--exe", "--main", "--timing", "--assert", "--coverage-line", "--coverage-user",
    "-Wno-fatal", "-Wno-lint", "-Wno-style", "-fno-dfg", "--output-split-cfuncs", "1000",
]
LONG_FUNCTION = 50000


def run_logged(command, log_path, timeout, environment=None, pass_fds=()):
    """Run a shell command in its own process group, its output in a log."""
    start = time.monotonic()
    with open(log_path, "w") as log:
        log.write(f"$ {command}\n")
        log.flush()
        process = subprocess.Popen(["bash", "-c", command], stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True, env=environment, pass_fds=pass_fds)
        try:
            code = process.wait(timeout=timeout if timeout > 0 else None)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None, True, time.monotonic() - start
    return code, False, time.monotonic() - start


def available_gb():
    for line in Path("/proc/meminfo").read_text().splitlines():
        if line.startswith("MemAvailable:"):
            return int(line.split()[1]) / 2**20
    return float("inf")


class JobServer:
    """Job tokens in a pipe that every C++ compile shares with the runs, as make's jobserver."""

    def __init__(self, total, memory_gb):
        self.read_fd, self.write_fd = os.pipe()
        os.write(self.write_fd, b"+" * max(1, total))
        self.memory_gb = memory_gb
        self.held = 0
        self.lock = threading.Lock()

    def run(self, command, log_path, timeout, share=False):
        """Run a command on one token; with share, a make draws more tokens from the pipe."""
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
        try:
            if not share:
                return run_logged(command, log_path, timeout)
            environment = dict(os.environ,
                               MAKEFLAGS=f" -j --jobserver-auth={self.read_fd},{self.write_fd}")
            return run_logged(command, log_path, timeout, environment,
                              (self.read_fd, self.write_fd))
        finally:
            with self.lock:
                self.held -= 1
            os.write(self.write_fd, token)


# Test declarations and builds

def read_manifest(path):
    tests = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip():
            continue
        # Make puts a space between the items of a foreach
        fields = line.lstrip(" ").split("\t")
        if fields[0] != "test" or len(fields) != 9:
            sys.exit(f"coverage: cannot read line {number} of {path}")
        name, file_list, top, seeds, timeout, args, pre, _ = (field.strip() for field in fields[1:])
        tests.append({"name": name, "file_list": file_list, "top": top,
                      "seed": seeds.split()[0] if seeds.split() else "",
                      "timeout": float(timeout or 0), "args": args, "pre": pre})
    return tests


def split_args(text):
    """Split a test's arguments into parameters of the build and plusargs of the run."""
    parameters = []
    plusargs = []
    tokens = iter(shlex.split(text))
    for token in tokens:
        value = next(tokens, None) if token == "-G" else token[2:] if token.startswith("-G") else None
        if value:
            parameters.append(value)
        elif token.startswith("+"):
            plusargs.append(token)
        else:
            raise ValueError(f"argument {token!r} is neither -G nor a plusarg")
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
    text = [line.split("//")[0] for line in Path(file_list).read_text().splitlines()]
    tokens = iter(token for line in text if not line.strip().startswith("#") for token in line.split())
    for token in tokens:
        if token == "-f":
            nested = next(tokens, None)
            if nested is None:
                raise ValueError(f"-f without a file list in {file_list}")
            nested_options, nested_sources = flatten(nested, seen_lists)
            options.extend(item for item in nested_options if item not in options)
            sources.extend(item for item in nested_sources if item not in sources)
        elif token.startswith(("+incdir+", "+define+")):
            options.extend([token] if token not in options else [])
        elif token.startswith(("-", "+")):
            raise ValueError(f"option {token!r} in {file_list} is not understood")
        elif not Path(token).is_file():
            raise ValueError(f"{token} in {file_list} does not exist")
        elif token not in sources:
            sources.append(token)
    return options, sources


def cover_checkers(sources):
    """The cover checkers whose bound modules all have their source in the list."""
    stems = {Path(source).stem for source in sources}
    checkers = []
    for path in sorted(COVER_DIR.glob("*_cover.sv")):
        targets = set(BIND.findall(path.read_text()))
        if targets and targets <= stems:
            checkers.append(str(path))
    return checkers


def plan_builds(tests, out):
    """Group the tests into builds of one file list, top and parameter set, and find the runs
    that repeat another's bench, arguments and pre-step with only another seed."""
    builds = {}
    problems = {}
    runs = {}
    for test in tests:
        name = test["name"]
        if "skip" in test:
            continue
        if not (test["file_list"] and test["top"] and test["seed"]):
            problems[name] = f"{name}_F, {name}_TOP and {name}_SEEDS must all be set"
            continue
        try:
            parameters, plusargs = split_args(test["args"])
            options, sources = flatten(test["file_list"])
        except ValueError as error:
            problems[name] = str(error)
            continue
        if not any(is_design_file(source) and MODULE.search("\n".join(source_lines(source)))
                   for source in sources):
            test["skip"] = "its file list holds no design module"
            continue
        key = (test["file_list"], test["top"], parameters)
        # Compare the arguments and pre-step with the test's own output folder left out
        own = f"/{name}/"
        signature = (key, " ".join(plusargs).replace(own, "/*/"), test["pre"].replace(own, "/*/"))
        first = runs.setdefault(signature, name)
        if first != name:
            test["skip"] = f"the bench, arguments and pre-step of {first} with another seed"
            continue
        test["plusargs"] = plusargs
        test["build"] = key
        if key not in builds:
            directory = out / "obj" / name
            checkers = cover_checkers(sources)
            builds[key] = {
                "name": name,
                "directory": directory,
                "binary": directory / f"V{test['top']}",
                "makefile": f"V{test['top']}.mk",
                "top": test["top"],
                "size": sum(Path(source).stat().st_size for source in sources),
                "command": ["verilator", *VERILATOR_FLAGS, *options, *sources, *checkers,
                            "--top-module", test["top"],
                            *[f"-G{parameter}" for parameter in parameters],
                            "--Mdir", str(directory)],
                "tests": [],
            }
        builds[key]["tests"].append(name)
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


# Coverage data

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
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")
                      if "\x02" in item)
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


def is_design_file(path):
    return path.startswith("rtl/") and path.endswith(".sv") and not path.endswith("_chk.sv")


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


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
    if not Path(path).exists():
        return [], [f"exclusion file {path} does not exist"]
    entries = []
    problems = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        target, _, reason = text.partition("#")
        target = target.strip()
        entry = {"line": number, "target": target, "file": None, "lines": None, "rule": None,
                 "reason": reason.strip(), "points": 0}
        file_name, _, spec = target.partition(":")
        problem = None
        if not entry["reason"]:
            problem = "exclusion without a reason"
        elif target == "return-arms":
            entry["rule"] = target
        elif not Path(file_name).is_file():
            problem = f"{file_name} does not exist"
        elif spec.startswith("function "):
            entry["lines"] = function_lines(file_name, spec.split()[1])
            if entry["lines"] is None:
                problem = f"no {spec} in {file_name}"
        elif spec:
            try:
                entry["lines"] = parse_lines(spec)
            except ValueError:
                problem = f"cannot read lines {spec!r}"
        if problem:
            problems.append(f"{path} line {number}: {problem}")
            continue
        entry["file"] = None if entry["rule"] else file_name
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
            merged[key] = {"file": file_name, "type": point["t"], "comment": point.get("o", ""),
                           "line": int(point.get("l", 0)),
                           "lines": parse_lines(point.get("S", "")), "count": 0}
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

    units = defaultdict(lambda: {"lines": 0, "lines_hit": 0, "branches": 0, "branches_hit": 0})
    missed = defaultdict(list)
    for (file_name, number), hit in line_state.items():
        units[unit_of(file_name)]["lines"] += 1
        units[unit_of(file_name)]["lines_hit"] += hit
        if not hit:
            missed[file_name].append((number, "line", ""))
    for point in branches:
        units[unit_of(point["file"])]["branches"] += 1
        units[unit_of(point["file"])]["branches_hit"] += point["count"] > 0
        if point["count"] == 0:
            missed[point["file"]].append((point["line"], "branch", point["comment"]))
    return units, missed, {point["file"] for point in merged.values()}


def cover_counts(points):
    """Hits of every cover property and covergroup bin, by checker module and name, all instances
    summed."""
    counts = defaultdict(int)
    for point in points:
        if point.get("t") in ("user", "covergroup"):
            # Verilator names a parameterized module's copies module__PARAMETERS
            module = point.get("page", "").split("/")[-1].split("__")[0]
            name = point.get("h", "") if point["t"] == "covergroup" else point.get("o", "")
            counts[(module, name)] += point["count"]
    return counts


# Test plan

def read_plan(path):
    """The rows of the cover point table in the test plan: name, builds and checker."""
    lines = Path(path).read_text().splitlines() if Path(path).is_file() else []
    if "Cover points" not in lines:
        return [], [f"{path} has no section 'Cover points'"]
    start = lines.index("Cover points")
    table = next((index for index in range(start, len(lines))
                  if lines[index].startswith(".. list-table::")), len(lines))
    rows = []
    cells = None
    for line in lines[table + 1:]:
        if line and not line.startswith(" "):
            break
        if line.strip().startswith("* - "):
            cells = [line.strip()[4:]]
            rows.append(cells)
        elif line.strip().startswith("- ") and cells is not None:
            cells.append(line.strip()[2:])
        elif line.strip() and cells is not None:
            cells[-1] += " " + line.strip()
    points = []
    problems = []
    for cells in rows[1:]:
        name = cells[0].strip("`")
        builds = PLAN_BUILDS.get(cells[2].lower()) if len(cells) == 4 else None
        if len(cells) != 4 or not re.fullmatch(r"\w+", name) or builds is None:
            problems.append(f"{path}: cannot read the cover point row {' | '.join(cells)!r}")
            continue
        points.append({"name": name, "builds": builds, "checker": cells[3].strip("`")})
    if not points:
        problems.append(f"{path}: the section 'Cover points' lists no cover point")
    return points, problems


def check_plan(points):
    """Match the plan to the labels of the cover properties in the checkers."""
    declared = {}
    for path in sorted(COVER_DIR.glob("*_cover.sv")):
        for name in LABEL.findall(path.read_text()):
            declared[name] = path.name
    problems = []
    for point in points:
        if declared.get(point["name"]) != point["checker"]:
            problems.append(f"cover point {point['name']} is not a cover property of "
                            f"{COVER_DIR / point['checker']}")
    planned = [point["name"] for point in points]
    problems.extend(f"cover point {name} is in the test plan twice"
                    for name in sorted({name for name in planned if planned.count(name) > 1}))
    for name in sorted(set(declared) - set(planned)):
        problems.append(f"cover property {name} of {COVER_DIR / declared[name]} is not in the "
                        "test plan")
    return problems


# Runs

def run_all(tests, builds, problems, options, out):
    jobs = JobServer(options.jobs, options.memory_per_job)
    lock = threading.Lock()
    counters = {"builds": 0, "runs": 0}
    results = {}

    def say(text):
        with lock:
            print(text, flush=True)

    def build(key):
        try:
            return build_steps(builds[key])
        except Exception as error:  # noqa: BLE001
            return f"build raised {error!r}"

    def build_steps(item):
        log_path = out / "logs" / f"build_{item['name']}.log"
        code, timed_out, seconds = jobs.run(shlex.join(item["command"]), log_path,
                                            options.build_timeout)
        if code == 0 and not timed_out:
            settings, slow_files = write_compile_settings(item["directory"], item["top"])
            if slow_files:
                say(f"[build] {item['name']}: {slow_files // 2} files with long functions "
                    "compile at -O0")
            log_path = out / "logs" / f"compile_{item['name']}.log"
            command = shlex.join(["make", "-C", str(item["directory"]), "-f", item["makefile"],
                                  "-f", settings, "default"])
            code, timed_out, more = jobs.run(command, log_path, options.build_timeout - seconds,
                                             share=True)
            seconds += more
        with lock:
            counters["builds"] += 1
            finished = counters["builds"]
        if timed_out or code != 0 or not item["binary"].is_file():
            say(f"[build {finished:2d}/{len(builds)}] FAIL {item['name']} {seconds:.0f} s "
                f"({', '.join(item['tests'])}), log {log_path}")
            return (f"build timed out after {options.build_timeout:.0f} s" if timed_out
                    else f"build failed, {'; '.join(first_errors(log_path))}")
        say(f"[build {finished:2d}/{len(builds)}] done {item['name']} {seconds:.0f} s "
            f"({len(item['tests'])} tests)")
        return None

    def run_test(test, build_futures):
        name = test["name"]
        if name in problems:
            return problems[name], 0.0
        if test["pre"]:
            log_path = out / "logs" / f"pre_{name}.log"
            code, timed_out, seconds = jobs.run(test["pre"], log_path, test["timeout"])
            if timed_out or code != 0:
                return "pre-step " + (judge(log_path, code, timed_out, test["timeout"])
                                      or "failed"), seconds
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
        elif name in options.known and failure.startswith(("testbench reported FAIL",
                                                           "check failed")):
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
        for future in [run_pool.submit(finish, test, build_futures) for test in tests]:
            future.result()

    with open(out / "results.tsv", "w") as handle:
        for test in tests:
            word, failure = results[test["name"]]
            handle.write(f"{test['name']}\t{word}\t{failure or ''}\n")
    return results


def load_results(out, tests):
    """Results of the last run, for a report without new runs."""
    path = out / "results.tsv"
    if not path.is_file():
        sys.exit(f"coverage: {path} does not exist, run make coverage first")
    results = {}
    for line in path.read_text().splitlines():
        name, word, failure = line.split("\t")
        results[name] = (word, failure or None)
    missing = [test["name"] for test in tests if test["name"] not in results]
    if missing:
        sys.exit(f"coverage: no result for {', '.join(missing)} in {path}")
    return results


# Report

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


def row(name, unit):
    line_pct = percent(unit["lines_hit"], unit["lines"])
    branch_pct = percent(unit["branches_hit"], unit["branches"])
    return (f"{name:<8} {unit['code']:>6} {unit['lines_hit']:>6}/{unit['lines']:<6} "
            f"{line_pct:>6.1f}% {unit['branches_hit']:>6}/{unit['branches']:<6} {branch_pct:>7.1f}%")


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def report_build(build, points, exclusions, known, out, lines):
    """Lines and branches of one build per unit; returns True when the goal is missed."""
    _, sources = flatten(BUILDS[build])
    files = {os.path.normpath(source) for source in sources if is_design_file(source)}
    units, missed, measured_files = measure(
        [point for point in points if os.path.normpath(point.get("f", "")) in files], exclusions)
    lines.append(f"{'unit':<8} {'code':>6} {'lines':>13} {'line %':>7} {'branches':>13} "
                 f"{'branch %':>8}")
    total = dict.fromkeys(("code", "lines", "lines_hit", "branches", "branches_hit"), 0)
    for name in sorted({unit_of(file_name) for file_name in files}):
        code = sum(1 for file_name in files if unit_of(file_name) == name
                   for line in source_lines(file_name)
                   if line.strip() and not line.strip().startswith("//"))
        unit = dict(units.get(name, dict.fromkeys(total, 0)), code=code)
        for field in total:
            total[field] += unit[field]
        lines.append(row(name, unit))
    lines.append(row("total", total))
    line_pct = percent(total["lines_hit"], total["lines"])
    branch_pct = percent(total["branches_hit"], total["branches"])
    # A file of the list with no points at all is not instantiated by any run of the build
    absent = sorted(file_name for file_name in files - measured_files
                    if MODULE.search("\n".join(source_lines(file_name)))
                    and PROCEDURAL.search("\n".join(source_lines(file_name))))
    if absent:
        lines.append(f"in the file list but instantiated by no passing run: {', '.join(absent)}")
    with open(out / f"missed_{build}.txt", "w") as handle:
        for file_name in sorted(missed):
            for number, kind, comment in sorted(missed[file_name]):
                handle.write(f"{file_name}:{number} {kind} {comment}".rstrip() + "\n")
    figure = f"lines {line_pct:.1f}%, branches {branch_pct:.1f}%"
    if line_pct >= GOAL and branch_pct >= GOAL:
        lines.append(f"build {build}: {figure}, goal {GOAL:.0f}% met")
        return False
    listed = known.get(f"coverage_{build}")
    lines.append(f"build {build}: {figure}, goal {GOAL:.0f}% "
                 f"{f'known issue ({listed})' if listed else 'missed'}")
    return not listed


def report_covers(plan, counts, known, lines):
    """Each cover point of the plan in each of its builds; returns the misses and the problems."""
    misses = []
    problems = []
    for build in BUILDS:
        rows = []
        for point in plan:
            key = (point["checker"].removesuffix(".sv"), point["name"])
            if build not in point["builds"]:
                continue
            if key not in counts[build]:
                problems.append(f"cover point {point['name']} is in no passing run of build {build}")
                rows.append(f"  ABSENT {point['name']} (in no passing run of the build)")
                continue
            count = counts[build][key]
            listed = known.get(point["name"])
            if count:
                rows.append(f"  hit    {point['name']} ({count})")
            elif listed:
                rows.append(f"  KNOWN  {point['name']} (0), {listed}")
            else:
                rows.append(f"  MISSED {point['name']} (0)")
                misses.append(f"{point['name']} ({build})")
        hits = sum(1 for text in rows if text.startswith("  hit"))
        lines.append(f"cover points of build {build}: {hits} of {len(rows)} hit")
        lines.extend(rows)
    planned = {(point["checker"].removesuffix(".sv"), point["name"]) for point in plan}
    for module, name in sorted({key for build in BUILDS for key in counts[build]} - planned):
        problems.append(f"cover point {name} of {module} is not in the test plan")
    return misses, problems


def report(tests, results, known, exclusions, problems, options, out, start):
    passed = [test for test in tests if results[test["name"]][0] == "PASS"]
    failed = [test for test in tests if results[test["name"]][0] == "FAIL"]
    known_failed = [test for test in tests if results[test["name"]][0] == "KNOWN"]
    plan, plan_problems = read_plan(PLAN)
    problems = problems + plan_problems + check_plan(plan)
    lines = [
        "code: non-blank lines of the design files; lines: lines inside a procedural block or a "
        "conditional operator, reached of measured; branches: arms of if, case and ?:, taken of "
        "measured",
    ]
    goal_misses = []
    counts = {}
    for build in BUILDS:
        names = [test["name"] for test in passed if build in builds_of(test)]
        try:
            points = merge_runs(names, out, build)
        except (RuntimeError, ValueError) as error:
            print(f"coverage: {error}")
            print(f"coverage: {len(passed)} passed, {len(tests) - len(passed)} failed")
            return 1
        counts[build] = cover_counts(points)
        lines.extend(["", f"build {build} ({BUILDS[build]}), {len(names)} passing runs"])
        if report_build(build, points, exclusions, known, out, lines):
            goal_misses.append(build)

    # Annotated design sources of both builds
    design_data = out / "design.dat"
    records = [line for build in BUILDS if (out / f"merged_{build}.dat").exists()
               for line in (out / f"merged_{build}.dat").read_text(errors="replace").splitlines()
               if (match := FILE_FIELD.search(line))
               and is_design_file(os.path.normpath(match.group(1)))]
    design_data.write_text("# SystemC::Coverage-3\n" + "".join(f"{line}\n" for line in records))
    code, _, _ = run_logged(shlex.join(["verilator_coverage", "--annotate", str(out / "annotated"),
                                        "--annotate-min", "1", str(design_data)]),
                            out / "logs" / "annotate.log", 600)
    if code != 0:
        problems.append(f"annotating the sources failed, log {out / 'logs' / 'annotate.log'}")

    lines.append("")
    cover_misses, cover_problems = report_covers(plan, counts, known, lines)
    problems.extend(cover_problems)
    for entry in exclusions:
        if not entry["points"]:
            problems.append(f"{options.exclusions} line {entry['line']}: {entry['target']} "
                            "matches no coverage point")
    lines.append(f"exclusions: {len(exclusions)} entries from {options.exclusions}, points summed "
                 "over the builds")
    lines.extend(f"  {entry['target']}: {entry['points']} points ({entry['reason']})"
                 for entry in exclusions)
    for test in options.not_run:
        lines.append(f"not run: {test['name']} ({test['skip']})")

    (out / "summary.txt").write_text("\n".join(lines) + "\n")
    print("coverage: line and branch coverage of rtl/ per shipped build, checkers excluded, first "
          "seed of each test, and the cover points of the test plan")
    for line in lines:
        print(line)
    print(f"coverage: summary in {out / 'summary.txt'}, missed points in {out}/missed_*.txt, "
          f"annotated sources in {out / 'annotated'}")
    print("\n".join(
        [f"known issue {test['name']}: failed under Verilator ({known[test['name']]}), its data "
         "is not merged" for test in known_failed]
        + [f"failed {test['name']}: {results[test['name']][1]}" for test in failed]
        + [f"coverage: {problem}" for problem in problems]
        + [f"coverage: build {build} misses the {GOAL:.0f}% goal and is not a known issue"
           for build in goal_misses]
        + [f"coverage: cover point {name} is missed and not a known issue" for name in cover_misses]))
    print(f"coverage: run time {time.monotonic() - start:.0f} s")
    enforced = len(goal_misses) + len(cover_misses) if options.enforce else 0
    print(f"coverage: {len(passed)} passed, {len(failed)} failed")
    return 1 if failed or problems or enforced else 0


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
                        help="also fail when a build is below the goal or a cover point is missed, "
                        "and neither is a known issue")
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
    for test in declared:
        if prefixes and test["name"].startswith(prefixes):
            test["skip"] = "named in COVERAGE_SKIP"
    options.known = read_known_issues(options.known)
    exclusions, problems = read_exclusions(options.exclusions)
    builds, test_problems = plan_builds(declared, out)
    options.not_run = [test for test in declared if "skip" in test]
    tests = [test for test in declared if "skip" not in test]
    if not tests:
        print("coverage: no tests declared")
        print("coverage: 0 passed, 1 failed")
        return 1
    if options.report_only:
        results = load_results(out, tests)
    else:
        for stale in (out / "runs").glob("*.dat"):
            stale.unlink()
        version = subprocess.run(["verilator", "--version"], capture_output=True, text=True)
        print(f"coverage: {version.stdout.strip() or 'verilator not found'}")
        print(f"coverage: {len(tests)} tests in {len(builds)} builds on {options.jobs} jobs, "
              f"first seed of each, {len(options.not_run)} not run, logs in {out / 'logs'}")
        results = run_all(tests, builds, test_problems, options, out)
    return report(tests, results, options.known, exclusions, problems, options, out, start)


if __name__ == "__main__":
    sys.exit(main())
