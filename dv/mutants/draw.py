#!/usr/bin/env python3
"""Mutant line draw"""

import argparse
import hashlib
import re
import subprocess
import sys
from collections import Counter
from pathlib import Path

COLUMNS = ["id", "file", "line", "old", "new", "kind", "operator", "tests", "status"]

# Names whose assignment is control logic: handshakes, strobes, pointers and state
CONTROL = re.compile(
    r"(^|_)(valid|ready|fire|push|pop|take|grant|request|advance|enable|en|we|re|access|capture|"
    r"accept|publish|pending|busy|done|complete|start|send|stall|wait|active|stopped|open|last|"
    r"empty|free|state|used|ptr|rptr|wptr|beat|inflight|credit|commit|abort|flush|retire|clear|"
    r"freeze|irq|error|bad|ok|room|drained|load|level|epoch|count|write|read)(_|$)")

# A statement with an expression: an assignment, a case item's assignment, a port connection or a
# condition
ASSIGN = re.compile(r"^\s*(assign\s+|[\w']+(\s*,\s*[\w']+)*\s*:\s*)?"
                    r"(?P<target>[\w.]+(\[[^\]]*\])*(\.\w+)*)\s*(<=|=)\s*(?P<expression>.+);\s*$")
CONNECTION = re.compile(r"^\s*\.(?P<target>\w+)\s*\((?P<expression>.*[^\w\s'].*)\),?\s*$")
CONDITION = re.compile(r"^\s*(end\s+)?(else\s+)?(if|case)\s*\((.+)\)\s*(begin)?\s*$")
LITERAL = re.compile(r"(\d*'[sS]?[bBdDhH][0-9a-fA-F_]+|'[01]\b|(?<![\w'.\]])\d+(?![\w']))")


def flip(literal):
    """The literal with its lowest bit flipped, in the same width and base."""
    if literal in ("'0", "'1"):
        return "'1" if literal == "'0" else "'0"
    if literal.isdigit():
        return str(int(literal) ^ 1)
    digits = literal.rstrip("_")
    if digits[-1].lower() not in "0123456789abcdef" or digits[-2:-1].lower() == "b" and \
            digits[-1] not in "01":
        return None
    return digits[:-1] + format(int(digits[-1], 16) ^ 1, "x")


def outside_brackets(text, position):
    return text[:position].count("[") == text[:position].count("]")


def swap(pattern, table):
    def apply(expression, reset):
        match = re.search(pattern, expression)
        return match and (match.start(), match.end(), table[match.group(0)])
    return apply


def reset_value(expression, reset):
    value = expression.strip()
    new = reset and LITERAL.fullmatch(value) and flip(value)
    return new and (0, len(expression), new)


def relational(expression, reset):
    match = re.search(r"(?<![<>=!])([<>])(=?)(?![<>=])", expression)
    return match and (match.start(), match.end(), match.group(1) + ("" if match.group(2) else "="))


def add_sub(expression, reset):
    match = re.search(r"(?<=[\w)\]]) ([+-]) (?=[\w(])", expression)
    return match and outside_brackets(expression, match.start()) and (
        match.start(1), match.end(1), "-" if match.group(1) == "+" else "+")


def constant(expression, reset):
    for match in LITERAL.finditer(expression):
        new = outside_brackets(expression, match.start()) and flip(match.group(0))
        if new:
            return match.start(), match.end(), new
    return None


def bit_index(expression, reset):
    """Move a number in a select by one toward the inside of the vector."""
    for match in re.finditer(r"(?<![\w'])\d+(?![\w'])", expression):
        if not outside_brackets(expression, match.start()):
            value = int(match.group(0))
            down = value and not expression[:match.start()].rstrip().endswith("-")
            return match.start(), match.end(), str(value - 1 if down else value + 1)
    return None


def negation(expression, reset):
    match = re.search(r"[!~](?!=)", expression)
    return match and (match.start(), match.end(), "")


def mux_arms(expression, reset):
    match = re.fullmatch(r"(.*?\?\s*)([^?:]+?)(\s*:\s*)([^?:]+?)\s*", expression)
    return match and (match.start(2), match.end(4), f"{match.group(4)}{match.group(3)}{match.group(2)}")


# Operators in the order they are tried; the first that applies to a line is its fault
OPERATORS = [
    ("reset_value", reset_value),
    ("relational", relational),
    ("equality", swap(r"(?<![=!])(==|!=)(?!=)", {"==": "!=", "!=": "=="})),
    ("logical", swap(r"&&|\|\|", {"&&": "||", "||": "&&"})),
    ("add_sub", add_sub),
    ("constant", constant),
    ("bit_index", bit_index),
    ("negation", negation),
    ("mux_arms", mux_arms),
]


def candidates(path, text):
    """The logic lines of a design file, each with its kind and first fault."""
    lines = text.split("\n")
    constants = " ".join(line for line in lines if re.match(r"\s*localparam\b", line))
    skip = False
    reset_depth = None
    depth = 0
    for number, line in enumerate(lines, 1):
        code = line.split("//")[0].rstrip()
        # Skip simulation-only blocks and functions that only constants call
        if re.match(r"\s*`(ifdef|ifndef)\b", code) or (
                (name := re.match(r"\s*function\s+automatic\s+.*?(\w+)\s*\(", code))
                and re.search(rf"\b{name.group(1)}\s*\(", constants)):
            skip = True
        if skip:
            skip = not re.match(r"\s*(`endif|endfunction)\b", code)
            continue
        # Follow the reset branch to its end, which an else may share a line with
        if reset_depth == depth and re.match(r"\s*end\b", code):
            reset_depth = None
        depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
        if re.match(r"\s*if\s*\(!rst_n\)\s*begin", code):
            reset_depth = depth
        statement = ASSIGN.match(code) or CONNECTION.match(code)
        condition = CONDITION.match(code)
        # Parameters of an instance are upper case, and constants are no logic
        if statement and not re.match(r"\s*(localparam|parameter|logic|typedef)\b|\s*\.[A-Z_]+\b", code):
            target, expression = statement.group("target"), statement.group("expression")
            offset = statement.start("expression")
            name = target.split("[")[0]
            counter = re.fullmatch(rf"\s*{re.escape(name)}\S* [+-] \S*1", expression)
            kind = "control" if reset_depth is not None or CONTROL.search(name) or counter else "datapath"
        elif condition and condition.group(3) == "if" and condition.group(4) != "!rst_n":
            expression, offset, kind = condition.group(4), condition.start(4), "control"
        else:
            continue
        for name, operator in OPERATORS:
            fault = operator(expression, reset_depth is not None)
            if fault:
                start, end, new = fault
                new_line = code[:offset + start] + new + code[offset + end:] + line[len(code):]
                if new_line.strip() != line.strip():
                    yield {"file": path, "line": number, "old": line.strip(),
                           "new": new_line.strip(), "kind": kind, "operator": name}
                    break


def run(command):
    return subprocess.run(command, text=True, capture_output=True)


def fail(text):
    print(f"draw: {text}", flush=True)
    sys.exit(1)


def unit_tests(unit, chosen):
    fragment = Path("dv") / unit / "tests.mk"
    if unit in chosen:
        return chosen[unit]
    return re.findall(r"^TESTS\s*\+=\s*(\S+)", fragment.read_text(), re.M) if fragment.exists() else []


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", nargs="+", required=True, help="units under rtl/ to draw from")
    parser.add_argument("--count", type=int, required=True, help="rows to add, an even number")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--out", default="build/mutants/draw")
    parser.add_argument("--seed", help="seed text of the shuffle (default from the first new id)")
    parser.add_argument("--tests", nargs="*", default=[], metavar="UNIT=TEST,...",
                        help="tests a unit's rows name, in place of those of dv/UNIT/tests.mk")
    parser.add_argument("--jobs", type=int, default=2, help="parallel runs of the unit tests")
    parser.add_argument("--lines", nargs="*", default=[], metavar="FILE:FIRST-LAST",
                        help="draw only from these line ranges")
    parser.add_argument("--shares", nargs="*", default=[], metavar="UNIT=ROWS",
                        help="rows of each unit, in place of shares by size")
    options = parser.parse_args()
    if options.count < 2 or options.count % 2:
        fail("the count must be even, so that half the rows are control logic")
    ranges = [(path, int(first), int(last)) for path, _, span in
              (item.rpartition(":") for item in options.lines) for first, _, last in [span.partition("-")]]

    # Read the table, which is only ever appended to
    table = Path(options.table)
    before = table.read_text()
    rows = [dict(zip(COLUMNS, text.split("\t"))) for text in before.split("\n")
            if text.strip() and not text.startswith("#") and text.split("\t") != COLUMNS]
    taken = {(row["file"], row["old"]) for row in rows}
    next_id = 1 + max(int(row["id"].lstrip("m")) for row in rows) if rows else 1
    seed = options.seed or f"bharal-rtu mutants from m{next_id:03d}"
    print(f"draw: {len(rows)} rows in {table}, new rows from m{next_id:03d}, seed '{seed}'")

    # Seeds of every declared test
    out = Path(options.out)
    out.mkdir(parents=True, exist_ok=True)
    result = run(["make", "--no-print-directory", "-s", f"MUTANT_OUT={out}", "mutants-tests"])
    if result.returncode != 0:
        fail(f"make mutants-tests failed:\n{result.stdout}{result.stderr}")
    seeds = {fields[0].strip(): fields[4].split() for fields in
             (text.split("\t") for text in (out / "tests.tsv").read_text().split("\n"))
             if len(fields) == 5}
    chosen = {item.partition("=")[0]: item.partition("=")[2].split(",") for item in options.tests}

    # Take units whose RTL is committed and whose tests pass
    pool = []
    sizes = {}
    for unit in options.units:
        tests = unit_tests(unit, chosen)
        if not tests or any(name not in seeds for name in tests):
            fail(f"unit {unit}: tests {tests} are not all declared")
        if run(["git", "status", "--porcelain", "--", f"rtl/{unit}"]).stdout.strip():
            fail(f"unit {unit} has uncommitted RTL changes")
        print(f"draw: unit {unit}: running {' '.join(tests)}", flush=True)
        result = run(["make", "--no-print-directory", "test", f"TESTS={' '.join(tests)}",
                      f"BUILD={out / 'check' / unit}", f"JOBS={options.jobs}"])
        if result.returncode != 0:
            fail(f"unit {unit}: its tests fail, so it cannot be drawn from\n{result.stdout[-3000:]}")
        named = " ".join(f"{name}:{','.join(seeds[name])}" for name in tests)
        files = [path for path in run(["git", "ls-files", f"rtl/{unit}/*.sv"]).stdout.split()
                 if not re.search(r"_(chk|if|pkg)\.sv$", path)]
        found = [dict(row, unit=unit, tests=named) for path in files
                 for row in candidates(path, run(["git", "show", f"HEAD:{path}"]).stdout)
                 if not ranges or any(row["file"] == file and first <= row["line"] <= last
                                      for file, first, last in ranges)]
        sizes[unit] = len(found)
        pool += [row for row in found if (row["file"], row["old"]) not in taken]
        print(f"draw: unit {unit}: {len(found)} logic lines with a fault, "
              f"{sum(row['kind'] == 'control' for row in found)} of them control")

    # Share the rows by size, largest remainder, then half of each share in control logic
    total = sum(sizes.values())
    shares = {unit: options.count * size / total for unit, size in sizes.items()}
    counts = {unit: int(share) for unit, share in shares.items()}
    for unit in sorted(shares, key=lambda unit: counts[unit] - shares[unit])[
            :options.count - sum(counts.values())]:
        counts[unit] += 1
    if options.shares:
        counts = {unit: int(rows) for unit, _, rows in (item.partition("=") for item in options.shares)}
        if sorted(counts) != sorted(sizes) or sum(counts.values()) != options.count:
            fail(f"the shares {counts} must name every unit and add up to {options.count}")

    # Take half of a share in control logic where its lines allow, then cut the later shares' control
    # rows to bring the whole draw to half, or add to them where a share has too few datapath lines
    have = Counter((row["unit"], row["kind"]) for row in pool)
    low = {unit: max(0, counts[unit] - have[unit, "datapath"]) for unit in sizes}
    high = {unit: min(counts[unit], have[unit, "control"]) for unit in sizes}
    control = {unit: min(max((counts[unit] + 1) // 2, low[unit]), high[unit]) for unit in sizes}
    for unit in reversed(list(sizes)):
        excess = sum(control.values()) - options.count // 2
        control[unit] -= max(0, min(excess, control[unit] - low[unit]))
        control[unit] += max(0, min(-excess, high[unit] - control[unit]))
    quota = {}
    for unit in sizes:
        quota[unit, "control"] = control[unit]
        quota[unit, "datapath"] = counts[unit] - control[unit]

    # Shuffle every candidate once with a random source made from the seed
    source = out / "random_source"
    source.write_bytes(b"".join(hashlib.sha256(f"{seed}:{block}".encode()).digest()
                                for block in range(1 << 15)))
    listing = out / "candidates.txt"
    listing.write_text("".join(f"{index}\n" for index in range(len(pool))))
    result = run(["shuf", f"--random-source={source}", str(listing)])
    if result.returncode != 0:
        fail(f"shuf failed: {result.stderr}")
    drawn = []
    for index in map(int, result.stdout.split()):
        key = (pool[index]["unit"], pool[index]["kind"])
        if quota[key] > 0:
            quota[key] -= 1
            drawn.append(pool[index])
    if any(quota.values()):
        fail(f"too few candidate lines for the shares: {quota}")

    # Append the new rows
    if table.read_text() != before:
        fail(f"{table} changed during the draw")
    with open(table, "a") as stream:
        for offset, row in enumerate(drawn):
            row.update(id=f"m{next_id + offset:03d}", status="live")
            stream.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")
            print(f"draw: {row['id']} {row['kind']:8} {row['operator']:11} {row['file']}:{row['line']}")
    print(f"draw: added {len(drawn)} rows to {table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
