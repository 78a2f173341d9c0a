#!/usr/bin/env python3
# ============================================================================
# report.py : coverage figures and cover point counts of one build
# ============================================================================

import argparse
import collections
import re
import subprocess
import sys

FIELD = re.compile("\x01([^\x02]+)\x02([^\x01]*)")
POINT = re.compile(r"^C '(.*)' (\d+)$")
SUMMARY = re.compile(r"^\s+(line|branch)\s+:\s+([\d.]+)%\s+\(\s*(\d+)/\s*(\d+)\)")


def read_points(path):
    points = []
    with open(path, encoding="latin-1") as handle:
        for text in handle:
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = POINT.match(text)
            if not match:
                sys.exit(f"FAIL unparsed line in {path}: {text[:80]}")
            fields = dict(FIELD.findall(match.group(1)))
            points.append((fields, int(match.group(2)), text))
    return points


def read_exclusions(path):
    rules = []
    with open(path) as handle:
        for text in handle:
            if not text.strip() or text.startswith("#"):
                continue
            fields = text.rstrip("\n").split("\t")
            if fields[0] == "span" and len(fields) == 4 and fields[3].strip():
                rules.append((fields[0], re.compile(fields[1]), re.compile(fields[2]), fields[3]))
            elif fields[0] in ("match", "file") and len(fields) == 3 and fields[2].strip():
                rules.append((fields[0], re.compile(fields[1]), None, fields[2]))
            else:
                sys.exit(f"FAIL unparsed exclusion: {text.strip()}")
    return rules


def excluded_lines(source, rules):
    marks = {}
    with open(source, encoding="latin-1") as handle:
        lines = handle.read().splitlines()
    for index, (kind, first, last, reason) in enumerate(rules):
        if kind == "file" and first.search(source):
            return {number: index for number in range(1, len(lines) + 1)}
        inside = False
        for number, text in enumerate(lines, 1):
            if kind == "match" and first.search(text):
                marks.setdefault(number, index)
            elif kind == "span":
                if not inside and first.search(text):
                    inside = True
                if inside:
                    marks.setdefault(number, index)
                    if last.search(text):
                        inside = False
    return marks


def read_known(path):
    known = set()
    with open(path) as handle:
        for text in handle:
            text = text.split("#", 1)[0].strip()
            if text:
                known.add(text.split()[0])
    return known


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--line", type=float, required=True)
    parser.add_argument("--branch", type=float, required=True)
    parser.add_argument("--runs", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--annotate")
    parser.add_argument("dat")
    args = parser.parse_args()
    failures = []

    # Runs
    with open(args.runs) as handle:
        runs = [text.split() for text in handle if text.strip()]
    passed = sum(1 for run in runs if run[0] == "PASS")
    failed = [" ".join(run[1:4]) for run in runs if run[0] != "PASS"]
    print(f"runs {args.build}: {passed} passed, {len(failed)} failed")
    if not runs:
        failures.append("no runs")
    for run in failed:
        failures.append(f"run {run} failed or wrote no coverage file")

    # Exclusions, applied to a copy of the counts
    points = read_points(args.dat)
    rules = read_exclusions(args.exclusions)
    marks = {}
    dropped = collections.Counter()
    kept = []
    for fields, count, text in points:
        name = fields.get("f", "")
        if fields.get("t") in ("line", "branch") and name:
            if name not in marks:
                marks[name] = excluded_lines(name, rules)
            rule = marks[name].get(int(fields.get("l", "0")))
            if rule is not None:
                dropped[rule] += 1
                continue
        kept.append(text)
    filtered = args.dat.replace(".dat", "_kept.dat")
    with open(filtered, "w", encoding="latin-1") as handle:
        handle.write("# SystemC::Coverage-3\n" + "\n".join(kept) + "\n")
    for index, rule in enumerate(rules):
        print(f"excluded {args.build}: {dropped[index]} points, {rule[3].strip()}")

    # Line and branch figures from verilator_coverage
    result = subprocess.run(["verilator_coverage", filtered], capture_output=True, text=True)
    figures = {}
    for text in result.stdout.splitlines():
        match = SUMMARY.match(text)
        if match:
            figures[match.group(1)] = (float(match.group(2)), int(match.group(3)), int(match.group(4)))
    for kind, threshold in (("line", args.line), ("branch", args.branch)):
        if result.returncode != 0 or kind not in figures:
            failures.append(f"no {kind} figure from verilator_coverage")
            continue
        percent, hit, total = figures[kind]
        verdict = "PASS" if percent >= threshold else "FAIL"
        print(f"{verdict} {args.build} {kind} coverage {percent:.1f}% ({hit}/{total}), "
              f"threshold {threshold:.0f}%")
        if percent < threshold:
            failures.append(f"{kind} coverage {percent:.1f}% below {threshold:.0f}%")

    # Largest holes per file
    holes = collections.Counter()
    for fields, count, _ in read_points(filtered):
        if fields.get("t") in ("line", "branch") and count == 0:
            holes[(fields.get("f", "?"), fields["t"])] += 1
    print(f"largest holes {args.build} (file, kind, points never hit):")
    for (name, kind), count in holes.most_common(12):
        print(f"  {name:48s} {kind:7s} {count}")

    # Cover points
    known = read_known(args.known)
    covers = collections.Counter()
    for fields, count, _ in points:
        if fields.get("t") == "user":
            covers[fields.get("o", "?").split()[-1]] += count
        elif fields.get("t") == "covergroup":
            covers[fields.get("h", "?")] += count
    if not covers:
        failures.append("no cover points in the coverage file")
    print(f"cover points {args.build}:")
    for name in sorted(covers):
        count = covers[name]
        note = ""
        if count == 0:
            note = "  known issue" if name in known else "  MISSED"
            if name not in known:
                failures.append(f"cover point {name} never hit")
        print(f"  {name:48s} {count}{note}")

    if args.annotate:
        subprocess.run(["verilator_coverage", "--annotate", args.annotate, filtered],
                       capture_output=True)

    for failure in failures:
        print(f"FAIL {args.build}: {failure}")
    if failures:
        sys.exit(1)
    print(f"PASS {args.build} coverage")


if __name__ == "__main__":
    main()
