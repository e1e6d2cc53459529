#!/usr/bin/env python3
"""Builds and runs the unit and top-level tests, then prints a summary."""
import argparse
import concurrent.futures
import os
import re
import shlex
import signal
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
BUILD_DEFINE = {"large": "0", "small": "1"}


def run(cmd, log, timeout):
    # Each command gets its own process group, so that a time-out also ends the
    # compiler and make processes under the verilator wrapper.
    with open(log, "w") as out:
        proc = subprocess.Popen(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                start_new_session=True)
        try:
            return proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            out.write("\nwall-clock time-out after %d s\n" % timeout)
            return 124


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

    # The team simulator compiles and runs in one step through a wrapper in tools/.
    def alt_command(self, files, top, seed, params, plusargs, workdir):
        wrapper = shlex.split(os.environ.get("SIM_ALT", ""))
        if not wrapper:
            raise SystemExit("SIM_ALT is not set: the second simulator cannot run")
        return wrapper + [workdir, top, str(seed)] + params + plusargs + files

    def compile(self, name, files, top, params):
        obj = os.path.join(self.work, name)
        os.makedirs(obj, exist_ok=True)
        log = os.path.join(obj, "compile.log")
        if self.args.sim != "verilator":
            return obj, 0, log
        # The top testbench is most of the C++ compile, so it is cut into more
        # groups than compile jobs to keep every core busy until it links.
        jobs = self.args.top_compile_jobs if top == "tb_top" else self.args.compile_jobs
        groups = ["--output-groups", str(3 * jobs)] if top == "tb_top" else []
        cmd = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint",
               "-Wno-style", "-j", str(jobs)] + groups + ["--output-split", "20000", "--output-split-cfuncs", "5000",
               "-MAKEFLAGS", "OPT_FAST=-O1 OPT_SLOW=-O0", "--top-module", top,
               "-Mdir", obj, "-o", "sim"] + params + files
        return obj, run(cmd, log, self.args.compile_timeout), log

    def execute(self, label, obj, files, top, params, seed, plusargs, known):
        log = os.path.join(obj, "%s_seed%d.log" % (label.replace("/", "_"), seed))
        if self.args.sim == "verilator":
            cmd = [os.path.join(obj, "sim"), "+seed=%d" % seed,
                   "+verilator+seed+%d" % seed] + plusargs
        else:
            cmd = self.alt_command(files, top, seed, params, ["+seed=%d" % seed] + plusargs,
                                   obj)
        rc = run(cmd, log, self.args.run_timeout)
        ok = rc == 0 and passed(log)
        self.record(label, seed, ok, known, log)

    def record(self, label, seed, ok, known, log):
        state = ("KNOWN-" if known else "") + ("PASS" if ok else "FAIL")
        line = "%s %s seed=%d" % (state, label, seed)
        if not ok:
            line += " (log: %s)" % os.path.relpath(log, ROOT)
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
        listing = os.path.join(ROOT, self.args.list)
        jobs = []
        if not os.path.exists(listing):
            return jobs
        for raw in open(listing):
            words = raw.split("#")[0].split()
            if not words:
                continue
            test, build, seed = words[0], words[1], int(words[2])
            # "known" marks a listed known issue; "known-verilator" one seen in Verilator only
            mark = words[3] if len(words) > 3 else ""
            known = mark == "known" or (mark == "known-verilator" and self.args.sim == "verilator")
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

        # One compile per distinct image
        images = {}
        for label, files, top, params, seeds, plusargs, known, image in jobs:
            images.setdefault(image, (files, top, params))
        built = {}
        with concurrent.futures.ThreadPoolExecutor(self.args.jobs) as pool:
            futures = {pool.submit(self.compile, image, *spec): image
                       for image, spec in images.items()}
            for future in futures:
                built[futures[future]] = future.result()

        # A run that raises is recorded as failed, never dropped
        with concurrent.futures.ThreadPoolExecutor(self.args.jobs) as pool:
            runs = []
            for label, files, top, params, seeds, plusargs, known, image in jobs:
                obj, rc, log = built[image]
                for seed in seeds:
                    if rc != 0:
                        self.record(label, seed, False, known, log)
                        continue
                    runs.append((pool.submit(self.execute, label, obj, files, top, params, seed,
                                             plusargs, known), label, seed, known, log))
            for future, label, seed, known, log in runs:
                try:
                    future.result()
                except BaseException as error:  # SystemExit from a missing simulator included
                    print("could not run %s seed=%d: %s" % (label, seed, error), flush=True)
                    self.record(label, seed, False, known, log)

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
    parser.add_argument("--list", default=os.path.join("dv", "tests", "list.txt"),
                        help="top-level runs to take, relative to the repository")
    parser.add_argument("--plusarg", action="append", default=[],
                        help="plusarg given to every top-level run, may be repeated")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--compile-jobs", type=int, default=2)
    parser.add_argument("--top-compile-jobs", type=int, default=4)
    parser.add_argument("--compile-timeout", type=int, default=2400)
    parser.add_argument("--run-timeout", type=int, default=900)
    return parser.parse_args()


if __name__ == "__main__":
    sys.exit(Runner(parse()).main())
