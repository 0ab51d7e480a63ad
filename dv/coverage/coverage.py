#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the RTL under Verilator."""

import argparse
import os
import re
import resource
import shlex
import shutil
import subprocess
import sys
import time
from collections import defaultdict
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
from run_tests import read_known_issues  # noqa: E402

GOAL = 90.0
BUILDS = {"full": "rtl/bhr_full.f", "sort": "rtl/bhr_sort.f"}
PLAN = Path("doc/verification.rst")
PLAN_BUILDS = {"both": ("full", "sort"), "full": ("full",), "sort-only": ("sort",)}
COVER_DIR = Path("dv/coverage")
SCRIPT = "dv/coverage/coverage.py"
MODULE = re.compile(r"^\s*module\s+\w+", re.M)

# The DFG optimizer folds the sort-only age matrix (256 lists) into one expression that gcc needs
# 14 GB to compile, so it is off and long functions are split. The C++ files are five times the
# default size, because every compile loads the precompiled header first, which takes 0.6 s of CPU
# for the full build's top model.
VERILATOR_FLAGS = [
    "--cc", "--exe", "--main", "--timing", "--assert", "--coverage-line", "--coverage-user",
    "-Wno-fatal", "-Wno-lint", "-Wno-style", "-fno-dfg", "--output-split-cfuncs", "1000",
    "--output-split", "100000",
]
LONG_FUNCTION = 50000


def is_design_file(path):
    return path.startswith("rtl/") and path.endswith(".sv") and not path.endswith("_chk.sv")


def source_text(path, cache={}):
    if path not in cache:
        cache[path] = Path(path).read_text(errors="replace") if Path(path).is_file() else ""
    return cache[path]


def flatten(file_list, seen=()):
    """Options, sources and file lists of a file list and the lists it includes, each once."""
    if file_list in seen or not Path(file_list).is_file():
        raise ValueError(f"file list {file_list} does not exist or includes itself")
    options, sources, lists = [], [], [file_list]
    text = Path(file_list).read_text().splitlines()
    tokens = iter(" ".join(line.split("//")[0] for line in text if not line.startswith("#")).split())
    for token in tokens:
        if token == "-f":
            for mine, theirs in zip((options, sources, lists), flatten(next(tokens), (*seen, file_list))):
                mine += [item for item in theirs if item not in mine]
        elif token.startswith(("+incdir+", "+define+")):
            options += [token] if token not in options else []
        elif token.startswith(("-", "+")) or not Path(token).is_file():
            raise ValueError(f"{token} in {file_list} is neither a source nor an include or define")
        elif token not in sources:
            sources.append(token)
    return options, sources, lists


def plan_test(fields, options, signatures):
    """The fate of one declared test: ('skip' or 'problem', reason), or ('run', key, files, plusargs)."""
    name, file_list, top, seeds, _, args, pre, _ = fields
    if options.skip and name.startswith(tuple(options.skip.split())):
        return "skip", "named in COVERAGE_SKIP"
    if not (file_list and top and seeds):
        return "problem", f"{name}_F, {name}_TOP and {name}_SEEDS must all be set"
    try:
        tokens = shlex.split(args.replace("-G ", "-G"))
        parameters = tuple(token[2:] for token in tokens if token.startswith("-G"))
        plusargs = [token for token in tokens if token.startswith("+")]
        if len(parameters) + len(plusargs) != len(tokens):
            raise ValueError(f"arguments {args!r} are not all -GNAME=VALUE or plusargs")
        files = flatten(file_list)
    except ValueError as error:
        return "problem", str(error)
    if not any(is_design_file(source) and MODULE.search(source_text(source)) for source in files[1]):
        return "skip", "its file list holds no design module"

    # Skip a run that differs from an earlier one only by its seed and own output folder
    key = (file_list, top, parameters)
    own = f"/{name}/"
    first = signatures.setdefault((key, " ".join(plusargs).replace(own, "/*/"), pre.replace(own, "/*/")), name)
    if first != name:
        return "skip", f"the bench, arguments and pre-step of {first} with another seed"
    return "run", key, files, plusargs


def plan(options):
    """Write a makefile with a rule for every Verilator build and run, and the fate of every test."""
    out = Path(options.out)
    builds, signatures, rows, runs = {}, {}, [], {}
    for number, line in enumerate(Path(options.manifest).read_text().splitlines(), 1):
        if not line.strip():
            continue
        # Make puts a space between the items of a foreach
        fields = [field.strip() for field in line.lstrip(" ").split("\t")]
        if fields[0] != "test" or len(fields) != 9:
            sys.exit(f"coverage: cannot read line {number} of {options.manifest}")
        name, file_list, top, seeds, timeout, args, pre, _ = fields[1:]
        fate = plan_test(fields[1:], options, signatures)
        if fate[0] != "run":
            rows.append((name, *fate))
            continue
        _, key, (flags, sources, lists), plusargs = fate

        # Build each bench and parameter set once, with the checkers of the modules it holds. Coverage
        # is off in the testbench, models and BFMs, because only the RTL is measured and their points
        # only add C++ to compile.
        if key not in builds:
            stems = {Path(source).stem for source in sources}
            checkers = [str(path) for path in sorted(COVER_DIR.glob("*_cover.sv"))
                        if set(re.findall(r"^\s*bind\s+(\w+)", path.read_text(), re.M)) <= stems]
            config = out / "obj" / f"{name}.vlt"
            config.parent.mkdir(parents=True, exist_ok=True)
            config.write_text("`verilator_config\n" + "".join(
                f'coverage_off -file "{source}"\n' for source in sources if not source.startswith("rtl/")))
            builds[key] = {"name": name, "top": top, "inputs": [*lists, *sources, *checkers],
                           "command": ["verilator", *VERILATOR_FLAGS, str(config), *flags, *sources,
                                       *checkers, "--top-module", top, *[f"-G{item}" for item in key[2]]]}
        build = builds[key]

        # A unit bench that takes the build as a parameter runs the full build when it sets none
        words = re.split(r"[_./]", f"{name} {Path(file_list).name}")
        if re.search(r"BUILD\w*=1\b", args) or "sort" in words:
            shipped = "sort"
        elif re.search(r"BUILD\w*=0\b", args) or "full" in words:
            shipped = "full"
        else:
            shipped = "full sort"
        rows.append((name, "run", build["name"], shipped))
        seed = seeds.split()[0]
        command = shlex.join([str(out / "obj" / build["name"] / f"V{top}"), f"+verilator+seed+{seed}",
                              f"+verilator+coverage+file+{out / 'data' / f'{name}.dat'}", *plusargs])
        runs[name] = (build, f"test\t{name}\t{file_list}\t{top}\t{timeout}\t{pre}\n"
                      f"run\t{name}\t{seed}\t{command}\n", seed)

    # Start the runs of the largest models first, so that the longest builds start early
    size = {build["name"]: sum(map(os.path.getsize, build["inputs"])) for build in builds.values()}
    order = sorted(runs, key=lambda name: -size[runs[name][0]["name"]])
    logs = out / "logs"
    rules = [f"# Coverage builds and runs, written by {SCRIPT}", "",
             f"all: {' '.join(f'run-{name}' for name in order)}", "",
             f".PHONY: all {' '.join(f'run-{name}' for name in order)}", ""]

    # Compile the Verilator runtime once, for an empty module translated with the same flags, and copy
    # its objects into every model, because each model would otherwise compile the same runtime again
    runtime = out / "obj" / "runtime"
    runtime.parent.mkdir(parents=True, exist_ok=True)
    (out / "obj" / "runtime.mk").write_text("runtime-objects: $(VK_GLOBAL_OBJS)\n")
    empty = out / "obj" / "coverage_runtime.sv"
    empty.write_text("module coverage_runtime;\n  initial #1 $finish;\nendmodule\n")
    rules += [f"{runtime}/built: {SCRIPT}",
              "\t@echo 'coverage: building the Verilator runtime'",
              f"\t@rm -rf {runtime} && mkdir -p {runtime} {logs}",
              f"\t@{shlex.join(['verilator', *VERILATOR_FLAGS])} {empty} --Mdir {runtime}"
              f" > {logs}/runtime.log 2>&1 || {{ tail -n 20 {logs}/runtime.log; exit 1; }}",
              f"\t@$(MAKE) --no-print-directory -C {runtime} -f Vcoverage_runtime.mk"
              f" -f ../runtime.mk runtime-objects >> {logs}/runtime.log 2>&1"
              f" || {{ tail -n 20 {logs}/runtime.log; exit 1; }}",
              "\t@touch $@", ""]
    for build in builds.values():
        folder = out / "obj" / build["name"]
        rules += [f"{folder}/built: {' '.join(build['inputs'])} {SCRIPT} {runtime}/built",
                  f"\t+@$(PYTHON) {SCRIPT} build --make '$(MAKE)' --logs {logs} --runtime {runtime} {folder}"
                  f" {build['top']} {shlex.join(build['command'])}", ""]
    (out / "runs").mkdir(parents=True, exist_ok=True)
    for name in order:
        build, manifest, _ = runs[name]
        (out / "runs" / f"{name}.tsv").write_text(manifest)
        rules += [f"run-{name}: {out / 'obj' / build['name'] / 'built'}",
                  f"\t-@$(PYTHON) dv/run_tests.py --manifest {out / 'runs' / name}.tsv --known $(KNOWN)"
                  f" --out {out / 'runs' / name} --jobs 1 | sed -n 's/^\\[ *1\\/1\\] /coverage: run /p'", ""]
    (out / "runs.mk").write_text("\n".join(rules))
    (out / "plan.tsv").write_text("".join("\t".join(row) + "\n" for row in rows))
    (out / "covered.tsv").write_text("".join(f"{name}\t{runs[name][2]}\n" for name in order))
    states = [row[1] for row in rows]
    print(f"coverage: {states.count('run')} tests in {len(builds)} builds, first seed of each, "
          f"{states.count('skip')} not run")
    return 0


def build(options):
    """Translate one model, compile it with the shared runtime, and report the CPU time of each step."""
    folder, name, logs = Path(options.folder), Path(options.folder).name, Path(options.logs)
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    logs.mkdir(parents=True, exist_ok=True)
    print(f"coverage: building {name}", flush=True)
    start, times = time.time(), []
    steps = [("translation", [*options.command, "--Mdir", str(folder)], logs / f"build_{name}.log"),
             ("compile", [*shlex.split(options.make), "--no-print-directory", "-C", str(folder),
                          "-f", f"V{options.top}.mk", "-f", "coverage_settings.mk", "default"],
              logs / f"compile_{name}.log")]
    for step, command, log in steps:
        if step == "compile":
            for objects in Path(options.runtime).glob("verilated*.o"):
                shutil.copy(objects, folder)
            write_settings(folder, options.top)
        before = resource.getrusage(resource.RUSAGE_CHILDREN)
        with open(log, "w") as output:
            status = subprocess.run(command, stdout=output, stderr=subprocess.STDOUT).returncode
        after = resource.getrusage(resource.RUSAGE_CHILDREN)
        times.append(f"{step} {after.ru_utime - before.ru_utime:.0f} s user "
                     f"{after.ru_stime - before.ru_stime:.0f} s system")
        if status:
            print("".join(log.read_text(errors="replace").splitlines(True)[-20:]), end="")
            print(f"coverage: building {name} failed, log {log}")
            return 1
    (folder / "built").touch()
    print(f"coverage: built {name} in {time.time() - start:.0f} s, {', '.join(times)}")
    return 0


def write_settings(folder, top):
    """Compile the evaluation at -O1, and a file with a function too long for that at -O0, with the
    plain header because the precompiled one is built at -O1. The code run once at the start, which
    registers every coverage point, compiles at -O0, because at the default -Os it took most of the
    compile time of the largest models and optimizing it saves no run time."""
    lines = ["OPT_FAST = -O1", "OPT_SLOW = -O0"]
    for source in sorted(folder.glob("*.cpp")):
        if source.stat().st_size < 4_000_000:
            continue
        longest = length = 0
        for line in open(source, errors="replace"):
            if line.startswith("}"):
                longest, length = max(longest, length), -1
            elif length >= 0:
                length += 1
            elif line.rstrip().endswith(") {") and not line[0].isspace():
                length = 0
        if longest > LONG_FUNCTION:
            lines += [f"{source.stem}.o: OPT_FAST = -O0",
                      f"{source.stem}.o: VK_PCH_I_FAST = -include V{top}__pch.h"]
            print(f"coverage: {source.name} has a function of {longest} lines and compiles at -O0")
    (folder / "coverage_settings.mk").write_text("\n".join(lines) + "\n")
    return 0


def read_points(path):
    """The records of a coverage data file, as dictionaries of their fields and count."""
    points = []
    for line in Path(path).read_text(errors="replace").splitlines():
        match = re.match(r"^C '(.*)' (\d+)\s*$", line)
        if match:
            points.append(dict(item.split("\x02", 1) for item in match.group(1).split("\x01")
                               if "\x02" in item))
            points[-1]["count"] = int(match.group(2))
        elif line.strip() and not line.startswith("#"):
            raise ValueError(f"cannot read coverage record {line[:80]!r} in {path}")
    return points


def parse_lines(spec):
    lines = set()
    for part in filter(None, spec.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path):
    """Entries of FILE, FILE:LINES, FILE:function NAME or return-arms, each with '#' and a reason."""
    entries, problems = [], []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        target, _, reason = line.partition("#")
        target = target.strip()
        if not target:
            continue
        file_name, _, spec = target.partition(":")
        entry = {"line": number, "target": target, "reason": reason.strip(), "points": 0,
                 "file": None if target == "return-arms" else file_name, "lines": None}
        if spec.startswith("function "):
            text = source_text(file_name).splitlines()
            header = [index for index, code in enumerate(text)
                      if re.search(rf"^\s*function\b.*\b{re.escape(spec.split()[1])}\s*\(", code)]
            ends = [index for index, code in enumerate(text)
                    if header and index >= header[0] and re.match(r"\s*endfunction\b", code)]
            entry["lines"] = set(range(header[0] + 1, ends[0] + 2)) if ends else set()
        elif spec:
            entry["lines"] = parse_lines(spec)
        if not entry["reason"]:
            problems.append(f"{path} line {number}: exclusion without a reason")
        elif entry["file"] and not Path(file_name).is_file() or entry["lines"] == set():
            problems.append(f"{path} line {number}: {target} names no file, lines or function")
        else:
            entries.append(entry)
    return entries, problems


def excluded(entries, point):
    """Count a point against the first entry that names any of its lines. Verilator counts no arm
    that returns from a function, so return-arms takes the zero arms that hold a return."""
    for entry in entries:
        if entry["file"] is None:
            text = source_text(point["file"]).splitlines()
            hit = point["count"] == 0 and point["comment"] != "block" and any(
                re.search(r"\breturn\b", text[number - 1]) for number in point["lines"]
                if 0 < number <= len(text))
        else:
            hit = entry["file"] == point["file"] and (
                entry["lines"] is None or bool((point["lines"] or {point["line"]}) & entry["lines"]))
        if hit:
            entry["points"] += 1
            return True
    return False


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


def measure(points, files, exclusions):
    """Lines and branches per unit, with every instance of a source point merged. A line ran when
    every block holding it ran or, where only conditional operators hold it, either arm."""
    merged = {}
    for point in points:
        file_name = os.path.normpath(point.get("f", ""))
        if file_name in files and point.get("t") in ("line", "branch"):
            key = (file_name, point.get("l"), point.get("n"), point["t"], point.get("o"))
            merged.setdefault(key, {"file": file_name, "type": point["t"], "comment": point.get("o", ""),
                                    "line": int(point.get("l", 0)),
                                    "lines": parse_lines(point.get("S", "")), "count": 0})
            merged[key]["count"] += point["count"]
    blocks, arms, branches = defaultdict(list), defaultdict(list), []
    for point in merged.values():
        if excluded(exclusions, point):
            continue
        if point["type"] == "branch":
            branches.append(point)
        for number in point["lines"]:
            holders = arms if point["comment"].startswith("cond_") else blocks
            holders[point["file"], number].append(point["count"] > 0)
    units = defaultdict(lambda: defaultdict(int))
    missed = []
    for file_name, number in set(blocks) | set(arms):
        hit = all(blocks[file_name, number]) if blocks[file_name, number] else any(arms[file_name, number])
        units[unit_of(file_name)]["lines"] += 1
        units[unit_of(file_name)]["lines_hit"] += hit
        missed += [] if hit else [f"{file_name}:{number} line"]
    for point in branches:
        units[unit_of(point["file"])]["branches"] += 1
        units[unit_of(point["file"])]["branches_hit"] += point["count"] > 0
        missed += [] if point["count"] else [f"{point['file']}:{point['line']} branch {point['comment']}"]
    return units, sorted(missed), {point["file"] for point in merged.values()}


def row(name, unit):
    line = 100.0 * unit["lines_hit"] / unit["lines"] if unit["lines"] else 0.0
    branch = 100.0 * unit["branches_hit"] / unit["branches"] if unit["branches"] else 0.0
    return (f"{name:<8} {unit['lines_hit']:>6}/{unit['lines']:<6} {line:>6.1f}% "
            f"{unit['branches_hit']:>6}/{unit['branches']:<6} {branch:>7.1f}%"), line, branch


def report_build(build, points, exclusions, known, out, lines):
    """The table of one build; its verdict, met, known or missed."""
    files = {os.path.normpath(source) for source in flatten(BUILDS[build])[1] if is_design_file(source)}
    units, missed, measured = measure(points, files, exclusions)
    (out / f"missed_{build}.txt").write_text("".join(f"{text}\n" for text in missed))
    lines.append(f"{'unit':<8} {'lines':>13} {'line %':>7} {'branches':>13} {'branch %':>8}")
    total = defaultdict(int)
    for name in sorted({unit_of(file_name) for file_name in files}):
        for field in ("lines", "lines_hit", "branches", "branches_hit"):
            total[field] += units[name][field]
        lines.append(row(name, units[name])[0])
    text, line, branch = row("total", total)
    lines.append(text)

    # A file of the list with no points at all is instantiated by no run of the build
    absent = sorted(file_name for file_name in files - measured if MODULE.search(source_text(file_name))
                    and re.search(r"\b(always\w*|initial|function|task)\b", source_text(file_name)))
    if absent:
        lines.append(f"in the file list but instantiated by no passing run: {', '.join(absent)}")
    listed = known.get(f"coverage_{build}")
    verdict = "met" if line >= GOAL and branch >= GOAL else "known" if listed else "missed"
    lines.append(f"build {build}: lines {line:.1f}%, branches {branch:.1f}%, goal {GOAL:.0f}% "
                 + (f"known issue ({listed})" if verdict == "known" else verdict))
    return verdict


def read_plan():
    """Rows of the list-table under 'Cover points' in the test plan, checked against the labels of
    the cover properties in the checkers."""
    section = PLAN.read_text().split("\nCover points\n", 1)
    if len(section) < 2:
        return [], [f"{PLAN} has no section 'Cover points'"]
    rows = []
    for line in section[1].split(".. list-table::", 1)[-1].split("\n")[1:]:
        if line and not line.startswith(" "):
            break
        if line.strip().startswith("* - "):
            rows.append([line.strip()[4:]])
        elif line.strip().startswith("- ") and rows:
            rows[-1].append(line.strip()[2:])
        elif line.strip() and rows:
            rows[-1][-1] += " " + line.strip()
    points, problems = [], []
    for cells in rows[1:]:
        builds = PLAN_BUILDS.get(cells[2].lower()) if len(cells) == 4 else None
        if builds is None or not re.fullmatch(r"\w+", cells[0].strip("`")):
            problems.append(f"{PLAN}: cannot read the cover point row {' | '.join(cells)!r}")
        else:
            points.append({"name": cells[0].strip("`"), "builds": builds, "checker": cells[3].strip("`")})
    if not points:
        problems.append(f"{PLAN}: the section 'Cover points' lists no cover point")
    declared = {name: path.name for path in sorted(COVER_DIR.glob("*_cover.sv"))
                for name in re.findall(r"^\s*(\w+)\s*:\s*cover\s+property\b", path.read_text(), re.M)}
    names = [point["name"] for point in points]
    problems += [f"cover point {point['name']} is not a cover property of {COVER_DIR / point['checker']}"
                 for point in points if declared.get(point["name"]) != point["checker"]]
    problems += [f"cover point {name} is in the test plan twice"
                 for name in sorted({name for name in names if names.count(name) > 1})]
    problems += [f"cover property {name} of {COVER_DIR / declared[name]} is not in the test plan"
                 for name in sorted(set(declared) - set(names))]
    return points, problems


def report_covers(build, plan_points, points, known, lines):
    """The cover points of one build, with the hits of every instance summed; the points missed that
    are not known issues, and the problems. Verilator names a parameterized module's copies
    module__PARAMETERS."""
    counts = defaultdict(int)
    for point in points:
        if point.get("t") == "user":
            counts[point.get("page", "").split("/")[-1].split("__")[0], point.get("o", "")] += point["count"]
    misses, problems, rows = [], [], []
    for point in (point for point in plan_points if build in point["builds"]):
        count = counts.get((point["checker"].removesuffix(".sv"), point["name"]))
        listed = known.get(point["name"])
        if count is None:
            problems.append(f"cover point {point['name']} is in no passing run of build {build}")
            rows.append(f"  ABSENT {point['name']} (in no passing run of the build)")
        elif count:
            rows.append(f"  hit    {point['name']} ({count})")
        elif listed:
            rows.append(f"  KNOWN  {point['name']} (0), {listed}")
        else:
            rows.append(f"  MISSED {point['name']} (0)")
            misses.append(f"{point['name']} ({build})")
    planned = {(point["checker"].removesuffix(".sv"), point["name"]) for point in plan_points}
    problems += [f"cover point {name} of {module} is not in the test plan"
                 for module, name in sorted(set(counts) - planned)]
    lines += [f"cover points of build {build}: {sum(text.startswith('  hit') for text in rows)} of "
              f"{len(rows)} hit", *rows]
    return misses, problems


def report(options):
    out = Path(options.out)
    known = read_known_issues(options.known)
    exclusions, problems = read_exclusions(options.exclusions)
    plan_points, plan_problems = read_plan()
    problems += plan_problems

    # Results of the runs and builds
    rows = [(line + "\t").split("\t")[:4] for line in (out / "plan.tsv").read_text().splitlines()]
    results = {name: (verdict, failure) for path in (out / "runs").glob("*/results.tsv")
               for name, _, verdict, failure in (line.split("\t") for line in path.read_text().splitlines())}
    tests = [(name, build) for name, state, build, _ in rows if state == "run"]
    failed = [f"{name}: {detail}" for name, state, detail, _ in rows if state == "problem"]
    failed += [f"{name}: {results[name][1] if name in results else 'not run'}" for name, _ in tests
               if results.get(name, ("FAIL",))[0] == "FAIL"]
    failed += [f"{name}: build failed, log {out / 'logs'}" for name in sorted({build for _, build in tests})
               if not (out / "obj" / name / "built").is_file()]
    passed = [name for name, _ in tests if results.get(name, ("",))[0] == "PASS"]

    # Merge and measure each build
    lines = ["lines: lines inside a procedural block or a conditional operator, reached of measured; "
             "branches: arms of if, case and ?:, taken of measured"]
    verdicts, cover_misses = {}, []
    for build in BUILDS:
        names = [name for name, state, _, shipped in rows if name in passed and build in shipped.split()]
        merged = out / f"merged_{build}.dat"
        merged.unlink(missing_ok=True)
        if names:
            result = subprocess.run(["verilator_coverage", "--write", str(merged),
                                     *[str(out / "data" / f"{name}.dat") for name in names]],
                                    capture_output=True, text=True)
            if result.returncode != 0 or not merged.is_file():
                problems.append(f"merging the data of build {build} failed\n{result.stdout}{result.stderr}")
        points = read_points(merged) if merged.is_file() else []
        lines += ["", f"build {build} ({BUILDS[build]}), {len(names)} passing runs"]
        verdicts[build] = report_build(build, points, exclusions, known, out, lines)
        misses, build_problems = report_covers(build, plan_points, points, known, lines)
        cover_misses += misses
        problems += [problem for problem in build_problems if problem not in problems]

    # Exclusions and tests left out
    problems += [f"{options.exclusions} line {entry['line']}: {entry['target']} matches no coverage point"
                 for entry in exclusions if not entry["points"]]
    lines += ["", f"exclusions: {len(exclusions)} entries from {options.exclusions}, points summed over "
              "the builds"]
    lines += [f"  {entry['target']}: {entry['points']} points ({entry['reason']})" for entry in exclusions]
    lines += [f"not run: {name} ({detail})" for name, state, detail, _ in rows if state == "skip"]
    (out / "summary.txt").write_text("\n".join(lines) + "\n")
    print("coverage: line and branch coverage of rtl/ per shipped build, checkers excluded, first "
          "seed of each test, and the cover points of the test plan")
    print("\n".join(lines))
    print(f"coverage: summary in {out / 'summary.txt'}, missed points in {out}/missed_*.txt")

    # Count every run, the check of the exclusions and the plan, and with --enforce the goal and the
    # cover points of each build
    for name, _ in tests:
        if results.get(name, ("",))[0] == "KNOWN":
            print(f"known issue {name}: failed under Verilator ({known[name]}), its data is not merged")
    print("".join(f"failed {text}\n" for text in failed)
          + "".join(f"coverage: {problem}\n" for problem in problems)
          + "".join(f"coverage: build {build} misses the {GOAL:.0f}% goal and is not a known issue\n"
                    for build in BUILDS if verdicts[build] == "missed")
          + "".join(f"coverage: cover point {name} is missed and not a known issue\n"
                    for name in cover_misses), end="")
    checks = {"exclusions and test plan": not problems}
    for build in BUILDS if options.enforce else ():
        checks[f"goal of build {build}"] = verdicts[build] != "missed"
        checks[f"cover points of build {build}"] = not any(name.endswith(f"({build})") for name in cover_misses)
    bad = [name for name, good in checks.items() if not good]
    print(f"coverage: {len(passed)} runs passed, {len(failed)} failed; checks failed: {', '.join(bad) or 'none'}")
    print(f"{len(passed) + len(checks) - len(bad)} passed, {len(failed) + len(bad)} failed")
    return 1 if failed or bad else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    steps = parser.add_subparsers(dest="step", required=True)
    step = steps.add_parser("plan")
    step.add_argument("--manifest", required=True)
    step.add_argument("--out", required=True)
    step.add_argument("--skip", default="")
    step = steps.add_parser("build")
    step.add_argument("--make", required=True)
    step.add_argument("--logs", required=True)
    step.add_argument("--runtime", required=True)
    step.add_argument("folder")
    step.add_argument("top")
    step.add_argument("command", nargs=argparse.REMAINDER)
    step = steps.add_parser("report")
    step.add_argument("--out", required=True)
    step.add_argument("--known", required=True)
    step.add_argument("--exclusions", required=True)
    step.add_argument("--enforce", action="store_true")
    options = parser.parse_args()
    return {"plan": plan, "build": build, "report": report}[options.step](options)


if __name__ == "__main__":
    sys.exit(main())
