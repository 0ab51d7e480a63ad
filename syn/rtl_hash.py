#!/usr/bin/env python3
"""Hash of the RTL that synthesis reads."""

import argparse
import hashlib
import os
import re
import sys

SOURCE = re.compile(r"\.(sv|svh|v)$")
COMMENT = re.compile(r"//[^\n]*|/\*.*?\*/", re.S)
INCLUDE = re.compile(r"`include\s*(\"([^\"]+)\")?")


class ListError(Exception):
    pass


def digest(path):
    try:
        with open(path, "rb") as handle:
            return hashlib.sha256(handle.read()).hexdigest()
    except OSError as error:
        raise ListError(f"cannot read {path}: {error.strerror}")


def includes(path):
    """Yield the files that a source includes, searched in its own folder and then in the current one."""
    with open(path, encoding="utf-8", errors="replace") as handle:
        text = COMMENT.sub("", handle.read())
    for match in INCLUDE.finditer(text):
        name = match.group(2)
        if name is None:
            raise ListError(f"{path}: an include without a quoted file name cannot be resolved")
        for folder in (os.path.dirname(path), "."):
            candidate = os.path.normpath(os.path.join(folder, name))
            if os.path.isfile(candidate):
                yield candidate
                break
        else:
            raise ListError(f"{path}: included file {name} not found")


def read_list(path, lines, seen):
    """Add the lines of one file list, its nested lists, sources and includes, in reading order."""
    lines.append(f"list {path} {digest(path)}")
    with open(path, encoding="utf-8") as handle:
        words = re.sub(r"//[^\n]*", "", handle.read()).split()
    index = 0
    while index < len(words):
        word = words[index]
        if word == "-f":
            index += 1
            if index == len(words):
                raise ListError(f"{path}: -f without a file list")
            read_list(os.path.normpath(words[index]), lines, seen)
        elif word.startswith("+define+"):
            lines.extend(f"define {name}" for name in word.split("+")[2:] if name)
        elif word.endswith(".vlt"):
            # Name the waiver file without its text, because synthesis passes over it
            lines.append(f"skipped {word}")
        elif SOURCE.search(word):
            add_source(os.path.normpath(word), "source", lines, seen)
        else:
            raise ListError(f"{path}: cannot read the word {word}")
        index += 1


def add_source(path, kind, lines, seen):
    lines.append(f"{kind} {path} {digest(path)}")
    if path in seen:
        return
    seen.add(path)
    for included in includes(path):
        add_source(included, "include", lines, seen)


def manifest(arguments):
    lines = [f"top {arguments.top}"]
    lines.extend(f"parameter {parameter}" for parameter in arguments.parameter)
    lines.extend(f"define {define}" for define in arguments.define)
    read_list(os.path.normpath(arguments.file_list), lines, set())
    total = hashlib.sha256("\n".join(lines).encode()).hexdigest()
    return lines + [f"rtl {total}"]


def check(lines, path):
    """Compare with the hash written at synthesis and name every line that differs."""
    if not os.path.isfile(path):
        print(f"rtl_hash: no RTL hash {path}")
        return 1
    with open(path, encoding="utf-8") as handle:
        written = handle.read().splitlines()
    if written == lines:
        print(f"rtl_hash: the RTL matches {path}")
        return 0
    if not written or not written[-1].startswith("rtl "):
        print(f"rtl_hash: {path} is not a complete RTL hash")
        return 1
    print(f"rtl_hash: the present RTL differs from {path}")
    present = set(lines)
    before = set(written)
    for line in written[:-1]:
        if line not in present:
            print(f"  at synthesis: {line}")
    for line in lines[:-1]:
        if line not in before:
            print(f"  now:          {line}")
    return 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("-f", dest="file_list", required=True)
    parser.add_argument("-G", dest="parameter", action="append", default=[], metavar="NAME=VALUE")
    parser.add_argument("-D", dest="define", action="append", default=[], metavar="NAME")
    action = parser.add_mutually_exclusive_group(required=True)
    action.add_argument("-o", dest="output", help="write the hash to this file")
    action.add_argument("--check", help="compare the present RTL with this hash")
    arguments = parser.parse_args()

    try:
        lines = manifest(arguments)
    except (ListError, OSError) as error:
        print(f"rtl_hash: {error}")
        return 1

    if arguments.check:
        return check(lines, arguments.check)
    with open(arguments.output, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"rtl_hash: {len(lines) - 1} lines hashed to {arguments.output}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
