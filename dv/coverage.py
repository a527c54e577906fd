#!/usr/bin/env python3
"""Line, branch and cover-point report from a merged Verilator coverage file.

Usage: coverage.py MERGED.dat MERGED.info EXCLUSIONS.tsv [GOAL_PERCENT]

Lines and branches come from the lcov file, cover bins from the coverage
file. Counts are summed over instances, so a line of a module is covered when
any instance reaches it. Exclusions name a file and line, or a cover bin by its
hierarchical name, each with a reason. A third field "known" marks a bin that
can be reached but that no test reaches yet: it is reported on every run, is
listed as a known issue, and does not fail the run. The run fails when line or
branch coverage of rtl/ is under the goal, when a cover bin that is neither
excluded nor known was never hit, when an exclusion matches nothing, or when
the file cannot be read.
"""
import collections
import fnmatch
import sys


def parse_bins(path):
    bins = collections.defaultdict(int)
    with open(path, "rb") as handle:
        for raw in handle:
            text = raw.decode("utf-8", "replace").rstrip("\n")
            if not text.startswith("C '"):
                continue
            key, _, count = text[3:].rpartition("' ")
            fields = {}
            for part in key.split("\x01"):
                if "\x02" in part:
                    name, _, value = part.partition("\x02")
                    fields[name] = value
            if fields.get("t") == "covergroup":
                bins[fields.get("h", "")] += int(count)
    return bins


def parse_lines(path):
    points = collections.defaultdict(int)
    source = None
    with open(path) as handle:
        for text in handle:
            text = text.strip()
            if text.startswith("SF:"):
                source = text[3:]
            elif text.startswith("DA:"):
                line, count = text[3:].split(",")[:2]
                points[("line", source, int(line), "")] += int(count)
            elif text.startswith("BRDA:"):
                line, block, label, count = text[5:].split(",")[:4]
                hits = 0 if count in ("-", "") else int(count)
                points[("branch", source, int(line), f"{block}.{label}")] += hits
    return points


def load_exclusions(path):
    rules = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            parts = text.split("\t")
            if len(parts) < 2 or not parts[1].strip():
                sys.exit(f"FAIL coverage: exclusion line {number} has no reason")
            known = len(parts) > 2 and parts[2].strip() == "known"
            rules.append([parts[0], parts[1], 0, known])
    return rules


def excluded(rules, name, known=False):
    for rule in rules:
        if rule[3] == known and fnmatch.fnmatchcase(name, rule[0]):
            rule[2] += 1
            return True
    return False


def main():
    if len(sys.argv) < 4:
        sys.exit("usage: coverage.py MERGED.dat MERGED.info EXCLUSIONS.tsv [GOAL_PERCENT]")
    goal = float(sys.argv[4]) if len(sys.argv) > 4 else 90.0
    bins = parse_bins(sys.argv[1])
    points = parse_lines(sys.argv[2])
    rules = load_exclusions(sys.argv[3])
    if not points or not bins:
        sys.exit("FAIL coverage: no lines, branches or cover bins read")

    # LINES AND BRANCHES
    per_file = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    missed = []
    for (kind, path, line, label), count in sorted(points.items()):
        if not path.startswith("rtl/"):
            continue
        if excluded(rules, f"{path}:{line}"):
            continue
        stats = per_file[path][kind]
        stats[0] += 1
        if count > 0:
            stats[1] += 1
        else:
            missed.append(f"{path}:{line} {kind} {label}".rstrip())

    totals = {"line": [0, 0], "branch": [0, 0]}
    print(f"{'file':32} {'lines':>14} {'branches':>14}")
    for path, stats in sorted(per_file.items()):
        cells = []
        for kind in ("line", "branch"):
            total, hit = stats[kind]
            totals[kind][0] += total
            totals[kind][1] += hit
            cells.append(f"{hit}/{total}")
        print(f"{path:32} {cells[0]:>14} {cells[1]:>14}")
    figures = {}
    for kind in ("line", "branch"):
        total, hit = totals[kind]
        figures[kind] = 100.0 * hit / total if total else 0.0
        print(f"{kind} coverage: {hit}/{total} = {figures[kind]:.1f} %")

    # COVER POINTS
    bins_total = 0
    bins_hit = 0
    unhit = []
    known_unhit = []
    for name, count in sorted(bins.items()):
        if excluded(rules, name):
            continue
        bins_total += 1
        if count > 0:
            bins_hit += 1
            if excluded(rules, name, known=True):
                print(f"cover bin listed as known is now hit: {name}")
        elif excluded(rules, name, known=True):
            known_unhit.append(name)
        else:
            unhit.append(name)
    print(f"cover bins: {bins_hit}/{bins_total} hit")
    for name in known_unhit:
        print(f"KNOWN cover bin never hit, listed as a known issue: {name}")

    with open(sys.argv[1] + ".missed.txt", "w") as handle:
        handle.write("\n".join(missed + unhit) + "\n")
    print(f"unreached lines, branches and bins listed in {sys.argv[1]}.missed.txt")

    failed = False
    for kind in ("line", "branch"):
        if figures[kind] < goal:
            print(f"FAIL coverage: {kind} coverage {figures[kind]:.1f} % is under {goal:.0f} %")
            failed = True
    for name in unhit:
        print(f"FAIL coverage: cover bin never hit: {name}")
        failed = True
    for pattern, reason, uses, known in rules:
        if uses == 0:
            print(f"FAIL coverage: exclusion matches nothing: {pattern}")
            failed = True
    if bins_total == 0:
        print("FAIL coverage: no cover bins read")
        failed = True
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
