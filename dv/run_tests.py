#!/usr/bin/env python3
"""Builds and runs the unit and top-level tests, then prints a summary."""
import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "scripts"))
from core_pool import Pool, machine_cores, own_make_env  # noqa: E402
from verilator_build import move_sequences_to_slow, unit_commands  # noqa: E402

BUILD_DEFINE = {"large": "0", "small": "1"}
COVERAGE_SCOPE = "dv/coverage/scope.vlt"
COVERAGE_POINTS = "dv/coverage/cal_covers.sv"
# Every line and branch point of rtl/ in the large build is also a point of
# the small build, so the large image carries the cover points alone. make
# coverage fails when a point of either build is missing from the data.
COVER_POINTS_ONLY = {"top_large"}


def run(cmd, log, timeout, append=False):
    # Each command gets its own process group, so that a time-out also ends the
    # compiler and make processes under the verilator wrapper. The log ends
    # with the wall and CPU time of the command and everything it waited for.
    start = time.time()
    with open(log, "a" if append else "w") as out:
        proc = subprocess.Popen(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                start_new_session=True, env=own_make_env())
        while True:
            pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
            if pid:
                rc = os.waitstatus_to_exitcode(status)
                proc.returncode = rc
                break
            if time.time() - start > timeout:
                os.killpg(proc.pid, signal.SIGKILL)
                proc.wait()
                out.write("\nwall-clock time-out after %d s\n" % timeout)
                return 124
            time.sleep(0.2)
        out.write("\nwall %.1f s, cpu %.1f s\n" % (time.time() - start,
                                                  usage.ru_utime + usage.ru_stime))
    return rc


# The top testbench's first line, printed once the test is chosen
TOP_START = re.compile(r"tb_top: build \w+, .*, test (\S+), seed")


def fault(rc, log, top):
    """The reason that a failed run says nothing about its test, or "" when
    the test ran and failed by itself.

    A run marked known is expected to fail in its test, so a time-out, a
    crash or a run that never started its test must fail whatever the mark.
    A Verilator $fatal ends in SIGABRT, so that signal alone is the test's."""
    if rc == 124:
        return "wall-clock time-out"
    if rc < 0 and rc != -signal.SIGABRT:
        return "ended by signal %d" % -rc
    if top != "tb_top":
        return ""
    try:
        with open(log, errors="replace") as f:
            started = any(TOP_START.search(line) for line in f)
    except OSError:
        return "no log"
    return "" if started else "the test never started"


def passed(log):
    # The simulator prints its own report after the test's last line.
    with open(log, errors="replace") as f:
        lines = [line.strip() for line in f if line.strip()]
    failed = any(line.startswith(("%Error", "%Fatal", "Error", "ERROR")) for line in lines)
    return not failed and "TEST PASSED" in lines


class Runner:
    def __init__(self, args):
        self.args = args
        self.work = os.path.join(ROOT, args.build_dir, args.sim)
        os.makedirs(self.work, exist_ok=True)
        self.results = []
        self.lock = threading.Lock()
        self.budget = Pool(args.jobs)
        self.coverage = args.sim == "verilator" and not args.no_coverage

    # The team simulator compiles and runs in one step through a wrapper in tools/.
    def alt_command(self, files, top, seed, params, plusargs, workdir):
        wrapper = shlex.split(os.environ.get("SIM_ALT", ""))
        if not wrapper:
            raise SystemExit("SIM_ALT is not set: the second simulator cannot run")
        return wrapper + [workdir, top, str(seed)] + params + plusargs + files

    def compile(self, name, files, top, params, jobs):
        obj = os.path.join(self.work, name)
        os.makedirs(obj, exist_ok=True)
        log = os.path.join(obj, "compile.log")
        if self.args.sim != "verilator":
            return obj, 0, log
        if top == "tb_top":
            verilate, build = self.top_commands(name, files, top, params, obj, jobs)
        else:
            verilate, build = unit_commands(top[len("tb_"):], obj, jobs, self.coverage)
        # Data of an earlier image would be merged with this one's
        shutil.rmtree(os.path.join(obj, "coverage"), ignore_errors=True)
        rc = run(verilate, log, self.args.compile_timeout)
        if rc != 0 or self.args.verilate_only:
            return obj, rc, log
        try:
            moved = move_sequences_to_slow(obj, top)
        except (OSError, ValueError, RuntimeError) as error:
            with open(log, "a") as out:
                out.write("could not sort the C++ files: %s\n" % error)
            return obj, 1, log
        with open(log, "a") as out:
            out.write("%d C++ files of tests compiled at OPT_SLOW\n" % moved)
        return obj, run(build, log, self.args.compile_timeout, append=True), log

    def top_commands(self, name, files, top, params, obj, jobs):
        # Line, branch and cover points of the RTL only; the scope file turns
        # them off in the testbench, which keeps its compile and runs fast.
        coverage = []
        points = []
        if self.coverage or self.args.verilate_only:
            coverage = ["--coverage-line", "--coverage-user", COVERAGE_SCOPE]
            if name in COVER_POINTS_ONLY and not self.args.verilate_only:
                coverage = ["--coverage-user", COVERAGE_SCOPE]
            # The cover points bind into the design, so they follow its packages
            points = [COVERAGE_POINTS]
        # Small C++ files, one per few thousand statements, so that the jobs
        # stay busy to the end. The design is compiled at -O1 and the tests
        # unoptimized (move_sequences_to_slow).
        verilate = ["verilator", "--cc", "--exe", "--main", "--timing", "--assert",
                    "-Wno-fatal", "-Wno-lint", "-Wno-style", "-j", str(jobs)] + coverage + [
                    "--output-groups", "0", "--output-split", "4000",
                    "--output-split-cfuncs", "1000", "--top-module", top, "-Mdir", obj,
                    "-o", "sim"] + params + files + points
        build = ["make", "-C", obj, "-f", "V%s.mk" % top, "-j", str(jobs),
                 "OPT_FAST=-O1", "OPT_SLOW=-O0"]
        return verilate, build

    @staticmethod
    def coverage_file(obj, label, seed):
        return os.path.join(obj, "coverage", "%s_seed%d.dat" % (label.replace("/", "_"), seed))

    def execute(self, label, obj, files, top, params, seed, plusargs, known):
        log = os.path.join(obj, "%s_seed%d.log" % (label.replace("/", "_"), seed))
        if self.args.sim == "verilator":
            cmd = [os.path.join(obj, "sim"), "+seed=%d" % seed,
                   "+verilator+seed+%d" % seed] + plusargs
            if self.coverage:
                # Written only when the run reaches $finish
                data = self.coverage_file(obj, label, seed)
                os.makedirs(os.path.dirname(data), exist_ok=True)
                if os.path.exists(data):
                    os.remove(data)
                cmd.append("+verilator+coverage+file+" + data)
        else:
            cmd = self.alt_command(files, top, seed, params, ["+seed=%d" % seed] + plusargs,
                                   obj)
        rc = run(cmd, log, self.args.run_timeout)
        ok = rc == 0 and passed(log)
        self.record(label, seed, ok, known, log, "" if ok else fault(rc, log, top))

    def execute_held(self, width, *args):
        held = self.budget.acquire(self.budget.width(width), 1)
        try:
            self.execute(*args)
        finally:
            self.budget.release(held)

    def record(self, label, seed, ok, known, log, cause=""):
        # A known issue fails in its test. A run that failed for another
        # cause (a build, a missing simulator, a crash, a time-out) fails.
        state = ("KNOWN-" if known and not cause else "") + ("PASS" if ok else "FAIL")
        line = "%s %s seed=%d" % (state, label, seed)
        if cause:
            line += " (%s)" % cause
        if not ok and log:
            line += " (log: %s)" % os.path.relpath(log, ROOT)
        with self.lock:
            print(line, flush=True)
            self.results.append((state, label, seed))

    def unit_jobs(self):
        unit_root = os.path.join(ROOT, "dv", "unit")
        jobs = []
        for name in sorted(os.listdir(unit_root)) if os.path.isdir(unit_root) else []:
            flist = os.path.join("dv", "unit", name, "files.f")
            if not os.path.exists(os.path.join(ROOT, flist)):
                continue
            seeds_file = os.path.join(unit_root, name, "seeds")
            seeds = [1, 2]
            if os.path.exists(seeds_file):
                seeds = [int(s) for s in open(seeds_file).read().split()]
            jobs.append(("unit/" + name, ["-f", flist], "tb_" + name, [], seeds, [], False))
        return jobs

    def top_jobs(self):
        listing = os.path.join(ROOT, self.args.runs)
        jobs = []
        if not os.path.exists(listing):
            return jobs
        for raw in open(listing):
            words = raw.split("#")[0].split()
            if not words:
                continue
            test, build, seed = words[0], words[1], int(words[2])
            # "known" marks a listed known issue; "known-verilator" and "known-alt" one
            # seen in that simulator only
            mark = words[3] if len(words) > 3 else ""
            known = mark == "known" or (mark == "known-%s" % self.args.sim)
            files = ["-f", "rtl/cal_%s.f" % build, "-f", "rtl/macros.f", "-f", "dv/tb/files.f"]
            params = ["-GBuild=%s" % BUILD_DEFINE[build]]
            jobs.append(("top/%s/%s" % (build, test), files, "tb_top", params, [seed],
                         ["+test=%s" % test] + self.args.plusarg, known, "top_" + build))
        return jobs

    def main(self):
        jobs = []
        if self.args.only in ("all", "unit"):
            jobs += [j + (j[0].replace("/", "_"),) for j in self.unit_jobs()]
        if self.args.only in ("all", "top"):
            jobs += self.top_jobs()
        if self.args.tests:
            jobs = [j for j in jobs if re.search(self.args.tests, j[0])]

        # Each run with the file of its coverage data
        if self.args.list:
            for label, files, top, params, seeds, plusargs, known, image in jobs:
                for seed in seeds:
                    data = self.coverage_file(os.path.join(self.work, image), label, seed)
                    print("%s %d %s %s" % (label, seed, "known" if known else "-",
                                           os.path.relpath(data, ROOT)))
            return 0

        # One compile per distinct image, the top testbench first because it
        # takes longest. Each image's runs start as soon as it is built.
        images = {}
        for label, files, top, params, seeds, plusargs, known, image in jobs:
            images.setdefault(image, (files, top, params))
        order = sorted(images, key=lambda image: images[image][1] != "tb_top")
        tops = sum(1 for image in images if images[image][1] == "tb_top")
        top_jobs = self.args.top_compile_jobs or max(1, self.budget.total // max(1, tops))
        run_cores = 1 if self.args.sim == "verilator" else self.args.alt_run_cores
        runs_of = {}
        for entry in jobs:
            runs_of.setdefault(entry[-1], []).append(entry)

        def build_and_run(image, pool):
            files, top, params = images[image]
            width = self.budget.width(top_jobs if top == "tb_top" else self.args.compile_jobs)
            # The top testbench first, because its compile is the longest; then
            # the runs of built images ahead of further compiles.
            priority = 0 if top == "tb_top" else 2
            held = self.budget.acquire(width, priority) if self.args.sim == "verilator" else None
            try:
                obj, rc, log = self.compile(image, files, top, params, width)
            finally:
                if held is not None:
                    self.budget.release(held)
            futures = []
            if self.args.verilate_only:
                self.record("verilate/" + image, 0, rc == 0, False, log)
                return futures
            runs = [(entry, seed) for entry in runs_of[image] for seed in entry[4]]
            # The second simulator compiles in a run and keeps the image in a
            # cache in the image folder. The first run goes alone, so that the
            # others find the image instead of each compiling it again.
            if self.args.sim != "verilator" and runs:
                (label, files, top, params, _, plusargs, known, _), seed = runs.pop(0)
                self.execute_held(run_cores, label, obj, files, top, params, seed, plusargs,
                                  known)
            for (label, files, top, params, _, plusargs, known, _), seed in runs:
                if rc != 0:
                    self.record(label, seed, False, known, log, "no image")
                    continue
                futures.append((pool.submit(self.execute_held, run_cores, label, obj, files,
                                            top, params, seed, plusargs, known),
                                label, seed, known, log))
            return futures

        # A run that raises is recorded as failed, never dropped
        total_runs = sum(len(entry[4]) for entry in jobs)
        with concurrent.futures.ThreadPoolExecutor(len(images) + total_runs + 1) as pool:
            builds = [pool.submit(build_and_run, image, pool) for image in order]
            for build, image in zip(builds, order):
                try:
                    runs = build.result()
                except BaseException as error:
                    print("could not build %s: %s" % (image, error), flush=True)
                    for label, _, _, _, seeds, _, known, _ in runs_of[image]:
                        for seed in seeds:
                            self.record(label, seed, False, known, "", "could not build")
                    continue
                for future, label, seed, known, log in runs:
                    try:
                        future.result()
                    except BaseException as error:  # SystemExit from a missing simulator included
                        print("could not run %s seed=%d: %s" % (label, seed, error), flush=True)
                        self.record(label, seed, False, known, log, "could not run")

        counts = {}
        for state, _, _ in self.results:
            counts[state] = counts.get(state, 0) + 1
        if self.args.results:
            os.makedirs(os.path.dirname(os.path.join(ROOT, self.args.results)), exist_ok=True)
            with open(os.path.join(ROOT, self.args.results), "a") as out:
                for state, label, seed in self.results:
                    out.write("%s %s/%s seed=%d\n" % (state, self.args.sim, label, seed))
        known = counts.get("KNOWN-PASS", 0) + counts.get("KNOWN-FAIL", 0)
        if known:
            print("known issues: %d run, %d failing" % (known, counts.get("KNOWN-FAIL", 0)))
        print("%d passed, %d failed" % (counts.get("PASS", 0), counts.get("FAIL", 0)))
        return 1 if counts.get("FAIL", 0) or not self.results else 0


def parse():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", default="verilator", choices=["verilator", "alt"])
    parser.add_argument("--only", default="all", choices=["all", "unit", "top"])
    parser.add_argument("--build-dir", default="build/test")
    parser.add_argument("--results", default="")
    parser.add_argument("--tests", default="", help="run only labels that match this regex")
    parser.add_argument("--jobs", type=int, default=machine_cores(),
                        help="cores shared by every compile and run, unless CAL_CORE_POOL is set")
    parser.add_argument("--compile-jobs", type=int, default=1)
    parser.add_argument("--top-compile-jobs", type=int, default=0,
                        help="jobs of each top testbench compile; the cores split between them")
    parser.add_argument("--alt-run-cores", type=int, default=1,
                        help="cores that one run of the second simulator takes")
    parser.add_argument("--no-coverage", action="store_true",
                        help="build the Verilator images without coverage")
    parser.add_argument("--list", action="store_true", help="print the runs and stop")
    parser.add_argument("--verilate-only", action="store_true",
                        help="write the C++ of each image with full coverage and stop, "
                             "for the point list of make coverage")
    parser.add_argument("--compile-timeout", type=int, default=5400,
                        help="seconds before a compile counts as failed")
    parser.add_argument("--runs", default=os.path.join("dv", "tests", "list.txt"),
                        help="file of top-level runs to take, relative to the repository")
    parser.add_argument("--plusarg", action="append", default=[],
                        help="plusarg given to every top-level run, may be repeated")
    # The large build's longest containment runs took about 20 minutes in an image whose
    # design was unoptimized, on a loaded machine
    parser.add_argument("--run-timeout", type=int, default=2400)
    return parser.parse_args()


if __name__ == "__main__":
    sys.exit(Runner(parse()).main())
