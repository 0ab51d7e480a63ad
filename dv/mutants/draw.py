#!/usr/bin/env python3
"""Mutant line draw"""

import argparse
import hashlib
import re
import subprocess
import sys
from collections import Counter
from dataclasses import dataclass, field
from pathlib import Path

TABLE_COLUMNS = ["id", "file", "line", "old", "new", "kind", "operator", "tests", "status"]
TABLE_HEADER = """\
# Mutant table, appended to by dv/mutants/draw.py and never rewritten by it.
# Every row is a deliberate test bug: a one-line change that dv/mutants/run.py applies to a copy of
# the RTL in build/mutants/<id>, never to the design itself. The listed tests must catch it.
# Status is live, or "waived: <reason>" for a mutant shown to be equivalent.
"""

# Operators in the order they are tried; the first that applies to a line is its fault
OPERATORS = ["reset_value", "relational", "equality", "logical", "add_sub", "constant",
             "bit_index", "negation", "mux_arms"]

# Names whose assignment is control logic: handshakes, strobes, pointers and state
CONTROL_WORD = re.compile(
    r"^(valid|ready|fire|push|pop|take|grant|request|advance|enable|en|we|re|access|capture|"
    r"accept|publish|pending|busy|done|complete|start|send|stall|wait|active|stopped|open|last|"
    r"empty|free|state|used|ptr|rptr|wptr|iptr|beat|inflight|credit|commit|abort|flush|retire|"
    r"clear|freeze|irq|error|bad|ok|room|drained|load|level|events|mapped|init|epoch)$")
STROBE_WORD = re.compile(r"^(write|read)$")
NAME_SUFFIXES = {"q", "d", "n", "next", "now"}

# Modules that only the sort-only build instantiates
SORT_ONLY_FILES = {"rtl/mem/bhr_mem_writer.sv"}

IDENT = re.compile(r"[A-Za-z_$][A-Za-z0-9_$]*")
BASED_LITERAL = re.compile(r"(\d+)?'[sS]?([bBoOdDhH])([0-9a-fA-F_]+)")
FILL_LITERAL = re.compile(r"'[01]")
DECIMAL = re.compile(r"\d+")
DECLARATION = re.compile(
    r"^[A-Za-z_][\w:]*(\s+signed)?(\s*\[[^\]]*\])*\s+[A-Za-z_]\w*(\s*\[[^\]]*\])*"
    r"(\s*,\s*[A-Za-z_]\w*(\s*\[[^\]]*\])*)*\s*;$")
INSTANCE_START = re.compile(r"^[A-Za-z_]\w*\s*(#\s*\(|[A-Za-z_]\w*\s*\()\s*$")
CONNECTION = re.compile(r"^\.(\w+)\s*\((.*)\)\s*,?$")
END_WORDS = re.compile(r"(endmodule|endfunction|endinterface|endpackage|endgenerate|generate)\b")


def note(text):
    print(f"draw: {text}", flush=True)


def fail(text):
    print(f"draw: {text}", flush=True)
    sys.exit(1)


@dataclass
class Line:
    number: int
    text: str
    code: str
    logic: bool = False
    kind: str = ""
    mask: list = field(default_factory=list)
    reset: bool = False
    build: str = ""
    macro: bool = False
    lhs: str = ""


# Scanning helpers

def strip_comments(lines):
    """Blank out comments, keeping every offset."""
    in_block = False
    result = []
    for text in lines:
        code = list(text)
        index = 0
        while index < len(text):
            if in_block:
                if text.startswith("*/", index):
                    code[index] = code[index + 1] = " "
                    in_block = False
                    index += 2
                    continue
                code[index] = " "
                index += 1
            elif text.startswith("//", index):
                for position in range(index, len(text)):
                    code[position] = " "
                break
            elif text.startswith("/*", index):
                code[index] = code[index + 1] = " "
                in_block = True
                index += 2
            else:
                index += 1
        result.append("".join(code))
    return result


def depth_change(code):
    return sum(code.count(c) for c in "([{") - sum(code.count(c) for c in ")]}")


def matching_close(code, start):
    """Index of the bracket that closes the one at start, or -1."""
    pairs = {"(": ")", "[": "]", "{": "}"}
    stack = []
    for index in range(start, len(code)):
        char = code[index]
        if char in pairs:
            stack.append(pairs[char])
        elif char in ")]}":
            if not stack or stack.pop() != char:
                return -1
            if not stack:
                return index
    return -1


def leading_condition(code, start):
    """Span of the parenthesized condition that begins at or after start."""
    open_index = code.index("(", start)
    return open_index, matching_close(code, open_index)


def assignment_operator(code, start, end):
    """Span of the first depth-0 assignment operator in code[start:end], or None."""
    depth = 0
    index = start
    while index < end:
        char = code[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0:
            if code.startswith("<=", index) and code[index - 1] != "<":
                return index, index + 2
            if char == "=" and code[index + 1:index + 2] != "=" and code[index - 1] not in "=!<>":
                if code[index - 1] in "^|&+-*":
                    return index - 1, index + 1
                return index, index + 1
        index += 1
    return None


def bracket_depths(code):
    """Square-bracket depth at every offset."""
    depths = []
    depth = 0
    for char in code:
        if char == "[":
            depth += 1
        depths.append(depth)
        if char == "]":
            depth -= 1
    return depths


def mask_width_prefixes(code, mask):
    """Exclude cast widths (N'(x), (A - 1)'(x)) and replication counts ({N{x}})."""
    for match in re.finditer(r"'\(", code):
        index = match.start() - 1
        if index >= 0 and code[index] == ")":
            depth = 0
            while index >= 0:
                if code[index] == ")":
                    depth += 1
                elif code[index] == "(":
                    depth -= 1
                    if depth == 0:
                        break
                index -= 1
            index -= 1
        while index >= 0 and (code[index].isalnum() or code[index] in "_$"):
            index -= 1
        for position in range(index + 1, match.start() + 1):
            mask[position] = False
    for match in re.finditer(r"\{", code):
        close = matching_close(code, match.start())
        inner = code.find("{", match.start() + 1)
        if inner < 0 or close < 0 or inner > close:
            continue
        count = code[match.start() + 1:inner]
        if count.strip() and "," not in count and "}" not in count:
            for position in range(match.start() + 1, inner):
                mask[position] = False


# Parsing

def elaboration_functions(code_lines):
    """Names of functions that only constant declarations call."""
    spans = {}
    current = None
    for number, code in enumerate(code_lines):
        match = re.match(r"\s*function\s+automatic\s+.*?(\w+)\s*\(", code)
        if match and current is None:
            current = match.group(1)
            spans[current] = [number, number]
        if current is not None and re.match(r"\s*endfunction\b", code):
            spans[current][1] = number
            current = None
    constant_lines = set()
    in_constant = False
    depth = 0
    for number, code in enumerate(code_lines):
        if re.match(r"\s*(localparam|parameter)\b", code):
            in_constant = True
            depth = 0
        if in_constant:
            constant_lines.add(number)
            depth += depth_change(code)
            if depth <= 0 and code.rstrip().endswith(";"):
                in_constant = False
    elaboration = set()
    changed = True
    while changed:
        changed = False
        for name, (first, last) in spans.items():
            if name in elaboration:
                continue
            calls = [number for number, code in enumerate(code_lines)
                     if re.search(rf"\b{name}\s*\(", code) and not first <= number <= last]
            inside = lambda number: any(spans[other][0] <= number <= spans[other][1]
                                        for other in elaboration)
            if all(number in constant_lines or inside(number) for number in calls):
                elaboration.add(name)
                changed = True
    return {name: spans[name] for name in elaboration}


def declared_types(code_lines):
    types = {}
    for code in code_lines:
        text = code.strip()
        if DECLARATION.match(text):
            type_name = text.split()[0]
            names = re.sub(r"\[[^\]]*\]", " ", text.rstrip(";")).split()[1:]
            for name in " ".join(names).replace(",", " ").split():
                if name != "signed":
                    types[name] = type_name
    return types


def control_name(name, counters=()):
    """Handshakes, strobes and counters by name; a counter is a register stepped by one."""
    if name.split(".")[0].split("[")[0] in counters:
        return True
    parts = [part for part in re.split(r"[._\[\]]+", name) if part]
    if any(CONTROL_WORD.match(part) for part in parts):
        return True
    words = [part for part in parts if part not in NAME_SUFFIXES]
    return bool(words) and bool(STROBE_WORD.match(words[-1]))


def counter_names(code_lines):
    names = set()
    for code in code_lines:
        match = re.search(r"\b(\w+)(\[\w+\])?\s*<?=\s*\1(\[\w+\])?\s*[-+]\s*1'b1\s*;", code)
        if match:
            names.add(match.group(1))
    return names


def base_name(text):
    match = re.match(r"\s*([A-Za-z_][\w.]*)", text)
    return match.group(1) if match else ""


def parse_file(path, text):
    raw = text.split("\n")
    codes = strip_comments(raw)
    lines = [Line(number + 1, raw[number], codes[number]) for number in range(len(raw))]
    elaboration = elaboration_functions(codes)
    counters = counter_names(codes)
    elaboration_lines = {number for first, last in elaboration.values()
                         for number in range(first, last + 1)}

    skip = None
    skip_depth = 0
    long_label = False
    instance = None
    statement = None
    frames = []
    macro_stack = []

    for index, line in enumerate(lines):
        code = line.code
        text = code.strip()
        line.mask = [False] * len(code)
        line.macro = "BHR_USE_MACROS" in [name for name, active in macro_stack if active]
        build_frames = [frame["build"] for frame in frames if isinstance(frame, dict) and frame["build"]]
        line.build = build_frames[-1] if build_frames else ""

        # Track preprocessor conditions
        if text.startswith("`"):
            directive = text.split()
            if directive[0] in ("`ifdef", "`ifndef"):
                macro_stack.append([directive[1], directive[0] == "`ifdef"])
            elif directive[0] == "`else" and macro_stack:
                macro_stack[-1][1] = not macro_stack[-1][1]
            elif directive[0] == "`endif" and macro_stack:
                macro_stack.pop()
            continue
        if not text:
            continue

        # Skip headers, types, constants and constant functions
        if index in elaboration_lines:
            continue
        if skip is None:
            if re.match(r"(module|interface|package)\b", text):
                skip = "header"
            elif re.match(r"(typedef|localparam|parameter|import)\b", text):
                skip = "constant"
            elif re.match(r"function\b", text):
                skip = "function header"
            if skip is not None:
                skip_depth = 0
        if skip is not None:
            skip_depth += depth_change(code)
            if skip_depth <= 0 and text.endswith(";") and not (skip == "header" and text.startswith("import")):
                skip = None
            continue

        # Instances: parameters are structure, port connections may carry logic
        if instance is None and statement is None and INSTANCE_START.match(text) \
                and not re.match(r"(if|for|case|unique|always_ff|always_comb|assign|return)\b", text):
            instance = {"depth": 0, "ports": not text.rstrip().endswith("#("), "name": text.split()[0]}
        if instance is not None:
            instance["depth"] += depth_change(code)
            if re.match(r"^\)\s*\w+\s*\($", text):
                instance["ports"] = True
            match = CONNECTION.match(text)
            if match and instance["ports"] and match.group(2).strip():
                expression = match.group(2)
                start = code.index("(", code.index(".")) + 1
                end = code.rindex(")")
                plain = re.fullmatch(r"\s*[A-Za-z_][\w.]*(\[[^\]]*\])*\s*", expression)
                if not plain and flip_literal(expression.strip()) is None:
                    line.logic = True
                    for position in range(start, end):
                        line.mask[position] = True
                    line.lhs = match.group(1)
                    line.kind = "control" if control_name(match.group(1), counters) else "datapath"
            if instance["depth"] <= 0 and text.endswith(";"):
                instance = None
            continue

        # Continuation of a statement from the line above
        if statement is not None:
            for position in range(len(code)):
                line.mask[position] = True
            line.logic = bool(IDENT.search(code) or DECIMAL.search(code))
            line.kind = statement["kind"]
            line.lhs = statement["lhs"]
            line.reset = statement["reset"]
            statement["depth"] += depth_change(code)
            if statement["depth"] <= 0 and text.endswith(";"):
                statement = None
            finish_mask(line)
            continue

        # Declarations and bare structure
        if DECLARATION.match(text) or re.match(r"(always_ff|always_comb|always_latch)\b", text):
            if text.endswith("begin"):
                frames.append({"reset": False, "build": ""})
            continue
        if END_WORDS.match(text):
            continue
        if re.match(r"(endcase)\b", text):
            if frames and frames[-1] == "case":
                frames.pop()
            continue

        position = len(code) - len(code.lstrip())
        conditions = []
        else_build = ""
        case_item = bool(frames) and frames[-1] == "case"

        # Leading end and else
        while True:
            rest = code[position:]
            match = re.match(r"(end|else)\b\s*", rest)
            if match and not re.match(r"(endcase|endmodule|endfunction)\b", rest):
                if match.group(1) == "end" and frames and isinstance(frames[-1], dict):
                    popped = frames.pop()
                    else_build = {"sort": "full", "full": "sort"}.get(popped["build"], "")
                elif match.group(1) == "end" and frames:
                    frames.pop()
                if match.group(1) == "else":
                    conditions.append(("else", None))
                position += match.end()
                continue
            break
        rest = code[position:]

        # A generate block opened on its own line
        match = re.match(r"begin\b(\s*:\s*\w+)?\s*$", rest)
        if match and not conditions:
            frames.append({"reset": False, "build": ""})
            continue

        # Case items: the label is structure, and may take several lines
        if case_item and not re.match(r"(if|for|case|unique)\b", rest):
            label_end = case_label_end(code, position)
            if label_end is None and (long_label or text.endswith(",")):
                long_label = True
                continue
            long_label = False
            if label_end is not None:
                position = label_end + 1
                while position < len(code) and code[position] == " ":
                    position += 1
                rest = code[position:]

        # Loop headers are structure
        match = re.match(r"for\s*\(", rest)
        if match:
            open_index = code.index("(", position)
            position = matching_close(code, open_index) + 1
            while position < len(code) and code[position] == " ":
                position += 1
            rest = code[position:]

        # Conditions
        reset_body = False
        case_select = None
        match = re.match(r"(unique\s+|priority\s+)?case\s*\(", rest)
        if match:
            open_index, close = leading_condition(code, position)
            selector = code[open_index + 1:close].strip()
            if not re.fullmatch(r"[A-Z][A-Z0-9_]*", selector):
                case_select = (open_index + 1, close)
            frames.append("case")
            position = close + 1
            rest = code[position:]
        match = re.match(r"if\s*\(", rest)
        if match:
            open_index, close = leading_condition(code, position)
            condition = code[open_index + 1:close].strip()
            conditions.append(("if", (open_index + 1, close)))
            position = close + 1
            while position < len(code) and code[position] == " ":
                position += 1
            rest = code[position:]
            if "!rst_n" in condition:
                reset_body = True

        # Opening begin
        match = re.match(r"begin\b(\s*:\s*\w+)?\s*$", rest)
        if match:
            generate = match.group(1) is not None
            build = ""
            if conditions and conditions[-1][0] == "if":
                condition = code[conditions[-1][1][0]:conditions[-1][1][1]]
                if "BUILD == BUILD_SORT" in condition:
                    build = "sort"
                elif "BUILD == BUILD_FULL" in condition:
                    build = "full"
            elif conditions:
                build = else_build
            frames.append({"reset": reset_body, "build": build})
            if generate:
                continue
            rest = ""

        # Mark the mutable regions
        reset_frame = any(isinstance(frame, dict) and frame["reset"] for frame in frames)
        for kind, span in conditions:
            if kind == "if" and span is not None:
                condition = code[span[0]:span[1]].strip()
                if condition != "!rst_n":
                    for position_in in range(span[0], span[1]):
                        line.mask[position_in] = True
                    line.logic = True
                line.kind = "control"
        if case_select is not None:
            for position_in in range(case_select[0], case_select[1]):
                line.mask[position_in] = True
            line.logic = True
            line.kind = "control"

        body = rest.strip()
        if body and body != ";" and not re.fullmatch(r"(end|begin|endcase)\b.*", body):
            start = position
            end = len(code.rstrip())
            target = code[start:end]
            operator = None
            if target.startswith("return "):
                start += len("return ")
            else:
                if target.startswith("assign "):
                    start += len("assign ")
                operator = assignment_operator(code, start, end)
            lhs = base_name(code[start:operator[0]]) if operator else ""
            # The target of a continuous assignment stays, so that no mutant has two drivers
            if operator is not None and target.startswith("assign "):
                start = operator[1]
            for position_in in range(start, end):
                line.mask[position_in] = True
            if operator is not None:
                for position_in in range(operator[0], operator[1]):
                    line.mask[position_in] = False
            # A continuous assignment of a bare constant is a tie-off, not logic
            value = code[start:end].strip().rstrip(";").strip()
            if target.startswith("assign ") and (flip_literal(value) is not None or value in ("'x", "'z")):
                line.mask = [False] * len(code)
                continue
            line.logic = True
            line.lhs = lhs
            line.reset = reset_body or reset_frame
            if not line.kind:
                control = line.reset or control_name(line.lhs, counters)
                line.kind = "control" if control else "datapath"
            depth = depth_change(code[start:])
            if depth > 0 or not body.endswith(";"):
                statement = {"kind": line.kind, "lhs": line.lhs, "reset": line.reset, "depth": depth}
        finish_mask(line)
    return lines


def case_label_end(code, start):
    """Offset of the colon that ends a case label, or None."""
    depth = 0
    index = start
    while index < len(code):
        char = code[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif char == ":" and depth == 0:
            if code.startswith("::", index):
                index += 2
                continue
            return index
        elif char in "=?;":
            return None
        index += 1
    return None


def finish_mask(line):
    mask_width_prefixes(line.code, line.mask)


# Operators

def in_mask(line, start, end):
    return all(line.mask[index] for index in range(start, end))


def replace(text, start, end, new):
    return text[:start] + new + text[end:]


def flip_literal(literal):
    """Flip the least significant bit of a literal, keeping its width and base."""
    if literal in ("'0", "'1"):
        return "'1" if literal == "'0" else "'0"
    match = BASED_LITERAL.fullmatch(literal)
    if match:
        digits = match.group(3)
        last = digits.rstrip("_")[-1]
        base = match.group(2).lower()
        if last.lower() in "xz?" or (base == "b" and last not in "01"):
            return None
        value = int(last, 16) ^ 1
        new_digit = format(value, "x")
        position = len(digits.rstrip("_")) - 1
        new_digits = digits[:position] + new_digit + digits[position + 1:]
        return literal[:len(literal) - len(digits)] + new_digits
    if DECIMAL.fullmatch(literal):
        return str(int(literal) ^ 1)
    return None


def literals(line):
    """Literals of the line outside brackets, with their spans."""
    code = line.code
    depths = bracket_depths(code)
    taken = [False] * len(code)
    found = []
    for pattern in (BASED_LITERAL, FILL_LITERAL):
        for match in pattern.finditer(code):
            if any(taken[match.start():match.end()]):
                continue
            for position in range(match.start(), match.end()):
                taken[position] = True
            found.append((match.start(), match.end(), match.group(0)))
    for match in DECIMAL.finditer(code):
        start, end = match.span()
        if any(taken[start:end]):
            continue
        before = code[start - 1] if start > 0 else " "
        after = code[end] if end < len(code) else " "
        if before.isalnum() or before in "_$'" or after.isalnum() or after in "_'":
            continue
        found.append((start, end, match.group(0)))
    found.sort()
    return [(start, end, text) for start, end, text in found
            if depths[start] == 0 and in_mask(line, start, end)]


def op_reset_value(line, types):
    if not line.reset:
        return None
    code = line.code
    operator = assignment_operator(code, 0, len(code))
    if operator is None or code[operator[0]:operator[1]] != "<=":
        return None
    lhs = base_name(code[:operator[0]]).split(".")[0]
    if types.get(lhs, "logic").endswith("_e"):
        return None
    value_start = operator[1]
    value_end = code.rindex(";")
    value = code[value_start:value_end].strip()
    start = code.index(value, value_start)
    flipped = flip_literal(value)
    if flipped is not None:
        return replace(line.text, start, start + len(value), flipped)
    if re.fullmatch(r"[A-Za-z_][\w]*(\[[^\]]*\])?|[\w']+\(.*\)|\{.*\}", value):
        return replace(line.text, start, start + len(value), f"~({value})")
    return None


def op_relational(line, types):
    code = line.code
    for index, char in enumerate(code):
        if char not in "<>" or not line.mask[index]:
            continue
        before = code[index - 1] if index > 0 else " "
        after = code[index + 1] if index + 1 < len(code) else " "
        if before in "<>-=" or after in "<>":
            continue
        if after == "=":
            if not in_mask(line, index, index + 2):
                continue
            return replace(line.text, index, index + 2, char)
        return replace(line.text, index, index + 1, char + "=")
    return None


def op_equality(line, types):
    code = line.code
    for match in re.finditer(r"(?<![=!])[=!]=(?!=)", code):
        start, end = match.span()
        if in_mask(line, start, end):
            return replace(line.text, start, end, "!=" if match.group(0) == "==" else "==")
    return None


def op_logical(line, types):
    code = line.code
    for match in re.finditer(r"&&|\|\|", code):
        start, end = match.span()
        if in_mask(line, start, end):
            return replace(line.text, start, end, "||" if match.group(0) == "&&" else "&&")
    return None


def op_add_sub(line, types):
    code = line.code
    depths = bracket_depths(code)
    for index, char in enumerate(code):
        if char not in "+-" or not line.mask[index] or depths[index] > 0:
            continue
        after = code[index + 1] if index + 1 < len(code) else " "
        if after in "+-:=>":
            continue
        if index > 0 and code[index - 1] in "+-":
            continue
        previous = code[:index].rstrip()
        if not previous or not (previous[-1].isalnum() or previous[-1] in "_)]}'"):
            continue
        return replace(line.text, index, index + 1, "-" if char == "+" else "+")
    return None


def op_constant(line, types):
    for start, end, literal in literals(line):
        flipped = flip_literal(literal)
        if flipped is not None:
            return replace(line.text, start, end, flipped)
    return None


def op_bit_index(line, types):
    code = line.code
    depths = bracket_depths(code)
    for match in DECIMAL.finditer(code):
        start, end = match.span()
        if depths[start] == 0 or not in_mask(line, start, end):
            continue
        before = code[start - 1]
        after = code[end] if end < len(code) else " "
        if before.isalnum() or before in "_$'" or after.isalnum() or after in "_'":
            continue
        # Step toward the inside of the vector, so that the select stays in range
        value = int(match.group(0))
        step = 1 if code[:start].rstrip().endswith("-") or value == 0 else -1
        return replace(line.text, start, end, str(value + step))
    return None


def op_negation(line, types):
    code = line.code
    for index, char in enumerate(code):
        if char in "!~" and line.mask[index]:
            after = code[index + 1] if index + 1 < len(code) else " "
            if char == "!" and after == "=":
                continue
            return replace(line.text, index, index + 1, "")
    return None


def op_mux_arms(line, types):
    code = line.code
    for index, char in enumerate(code):
        if char != "?" or not line.mask[index]:
            continue
        depth = 0
        colon = None
        position = index + 1
        while position < len(code):
            current = code[position]
            if current in "([{":
                depth += 1
            elif current in ")]}":
                depth -= 1
                if depth < 0:
                    break
            elif current == "?" and depth == 0:
                break
            elif current == ":" and depth == 0:
                colon = position
                break
            position += 1
        if colon is None:
            continue
        depth = 0
        position = colon + 1
        end = None
        while position < len(code):
            current = code[position]
            if current in "([{":
                depth += 1
            elif current in ")]}":
                depth -= 1
                if depth < 0:
                    end = position
                    break
            elif current in ";," and depth == 0:
                end = position
                break
            position += 1
        if end is None:
            continue
        true_arm = code[index + 1:colon].strip()
        false_arm = code[colon + 1:end].strip()
        if not true_arm or not false_arm or not in_mask(line, index, end):
            continue
        return (line.text[:index + 1] + " " + false_arm + " : " + true_arm + line.text[end:])
    return None


OPERATOR_FUNCTIONS = {
    "reset_value": op_reset_value,
    "relational": op_relational,
    "equality": op_equality,
    "logical": op_logical,
    "add_sub": op_add_sub,
    "constant": op_constant,
    "bit_index": op_bit_index,
    "negation": op_negation,
    "mux_arms": op_mux_arms,
}


def first_fault(line, types):
    for name in OPERATORS:
        new_text = OPERATOR_FUNCTIONS[name](line, types)
        if new_text is not None and new_text.strip() != line.text.strip():
            return name, new_text
    return None


# Project queries

def run(command, **options):
    return subprocess.run(command, text=True, capture_output=True, **options)


def read_table(path):
    rows = []
    if not path.exists():
        return rows
    for number, text in enumerate(path.read_text().split("\n"), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if fields == TABLE_COLUMNS:
            continue
        if len(fields) != len(TABLE_COLUMNS):
            fail(f"line {number} of {path} has {len(fields)} fields, not {len(TABLE_COLUMNS)}")
        rows.append(dict(zip(TABLE_COLUMNS, fields)))
    return rows


def read_tests(out):
    """Tests declared by the Makefile fragments, with their seeds."""
    result = run(["make", "--no-print-directory", "-s", "-f", "Makefile", "-f", "dv/mutants/mutants.mk",
                  f"MUTANT_OUT={out}", "mutants-tests"])
    if result.returncode != 0:
        fail(f"make mutants-tests failed:\n{result.stdout}{result.stderr}")
    tests = {}
    for text in (out / "tests.tsv").read_text().split("\n"):
        fields = [field.strip() for field in text.split("\t")]
        if len(fields) == 5 and fields[0]:
            tests[fields[0]] = {"seeds": fields[4].split()}
    return tests


def unit_tests(unit, chosen=None):
    """A unit's own tests, or the tests chosen for it on the command line."""
    if chosen and unit in chosen:
        return chosen[unit]
    fragment = Path("dv") / unit / "tests.mk"
    if not fragment.exists():
        return []
    return re.findall(r"^TESTS\s*\+=\s*(\S+)", fragment.read_text(), re.M)


def parse_choices(items, declared):
    """UNIT=TEST[,TEST...] pairs; every test must be declared."""
    chosen = {}
    for item in items or []:
        unit, _, names = item.partition("=")
        tests = [name for name in names.split(",") if name]
        if not unit or not tests:
            fail(f"--tests takes UNIT=TEST[,TEST...], not '{item}'")
        unknown = [name for name in tests if name not in declared]
        if unknown:
            fail(f"--tests {unit}: {' '.join(unknown)} not declared by any dv/*/tests.mk")
        chosen[unit] = tests
    return chosen


def check_unit(unit, out, chosen, jobs):
    files = run(["git", "ls-files", f"rtl/{unit}"]).stdout.split()
    if not files:
        fail(f"unit {unit} has no committed RTL")
    status = run(["git", "status", "--porcelain", "--", f"rtl/{unit}"]).stdout.strip()
    if status:
        fail(f"unit {unit} has uncommitted RTL changes:\n{status}")
    tests = unit_tests(unit, chosen)
    if not tests:
        fail(f"unit {unit} declares no tests in dv/{unit}/tests.mk and none were chosen with --tests")
    note(f"unit {unit}: running its tests {' '.join(tests)}")
    result = run(["make", "--no-print-directory", "test", f"TESTS={' '.join(tests)}",
                  f"BUILD={out / unit}", f"JOBS={jobs}"])
    summary = [text for text in result.stdout.split("\n") if re.match(r"\d+ passed, \d+ failed", text)]
    if result.returncode != 0 or not summary or not summary[-1].endswith(" 0 failed"):
        fail(f"unit {unit}: its tests do not pass, so it cannot be drawn from\n{result.stdout[-3000:]}")
    note(f"unit {unit}: {summary[-1]}")
    return sorted(path for path in files if path.endswith(".sv"))


def unit_files(paths):
    """Design files of a unit: no checkers, interfaces or the shared package."""
    return [path for path in paths
            if not path.endswith("_chk.sv") and not path.endswith("_if.sv")
            and not path.endswith("_pkg.sv")]


def tests_for(unit, path, line, tests, declared):
    names = [name for name in tests if name in declared]
    stem = Path(path).stem
    own = [name for name in names if name == stem or name.startswith(stem + "_")]
    if own:
        names = own
    if line.macro:
        names = [name for name in names if name.endswith("_macros")]
    if line.build == "sort" or path in SORT_ONLY_FILES:
        names = [name for name in names if name.endswith("_sort")] or names
    elif line.build == "full":
        names = [name for name in names if name.endswith("_full")] or names
    return " ".join(f"{name}:{','.join(declared[name]['seeds'])}" for name in names)


def random_source(seed, path, size=1 << 20):
    """Bytes from SHA-256 in counter mode, so the shuffle depends on the seed text alone."""
    with open(path, "wb") as stream:
        counter = 0
        written = 0
        while written < size:
            block = hashlib.sha256(f"{seed}:{counter}".encode()).digest()
            stream.write(block)
            written += len(block)
            counter += 1


def largest_remainder(total, weights):
    whole = sum(weights.values())
    shares = {key: total * weight / whole for key, weight in weights.items()}
    counts = {key: int(share) for key, share in shares.items()}
    order = sorted(weights, key=lambda key: (-(shares[key] - counts[key]), list(weights).index(key)))
    for key in order[:total - sum(counts.values())]:
        counts[key] += 1
    return counts


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", nargs="+", required=True, help="units under rtl/ to draw from")
    parser.add_argument("--count", type=int, required=True, help="rows to add")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--out", default="build/mutants/draw")
    parser.add_argument("--seed", help="seed text of the shuffle (default from the first new id)")
    parser.add_argument("--tests", nargs="*", metavar="UNIT=TEST,...",
                        help="tests a unit's rows name, in place of every test of dv/UNIT/tests.mk")
    parser.add_argument("--each", type=int,
                        help="rows for every unit, in place of shares in proportion to size")
    parser.add_argument("--jobs", type=int, default=2, help="parallel runs of the unit tests")
    options = parser.parse_args()

    table = Path(options.table)
    out = Path(options.out)
    out.mkdir(parents=True, exist_ok=True)
    if options.each is not None:
        if options.count != options.each * len(options.units):
            fail(f"--count must be --each times the {len(options.units)} units")
    if options.count < 2 or options.count % 2:
        fail("the count must be even, so that half the rows are control logic")

    # Existing rows stay as they are
    existing_text = table.read_text() if table.exists() else ""
    rows = read_table(table)
    taken = {(row["file"], row["old"]) for row in rows}
    next_id = 1 + max((int(row["id"].lstrip("m")) for row in rows), default=0)
    seed = options.seed or f"bharal-rtu mutants from m{next_id:03d}"
    note(f"{len(rows)} rows already in {table}; new rows start at m{next_id:03d}, seed '{seed}'")

    # Units: committed, clean and passing their own tests
    declared = read_tests(out)
    chosen = parse_choices(options.tests, declared)
    unit_paths = {}
    for unit in options.units:
        unit_paths[unit] = unit_files(check_unit(unit, out / "check", chosen, options.jobs))

    # Candidate lines
    candidates = []
    sizes = Counter()
    pools = Counter()
    for unit, paths in unit_paths.items():
        for path in paths:
            text = run(["git", "show", f"HEAD:{path}"]).stdout
            lines = parse_file(path, text)
            types = declared_types([line.code for line in lines])
            logic = [line for line in lines if line.logic]
            sizes[unit] += len(logic)
            drawable = 0
            for line in logic:
                fault = first_fault(line, types)
                if fault is None or (path, line.text.strip()) in taken:
                    continue
                tests = tests_for(unit, path, line, unit_tests(unit, chosen), declared)
                if not tests:
                    continue
                candidates.append({"unit": unit, "file": path, "line": line.number, "kind": line.kind,
                                   "old": line.text.strip(), "new": fault[1].strip(),
                                   "operator": fault[0], "tests": tests})
                pools[(unit, line.kind)] += 1
                drawable += 1
            note(f"{path}: {len(logic)} logic lines, {drawable} with a fault")
    for unit in unit_paths:
        note(f"unit {unit}: {sizes[unit]} logic lines, {pools[(unit, 'control')]} control and "
             f"{pools[(unit, 'datapath')]} datapath lines to draw from")

    # Shares: equal or by size, then half of each unit's share in control logic
    if options.each is not None:
        share = {unit: options.each for unit in unit_paths}
    else:
        share = largest_remainder(options.count, {unit: sizes[unit] for unit in unit_paths})
    control = {unit: share[unit] // 2 for unit in unit_paths}
    odd = [unit for unit in unit_paths if share[unit] % 2]
    odd.sort(key=lambda unit: -pools[(unit, "control")] / max(1, sizes[unit]))
    for unit in odd[:options.count // 2 - sum(control.values())]:
        control[unit] += 1
    quota = {}
    for unit in unit_paths:
        quota[(unit, "control")] = control[unit]
        quota[(unit, "datapath")] = share[unit] - control[unit]
        note(f"unit {unit}: {share[unit]} rows, {control[unit]} control")
    for key, wanted in quota.items():
        if pools[key] < wanted:
            fail(f"unit {key[0]} has {pools[key]} {key[1]} lines, fewer than its {wanted} rows")

    # One shuffle across every unit
    source = out / "random_source"
    random_source(seed, source)
    listing = out / "candidates.txt"
    listing.write_text("".join(f"{index}\n" for index in range(len(candidates))))
    result = run(["shuf", f"--random-source={source}", str(listing)])
    if result.returncode != 0:
        fail(f"shuf failed: {result.stderr}")
    order = [int(text) for text in result.stdout.split()]
    chosen = []
    for index in order:
        candidate = candidates[index]
        key = (candidate["unit"], candidate["kind"])
        if quota[key] > 0:
            quota[key] -= 1
            chosen.append(candidate)
    if any(quota.values()):
        fail("the shuffle left some shares unfilled")

    # Append, never rewrite
    if table.exists() and table.read_text() != existing_text:
        fail(f"{table} changed during the draw")
    new_rows = []
    for offset, candidate in enumerate(chosen):
        row = dict(candidate)
        row["id"] = f"m{next_id + offset:03d}"
        row["status"] = "live"
        new_rows.append("\t".join(str(row[column]) for column in TABLE_COLUMNS))
        note(f"{row['id']} {row['kind']:8} {row['operator']:11} {row['file']}:{row['line']}")
    with open(table, "a") as stream:
        if not existing_text:
            stream.write(TABLE_HEADER)
            stream.write("\t".join(TABLE_COLUMNS) + "\n")
        elif not existing_text.endswith("\n"):
            stream.write("\n")
        stream.write("\n".join(new_rows) + "\n")
    kinds = Counter(candidate["kind"] for candidate in chosen)
    note(f"added {len(chosen)} rows to {table}: {kinds['control']} control, {kinds['datapath']} datapath")
    return 0


if __name__ == "__main__":
    sys.exit(main())
