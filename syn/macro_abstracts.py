#!/usr/bin/env python3
"""Corrected macro abstracts"""

import argparse
import hashlib
import os
import re
import sys

# The M4 power stripes of fakeregfile_128x64 start 0.048 um from the die edge, 0.024 um from the
# inner ends of its edge pins. The M4 spacing table asks 0.072 um beside metal wider than 0.025 um,
# so every wire that lands on such a pin breaks it. The stripes are moved to start at 0.096 um, as
# in fakeregfile_32x46 and fakeregfile_64x64, which leaves 0.072 um to every pin.
CORRECTIONS = {
    "fakeregfile_128x64.lef": {
        "nets": ("VDD", "VSS"),
        "layer": "M4",
        "left_from": 0.048,
        "left_to": 0.096,
        "count": 88,
    },
}


def correct_lef(text, rule):
    moved = 0
    out = []
    net = None
    layer = None
    for line in text.splitlines(keepends=True):
        words = line.split()
        if words[:1] == ["PIN"] and len(words) > 1:
            net = words[1]
        elif words[:1] == ["END"] and len(words) > 1 and words[1] == net:
            net = None
        elif words[:1] == ["LAYER"] and len(words) > 1:
            layer = words[1]
        elif words[:1] == ["RECT"] and net in rule["nets"] and layer == rule["layer"]:
            if abs(float(words[1]) - rule["left_from"]) < 1e-6:
                line = re.sub(r"RECT\s+\S+", "RECT %.3f" % rule["left_to"], line, count=1)
                moved += 1
        out.append(line)
    if moved != rule["count"]:
        raise ValueError("moved %d stripes, expected %d" % (moved, rule["count"]))
    return "".join(out), moved


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lef-dir", required=True, help="platform folder of the stock LEF files")
    parser.add_argument("--parent", required=True, help="folder that holds the corrected sets")
    args = parser.parse_args()

    # Name the set after the stock files and this script, so that a change of either makes a new one
    digest = hashlib.sha256()
    with open(__file__, "rb") as script:
        digest.update(script.read())
    for name in sorted(CORRECTIONS):
        with open(os.path.join(args.lef_dir, name), "rb") as stock:
            digest.update(stock.read())
    target = os.path.join(args.parent, "lef-%s" % digest.hexdigest()[:12])

    # Write each file under a name of this run's own, then rename, because two layouts may start
    # together
    os.makedirs(target, exist_ok=True)
    for name, rule in sorted(CORRECTIONS.items()):
        path = os.path.join(target, name)
        if os.path.isfile(path):
            continue
        with open(os.path.join(args.lef_dir, name)) as stock:
            text, moved = correct_lef(stock.read(), rule)
        scratch = "%s.%d" % (path, os.getpid())
        with open(scratch, "w") as corrected:
            corrected.write(text)
        os.replace(scratch, path)
        print("macro abstracts: %s with %d %s stripes of %s moved from x = %.3f to %.3f um" % (
            name, moved, rule["layer"], "/".join(rule["nets"]), rule["left_from"],
            rule["left_to"]), file=sys.stderr)
    print(target)
    return 0


if __name__ == "__main__":
    sys.exit(main())
