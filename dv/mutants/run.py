#!/usr/bin/env python3
# ============================================================================
# run.py : apply mutants to RTL copies and run their tests
# ============================================================================

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, HERE)
sys.dont_write_bytecode = True
from draw import COLUMNS, lvalue, read_table  # noqa: E402

OUT = os.path.join(ROOT, "build", "mutants")
RESULTS = os.path.join(OUT, "results.tsv")
CACHE = os.path.join(OUT, "ccache")
RESULT_COLUMNS = ["id", "unit", "test", "result", "seconds", "detail"]

# A top-level row names one case: build, test name and seed
TOP_CASE = re.compile(r"^(large|small) ([A-Za-z0-9_]+) ([0-9]+)$")
TOP_RUN = ["+verilator+rand+reset+2"]

# Entries of the tree that are not linked into a mutant's work tree
PRIVATE = {"rtl", "build", ".git"}

# ----------------------------------------------------------------------------
# Job slots
# ----------------------------------------------------------------------------


class Slots:
    """Job slots of the make that started this run, so a parallel make keeps its job count.

    Without a make jobserver only the worker count limits the runs. The
    first slot is the one that make gave this process.
    """

    def __init__(self):
        auth = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        self.fifo = os.open(auth.group(1), os.O_RDWR) if auth else None
        self.own_free = True
        self.lock = threading.Lock()

    def take(self):
        if self.fifo is None:
            return None
        with self.lock:
            if self.own_free:
                self.own_free = False
                return None
        return os.read(self.fifo, 1)

    def give(self, token):
        if self.fifo is None:
            return
        if token is None:
            with self.lock:
                self.own_free = True
        else:
            os.write(self.fifo, token)

    def run(self, function, *args):
        token = self.take()
        try:
            return function(*args)
        finally:
            self.give(token)


SLOTS = Slots()

# ----------------------------------------------------------------------------
# Work tree
# ----------------------------------------------------------------------------


def make_tree(row, base):
    """Link the repository into base, with a private rtl/ copy holding the fault, if any."""
    tree = os.path.join(base, "tree")
    if os.path.exists(tree):
        shutil.rmtree(tree)
    os.makedirs(tree)
    for name in sorted(os.listdir(ROOT)):
        if name in PRIVATE:
            continue
        os.symlink(os.path.join(ROOT, name), os.path.join(tree, name))
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(tree, "rtl"), symlinks=False)
    if row is None:
        return tree, None

    # Apply the one-line change
    path = os.path.join(tree, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    if row["new"] == row["old"]:
        return None, "new text equals old text"
    if number < 1 or number > len(lines) or lines[number - 1].strip() != row["old"]:
        number, problem = find_line(lines, row, number)
        if problem:
            return None, problem
    lines[number - 1] = faulted(lines[number - 1], row["old"], row["new"])
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return tree, number


INSTANCE = re.compile(r"^\s*((?:hy|fakeram7|fakeregfile)_[A-Za-z0-9_]*)\s*(?:#|[a-z]\w*\s*\()", re.M)

TOKEN = re.compile(r"[A-Za-z0-9_$']+|\S")


def tokens(text):
    return TOKEN.findall(text)


def find_line(lines, row, number):
    """Find a moved line by its tokens, so that a change of spacing alone still matches."""
    wanted = tokens(row["old"])
    matches = [k + 1 for k, text in enumerate(lines) if tokens(text) == wanted]
    if not matches:
        return None, "line %d is gone" % number
    if len(matches) > 1:
        return None, "line %d has moved and %d lines read as old, so the line column needs an edit" % (
            number, len(matches))
    return matches[0], None


def faulted(line, old, new):
    """The line with the change from old to new made on its own tokens and spacing."""
    if line.strip() == old:
        indent = line[:len(line) - len(line.lstrip())]
        return indent + new
    spans = [m.span() for m in TOKEN.finditer(line)]
    before = list(TOKEN.finditer(old))
    after = list(TOKEN.finditer(new))
    head = 0
    while head < min(len(before), len(after)) and before[head].group() == after[head].group():
        head += 1
    tail = 0
    while tail < min(len(before), len(after)) - head and \
            before[-1 - tail].group() == after[-1 - tail].group():
        tail += 1

    # Replace the differing tokens, keeping the line's spacing around them
    start = spans[head][0] if head < len(spans) else len(line)
    end = spans[len(spans) - tail - 1][1] if len(spans) - tail > head else start
    new_start = after[head].start() if head < len(after) else len(new)
    new_end = after[len(after) - tail - 1].end() if len(after) - tail > head else new_start
    return line[:start] + new[new_start:new_end] + line[end:]


# ----------------------------------------------------------------------------
# Make runs
# ----------------------------------------------------------------------------


def run_make(tree, goal, log, timeout, jobs, stop_on_fail=False, shared=False):
    """Run one make goal in the work tree; return (exit code, timed out, stopped at a FAIL line).

    A shared goal takes its jobs from the slots of the calling make when
    there is one, and jobs then only sets the threads of Verilator.
    """
    shared = shared and SLOTS.fifo is not None
    args = ["make", "-C", tree, "-f", "Makefile", "-f", "dv/mutants/mutants.mk",
            "BUILD=build", "NPROC=%d" % jobs, "MUTANT_CACHE=" + CACHE, goal]
    if not shared:
        args.insert(-1, "-j%d" % jobs)
    return run_process(args, tree, log, timeout, stop_on_fail, shared)


def run_process(args, cwd, log, timeout, stop_on_fail=False, shared=False):
    deadline = time.time() + timeout
    env = dict(os.environ)
    if not shared:
        for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL"):
            env.pop(name, None)
    with open(log, "w") as handle:
        handle.write("# %s\n" % " ".join(args))
        handle.flush()
        proc = subprocess.Popen(args, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                start_new_session=True, env=env)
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


def case_verdict(log):
    """Verdict of one top-level case from its log: killed, survived or None, and the line."""
    with open(log, errors="replace") as handle:
        text = handle.read().rstrip().split("\n")
    if text[-1].startswith("PASS "):
        return "survived", text[-1]
    first = next((line for line in text if line.startswith("ERROR ")), None)
    if text[-1].startswith("FAIL "):
        return "killed", first or text[-1]

    # An assertion stops the model before the case prints its verdict
    fired = next((line for line in text if "Assertion failed" in line), None)
    if fired:
        return "killed", fired.strip()
    return None, text[-1]


def run_case(tree, case, log, timeout):
    build, name, seed = case.groups()
    binary = os.path.join(tree, "build", "tb_" + build, "Vhy_tbr_top")
    args = [binary] + TOP_RUN + ["+verilator+seed+" + seed, "+test=" + name, "+seed=" + seed]
    with open(log, "w"):
        pass
    _, timed_out, _ = run_process(args, tree, log, timeout)
    if timed_out:
        return "timeout", "case ran past %d s" % timeout
    return case_verdict(log)


def run_equiv(row, tree, base, timeout):
    """Prove the mutant module equivalent to the original with eqy, by induction per partition."""
    module = os.path.basename(row["file"])[:-len(".sv")]
    with open(os.path.join(ROOT, "rtl", "hy_files.f")) as handle:
        files = [text.strip() for text in handle if text.strip().endswith(".sv")]

    # The modules that the faulted one instantiates are black boxes first,
    # matched by instance, so the proof covers the faulted module's own logic
    # with the outputs of its children free. A box whose ports eqy resized
    # would cut connections, so the proof is then run on the whole subtree.
    with open(os.path.join(ROOT, row["file"])) as handle:
        children = sorted(set(INSTANCE.findall(handle.read())) - {module})
    # The net that the faulted line assigns may differ while everything it
    # drives agrees, so it is not matched and joins the logic it drives
    target = lvalue(row["old"])
    unmatched = ""
    if target:
        name = re.match(r"[A-Za-z_][A-Za-z0-9_]*", row["old"][target[0]:target[1]]).group(0)
        unmatched = "[match %s]\ngold-nomatch %s*\ngate-nomatch %s*\n\n" % (module, name, name)

    log = os.path.join(base, "eqy.log")
    for boxes in ([children, []] if children else [[]]):
        def design(root):
            return "read_slang --top %s %s %s\nprep -top %s\n" % (
                module, " ".join("--blackboxed-module " + name for name in boxes),
                " ".join(os.path.join(root, name) for name in files), module)

        config = os.path.join(base, row["id"] + ".eqy")
        with open(config, "w") as handle:
            handle.write("[gold]\n%s\n[gate]\n%s\n%s[strategy sat]\nuse sat\ndepth 5\n" % (
                design(ROOT), design(tree), unmatched))
        _, timed_out, _ = run_process(["eqy", "-f", "-j", "1", "-d", os.path.join(base, "eqy"),
                                       config], base, log, timeout)
        with open(log, errors="replace") as handle:
            text = handle.read()
        if timed_out:
            return "timeout", "eqy ran past %d s" % timeout
        if "Resizing cell port" not in text:
            break
    else:
        return "error", "eqy resized a black box port, see %s" % os.path.relpath(log, ROOT)

    where = "%s%s" % (module, " with %s as black boxes" % ", ".join(boxes) if boxes else "")
    if "DONE (PASS, rc=0)" in text and "Successfully proved designs equivalent" in text:
        return "equivalent", "eqy proved %s equivalent, see %s" % (where, os.path.relpath(log, ROOT))
    if "DONE (FAIL" in text:
        return "not-equivalent", "eqy found a difference in %s, see %s" % (
            where, os.path.relpath(log, ROOT))
    return "error", "eqy gave no verdict, see %s" % os.path.relpath(log, ROOT)


def run_miter(row, tree, base, timeout):
    """Prove the faulted module equal to the original in its miter harness, by PDR in both builds."""
    module = os.path.basename(row["file"])[:-len(".sv")]
    harness = os.path.join(HERE, module + "_miter.sv")
    if not os.path.exists(harness):
        return "error", "no miter harness %s" % os.path.relpath(harness, ROOT)
    with open(os.path.join(ROOT, "rtl", "hy_files.f")) as handle:
        files = [os.path.join(ROOT, text.strip()) for text in handle if text.strip().endswith(".sv")]

    # The faulted copy goes in beside the original under its own module name
    with open(os.path.join(tree, row["file"])) as handle:
        text, count = re.subn(r"^module %s$" % module, "module %s_mutant" % module, handle.read(),
                              flags=re.M)
    if count != 1:
        return "error", "%s does not declare module %s on one line" % (row["file"], module)
    mutant = os.path.join(base, module + "_mutant.sv")
    with open(mutant, "w") as handle:
        handle.write(text)
    files += [mutant, harness]

    names = " ".join(os.path.basename(name) for name in files)
    config = os.path.join(base, row["id"] + ".sby")
    with open(config, "w") as handle:
        handle.write("[tasks]\nlarge\nsmall\n\n[options]\nmode prove\n\n[engines]\nabc pdr\n\n"
                     "[script]\nlarge: read_slang -DSYNTHESIS %s --top %s_miter\n"
                     "small: read_slang -DSYNTHESIS -DHY_SMALL %s --top %s_miter\n"
                     "prep -top %s_miter\n\n[files]\n%s\n" % (
                         names, module, names, module, module, "\n".join(files)))
    log = os.path.join(base, "sby.log")
    _, timed_out, _ = run_process(["sby", "-f", config], base, log, timeout)
    if timed_out:
        return "timeout", "sby ran past %d s" % timeout
    with open(log, errors="replace") as handle:
        text = handle.read()
    where = "see %s" % os.path.relpath(log, ROOT)
    passed = len(re.findall(r"^SBY .*\] DONE \(PASS, rc=0\)$", text, re.M))
    if "DONE (FAIL" in text:
        return "not-equivalent", "PDR found a difference in the %s miter, %s" % (module, where)
    if passed == 2:
        return "equivalent", "PDR proved the %s miter in both builds, %s" % (module, where)
    return "error", "sby gave no verdict for both builds, %s" % where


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
    if row["status"] == "waived":
        return done("waived", "not run, see the waivers in doc/mutants.rst")
    if row["status"] == "known":
        return done("known", "not run, a survivor listed as a known issue in doc/mutants.rst")
    if row["test"] == "eqy":
        return done(*run_equiv(row, tree, base, args.timeout))
    if row["test"] == "miter":
        return done(*run_miter(row, tree, base, args.timeout))
    case = TOP_CASE.match(row["test"])
    if not case and not row["test"].startswith("test-"):
        return done("error", "test column names no case or unit target")

    # Build first, so a fault that does not compile is never read as a kill.
    # The build may take idle slots of a parallel make.
    goal = "mutant-build-" + (case.group(1) if case else row["test"])
    code, timed_out, _ = run_make(tree, goal, os.path.join(base, "build.log"), args.timeout, 1,
                                  shared=True)
    if timed_out:
        return done("timeout", "build ran past %d s" % args.timeout)
    if code != 0:
        return done("build-error", "see %s" % os.path.relpath(os.path.join(base, "build.log"), ROOT))

    log = os.path.join(base, "test.log")
    if case:
        verdict, line = run_case(tree, case, log, args.case_timeout)
        if verdict is None:
            return done("error", "case ended without a verdict, last line: %s" % line)
        if verdict == "timeout":
            return done("timeout", line)
        first_fail = line
    else:
        code, timed_out, _ = run_make(tree, row["test"], log, args.timeout, 1,
                                      stop_on_fail=True)
        if timed_out:
            return done("timeout", "test ran past %d s" % args.timeout)
        if code == 0:
            verdict = "survived"
        else:
            first_fail = failed_line(log)
            if first_fail is None:
                return done("error", "%s stopped without a FAIL line, see %s" % (
                    row["test"], os.path.relpath(log, ROOT)))
            verdict = "killed"
    if verdict == "survived":
        return done("survived", moved + "%s passed" % row["test"])
    if not args.keep:
        shutil.rmtree(os.path.join(tree, "build"), ignore_errors=True)
    return done("killed", moved + "%s, see %s" % (first_fail, os.path.relpath(log, ROOT)))


def run_baseline(build, args):
    """Build the unchanged design with the mutant flags; its objects fill the cache."""
    base = os.path.join(OUT, "base_" + build)
    os.makedirs(base, exist_ok=True)
    tree, _ = make_tree(None, base)
    code, timed_out, _ = run_make(tree, "mutant-build-" + build, os.path.join(base, "build.log"),
                                  args.timeout, args.make_jobs, shared=True)
    if timed_out or code != 0:
        return None, "baseline %s build failed, see %s" % (
            build, os.path.relpath(os.path.join(base, "build.log"), ROOT))
    return tree, None


def check_baseline(tree, case, args):
    """A case kills nothing unless it passes on the unchanged design."""
    build, name, seed = case.groups()
    log = os.path.join(OUT, "base_" + build, "%s_%s.log" % (name, seed))
    verdict, line = run_case(tree, case, log, args.case_timeout)
    return verdict == "survived", line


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
    verdicts = {r["id"]: r["result"] for r in results
                if r["result"] in ("killed", "survived", "equivalent")}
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
    parser.add_argument("--make-jobs", type=int, default=os.cpu_count() or 1,
                        help="jobs of a baseline build")
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock limit per make run, s")
    parser.add_argument("--case-timeout", type=int, default=600,
                        help="wall-clock limit per top-level case, s")
    parser.add_argument("--dry-run", action="store_true", help="apply the faults, run nothing")
    parser.add_argument("--keep", action="store_true", help="keep the build of killed mutants")
    parser.add_argument("--record", action="store_true", help="write verdicts into the table")
    args = parser.parse_args()

    table = read_table(args.table)
    waived = [r["id"] for r in table if r["status"] == "waived"]
    if len(waived) > 2:
        raise SystemExit("run.py: %d rows are waived (%s), at most two may be" % (
            len(waived), ", ".join(waived)))
    rows = [r for r in table if r["id"] in args.ids or r["unit"] in args.units]
    unknown = set(args.ids) - {r["id"] for r in table}
    if unknown:
        raise SystemExit("run.py: no such mutant: %s" % ", ".join(sorted(unknown)))
    if not rows:
        raise SystemExit("run.py: no rows selected")

    cases = {r["test"]: TOP_CASE.match(r["test"]) for r in rows if TOP_CASE.match(r["test"])}
    builds = sorted({case.group(1) for case in cases.values()})
    baselines = {}
    if builds and not args.dry_run:
        with ThreadPoolExecutor(max_workers=len(builds)) as pool:
            for build, (tree, problem) in zip(builds, pool.map(
                    lambda b: SLOTS.run(run_baseline, b, args), builds)):
                if problem:
                    raise SystemExit("run.py: " + problem)
                baselines[build] = tree

    # Proofs and unit rows take longest, so they start first
    rows.sort(key=lambda r: (r["test"] not in ("eqy", "miter"), not r["test"].startswith("test-"),
                             r["id"]))
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        checks = {test: pool.submit(SLOTS.run, check_baseline, baselines[case.group(1)], case, args)
                  for test, case in cases.items() if not args.dry_run}
        results = list(pool.map(lambda row: SLOTS.run(run_row, row, args), rows))
        for result in results:
            passed, line = checks[result["test"]].result() if result["test"] in checks else (True, "")
            if result["result"] == "killed" and not passed:
                result["result"] = "error"
                result["detail"] = "the case fails on the unchanged design: %s" % line

    for result in results:
        print("%-4s %-18s %-18s %-12s %5s s  %s" % (result["id"], result["unit"], result["test"],
                                                  result["result"], result["seconds"],
                                                  result["detail"]))
    if not args.dry_run:
        merge_results(results)
    if args.record:
        record(args.table, results)

    # A known survivor is reported and counted, and does not fail the target
    counts = {}
    for result in results:
        counts[result["result"]] = counts.get(result["result"], 0) + 1
    print("mutants: " + ", ".join("%d %s" % (n, k) for k, n in sorted(counts.items())))
    expected = ("applied",) if args.dry_run else ("killed", "equivalent", "waived", "known")
    return 0 if all(r["result"] in expected for r in results) else 1


if __name__ == "__main__":
    sys.exit(main())
