#!/usr/bin/env python3
"""Draws one-line RTL mutants into a table and runs each against its unit test."""
import argparse
import concurrent.futures
import csv
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import time

from core_pool import Pool, machine_cores, own_make_env
from verilator_build import move_sequences_to_slow, unit_commands

# Shared with the test runners that CI starts alongside
CORES = None

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "seed",
           "status"]
CLASSES = ("control", "data")

# Unit test that owns each RTL file: the unit's own, except where listed here
TEST_OF_FILE = [(r"rtl/order/cal_order_egress", "tx"), (r"rtl/route/", "rx")]

# Signal names that mark a line as control logic
CONTROL_WORDS = {
    "valid", "vld", "ready", "rdy", "en", "enable", "state", "sel", "select", "grant", "gnt",
    "req", "push", "pop", "full", "empty", "stall", "fire", "busy", "hit", "match", "accept",
    "take", "load", "drop", "kill", "flush", "clear", "clr", "start", "done", "pending", "wait",
    "fence", "commit", "go", "contain", "release", "last", "first", "ack", "expired",
    "timeout", "inuse", "allow", "permit", "ok", "discard", "stop", "hold"}

OPERAND = (r"(?:\w+'\([^()]*\)|\d+'[sS]?[bBoOdDhH][0-9a-fA-F_xXzZ]+|\d+(?![\w'])|'[01]"
           r"|\([^()]*\)|[A-Za-z_][\w$]*(?:\.\w+|\[[^\[\]]*\])*(?![\w'(.\[]))")
DECLARATION = re.compile(
    r"^\s*(?:(?:input|output|inout|localparam|parameter|typedef|import|genvar|automatic)\b"
    r"|(?:logic|wire|reg|bit|int|integer|byte)\b(?!\s*'\()"
    r"|[A-Za-z_]\w*(?:::\w+)?\s*(?:\[[^\]]*\]\s*)*\s+[A-Za-z_]\w*(?:\s*\[[^\]]*\])*\s*(?:[;,=]|$))")
STRUCTURE = re.compile(r"^\s*(?:end|begin|else|endcase|default\s*:|join|endgenerate|generate)"
                       r"(?:\s+(?:else|begin)|\s*:\s*\w+)*(?:\s+begin(?:\s*:\s*\w+)?)?\s*;?\s*$")
CONDITION = re.compile(r"^\s*(?:end\s+)?(?:else\s+)?if\s*\(|^\s*(?:unique0?\s+|priority\s+)?case[zx]?\s*\(")
ASSIGNMENT = re.compile(
    r"^(\s*(?:assign\s+)?)(\w+(?:\.\w+|\s*\[[^\]]*\])*|\{[^{}]*\})\s*(<=|=)(?!=)\s*")
RESET = re.compile(r"^\s*(?:end\s+)?(?:else\s+)?if\s*\(\s*!\s*\w*rst_n\w*\s*\)")


# CANDIDATE LINES
def strip_comments(text, in_block):
    """Blanks comments in place so that columns still line up with the source."""
    out = []
    i = 0
    while i < len(text):
        if in_block:
            end = text.find("*/", i)
            if end < 0:
                out.append(" " * (len(text) - i))
                return "".join(out), True
            out.append(" " * (end + 2 - i))
            i = end + 2
            in_block = False
        elif text.startswith("//", i):
            out.append(" " * (len(text) - i))
            break
        elif text.startswith("/*", i):
            in_block = True
        else:
            out.append(text[i])
            i += 1
    return "".join(out), in_block


def words(text):
    return set(w.lower() for w in re.split(r"[^A-Za-z0-9]+|_", text) if w)


def single_bit_names(lines):
    names = set()
    for code in lines:
        match = re.match(r"^\s*(?:input|output|inout)?\s*(?:logic|wire|reg|bit)\s+(?!\[|signed)"
                         r"([\w\s,]+?)\s*[;,]?\s*$", code)
        if match:
            names |= set(n for n in re.split(r"[\s,]+", match.group(1)) if n)
    return names


def enum_names(lines):
    names = set()
    for code in lines:
        match = re.match(r"^\s*(?:input|output)?\s*\w+_e(?=[\s\[])\s*(?:\[[^\]]*\]\s*)*([\w\s,]+?)\s*[;,]?\s*$",
                         code)
        if match:
            names |= set(n for n in re.split(r"[\s,]+", match.group(1)) if n)
    return names


def paren_close(code, start):
    depth = 0
    for i in range(start, len(code)):
        if code[i] == "(":
            depth += 1
        elif code[i] == ")":
            depth -= 1
            if depth == 0:
                return i
    return -1


def candidates(path, text):
    """Yields (line number, code, class, statement kind) for each line of logic."""
    raw = text.split("\n")
    codes = []
    in_block = False
    for line in raw:
        code, in_block = strip_comments(line, in_block)
        codes.append(code.rstrip())
    bits = single_bit_names(codes)
    enums = enum_names(codes)

    depth = 0  # begin/end and case/endcase nesting inside a logic block
    in_logic = False  # inside always, function or an assign statement
    in_assign = False
    in_function = False
    in_header = False
    statement_class = None  # class of an unfinished statement
    condition_open = 0
    for number, code in enumerate(codes, start=1):
        stripped = code.strip()
        if not stripped:
            continue
        if re.match(r"^(module|interface|package)\b", stripped):
            in_header = not stripped.endswith(";") or "(" in stripped
            if stripped.endswith(");"):
                in_header = False
            continue
        if in_header:
            if stripped.endswith(");"):
                in_header = False
            continue
        if stripped.startswith("`"):
            continue
        opens = len(re.findall(r"\b(begin|case[zx]?|fork)\b", stripped))
        closes = len(re.findall(r"\b(end|endcase|join)\b", stripped))

        if not in_logic and not in_assign:
            if re.match(r"^(always(_ff|_comb|_latch)?|function|task)\b", stripped):
                in_logic = True
                in_function = not stripped.startswith("always")
                depth = opens - closes
                if depth <= 0 and not stripped.endswith(";"):
                    depth = 0
                continue
            if re.match(r"^assign\b", stripped):
                in_assign = not stripped.endswith(";")
            else:
                continue
        else:
            if re.match(r"^(endfunction|endtask)\b", stripped):
                in_logic = in_function = False
                continue
            depth += opens - closes

        # Skip what is not logic
        skip = (STRUCTURE.match(stripped) or re.match(r"^for\s*\(", stripped) or RESET.match(code)
                or (DECLARATION.match(stripped) and not ASSIGNMENT.match(code)
                    and not stripped.startswith("return")))
        if not skip:
            if condition_open > 0:
                kind, klass = "continuation", "control"
            elif statement_class:
                kind, klass = "continuation", statement_class
            elif CONDITION.match(code):
                kind, klass = "condition", "control"
            else:
                body = re.sub(r"^\s*[\w']+\s*:\s*(?!:)", "", code) if re.match(
                    r"^\s*[\w']+\s*:(?!:)", code) else code
                match = ASSIGNMENT.match(body)
                if match:
                    # A struct member is judged by its own name
                    lhs = match.group(2)
                    base = re.match(r"\w+", lhs.lstrip("{")).group(0)
                    name = re.sub(r"\[[^\]]*\]", "", lhs).split(".")[-1]
                    control = bool(words(name) & CONTROL_WORDS) or (
                        base in bits and "." not in lhs)
                    if base in enums or "state" in words(name):
                        kind, klass = "enum-assignment", "control"
                    else:
                        kind, klass = "assignment", "control" if control else "data"
                elif stripped.startswith("return"):
                    compare = re.search(r"[<>]=?|==|!=|&&|\|\|", stripped[6:])
                    kind, klass = "return", "control" if compare else "data"
                elif re.match(r"^[\w']+(\s*,\s*[\w']+)*\s*:\s*begin\b", stripped):
                    kind, klass = "label", "control"
                else:
                    kind, klass = "other", "data"
            yield number, code, klass, kind

        # Track multi-line statements
        if CONDITION.match(code) and not condition_open and not statement_class:
            start = code.find("(")
            condition_open = 0 if paren_close(code, start) >= 0 else 1
        elif condition_open:
            if code.count(")") > code.count("("):
                condition_open = 0
        elif not skip and not stripped.endswith((";", "begin")):
            if statement_class is None and kind in ("assignment", "enum-assignment", "return"):
                statement_class = klass
        if stripped.endswith(";"):
            statement_class = None
        if in_assign and stripped.endswith(";"):
            in_assign = False
        if (in_logic and not in_function and depth <= 0 and (stripped.endswith(";") or closes)
                and not statement_class):
            in_logic = False


# OPERATORS
def region(code, kind):
    """Columns of the expression that the operators may change."""
    if kind == "condition":
        start = code.find("(")
        end = paren_close(code, start)
        return (start + 1, end) if end > 0 else (start + 1, len(code))
    body_start = 0
    label = re.match(r"^\s*[\w']+\s*:(?!:)\s*", code)
    if label and kind in ("assignment", "enum-assignment"):
        body_start = label.end()
    match = ASSIGNMENT.match(code[body_start:])
    if match:
        return body_start + match.end(), len(code)
    if kind == "return":
        return code.find("return") + 6, len(code)
    return 0, len(code)


def sites(pattern, code, span):
    return [m for m in re.finditer(pattern, code) if span[0] <= m.start() and m.end() <= span[1]]


def op_invert_condition(code, kind, klass, span):
    if kind == "condition" and code.lstrip().startswith(("if", "else", "end")):
        start = code.find("(")
        end = paren_close(code, start)
        if end > 0:
            return [code[:start + 1] + "!(" + code[start + 1:end] + ")" + code[end:]]
    if kind == "assignment" and klass == "control" and code.rstrip().endswith(";"):
        rhs = code[span[0]:code.rstrip().rfind(";")].strip()
        if rhs and "?" not in rhs and not re.fullmatch(r"\d*'[bhd]?[01]", rhs):
            return [code[:span[0]] + "~(" + rhs + ");"]
    return []


def op_swap_comparison(code, kind, klass, span):
    pattern = r"(%s)\s*(<=|>=|(?<![<>=-])<(?![<=])|(?<![<>=-])>(?![>=]))\s*(%s)" % (OPERAND, OPERAND)
    out = []
    for m in sites(pattern, code, span):
        before = code[span[0]:m.start()].rstrip()
        after = code[m.end():span[1]].lstrip()
        alone = (not before or before[-1] in "(=?:,&|") and (not after or after[0] in ")?:,;&|")
        if alone and m.group(1) != m.group(3):
            out.append(code[:m.start()] + m.group(3) + " " + m.group(2) + " " + m.group(1)
                       + code[m.end():])
    return out


def op_flip_equality(code, kind, klass, span):
    return [code[:m.start()] + ("!=" if m.group(0) == "==" else "==") + code[m.end():]
            for m in sites(r"(?<![=!<>])(==|!=)(?!=)", code, span)]


def op_off_by_one(code, kind, klass, span):
    out = []
    for m in sites(r"(?<![\w'$.])(\d+)'([sS]?)([bBdDhH])([0-9a-fA-F_]+)(?![\w?])|(?<![\w'$.\[:?])(\d+)(?![\w'.:\]?])",
                   code, span):
        if m.group(5) is not None:
            value = int(m.group(5))
            text = str(value + 1 if value == 0 else value - 1)
        else:
            width, signed, radix, digits = int(m.group(1)), m.group(2), m.group(3), m.group(4)
            base = {"b": 2, "d": 10, "h": 16}[radix.lower()]
            value = int(digits.replace("_", ""), base)
            value = value + 1 if value + 1 < (1 << width) else value - 1
            body = {2: format(value, "0%db" % width), 10: str(value),
                    16: format(value, "x")}[base]
            text = "%d'%s%s%s" % (width, signed, radix, body)
        out.append(code[:m.start()] + text + code[m.end():])
    return out


def op_stick(code, kind, klass, span):
    if kind != "assignment" or not code.rstrip().endswith(";"):
        return []
    rhs = code[span[0]:code.rstrip().rfind(";")].strip()
    if klass == "control":
        values = ["1'b0", "1'b1"]
    else:
        values = ["'0", "'1"]
    return [code[:span[0]] + v + ";" for v in values if rhs not in (v, "'0" if v == "1'b0" else "'1")]


def op_and_or(code, kind, klass, span):
    swap = {"&&": "||", "||": "&&", "&": "|", "|": "&"}
    pattern = r"&&|\|\||(?<=[\w\)\]']\s)[&|](?=\s)"
    return [code[:m.start()] + swap[m.group(0)] + code[m.end():] for m in sites(pattern, code, span)]


def op_drop_term(code, kind, klass, span):
    pattern = r"\s*(&&|\|\||(?<=[\w\)\]'\s])[&|^+\-](?=\s))\s*[!~]?(%s)" % OPERAND
    out = []
    for m in sites(pattern, code, span):
        left = code[span[0]:m.start()].strip()
        if left and left[-1] not in "(?:" and not left.endswith(("&&", "||")):
            out.append(code[:m.start()] + code[m.end():])
    return out


def op_swap_arith(code, kind, klass, span):
    pattern = r"(?<=[\w\)\]']\s)[+\-](?=\s)"
    return [code[:m.start()] + ("-" if m.group(0) == "+" else "+") + code[m.end():]
            for m in sites(pattern, code, span)]


OPERATORS = [
    ("invert-condition", op_invert_condition),
    ("swap-comparison", op_swap_comparison),
    ("flip-equality", op_flip_equality),
    ("off-by-one", op_off_by_one),
    ("stick-value", op_stick),
    ("and-or", op_and_or),
    ("drop-term", op_drop_term),
    ("swap-arith", op_swap_arith),
]


def mutations(code, kind, klass):
    span = region(code, kind)
    found = []
    for name, function in OPERATORS:
        changes = [c for c in function(code, kind, klass, span) if c.strip() != code.strip()]
        if changes:
            found.append((name, changes))
    return found


def pick(seed, key, count):
    digest = hashlib.sha256(("%s:%s" % (seed, key)).encode()).digest()
    return int.from_bytes(digest[:8], "big") % count


# DRAW
def git_show(rev, path):
    return subprocess.run(["git", "show", "%s:%s" % (rev, path)], cwd=ROOT, check=True,
                          capture_output=True, text=True).stdout


def generated(text):
    """A generated constant table says so in its first lines and is left out."""
    return "generated" in "\n".join(text.split("\n")[:3]).lower()


def test_of(path):
    for prefix, test in TEST_OF_FILE:
        if path.startswith(prefix):
            return test
    return path.split("/")[1]


def test_files(test):
    with open(os.path.join(ROOT, "dv", "unit", test, "files.f")) as listing:
        return [line.strip() for line in listing if line.strip()]


def test_seed(test):
    seeds = os.path.join(ROOT, "dv", "unit", test, "seeds")
    if os.path.exists(seeds):
        return int(open(seeds).read().split()[0])
    return 1


def random_source(seed, name):
    path = os.path.join(ROOT, "build", "mutants", "random-%s.bin" % name)
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "wb") as out:
        for block in range(1 << 14):
            out.write(hashlib.sha256(("%s:%s:%d" % (seed, name, block)).encode()).digest())
    return path


def shuffle(items, seed, name):
    source = random_source(seed, name)
    text = "".join(item + "\n" for item in items)
    result = subprocess.run(["shuf", "--random-source=" + source], input=text, check=True,
                            capture_output=True, text=True)
    return result.stdout.splitlines()


def quotas(counts, total):
    """Largest remainder split of total over units in proportion to counts."""
    whole = sum(counts.values())
    share = {u: total * c / whole for u, c in counts.items()}
    out = {u: int(s) for u, s in share.items()}
    rest = sorted(counts, key=lambda u: (-(share[u] - out[u]), u))
    for unit in rest[:total - sum(out.values())]:
        out[unit] += 1
    return out


def read_table(path):
    if not os.path.exists(path):
        return []
    with open(path, newline="") as table:
        return list(csv.DictReader(table))


def write_table(path, rows, columns=COLUMNS):
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "w", newline="") as table:
        writer = csv.DictWriter(table, fieldnames=columns, lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow({c: row.get(c, "") for c in columns})


def changed_lines(base, rev, path):
    """Line numbers at rev that were added or changed since base."""
    diff = subprocess.run(["git", "diff", "-U0", base, rev, "--", path], cwd=ROOT, check=True,
                          capture_output=True, text=True).stdout
    lines = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start = int(match.group(1))
        count = 1 if match.group(2) is None else int(match.group(2))
        lines.update(range(start, start + count))
    return lines


def draw(args):
    table_path = os.path.join(ROOT, args.table)
    rows = read_table(table_path)
    if rows and not args.add:
        sys.exit("%s already holds %d rows: later draws only add rows (use --add)" %
                 (args.table, len(rows)))
    taken = set((r["file"], int(r["line"])) for r in rows)
    pool = {c: {} for c in CLASSES}
    for unit in args.units:
        listing = subprocess.run(["git", "ls-tree", "--name-only", args.rev, "rtl/%s/" % unit],
                                 cwd=ROOT, check=True, capture_output=True, text=True).stdout
        for path in sorted(listing.split()):
            if not path.endswith(".sv") or generated(git_show(args.rev, path)):
                continue
            if args.files and path not in args.files:
                continue
            test = test_of(path)
            if path not in test_files(test):
                print("not in its unit test, left out: %s (dv/unit/%s)" % (path, test))
                continue
            changed = changed_lines(args.since, args.rev, path) if args.since else None
            for number, code, klass, kind in candidates(path, git_show(args.rev, path)):
                if (path, number) in taken or not mutations(code, kind, klass):
                    continue
                if changed is not None and number not in changed:
                    continue
                pool[klass].setdefault(unit, []).append("%s\t%d\t%s" % (path, number, kind))

    # A later draw may take one class only, to restore the balance of the table
    drawn = []
    classes = CLASSES if args.klass == "both" else (args.klass,)
    for klass in classes:
        counts = {u: len(v) for u, v in pool[klass].items()}
        if not counts:
            sys.exit("no %s lines in units %s" % (klass, " ".join(args.units)))
        share = quotas(counts, args.count // len(classes))
        order = shuffle([u + "\t" + item for u in sorted(pool[klass]) for item in pool[klass][u]],
                        args.seed, "%s-%d" % (klass, len(rows)))
        for entry in order:
            unit, path, number, kind = entry.split("\t")
            if share.get(unit, 0) > 0:
                share[unit] -= 1
                drawn.append((unit, path, int(number), kind, klass))

    next_id = max([int(r["id"][1:]) for r in rows] + [0]) + 1
    for unit, path, number, kind, klass in sorted(drawn, key=lambda d: (d[0], d[1], d[2])):
        line = git_show(args.rev, path).split("\n")[number - 1]
        code, _ = strip_comments(line, False)
        options = mutations(code.rstrip(), kind, klass)
        key = "%s:%d" % (path, number)
        name, changes = options[pick(args.seed, key, len(options))]
        new = changes[pick(args.seed, key + ":" + name, len(changes))]
        test = test_of(path)
        rows.append({"id": "m%02d" % next_id, "unit": unit, "file": path, "line": number,
                     "class": klass, "operator": name, "old": line.strip(), "new": new.strip(),
                     "test": "dv/unit/" + test, "seed": test_seed(test), "status": "not run"})
        next_id += 1
    write_table(table_path, rows)
    print("%d rows drawn from %s into %s" % (len(drawn), args.rev, args.table))


def list_candidates(args):
    for unit in args.units:
        for path in sorted(os.listdir(os.path.join(ROOT, "rtl", unit))):
            full = "rtl/%s/%s" % (unit, path)
            with open(os.path.join(ROOT, full)) as source:
                text = source.read()
            if not path.endswith(".sv") or generated(text):
                continue
            for number, code, klass, kind in candidates(full, text):
                for name, changes in mutations(code, kind, klass):
                    print("%s:%d %s %s %s | %s" % (full, number, klass, kind, name,
                                                   changes[0].strip()))


# RUN
def run_command(cmd, cwd, log, timeout, append=False):
    """Returns the exit code, or None when the wall-clock limit ends the whole process group.

    The log ends with the wall and CPU time of the command and all it waited for."""
    start = time.time()
    with open(log, "a" if append else "w") as out:
        process = subprocess.Popen(cmd, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                   start_new_session=True, env=own_make_env())
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                process.returncode = os.waitstatus_to_exitcode(status)
                break
            if time.time() - start > timeout:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                out.write("\nwall-clock limit of %d s reached\n" % timeout)
                return None
            time.sleep(0.2)
        out.write("\nwall %.1f s, cpu %.1f s\n" % (time.time() - start,
                                                  usage.ru_utime + usage.ru_stime))
    return process.returncode


def test_passed(log):
    with open(log, errors="replace") as text:
        lines = [line.strip() for line in text if line.strip()]
    failed = any(line.startswith(("%Error", "%Fatal", "Error", "ERROR")) for line in lines)
    return not failed and "TEST PASSED" in lines


def copy_sources(work, rev):
    if os.path.exists(work):
        shutil.rmtree(work)
    os.makedirs(work)
    if rev:
        archive = subprocess.run(["git", "archive", rev, "rtl", "dv"], cwd=ROOT, check=True,
                                 capture_output=True).stdout
        subprocess.run(["tar", "-x", "-C", work], input=archive, check=True)
    else:
        for folder in ("rtl", "dv"):
            shutil.copytree(os.path.join(ROOT, folder), os.path.join(work, folder),
                            ignore=shutil.ignore_patterns("__pycache__"))


def build_and_test(work, test, seed, args):
    """Returns killed, survived, no-build or timeout for the sources in work."""
    held = CORES.acquire(1)
    try:
        return build_and_test_held(work, test, seed, args)
    finally:
        CORES.release(held)


def build_and_test_held(work, test, seed, args):
    obj = os.path.join(work, "obj")
    name = os.path.basename(test)
    compile_log = os.path.join(work, "compile.log")
    verilate, build = unit_commands(name, obj, 1)
    rc = run_command(verilate, work, compile_log, args.compile_timeout)
    if rc is None:
        return "timeout"
    if rc != 0:
        return "no-build"
    move_sequences_to_slow(obj, "tb_" + name)
    rc = run_command(build, work, compile_log, args.compile_timeout, append=True)
    if rc is None:
        return "timeout"
    if rc != 0:
        return "no-build"
    log = os.path.join(work, "test.log")
    rc = run_command([os.path.join(obj, "sim"), "+seed=%s" % seed, "+verilator+seed+%s" % seed],
                     work, log, args.run_timeout)
    if not args.keep:
        shutil.rmtree(obj, ignore_errors=True)
    if rc is None:
        return "timeout"
    return "survived" if rc == 0 and test_passed(log) else "killed"


def apply_mutant(row, work):
    """Puts the row's new text into the copy, or says why it cannot."""
    target = os.path.join(work, row["file"])
    if not os.path.exists(target):
        return "line-gone"
    with open(target) as source:
        lines = source.read().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        # A line that only moved is still there when its text is unique in the file
        found = [i + 1 for i, line in enumerate(lines) if line.strip() == row["old"]]
        if len(found) != 1:
            return "line-gone"
        number = found[0]
        row["moved"] = number
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    with open(target, "w") as source:
        source.write("\n".join(lines))
    return ""


def mutate(row, args):
    work = os.path.join(ROOT, args.build, row["id"])
    copy_sources(work, args.rev)
    return apply_mutant(row, work) or build_and_test(work, row["test"], row["seed"], args)


def baseline(test, seed, args):
    work = os.path.join(ROOT, args.build, "base", os.path.basename(test))
    copy_sources(work, args.rev)
    return build_and_test(work, test, seed, args)


def run(args):
    if args.baseline_only:
        tests = sorted(set(test_of("rtl/%s/" % u) for u in args.units))
        with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
            futures = [(t, pool.submit(baseline, "dv/unit/" + t, test_seed(t), args))
                       for t in tests]
            outcome = [(t, f.result()) for t, f in futures]
        for test, result in outcome:
            print("baseline dv/unit/%s: %s" % (test, "passed" if result == "survived"
                                               else result))
        return 0 if all(r == "survived" for _, r in outcome) else 1
    rows = [r for r in read_table(os.path.join(ROOT, args.table))
            if (not args.units or r["unit"] in args.units) and (not args.ids or r["id"] in args.ids)]
    if not rows:
        print("no mutant rows for units: %s" % " ".join(args.units or ["(all)"]))
        record(args, [("FAIL", "mutants/table", "no rows to run")])
        return 1
    results = []
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        bases = {}
        if args.baseline:
            tests = sorted(set((r["test"], r["seed"]) for r in rows))
            futures = {pool.submit(baseline, t, s, args): t for t, s in tests}
            for future, test in futures.items():
                bases[test] = future.result()
                print("baseline %s: %s" % (test, "passed" if bases[test] == "survived"
                                           else bases[test]), flush=True)
        futures = {}
        for row in rows:
            if bases.get(row["test"], "survived") != "survived":
                row["outcome"] = "baseline-fails"
                continue
            futures[pool.submit(mutate, row, args)] = row
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            row["outcome"] = future.result()
            moved = " (now line %d)" % row["moved"] if "moved" in row else ""
            print("%s %-9s %s:%s%s %s" % (row["id"], row["outcome"], row["file"], row["line"],
                                           moved, row["operator"]), flush=True)

    for row in sorted(rows, key=lambda r: r["id"]):
        outcome = row["outcome"]
        waived = row["status"].startswith("waived")
        label = "mutants/" + row["id"]
        if outcome == "killed":
            results.append(("PASS", label, "killed by " + row["test"]))
        elif outcome == "no-build":
            results.append(("KNOWN-FAIL", label, "does not build, leaves the table"))
        elif outcome == "survived" and row["status"].startswith("equivalent"):
            results.append(("PASS", label, "survived, %s" % row["status"]))
        elif outcome in ("survived", "timeout") and (waived or row["status"].startswith("known issue")):
            results.append(("KNOWN-FAIL", label, "%s, %s" % (outcome, row["status"])))
        else:
            results.append(("FAIL", label, outcome))
    record(args, results)
    if args.outcomes:
        write_table(os.path.join(ROOT, args.outcomes), sorted(rows, key=lambda r: r["id"]),
                    COLUMNS + ["outcome"])
    counts = {}
    for row in rows:
        counts[row["outcome"]] = counts.get(row["outcome"], 0) + 1
    print(", ".join("%d %s" % (n, o) for o, n in sorted(counts.items())))
    return 1 if any(state == "FAIL" for state, _, _ in results) else 0


# EQUIVALENCE
def prove(args):
    """Runs an equivalence proof of each mutant's module against the unchanged one."""
    rows = [r for r in read_table(os.path.join(ROOT, args.table)) if r["id"] in args.ids]
    results = []
    for row in rows:
        gold = os.path.join(ROOT, args.build, "gold")
        if not os.path.exists(os.path.join(gold, "rtl")):
            copy_sources(gold, args.rev)
        work = os.path.join(ROOT, args.build, row["id"])
        copy_sources(work, args.rev)
        outcome = apply_mutant(row, work)
        with open(os.path.join(work, row["file"])) as source:
            top = re.search(r"^module\s+(\w+)", source.read(), re.M)
        if args.top:
            # A module whose outputs differ only where its parent never reads
            # them is compared at the parent
            top = re.match(r"(\w+)", args.top)
        if outcome or not top:
            results.append(("FAIL", "mutants/%s/equivalence" % row["id"],
                            outcome or "no module in " + row["file"]))
            continue
        files = [f for f in test_files(os.path.basename(row["test"]))
                 if f.startswith("rtl/") and f.endswith(".sv")]
        if args.miter:
            results.append(prove_miter(row, gold, work, files, top.group(1), args))
            continue
        if args.sequential:
            results.append(prove_sequential(row, gold, work, files, top.group(1), args))
            continue
        script = ""
        for side, tree in (("gold", gold), ("gate", work)):
            script += "[%s]\nread_slang -D SYNTHESIS -I %s/rtl/common %s --top %s\n" % (
                side, tree, " ".join(os.path.join(tree, f) for f in files), top.group(1))
            # Flop bits whose outputs have no load are split off and removed on both sides
            script += "prep -flatten -top %s\nmemory_map\nopt -fast\nsplitcells\nsplitnets\nopt_clean\n\n" % (
                top.group(1))
        script += "[strategy sat]\nuse sat\ndepth %d\n" % args.depth
        config = os.path.join(work, "equivalence.eqy")
        with open(config, "w") as out:
            out.write(script)
        log = os.path.join(work, "equivalence.log")
        rc = run_command(["eqy", "-f", "-j", str(args.jobs), "-d", os.path.join(work, "eqy"),
                          config], work, log, args.time_limit)
        proved = rc == 0 and "DONE (PASS, rc=0)" in open(log, errors="replace").read()
        note = "equivalent, depth %d" % args.depth if proved else (
            "time limit" if rc is None else "not proved")
        results.append(("PASS" if proved else "FAIL", "mutants/%s/equivalence" % row["id"], note))
    record(args, results)
    return 0 if results and all(state == "PASS" for state, _, _ in results) else 1


def prove_miter(row, gold, work, files, top, args):
    """Proves the outputs of a combinational module equal with a miter and SAT.

    eqy also matches internal nets by name, so a fault on a net that no output
    can see fails there although the module's outputs are equal."""
    script = ""
    for side, tree in (("gold", gold), ("gate", work)):
        script += "read_slang -D SYNTHESIS -I %s/rtl/common %s --top %s\n" % (
            tree, " ".join(os.path.join(tree, f) for f in files), top)
        script += "prep -flatten -top %s\nrename %s %s\ndesign -stash %s\n" % (top, top, side, side)
    script += "design -copy-from gold -as gold gold\ndesign -copy-from gate -as gate gate\n"
    script += "miter -equiv -flatten -make_outputs gold gate miter\nhierarchy -top miter\n"
    script += "sat -verify -prove trigger 0 miter\n"
    config = os.path.join(work, "miter.ys")
    with open(config, "w") as out:
        out.write(script)
    log = os.path.join(work, "miter.log")
    rc = run_command(["yosys", config], work, log, args.time_limit)
    text = open(log, errors="replace").read()
    proved = rc == 0 and "SAT proof finished - no model found: SUCCESS!" in text
    has_flops = re.search(r"\$(a?dff|dffe|sdff)", text) is not None
    note = "outputs equal by miter" if proved and not has_flops else (
        "module holds state, the miter does not apply" if proved else "not proved")
    return ("PASS" if proved and not has_flops else "FAIL", "mutants/%s/equivalence" % row["id"], note)


def prove_sequential(row, gold, work, files, top, args):
    """Proves a module's outputs equal from reset with a sequential miter and PDR.

    Registers are not matched by name, so a fault that stays inside the
    module's state, such as an unread reset value, can be proved."""
    # A RAM wrapper is cut, so that its inputs are compared as outputs and its
    # read data is one input shared by both sides. This assumes the same
    # unknown initial content on both sides and keeps the RAM bits out of the
    # proof.
    rams = [os.path.splitext(os.path.basename(f))[0] for f in files
            if f.startswith("rtl/common/cal_ram") and f != row["file"]]
    options = "".join(" --blackboxed-module %s" % ram for ram in rams)
    options += "".join(" -G %s" % value for value in args.parameter)
    script = ""
    for side, tree in (("gold", gold), ("gate", work)):
        script += "read_slang -D SYNTHESIS%s -I %s/rtl/common %s --top %s\n" % (
            options, tree, " ".join(os.path.join(tree, f) for f in files), top)
        script += "hierarchy -top %s\nproc\nflatten\n" % top
        for ram in rams:
            script += "expose -evert %s/t:%s\n" % (top, ram)
        script += "rename %s %s\ndesign -stash %s\n" % (top, side, side)
    script += "design -copy-from gold -as gold gold\ndesign -copy-from gate -as gate gate\n"
    script += "miter -equiv -flatten -make_assert gold gate miter\nhierarchy -top miter\nopt -fast\n"
    # The state that reset leaves becomes the initial state. Reset is held over
    # every simulated cycle, because a cycle after it would load unknown
    # inputs. Registers without a reset start free. Where opt has merged the
    # two sides' copies of one as identical logic, they start equal.
    script += "sim -clock in_clk_i -resetn in_rst_ni -rstlen 2 -n 1 -w miter\n"
    config = os.path.join(work, "sequential.sby")
    with open(config, "w") as out:
        out.write("[options]\nmode prove\n\n[engines]\nabc pdr\n\n[script]\n" + script)
    log = os.path.join(work, "sequential.log")
    start = time.time()
    rc = run_command(["sby", "-f", "-d", os.path.join(work, "sby"), config], work, log,
                     args.time_limit)
    wall = time.time() - start
    text = open(log, errors="replace").read()
    proved = rc == 0 and "DONE (PASS, rc=0)" in text
    note = "outputs equal from reset by PDR, %d s" % wall if proved else (
        "time limit of %d s" % args.time_limit if rc is None else "not proved")
    return ("PASS" if proved else "FAIL", "mutants/%s/equivalence" % row["id"], note)


def record(args, results):
    for state, label, note in results:
        print("%s %s (%s)" % (state, label, note))
    if args.results:
        path = os.path.join(ROOT, args.results)
        os.makedirs(os.path.dirname(path), exist_ok=True)
        with open(path, "a") as out:
            for state, label, note in results:
                out.write("%s %s (%s)\n" % (state, label, note))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/table.csv")
    commands = parser.add_subparsers(dest="command", required=True)

    draw_args = commands.add_parser("draw")
    draw_args.add_argument("--seed", required=True)
    draw_args.add_argument("--rev", default="HEAD")
    draw_args.add_argument("--count", type=int, default=30)
    draw_args.add_argument("--add", action="store_true")
    draw_args.add_argument("--since", default="",
                           help="draw only from lines added or changed since this commit")
    draw_args.add_argument("--file", dest="files", action="append", default=[],
                           help="draw only from this file of the units, may be repeated")
    draw_args.add_argument("--class", dest="klass", default="both", choices=("both",) + CLASSES)
    draw_args.add_argument("units", nargs="+")

    list_args = commands.add_parser("candidates")
    list_args.add_argument("units", nargs="+")

    run_args = commands.add_parser("run")
    run_args.add_argument("--build", default="build/mutants")
    run_args.add_argument("--rev", default="", help="copy rtl/ and dv/ from this commit")
    run_args.add_argument("--jobs", type=int, default=machine_cores())
    run_args.add_argument("--compile-timeout", type=int, default=1200)
    run_args.add_argument("--run-timeout", type=int, default=600)
    run_args.add_argument("--results", default=os.environ.get("RESULTS", ""))
    run_args.add_argument("--outcomes", default="build/mutants/outcomes.csv")
    run_args.add_argument("--no-baseline", dest="baseline", action="store_false")
    run_args.add_argument("--baseline-only", action="store_true")
    run_args.add_argument("--keep", action="store_true")
    run_args.add_argument("--ids", nargs="*", default=[])
    run_args.add_argument("units", nargs="*")

    prove_args = commands.add_parser("prove")
    prove_args.add_argument("--build", default="build/mutants/equivalence")
    prove_args.add_argument("--rev", default="", help="copy rtl/ and dv/ from this commit")
    prove_args.add_argument("--jobs", type=int, default=3)
    prove_args.add_argument("--depth", type=int, default=2)
    prove_args.add_argument("--top", default="",
                            help="compare at this module, which instantiates the mutated one")
    prove_args.add_argument("--miter", action="store_true",
                            help="prove a combinational module's outputs equal by a miter")
    prove_args.add_argument("--sequential", action="store_true",
                            help="prove the outputs equal from reset by a sequential miter and PDR")
    prove_args.add_argument("--parameter", action="append", default=[],
                            help="NAME=VALUE of the top module, for a proof at a reduced size")
    prove_args.add_argument("--time-limit", type=int, default=3600)
    prove_args.add_argument("--results", default=os.environ.get("RESULTS", ""))
    prove_args.add_argument("ids", nargs="+")

    args = parser.parse_args()
    global CORES
    CORES = Pool(getattr(args, "jobs", 0))
    if args.command == "draw":
        draw(args)
    elif args.command == "candidates":
        list_candidates(args)
    elif args.command == "prove":
        sys.exit(prove(args))
    else:
        sys.exit(run(args))


if __name__ == "__main__":
    main()
