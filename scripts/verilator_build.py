"""Sorting of the C++ that Verilator writes, ahead of its compile."""
import os
import re

# Function names of a testbench's initial blocks, which hold the tests
SEQUENCE_FUNCTION = re.compile(r"^(?:VlCoroutine|void) \w*_eval_initial\w*\(.*\{$", re.M)
ANY_FUNCTION = re.compile(r"^(?:VL_ATTR_COLD )?(?:VlCoroutine|void|bool|[CSIQ]Data) \w+\(.*\{$",
                          re.M)


def move_sequences_to_slow(obj, top):
    """Puts the C++ files of the testbench's tests on the list of files that
    are compiled at OPT_SLOW, and returns how many moved.

    The tests are inlined into a few coroutines of tens of thousands of lines,
    which take minutes each at -O1 (most of it in the SSA update) and are most
    of the C++, while the design's evaluation is a fraction of it. The tests
    mostly wait on events, so they are left unoptimized."""
    listing = os.path.join(obj, "V%s_classes.mk" % top)
    with open(listing) as f:
        text = f.read()
    fast_start = text.index("VM_CLASSES_FAST += \\\n")
    slow_start = text.index("VM_CLASSES_SLOW += \\\n")
    if not fast_start < slow_start:
        raise RuntimeError("%s: file lists not in the expected order" % listing)
    fast = text[fast_start:slow_start].split("\n")
    moved = []
    kept = []
    for line in fast:
        name = line.strip().rstrip("\\").strip()
        path = os.path.join(obj, name + ".cpp")
        if name and not name.startswith("VM_") and os.path.exists(path):
            with open(path, errors="replace") as source:
                code = source.read()
            functions = len(ANY_FUNCTION.findall(code))
            if functions and 2 * len(SEQUENCE_FUNCTION.findall(code)) > functions:
                moved.append(name)
                continue
        kept.append(line)
    slow_head = "VM_CLASSES_SLOW += \\\n"
    rest = text[slow_start + len(slow_head):]
    text = (text[:fast_start] + "\n".join(kept) + slow_head
            + "".join("\t%s \\\n" % name for name in moved) + rest)
    with open(listing, "w") as f:
        f.write(text)
    return len(moved)


# UNIT TESTBENCHES
COVERAGE_SCOPE = "dv/coverage/scope.vlt"


def unit_commands(name, obj, jobs, coverage=True):
    """The verilation and the C++ build of one unit testbench, run from the
    folder that holds rtl/ and dv/.

    make test and the mutant runs build with the same commands, so that each
    takes from the compiler cache what the other compiled. One C++ file per
    part of the model, not one group of them, lets a mutant take every file
    that it shares with the baseline build of its unit. As in the top
    testbench, the design is compiled at -O1 and the tests unoptimized
    (move_sequences_to_slow)."""
    top = "tb_" + name
    verilate = ["verilator", "--cc", "--exe", "--main", "--timing", "--assert", "-Wno-fatal",
                "-Wno-lint", "-Wno-style", "-O2", "-j", str(jobs), "--output-groups", "0"]
    if coverage:
        verilate += ["--coverage-line", "--coverage-user", COVERAGE_SCOPE]
    verilate += ["--top-module", top, "-Mdir", obj, "-o", "sim",
                 "-f", os.path.join("dv", "unit", name, "files.f")]
    build = ["make", "-C", obj, "-f", "V%s.mk" % top, "-j", str(jobs),
             "OPT_FAST=-O1", "OPT_SLOW=-O0"]
    return verilate, build
