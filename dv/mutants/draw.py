#!/usr/bin/env python3
# ============================================================================
# draw.py : draw mutant lines and faults from the unit RTL
# ============================================================================

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

# ----------------------------------------------------------------------------
# Units and their covering tests
# ----------------------------------------------------------------------------

UNITS = [
    "control",
    "axi_arbiter",
    "binner",
    "list_manager",
    "tile_scheduler",
    "setup",
    "raster",
    "quad_order",
    "depth_stencil",
    "blend",
    "resolve_writeback",
]

UNIT_TESTS = {
    "list_manager": "test-list-manager",
    "quad_order": "test-quad-order",
}
TOP_TEST = "none"

EXCLUDED = re.compile(r"^hy_((.*_)?pkg|ram_.*|fifo|arb_rr|tbr_top)\.sv$")

SEED = "hylia-tbr-mutants-1"
COUNT = 30
PER_UNIT_CAP = 4

HEADER = ("# Deliberate test bugs: every row is a one-line RTL fault that is applied "
          "to a copy of rtl/ only, never to the design itself")
COLUMNS = ["id", "file", "line", "unit", "class", "operator", "old", "new", "test", "status"]

# ----------------------------------------------------------------------------
# Line classification
# ----------------------------------------------------------------------------

# Control: a condition line, or a statement whose target has one of these
# words between underscores. Everything else is datapath.
CONTROL_WORDS = {
    "valid", "ready", "take", "req", "ack", "gnt", "grant", "busy", "idle",
    "done", "full", "empty", "stall", "state", "phase", "fsm", "cnt", "count",
    "level", "ptr", "credit", "credits", "pend", "pending", "flag", "flags",
    "en", "start", "last", "first", "hit", "err", "error", "flush", "fire",
    "pop", "push", "sel", "alloc", "free", "evict", "live", "lock", "wait",
    "hold", "stop", "resume", "accept", "refuse", "claim", "release", "issue",
    "final", "partial", "go", "load", "drain", "retire", "slot", "allowed",
    "used", "tready", "tvalid", "tlast", "ok", "inflight", "outstanding",
    "reject", "kill",
}

CONDITION_START = re.compile(r"^\s*(end\s+)?(else\s+)?(if|case|casez|unique\s+case|priority\s+case)\b")

DECL_START = re.compile(
    r"^\s*(logic|wire|reg|bit|byte|int|integer|genvar|localparam|parameter|typedef|"
    r"input|output|inout|import|export|struct|enum|function|task|endfunction|endtask|"
    r"module|endmodule|package|endpackage|automatic|var)\b"
    r"|^\s*[A-Za-z_][A-Za-z0-9_]*(::[A-Za-z_][A-Za-z0-9_]*)?_[te]\b(\s*\[[^\]]*\])*\s+[A-Za-z_]"
)

STRUCTURAL = re.compile(r"^\s*(for|foreach|while|always_ff|always_comb|always_latch|always|"
                        r"initial|generate|endgenerate|begin|end|endcase|else|default\s*:\s*begin)\b")

INSTANCE_LINE = re.compile(r"^\s*(\.[A-Za-z_]|\)\s*[A-Za-z_][A-Za-z0-9_]*\s*\(|[A-Za-z_][A-Za-z0-9_]*\s+#\s*\()")

LVALUE_HEAD = re.compile(r"^\s*(assign\s+)?[A-Za-z_][A-Za-z0-9_]*")
CASE_LABEL = re.compile(r"^\s*([A-Za-z_][A-Za-z0-9_:]*|\d+|'[01]|[0-9]+'[bdh][0-9a-fA-F_]+)(\s*,\s*[A-Za-z0-9_':]+)*\s*:(?!:)\s*")


def lvalue(text):
    """Target span and assignment column of a statement, or None; indices may nest."""
    match = LVALUE_HEAD.match(text)
    if not match:
        return None
    begin = match.start() + len(match.group(0)) - len(match.group(0).lstrip())
    if match.group(1):
        begin += len(match.group(1))
    k = match.end()
    while k < len(text):
        rest = text[k:]
        field = re.match(r"\s*\.[A-Za-z_][A-Za-z0-9_]*", rest)
        if field:
            k += field.end()
            continue
        if rest.lstrip().startswith("["):
            k += len(rest) - len(rest.lstrip())
            depth = 0
            while k < len(text):
                depth += {"[": 1, "]": -1}.get(text[k], 0)
                k += 1
                if depth == 0:
                    break
            continue
        break
    end = k
    op = re.match(r"\s*(<=|=)(?!=)", text[k:])
    if not op:
        return None
    return begin, end, k + op.start(1)


def unit_of(name):
    stem = name[len("hy_"):-len(".sv")]
    best = None
    for unit in UNITS:
        if stem == unit or stem.startswith(unit + "_"):
            if best is None or len(unit) > len(best):
                best = unit
    return best


def words_of(target):
    """Words of an assignment target, its field names included and its indices left out."""
    names = re.sub(r"\[[^\]]*\]", " ", target.lower())
    words = set(re.split(r"[^a-z0-9]+", names))
    suffixes = {s for w in words for s in ("valid", "ready") if w.endswith(s)}
    return words | suffixes


# ----------------------------------------------------------------------------
# Source scanning
# ----------------------------------------------------------------------------

def mask_code(line, in_block):
    """Return the line with comments and strings blanked, and the block state."""
    out = []
    i = 0
    n = len(line)
    while i < n:
        if in_block:
            end = line.find("*/", i)
            if end < 0:
                out.append(" " * (n - i))
                i = n
            else:
                out.append(" " * (end + 2 - i))
                i = end + 2
                in_block = False
            continue
        if line.startswith("//", i):
            out.append(" " * (n - i))
            break
        if line.startswith("/*", i):
            in_block = True
            out.append("  ")
            i += 2
            continue
        if line[i] == '"':
            end = line.find('"', i + 1)
            end = n - 1 if end < 0 else end
            out.append(" " * (end + 1 - i))
            i = end + 1
            continue
        out.append(line[i])
        i += 1
    return "".join(out), in_block


def scan_file(path):
    """Yield every logic line with its statement target and whether it is a condition or continuation."""
    with open(path) as handle:
        lines = handle.read().split("\n")

    in_block = False
    skip_depth = 0
    header = False
    depth = 0
    decl = False
    decl_depth = 0
    statement_open = False
    head_target = None
    head_condition = False
    function_name = None

    for number, raw in enumerate(lines, start=1):
        code, in_block = mask_code(raw, in_block)
        stripped = code.strip()

        # Assertion regions
        if re.match(r"^\s*`ifndef\s+SYNTHESIS\b", code):
            skip_depth = 1
            continue
        if skip_depth:
            if re.match(r"^\s*`if(n)?def\b", code):
                skip_depth += 1
            elif re.match(r"^\s*`endif\b", code):
                skip_depth -= 1
            elif skip_depth == 1 and re.match(r"^\s*`else\b", code):
                skip_depth = 0
            continue
        if stripped.startswith("`"):
            continue

        # Module header and port list
        if re.match(r"^\s*module\b", code):
            header = True
            depth = 0
        if header:
            for ch in code:
                if ch == "(":
                    depth += 1
                elif ch == ")":
                    depth -= 1
                elif ch == ";" and depth == 0:
                    header = False
            statement_open = False
            continue

        if not stripped:
            continue

        # Function names stand in for the target of a return
        match = re.match(r"^\s*function\s+(automatic\s+)?.*?([A-Za-z_][A-Za-z0-9_]*)\s*\(", code)
        if match:
            function_name = match.group(2)
        if re.match(r"^\s*endfunction\b", code):
            function_name = None

        # Declarations, including multi-line typedefs and parameters
        if decl:
            decl_depth += code.count("{") + code.count("(") - code.count("}") - code.count(")")
            if ";" in code and decl_depth <= 0:
                decl = False
            continue
        if DECL_START.match(code) and not lvalue(code):
            decl_depth = code.count("{") + code.count("(") - code.count("}") - code.count(")")
            decl = not (stripped.endswith(";") and decl_depth <= 0)
            statement_open = False
            continue

        # Instance headers and port connections
        if INSTANCE_LINE.match(code):
            statement_open = False
            continue

        # Statement head: condition or assignment target
        continuation = statement_open
        if not statement_open:
            body = code
            label = CASE_LABEL.match(body)
            if label and not CONDITION_START.match(body):
                body = body[label.end():]
            head_condition = bool(CONDITION_START.match(body))
            head_target = None
            target = lvalue(body)
            if target and not head_condition:
                head_target = body[target[0]:target[1]].strip()
            elif re.match(r"^\s*return\b", body):
                head_target = function_name
            if re.match(r"^\s*(for|foreach|while)\b", body):
                statement_open = not stripped.endswith(("begin", ";"))
                continue

        label_only = CASE_LABEL.match(code) is not None and CASE_LABEL.match(code).end() >= len(code.rstrip())
        structural = bool(STRUCTURAL.match(code)) and not CONDITION_START.match(code)
        if not structural and not label_only:
            yield number, raw, code, head_target, head_condition, continuation
        statement_open = not (structural or label_only or
                              stripped.endswith((";", "begin", "end", "endcase", "else")))


# ----------------------------------------------------------------------------
# Fault operators
# ----------------------------------------------------------------------------

OPERATORS = [
    "eq_flip",
    "logic_swap",
    "rel_boundary",
    "arith_swap",
    "bitwise_swap",
    "const_flip",
    "not_drop",
    "ternary_swap",
    "index_shift",
]


def depth_map(code):
    """Bracket depth at every column (square brackets only)."""
    depths = []
    depth = 0
    for ch in code:
        if ch == "[":
            depth += 1
        depths.append(depth)
        if ch == "]":
            depth -= 1
    return depths


def assign_column(code, condition):
    """Column of the assignment operator, or -1 when the line has none."""
    if condition:
        return -1
    body_start = 0
    label = CASE_LABEL.match(code)
    if label:
        body_start = label.end()
    target = lvalue(code[body_start:])
    if not target:
        return -1
    return body_start + target[2]


def previous_token(code, column):
    k = column - 1
    while k >= 0 and code[k] == " ":
        k -= 1
    return code[k] if k >= 0 else ""


def operand_before(code, column):
    prev = previous_token(code, column)
    return bool(prev) and (prev.isalnum() or prev in "_)]}'")


def mutations(code, condition, continuation):
    """All single textual faults of a masked code line, as (operator, column, old, new)."""
    found = []
    brackets = depth_map(code)
    start = 0 if continuation else assign_column(code, condition)
    assign_end = -1
    if start >= 0 and not continuation:
        assign_end = start + (2 if code.startswith("<=", start) else 1)
    expr_from = max(assign_end, 0)
    if continuation:
        expr_from = 0

    def in_expr(col):
        return col >= expr_from

    for match in re.finditer(r"(?<![=!<>])(==|!=)(?!=)", code):
        if in_expr(match.start()):
            new = "!=" if match.group(1) == "==" else "=="
            found.append(("eq_flip", match.start(), match.group(1), new))

    for match in re.finditer(r"&&|\|\|", code):
        if in_expr(match.start()) and not code.startswith("|->", match.start() + 1):
            new = "||" if match.group(0) == "&&" else "&&"
            found.append(("logic_swap", match.start(), match.group(0), new))

    for match in re.finditer(r"(?<![<>=!|-])(<=|>=|<|>)(?![<>=])", code):
        col = match.start()
        if not in_expr(col) or col == start:
            continue
        if code.startswith("->", col - 1) or code.startswith("=>", col - 1):
            continue
        op = match.group(1)
        new = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[op]
        found.append(("rel_boundary", col, op, new))

    for match in re.finditer(r"(?<![+\-:])([+\-])(?![+\-:=>])", code):
        col = match.start()
        if not in_expr(col) or brackets[col] > 0:
            continue
        if not operand_before(code, col):
            continue
        if re.match(r"\d+'", code[col + 1:].lstrip()) is None and previous_token(code, col) == "'":
            continue
        new = "-" if match.group(1) == "+" else "+"
        found.append(("arith_swap", col, match.group(1), new))

    for match in re.finditer(r"(?<![&|~^])([&|])(?![&|=])", code):
        col = match.start()
        if not in_expr(col) or brackets[col] > 0 or not operand_before(code, col):
            continue
        new = "|" if match.group(1) == "&" else "&"
        found.append(("bitwise_swap", col, match.group(1), new))

    for match in re.finditer(r"1'b[01]|(?<![0-9A-Za-z_])'[01](?![0-9A-Za-z_])", code):
        col = match.start()
        if not in_expr(col):
            continue
        text = match.group(0)
        new = text[:-1] + ("1" if text[-1] == "0" else "0")
        found.append(("const_flip", col, text, new))

    for match in re.finditer(r"[!~](?!=)", code):
        col = match.start()
        if not in_expr(col) or operand_before(code, col):
            continue
        found.append(("not_drop", col, match.group(0), ""))

    found.extend(ternary_swaps(code, expr_from))

    for match in re.finditer(r"(?<=[A-Za-z0-9_\]])\[(\d+)\]", code):
        col = match.start()
        if not in_expr(col) and not (start >= 0 and col < start):
            continue
        value = int(match.group(1))
        shifted = value - 1 if value > 0 else value + 1
        found.append(("index_shift", col, match.group(0), "[%d]" % shifted))

    found.sort(key=lambda item: (OPERATORS.index(item[0]), item[1]))
    return found


def ternary_swaps(code, expr_from):
    """Swap the branches of a ternary that lies whole on the line."""
    found = []
    for q in [m.start() for m in re.finditer(r"\?", code)]:
        if q < expr_from:
            continue
        depth = 0
        colon = -1
        k = q + 1
        while k < len(code):
            ch = code[k]
            if ch in "([{":
                depth += 1
            elif ch in ")]}":
                if depth == 0:
                    break
                depth -= 1
            elif ch == "?" and depth == 0:
                break
            elif ch == ":" and depth == 0:
                colon = k
                break
            k += 1
        if colon < 0:
            continue
        depth = 0
        k = colon + 1
        end = -1
        while k < len(code):
            ch = code[k]
            if ch in "([{":
                depth += 1
            elif ch in ")]}":
                if depth == 0:
                    end = k
                    break
                depth -= 1
            elif ch in ";," and depth == 0:
                end = k
                break
            elif ch == "?" and depth == 0:
                break
            k += 1
        if end < 0:
            continue
        left = code[q + 1:colon]
        right = code[colon + 1:end]
        if not left.strip() or not right.strip() or left.strip() == right.strip():
            continue
        old = code[q:end]
        new = "? " + right.strip() + " : " + left.strip()
        if right.endswith(" "):
            new += " "
        found.append(("ternary_swap", q, old, new))
    return found


def apply(raw, mutation):
    _, col, old, new = mutation
    assert raw[col:col + len(old)] == old
    return raw[:col] + new + raw[col + len(old):]


# ----------------------------------------------------------------------------
# Candidates
# ----------------------------------------------------------------------------

def unit_files(root):
    """Unit RTL files, which must all be in the shipped file list."""
    rtl = os.path.join(root, "rtl")
    with open(os.path.join(rtl, "hy_files.f")) as handle:
        listed = {os.path.basename(line.strip()) for line in handle if line.strip().endswith(".sv")}
    names = []
    for name in sorted(os.listdir(rtl)):
        if not (name.startswith("hy_") and name.endswith(".sv")) or EXCLUDED.match(name):
            continue
        names.append(name)
    unlisted = [name for name in names if name not in listed]
    return names, unlisted


def candidates(root, names):
    rtl = os.path.join(root, "rtl")
    result = []
    for name in names:
        unit = unit_of(name)
        if unit is None:
            raise SystemExit("draw.py: %s belongs to no unit" % name)
        scan = scan_file(os.path.join(rtl, name))
        for number, raw, code, target, condition, continuation in scan:
            faults = mutations(code, condition, continuation)
            if not faults:
                continue
            control = condition or (target is not None and bool(words_of(target) & CONTROL_WORDS))
            result.append({
                "file": "rtl/" + name,
                "line": number,
                "unit": unit,
                "class": "control" if control else "datapath",
                "raw": raw,
                "faults": faults,
            })
    return result


# ----------------------------------------------------------------------------
# Repeatable random source for shuf
# ----------------------------------------------------------------------------

def random_source(tag, size=1 << 20):
    handle = tempfile.NamedTemporaryFile(delete=False, prefix="hy_mutants_")
    counter = 0
    written = 0
    while written < size:
        block = hashlib.sha256(("%s:%d" % (tag, counter)).encode()).digest()
        handle.write(block)
        written += len(block)
        counter += 1
    handle.close()
    return handle.name


def shuf(items, tag, count=None):
    source = random_source(tag)
    try:
        args = ["shuf", "--random-source=" + source]
        if count is not None:
            args += ["-n", str(count)]
        text = "".join("%d\n" % k for k in range(len(items)))
        out = subprocess.run(args, input=text, capture_output=True, text=True, check=True).stdout
    finally:
        os.unlink(source)
    return [items[int(k)] for k in out.split()]


# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------

def read_table(path):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path) as handle:
        for text in handle:
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            fields = text.split("\t")
            if fields[0] == "id":
                continue
            if len(fields) != len(COLUMNS):
                raise SystemExit("draw.py: malformed row in %s: %s" % (path, text))
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def rtl_digest(root, names):
    digest = hashlib.sha256()
    for name in names:
        digest.update(name.encode())
        with open(os.path.join(root, "rtl", name), "rb") as handle:
            digest.update(handle.read())
    return digest.hexdigest()[:16]


def write_table(path, rows, append, seed, digest):
    new_file = not (append and os.path.exists(path))
    with open(path, "w" if new_file else "a") as handle:
        if new_file:
            handle.write(HEADER + "\n")
            handle.write("\t".join(COLUMNS) + "\n")
        handle.write("# Draw with seed %s over unit RTL digest %s, %d rows\n" % (seed, digest, len(rows)))
        for row in rows:
            handle.write("\t".join(str(row[c]) for c in COLUMNS) + "\n")


def select(pool, count, units, taken, existing=()):
    """Pick count lines so that the table is half control, every listed unit at least once."""
    total = len(existing) + count
    held = {"control": 0, "datapath": 0}
    per_unit = {unit: 0 for unit in units}
    for row in existing:
        held[row["class"]] += 1
        per_unit[row["unit"]] = per_unit.get(row["unit"], 0) + 1
    quota = {"control": max(0, total // 2 - held["control"])}
    quota["datapath"] = count - quota["control"]
    chosen = []

    def take(item):
        chosen.append(item)
        quota[item["class"]] -= 1
        per_unit[item["unit"]] += 1
        taken.add((item["file"], item["line"]))

    # One line per unit without rows first, then fill the class quotas
    for unit in units:
        if per_unit[unit]:
            continue
        for item in pool:
            if item["unit"] == unit and quota[item["class"]] > 0 and \
                    (item["file"], item["line"]) not in taken:
                take(item)
                break
    for item in pool:
        if len(chosen) == count:
            break
        if (item["file"], item["line"]) in taken or quota[item["class"]] <= 0:
            continue
        if per_unit[item["unit"]] >= PER_UNIT_CAP:
            continue
        take(item)
    return chosen


def main():
    parser = argparse.ArgumentParser(description="Draw RTL mutants into the mutant table.")
    parser.add_argument("--root", default=".", help="repository root")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--seed", default=SEED)
    parser.add_argument("--count", type=int, default=COUNT)
    parser.add_argument("--add", action="store_true", help="append a later draw to an existing table")
    parser.add_argument("--allow-missing", action="store_true",
                        help="draw although some units have no RTL yet (scratch tables only)")
    parser.add_argument("--list", action="store_true", help="print every candidate line and stop")
    args = parser.parse_args()

    names, unlisted = unit_files(args.root)
    digest = rtl_digest(args.root, names)
    pool = candidates(args.root, names)
    if args.list:
        for item in pool:
            print("%s:%d\t%s\t%s\t%s" % (item["file"], item["line"], item["unit"], item["class"],
                                         item["raw"].strip()))
        return 0

    if unlisted and not args.allow_missing:
        raise SystemExit("draw.py: not in rtl/hy_files.f: %s; the draw waits for the complete "
                         "file list" % ", ".join(unlisted))

    present = [u for u in UNITS if any(item["unit"] == u for item in pool)]
    missing = [u for u in UNITS if u not in present]
    if missing and not args.allow_missing:
        raise SystemExit("draw.py: no RTL for %s; the draw waits for the complete file list"
                         % ", ".join(missing))

    existing = read_table(args.table)
    if existing and not args.add:
        raise SystemExit("draw.py: %s already holds a draw; later draws use --add" % args.table)
    if args.add and any(row["status"] == "" for row in existing):
        raise SystemExit("draw.py: %s has a row without status" % args.table)
    # Lines move under later edits, so a held line is also known by its text
    taken = {(row["file"], int(row["line"])) for row in existing}
    held_text = {(row["file"], row["old"]) for row in existing}
    taken |= {(item["file"], item["line"]) for item in pool
              if (item["file"], item["raw"].strip()) in held_text}
    if args.add and args.seed == SEED:
        raise SystemExit("draw.py: a later draw needs its own --seed")

    order = shuf(pool, args.seed + ":lines")
    chosen = select(order, args.count, present, set(taken), existing)
    if len(chosen) != args.count:
        raise SystemExit("draw.py: only %d of %d lines could be drawn" % (len(chosen), args.count))

    rows = []
    first = max([int(row["id"][1:]) for row in existing] + [0]) + 1
    for index, item in enumerate(chosen):
        ident = "M%02d" % (first + index)
        fault = shuf(item["faults"], "%s:%s:%d" % (args.seed, item["file"], item["line"]), 1)[0]
        new_line = apply(item["raw"], fault)
        rows.append({
            "id": ident,
            "file": item["file"],
            "line": item["line"],
            "unit": item["unit"],
            "class": item["class"],
            "operator": fault[0],
            "old": item["raw"].strip(),
            "new": new_line.strip(),
            "test": UNIT_TESTS.get(item["unit"], TOP_TEST),
            "status": "open",
        })

    if rtl_digest(args.root, names) != digest:
        raise SystemExit("draw.py: the RTL changed during the draw; nothing was written")
    os.makedirs(os.path.dirname(os.path.abspath(args.table)), exist_ok=True)
    write_table(args.table, rows, args.add, args.seed, digest)
    for row in rows:
        print("%s %-18s %-9s %s:%s" % (row["id"], row["unit"], row["class"], row["file"], row["line"]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
