#!/usr/bin/env python3
"""Merges the Verilator coverage data of the test runs and checks it against its limits."""
import argparse
import fnmatch
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


# RUNS AND DATA
def expected_runs(args):
    cmd = [sys.executable, os.path.join(ROOT, "dv", "run_tests.py"), "--list",
           "--build-dir", args.build_dir]
    if args.tests:
        cmd += ["--tests", args.tests]
    out = subprocess.run(cmd, cwd=ROOT, check=True, capture_output=True, text=True).stdout
    runs = []
    for line in out.splitlines():
        label, seed, mark, data = line.split()
        runs.append((label, int(seed), mark == "known", data))
    return runs


def parse_key(key):
    fields = {}
    for part in key.split("\x01"):
        if "\x02" in part:
            name, value = part.split("\x02", 1)
            fields[name] = value
    return fields


def read_points(path):
    points = []
    with open(path, errors="replace") as f:
        for line in f:
            match = re.match(r"C '(.*)' (\d+)\s*$", line)
            if match:
                points.append((parse_key(match.group(1)), int(match.group(2))))
            elif line.strip() and not line.startswith("#"):
                raise SystemExit("%s: line not understood: %s" % (path, line.strip()[:80]))
    return points


def source_path(name):
    path = os.path.normpath(name if os.path.isabs(name) else os.path.join(ROOT, name))
    return os.path.relpath(path, ROOT)


def line_numbers(fields):
    numbers = []
    for part in (fields.get("S") or fields.get("l", "")).split(","):
        if "-" in part:
            first, last = part.split("-")
            numbers += range(int(first), int(last) + 1)
        elif part:
            numbers.append(int(part))
    return numbers


def cover_name(fields):
    # Covers bound from dv/coverage keep their generate path below the bind
    # instance; covers written in the RTL are counted over all instances.
    hier = fields.get("h", "").replace("__DOT__", ".")
    if "u_cover." in hier:
        return hier.split("u_cover.")[-1]
    if fields.get("bin"):
        return hier
    return fields.get("o", hier)


# POINT LISTS
# The C++ of a fully instrumented image names every point it holds, in one
# call of __vlCoverInsert a point and instance.
INSERT = re.compile(r'__vlCoverInsert\([^,()]+, [^,()]+, [^,()]+, "((?:[^"\\]|\\.)*)", (\d+), '
                    r'(\d+), "((?:[^"\\]|\\.)*)", "((?:[^"\\]|\\.)*)", '
                    r'"((?:[^"\\]|\\.)*)", "((?:[^"\\]|\\.)*)"')


def listed_points(folder):
    """The points of one image as the fields of its coverage data."""
    points = []
    for name in sorted(os.listdir(folder)):
        if not name.endswith(".cpp"):
            continue
        with open(os.path.join(folder, name), errors="replace") as f:
            for match in INSERT.finditer(f.read()):
                path, line, column, hier, page, comment, lines = match.groups()
                fields = {"f": path, "l": line, "n": column, "h": hier.lstrip("."),
                          "page": page, "o": comment, "t": page.split("/")[0][2:]}
                if lines:
                    fields["S"] = lines
                points.append(fields)
    return points


def point_keys(fields):
    """The keys that the figures count a point under."""
    kind = fields.get("t")
    path = source_path(fields.get("f", ""))
    if kind in ("user", "covergroup"):
        return [("cover", path, cover_name(fields))]
    if kind not in ("line", "branch") or not path.startswith("rtl/"):
        return []
    keys = [("line", path, number) for number in line_numbers(fields)]
    if kind == "branch":
        keys.append(("branch", path, int(fields["l"]), int(fields.get("n", "0")),
                     fields.get("o", "")))
    return keys


# EXCLUSIONS
class Exclusions:
    def __init__(self, path):
        self.rules = []
        self.sources = {}
        for number, raw in enumerate(open(path), 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            parts = line.split(None, 2)
            if len(parts) < 3 or not parts[2].strip():
                raise SystemExit("%s:%d: needs a file pattern, a text pattern and a reason"
                                 % (path, number))
            text = None if parts[1] == "*" else re.compile(parts[1])
            self.rules.append({"where": "%s:%d" % (path, number), "files": parts[0],
                               "text": text, "reason": parts[2], "points": 0})

    def source_line(self, path, number):
        if path not in self.sources:
            try:
                self.sources[path] = open(os.path.join(ROOT, path), errors="replace").read().split("\n")
            except OSError:
                self.sources[path] = []
        lines = self.sources[path]
        return lines[number - 1] if 0 < number <= len(lines) else ""

    def match(self, path, fields):
        for rule in self.rules:
            if not fnmatch.fnmatch(path, rule["files"]):
                continue
            if rule["text"] is None or rule["text"].search(
                    self.source_line(path, int(fields.get("l", "0")))):
                rule["points"] += 1
                return True
        return False


# REPORT
def cover_runs(found):
    hit_by = {}
    for label, seed, data in found:
        for fields, count in read_points(os.path.join(ROOT, data)):
            if fields.get("t") in ("user", "covergroup") and count > 0:
                path = source_path(fields.get("f", ""))
                runs = hit_by.setdefault((path, cover_name(fields)), [])
                if label not in runs:
                    runs.append(label)
    return hit_by


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build-dir", default="build/test")
    parser.add_argument("--tests", default="", help="only the runs whose label matches")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--limit", type=float, default=90.0)
    parser.add_argument("--points", default="build/coverage/points/verilator",
                        help="folder of the fully instrumented C++ of each top image")
    parser.add_argument("--results", default="")
    args = parser.parse_args()

    out = os.path.join(ROOT, args.out)
    os.makedirs(out, exist_ok=True)
    results = []

    def record(ok, name, text):
        results.append("%s coverage/%s %s" % ("PASS" if ok else "FAIL", name, text))
        print(results[-1], flush=True)

    # Every run must have left its data. A known issue that failed has none,
    # which is reported and does not fail the check.
    runs = expected_runs(args)
    found = []
    missing = []
    for label, seed, known, data in runs:
        if os.path.exists(os.path.join(ROOT, data)):
            found.append((label, seed, data))
        elif known:
            print("no data from %s seed=%d, a listed known issue" % (label, seed))
        else:
            missing.append("%s seed=%d" % (label, seed))
    for name in missing:
        print("no coverage data from %s" % name)
    record(not missing and bool(found), "data",
           "%d of %d runs" % (len(found), len(runs)))
    if not found:
        write_results(args, results)
        return 1

    merged = os.path.join(out, "merged.dat")
    listing = os.path.join(out, "inputs.txt")
    with open(listing, "w") as f:
        f.write("\n".join(os.path.join(ROOT, data) for _, _, data in found) + "\n")
    subprocess.run(["verilator_coverage", "--write", merged]
                   + [os.path.join(ROOT, data) for _, _, data in found], cwd=ROOT, check=True)
    subprocess.run(["verilator_coverage", "--write-info", os.path.join(out, "merged.info"), merged],
                   cwd=ROOT, check=True)

    # Every point of either build must be in the data, whichever image it
    # came from, so that no line of rtl/ that a build uses goes unmeasured
    merged_points = read_points(merged)
    measured = set()
    for fields, _ in merged_points:
        measured.update(point_keys(fields))
    builds = sorted(set(label.split("/")[1] for label, _, _ in found
                        if label.startswith("top/")))
    if not args.tests:
        builds = ["large", "small"]
    absent = []
    listed = 0
    unlisted = []
    # A point in a function of a package has no instance, and Verilator 5.052
    # writes no such point into the data of a run, so no image measures it.
    # They are printed and left out.
    package_points = set()
    for build in builds:
        folder = os.path.join(ROOT, args.points, "top_" + build)
        keys = set()
        if os.path.isdir(folder):
            for fields in listed_points(folder):
                if fields["h"]:
                    keys.update(point_keys(fields))
                else:
                    package_points.update(point_keys(fields))
        if not keys:
            unlisted.append(build)
            print("no point list of the %s build in %s" % (build, os.path.relpath(folder, ROOT)))
            continue
        listed += len(keys)
        for key in sorted(keys - measured, key=str):
            absent.append("%s build: %s" % (build, " ".join(str(part) for part in key)))
    package_points -= measured
    for key in sorted(package_points, key=str):
        print("point in a package, in no run's data: %s" % " ".join(str(part) for part in key))
    for name in absent[:40]:
        print("point not measured: %s" % name)
    if len(absent) > 40:
        print("... and %d more points not measured" % (len(absent) - 40))
    record(bool(builds) and not unlisted and not absent, "points",
           "%d of %d points of the %s build%s in the data, %d points in packages left out"
           % (listed - len(absent), listed, " and ".join(builds) or "no",
              "s" if len(builds) > 1 else "", len(package_points)))

    exclusions = Exclusions(os.path.join(ROOT, args.exclusions))
    lines = {}      # (file, line) -> hit
    branches = {}   # (file, line, column, arm) -> count
    covers = {}     # (file, name) -> count
    excluded = {"line": 0, "branch": 0, "user": 0}
    for fields, count in merged_points:
        kind = fields.get("t")
        path = source_path(fields.get("f", ""))
        if kind in ("user", "covergroup"):
            if exclusions.match(path, fields):
                excluded["user"] += 1
                continue
            key = (path, cover_name(fields))
            covers[key] = covers.get(key, 0) + count
            continue
        if kind not in ("line", "branch") or not path.startswith("rtl/"):
            continue
        if exclusions.match(path, fields):
            excluded[kind] += 1
            continue
        for number in line_numbers(fields):
            lines[(path, number)] = lines.get((path, number), False) or count > 0
        if kind == "branch":
            key = (path, int(fields["l"]), int(fields.get("n", "0")), fields.get("o", ""))
            branches[key] = branches.get(key, 0) + count

    for rule in exclusions.rules:
        if rule["points"] == 0:
            print("%s: exclusion matches no point" % rule["where"])

    # Per file, the worst first
    files = {}
    for (path, _), hit in lines.items():
        entry = files.setdefault(path, [0, 0, 0, 0])
        entry[0] += hit
        entry[1] += 1
    for (path, _, _, _), count in branches.items():
        entry = files.setdefault(path, [0, 0, 0, 0])
        entry[2] += count > 0
        entry[3] += 1
    with open(os.path.join(out, "report.txt"), "w") as report:
        report.write("file  lines hit/total  branches hit/total  (missed lines + branches first)\n")
        for path, (lh, lt, bh, bt) in sorted(files.items(),
                                             key=lambda item: -(item[1][1] - item[1][0]
                                                                + item[1][3] - item[1][2])):
            report.write("%-45s %5d/%-5d %5.1f%%  %5d/%-5d %5.1f%%\n"
                         % (path, lh, lt, percent(lh, lt), bh, bt, percent(bh, bt)))
        report.write("\nbranch arms never taken\n")
        for (path, number, column, arm), count in sorted(branches.items()):
            if count == 0:
                report.write("%s:%d:%d %s\n" % (path, number, column, arm))
        report.write("\nlines never run\n")
        for (path, number), hit in sorted(lines.items()):
            if not hit:
                report.write("%s:%d\n" % (path, number))
        report.write("\ncover points: hits, point, first runs that hit it\n")
        hit_by = cover_runs(found)
        for (path, name), count in sorted(covers.items()):
            runs = hit_by.get((path, name), [])
            report.write("%8d  %s %s  %s%s\n" % (count, path, name, " ".join(runs[:6]),
                                                 " ..." if len(runs) > 6 else ""))

    line_hit = sum(1 for hit in lines.values() if hit)
    branch_hit = sum(1 for count in branches.values() if count > 0)
    line_pct = percent(line_hit, len(lines))
    branch_pct = percent(branch_hit, len(branches))
    print("excluded points: %d line, %d branch, %d cover" % (excluded["line"], excluded["branch"],
                                                             excluded["user"]))
    print("report: %s" % os.path.relpath(os.path.join(out, "report.txt"), ROOT))
    # A figure over incomplete data is printed but never passes
    partial = " over incomplete data" if missing else ""
    record(not missing and bool(lines) and line_pct >= args.limit, "line",
           "%.2f%% (%d of %d lines, limit %.0f%%)%s"
           % (line_pct, line_hit, len(lines), args.limit, partial))
    record(not missing and bool(branches) and branch_pct >= args.limit, "branch",
           "%.2f%% (%d of %d branch arms, limit %.0f%%)%s"
           % (branch_pct, branch_hit, len(branches), args.limit, partial))
    never = sorted("%s %s" % key for key, count in covers.items() if count == 0)
    for name in never:
        print("cover point never hit: %s" % name)
    record(not missing and bool(covers) and not never, "covers",
           "%d of %d hit%s" % (len(covers) - len(never), len(covers), partial))
    # A rule that matches nothing is out of date, seen only over the whole suite
    stale = [rule["where"] for rule in exclusions.rules if rule["points"] == 0]
    if args.tests:
        stale = []
    record(not stale, "exclusions", "%d rules, %d matching no point" % (len(exclusions.rules),
                                                                         len(stale)))
    write_results(args, results)
    return 0 if all(line.startswith("PASS") for line in results) else 1


def write_results(args, results):
    if args.results:
        path = os.path.join(ROOT, args.results)
        os.makedirs(os.path.dirname(path), exist_ok=True)
        with open(path, "a") as f:
            f.write("".join(line + "\n" for line in results))


if __name__ == "__main__":
    sys.exit(main())
