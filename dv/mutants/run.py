#!/usr/bin/env python3
# ============================================================================
# run.py : apply mutants to RTL copies and run their tests
# ============================================================================

import argparse
import os
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, HERE)
sys.dont_write_bytecode = True
from draw import COLUMNS, read_table  # noqa: E402

OUT = os.path.join(ROOT, "build", "mutants")
RESULTS = os.path.join(OUT, "results.tsv")
RESULT_COLUMNS = ["id", "unit", "test", "result", "seconds", "detail"]

# Top-level targets print their verdicts only at the end of the list
TOP_TESTS = ("test-top", "measure")

# Entries of the tree that are not linked into a mutant's work tree
PRIVATE = {"rtl", "build", ".git"}

# ----------------------------------------------------------------------------
# Work tree
# ----------------------------------------------------------------------------


def make_tree(row, base):
    """Link the repository into base, with a private rtl/ copy holding the fault."""
    tree = os.path.join(base, "tree")
    if os.path.exists(tree):
        shutil.rmtree(tree)
    os.makedirs(tree)
    for name in sorted(os.listdir(ROOT)):
        if name in PRIVATE:
            continue
        os.symlink(os.path.join(ROOT, name), os.path.join(tree, name))
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(tree, "rtl"), symlinks=False)

    # Apply the one-line change
    path = os.path.join(tree, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    if row["new"] == row["old"]:
        return None, "new text equals old text"

    # A line that edits have moved is found again by its exact text
    if number < 1 or number > len(lines) or lines[number - 1].strip() != row["old"]:
        matches = [k + 1 for k, text in enumerate(lines) if text.strip() == row["old"]]
        if not matches:
            return None, "line %d is gone" % number
        if len(matches) > 1:
            return None, "line %d has moved and %d lines read as old, so the line column needs an edit" % (
                number, len(matches))
        number = matches[0]
    original = lines[number - 1]
    indent = original[:len(original) - len(original.lstrip())]
    lines[number - 1] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return tree, number


# ----------------------------------------------------------------------------
# Make runs
# ----------------------------------------------------------------------------


def run_make(tree, goal, log, timeout, jobs, stop_on_fail=False):
    """Run one make goal in the work tree; return (exit code, timed out, stopped at a FAIL line)."""
    args = ["make", "-C", tree, "-f", "Makefile", "-f", "dv/mutants/mutants.mk",
            "BUILD=build", "NPROC=%d" % jobs, "-j%d" % jobs, goal]
    deadline = time.time() + timeout
    with open(log, "w") as handle:
        handle.write("# %s\n" % " ".join(args))
        handle.flush()
        proc = subprocess.Popen(args, stdout=handle, stderr=subprocess.STDOUT,
                                start_new_session=True)
        while True:
            try:
                return proc.wait(timeout=2), False, False
            except subprocess.TimeoutExpired:
                pass

            # A test that has printed FAIL has failed, so the rest of its list is not run
            if stop_on_fail and failed_line(log):
                os.killpg(proc.pid, signal.SIGKILL)
                proc.wait()
                return None, False, True
            if time.time() > deadline:
                os.killpg(proc.pid, signal.SIGKILL)
                proc.wait()
                return None, True, False


def failed_line(log):
    with open(log, errors="replace") as handle:
        for text in handle:
            if text.startswith("FAIL "):
                return text.strip()
    return None


def top_case_timeouts(tree):
    """Top-level cases whose log ends without a verdict, as the list's own time limit leaves them."""
    stale = []
    for build in ("tb_large", "tb_small"):
        logs = os.path.join(tree, "build", build, "logs")
        if not os.path.isdir(logs):
            continue
        for name in sorted(os.listdir(logs)):
            if not name.endswith(".log"):
                continue
            with open(os.path.join(logs, name), errors="replace") as handle:
                text = handle.read().rstrip().split("\n")
            if not text or not text[-1].startswith(("PASS", "FAIL")):
                stale.append("%s/%s" % (build, name))
    return stale


def run_row(row, args):
    base = os.path.join(OUT, row["id"])
    os.makedirs(base, exist_ok=True)
    start = time.time()

    def done(result, detail):
        return {"id": row["id"], "unit": row["unit"], "test": row["test"], "result": result,
                "seconds": "%.0f" % (time.time() - start), "detail": detail}

    tree, where = make_tree(row, base)
    if tree is None:
        return done("stale", where)
    moved = "" if where == int(row["line"]) else "at line %d, " % where
    if args.dry_run:
        return done("applied", moved + "not run")

    # Build first, so a fault that does not compile is never read as a kill
    code, timed_out, _ = run_make(tree, "mutant-build-" + row["test"],
                                  os.path.join(base, "build.log"), args.timeout, args.make_jobs)
    if timed_out:
        return done("timeout", "build ran past %d s" % args.timeout)
    if code != 0:
        return done("build-error", "see %s" % os.path.relpath(os.path.join(base, "build.log"), ROOT))

    log = os.path.join(base, "test.log")
    code, timed_out, _ = run_make(tree, row["test"], log, args.timeout, args.make_jobs,
                                  stop_on_fail=row["test"] not in TOP_TESTS)
    if timed_out:
        return done("timeout", "test ran past %d s" % args.timeout)
    if code == 0:
        return done("survived", moved + "%s passed" % row["test"])
    if row["test"] in TOP_TESTS:
        hung = top_case_timeouts(tree)
        if hung:
            return done("timeout", "no verdict in " + ", ".join(hung))
    first_fail = failed_line(log)
    if first_fail is None:
        return done("error", "%s stopped without a FAIL line, see %s" % (
            row["test"], os.path.relpath(log, ROOT)))
    if not args.keep:
        shutil.rmtree(os.path.join(tree, "build"), ignore_errors=True)
    return done("killed", moved + "%s, see %s" % (first_fail, os.path.relpath(log, ROOT)))


# ----------------------------------------------------------------------------
# Results
# ----------------------------------------------------------------------------


def merge_results(results):
    rows = {}
    if os.path.exists(RESULTS):
        with open(RESULTS) as handle:
            for text in handle:
                fields = text.rstrip("\n").split("\t")
                if fields[0] != "id" and len(fields) == len(RESULT_COLUMNS):
                    rows[fields[0]] = dict(zip(RESULT_COLUMNS, fields))
    for result in results:
        rows[result["id"]] = result
    os.makedirs(OUT, exist_ok=True)
    with open(RESULTS, "w") as handle:
        handle.write("\t".join(RESULT_COLUMNS) + "\n")
        for ident in sorted(rows):
            handle.write("\t".join(rows[ident][c] for c in RESULT_COLUMNS) + "\n")


def record(table, results):
    """Write killed and survived results into the status column of the table."""
    verdicts = {r["id"]: r["result"] for r in results if r["result"] in ("killed", "survived")}
    with open(table) as handle:
        lines = handle.read().split("\n")
    for k, text in enumerate(lines):
        fields = text.split("\t")
        if len(fields) == len(COLUMNS) and fields[0] in verdicts:
            fields[COLUMNS.index("status")] = verdicts[fields[0]]
            lines[k] = "\t".join(fields)
    with open(table, "w") as handle:
        handle.write("\n".join(lines))


def main():
    parser = argparse.ArgumentParser(description="Run mutants against their covering tests.")
    parser.add_argument("ids", nargs="*", help="mutant ids")
    parser.add_argument("--units", nargs="*", default=[], help="run every row of these units")
    parser.add_argument("--table", default=os.path.join(ROOT, "dv", "mutants", "mutants.tsv"))
    parser.add_argument("--jobs", type=int, default=2, help="mutants run at once")
    parser.add_argument("--make-jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock limit per make run, s")
    parser.add_argument("--dry-run", action="store_true", help="apply the faults, run nothing")
    parser.add_argument("--keep", action="store_true", help="keep the build of killed mutants")
    parser.add_argument("--record", action="store_true", help="write verdicts into the table")
    args = parser.parse_args()

    table = read_table(args.table)
    rows = [r for r in table if r["id"] in args.ids or r["unit"] in args.units]
    unknown = set(args.ids) - {r["id"] for r in table}
    if unknown:
        raise SystemExit("run.py: no such mutant: %s" % ", ".join(sorted(unknown)))
    if not rows:
        raise SystemExit("run.py: no rows selected")

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda row: run_row(row, args), rows))

    for result in results:
        print("%-4s %-18s %-18s %-12s %5s s  %s" % (result["id"], result["unit"], result["test"],
                                                  result["result"], result["seconds"],
                                                  result["detail"]))
    if not args.dry_run:
        merge_results(results)
    if args.record:
        record(args.table, results)

    expected = "applied" if args.dry_run else "killed"
    return 0 if all(r["result"] == expected for r in results) else 1


if __name__ == "__main__":
    sys.exit(main())
