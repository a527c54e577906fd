#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table.

Candidate lines are the RTL lines on which one of the fixed operators applies.
Lines are split into control and data pools and drawn with shuf from a fixed
random source, half from each pool. Rows already in the table are kept; a new
draw only adds rows.

Usage: draw.py [--changed BASE] table seed rows tests.map rtl files...
With --changed, only lines that the diff from commit BASE adds or rewrites are
candidates (a change of white space alone does not count).
"""
import hashlib
import os
import re
import subprocess
import sys

OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("not-dropped", r"!(?=[a-z_(])", ""),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("plus-to-minus", r"(?<=[\w)\]]) \+ (?=[\w(])", " - "),
    ("ge-to-gt", r">=", ">"),
    ("lt-to-le", r"(?<=[\w)\]]) < (?=[\w(])", " <= "),
]
CONTROL = re.compile(
    r"\bif \(|valid|ready|state|busy|lock|credit|grant|done|pend|bounce|free|seen|hold|sel|"
    r"push|pop|load|turn|claim|live|resv|release|_en\b|err")
SKIP = re.compile(r"^\s*(//|input|output|localparam|parameter|wire|reg|`|assert|\.)|\bfor \(|genvar")
# A net declared with its assignment is logic: only the part after its '=' is mutated.
DECLARED = re.compile(r"^(\s*wire\b[^=;]*?=)(?!=)(.*)$")


def split_line(line):
    """Return the fixed head of a line and the body that operators may change."""
    declared = DECLARED.match(line)
    if declared:
        return declared.group(1), declared.group(2)
    if SKIP.search(line):
        return None, None
    return "", line


def changed_lines(base, path):
    """Line numbers of the added side of the diff of one file from commit base."""
    diff = subprocess.run(["git", "diff", "-U0", "-w", base, "--", path],
                          capture_output=True, text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start, length = int(match.group(1)), int(match.group(2) or "1")
        numbers.update(range(start, start + length))
    return numbers


def candidates(files, base=None):
    pool = {"control": [], "data": []}
    for path in files:
        keep = changed_lines(base, path) if base else None
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                if keep is not None and number not in keep:
                    continue
                head, line = split_line(text.rstrip("\n"))
                if head is None:
                    continue
                body = line.split("//", 1)[0]
                if not any(re.search(pattern, body) for _, pattern, _ in OPERATORS):
                    continue
                kind = "control" if CONTROL.search(head + body) else "data"
                pool[kind].append(f"{path}:{number}")
    return pool


def mutate(text, key):
    head, line = split_line(text)
    body, _, comment = line.partition("//")
    applicable = [op for op in OPERATORS if re.search(op[1], body)]
    digest = int(hashlib.sha256(key.encode()).hexdigest(), 16)
    name, pattern, replacement = applicable[digest % len(applicable)]
    new_body = re.sub(pattern, replacement, body, count=1)
    return name, head + new_body + ("//" + comment if comment else "")


def random_source(seed, path):
    # shuf reads its randomness from a file, so expand the seed word into one
    with open(path, "wb") as out:
        for block in range(4096):
            out.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())


def draw(pool, count, seed_file):
    if not pool or count <= 0:
        return []
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={seed_file}"],
        input="\n".join(pool) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.split()


def main():
    args = sys.argv[1:]
    base = None
    if args[:1] == ["--changed"]:
        base, args = args[1], args[2:]
    table, seed, total, test_map = args[0], args[1], int(args[2]), args[3]
    files = args[4:]
    seed_file = table + ".random"
    random_source(seed, seed_file)
    rows = []
    if os.path.exists(table):
        with open(table) as handle:
            rows = [r.rstrip("\n").split("\t") for r in handle if r.strip() and not r.startswith("#")]
    # a row's line may have moved since its draw, so its text marks it taken too
    taken = {r[1] for r in rows}
    taken_text = {(r[1].rsplit(":", 1)[0], r[4]) for r in rows}
    tests = dict(line.split(None, 1) for line in open(test_map).read().split("\n")
                 if line.strip() and not line.startswith("#"))
    pool = candidates(files, base)

    def free(place):
        path, number = place.rsplit(":", 1)
        text = open(path).read().split("\n")[int(number) - 1].strip()
        return place not in taken and (path, text) not in taken_text

    half = total // 2
    drawn = draw([p for p in pool["control"] if free(p)], half, seed_file)
    drawn += draw([p for p in pool["data"] if free(p)], total - half, seed_file)
    next_id = len(rows) + 1
    with open(table, "a") as out:
        if not rows:
            out.write("# Deliberate test bugs: one-line RTL faults, each applied to a copy of the RTL.\n")
            out.write("# id\tfile:line\tclass\toperator\told text\tnew text\tsuite test config seed\n")
        for place in drawn:
            path, number = place.rsplit(":", 1)
            old = open(path).read().split("\n")[int(number) - 1]
            name, new = mutate(old, place)
            kind = "control" if place in pool["control"] else "data"
            unit = os.path.basename(path).split(".")[0]
            test = tests.get(unit, tests["*"])
            out.write(f"M{next_id:02d}\t{place}\t{kind}\t{name}\t{old.strip()}\t{new.strip()}\t{test.strip()}\n")
            next_id += 1
    os.remove(seed_file)


if __name__ == "__main__":
    main()
