#!/usr/bin/env python3
"""Runs the test list in Verilator and checks line, branch and cover-point coverage of rtl/."""

import argparse
import hashlib
import os
import re
import resource
import signal
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

from run_tests import read_known, read_tests

# Optimization of the C++ of the design and testbench, chosen by the build and run time of
# the whole list
OPT = "-O1"
BUILD = ["verilator", "--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
         "-Wno-fatal", "-Wno-lint", "-Wno-style", "-MAKEFLAGS", f"OPT_FAST={OPT}", "-o", "sim"]
# A row may use TIMEOUT seconds of processor time, whatever else shares the machine, and
# WALL_LIMIT times that in wall-clock time
TARGET, TIMEOUT, WALL_LIMIT = 90.0, 1200, 3

# random_start=N[:MODULE]. Verilator randomizes the initial state of every module, not
# only the one named.
START = re.compile(r"random_start=(\d+)(:\w+)?")


def split_row(words):
    """Splits a row of the test list into the words of its build and of its run."""
    build, run, rest = [], [], iter(words)
    for word in rest:
        start = START.fullmatch(word)
        if word in ("-F", "-f", "--top"):
            build += ["--top-module" if word == "--top" else word, next(rest)]
        elif start:
            run += ["+verilator+rand+reset+2", f"+verilator+seed+{start.group(1)}"]
        elif word.startswith(("-G", "+")):
            (build if word.startswith("-G") else run).append(word)
        else:
            raise ValueError(f"no Verilator form for '{word}'")
    build = ([] if {"-F", "-f"} & set(build) else ["-F", os.environ["TB_LIST"]]) + build
    build += [] if "--top-module" in build else ["--top-module", os.environ["TB_TOP"]]
    return tuple(build), run


def command(words, folder, log, timeout=None):
    """Runs a command; with a timeout, the limit is of its processor time, and a wall-clock
    limit WALL_LIMIT times as long stands behind it. The limit is set on the started process,
    not in a preexec_fn, which is unsafe in the threads that run the rows."""
    log.parent.mkdir(parents=True, exist_ok=True)
    with log.open("w") as out, subprocess.Popen(words, cwd=folder, stdout=out,
                                                stderr=out) as process:
        try:
            if timeout:
                try:
                    resource.prlimit(process.pid, resource.RLIMIT_CPU, (timeout, timeout + 5))
                except ProcessLookupError:
                    pass  # already ended; wait() gives its status
            code = process.wait(timeout=timeout and timeout * WALL_LIMIT)
        except subprocess.TimeoutExpired:
            process.kill()
            process.wait()
            return "timed out"
    if timeout and code == -signal.SIGXCPU:
        return "timed out"
    return "passed" if code == 0 else "failed"


def run_rows(tests, known, out, jobs):
    """Builds each compile group once, in a folder of its own that later runs reuse, and
    runs the rows of each group as soon as it is built. Returns the rows that passed and
    those that failed."""
    rows, failed = [], []
    for name, words in tests:
        try:
            rows.append((name, *split_row(words)))
        except ValueError as error:
            failed.append(name)
            print(f"FAILED   {name}: {error}")
    members = {}
    for row in rows:
        members.setdefault(row[1], []).append(row)

    # A build of the top-level bench holds only the tests that its rows run. The groups with
    # the most rows are built first.
    def build(group):
        top = group[group.index("--top-module") + 1]
        key = hashlib.sha1(" ".join(group).encode()).hexdigest()[:8]
        folder = (out / "build" / f"{top}_{key}").resolve()
        names = [word.partition("=")[2] for row in members[group] for word in row[2]
                 if word.startswith("+TEST=")]
        only = [f'-GTESTS="{" ".join(sorted(set(names)))}"'] \
            if top == os.environ["TB_TOP"] and len(names) == len(members[group]) else []
        words = BUILD + ["--build-jobs", str(max(2, jobs // 2)), "--output-groups", str(jobs)]
        words += list(group) + only
        return command(words + ["-Mdir", str(folder)], Path.cwd(), folder / "build.log"), folder

    def run(row, built):
        verdict, folder = built
        data = (out / "rows" / row[0] / "coverage.dat").resolve()
        data.unlink(missing_ok=True)
        if verdict != "passed":
            return "does not build", folder / "build.log"
        verdict = command([str(folder / "sim")] + row[2] + [f"+verilator+coverage+file+{data}"],
                          data.parent, data.parent / "run.log", TIMEOUT)
        return (verdict if data.exists() else "failed"), data.parent

    verdicts = {}
    with ThreadPoolExecutor(jobs) as builds, ThreadPoolExecutor(jobs) as pool:
        started = {builds.submit(build, group): group
                   for group in sorted(members, key=lambda group: -len(members[group]))}
        for done in as_completed(started):
            for row in members[started[done]]:
                verdicts[row[0]] = pool.submit(run, row, done.result())
    ran = []
    for name, _, _ in rows:
        verdict, where = verdicts[name].result()
        if verdict == "passed":
            ran.append(name)
        else:
            failed += [] if name in known else [name]
            print(f"{'known' if name in known else 'FAILED':8s} {name}: {verdict} in "
                  f"Verilator, see {where}")
    return ran, failed


def cover_points(path):
    """Counts by cover property (its instances add up) and by covergroup bin."""
    counts = {}
    for line in Path(path).read_text(errors="replace").splitlines():
        if line.startswith("C '"):
            key, count = line[3:].rsplit("' ", 1)
            fields = dict(item.partition("\x02")[::2] for item in key.split("\x01")[1:])
            if fields.get("t") in ("user", "covergroup"):
                name = fields["o"] if fields["t"] == "user" else fields["h"]
                # One file reached by two paths (dv/tb and formal/../dv/tb) is one point
                point = (os.path.normpath(fields.get("f", "")), fields.get("l"), fields.get("n"), name)
                counts.setdefault(point, [name, 0])[1] += int(count)
    return counts.values()


def fold_info(source, target):
    """Folds the records of one file from every bench into one, and the branches of one line
    with one name into one. Verilator writes a branch list for each parameter set of a module,
    and lcov refuses two lists of one line that differ."""
    files, lines, branches = {}, {}, {}
    for line in Path(source).read_text().splitlines():
        kind, _, fields = line.partition(":")
        if kind == "SF":
            lines, branches = files.setdefault(os.path.normpath(fields), ({}, {}))
        elif kind == "DA":
            number, count = fields.split(",")[:2]
            lines[int(number)] = lines.get(int(number), 0) + int(count)
        elif kind == "BRDA":
            number, _, branch, count = fields.split(",")
            key = (int(number), branch)
            branches[key] = branches.get(key, 0) + (0 if count == "-" else int(count))
    with Path(target).open("w") as out:
        for name, (lines, branches) in files.items():
            out.write(f"SF:{name}\n" + "".join(f"DA:{number},{count}\n" for number, count in
                                               sorted(lines.items())) +
                      "".join(f"BRDA:{number},0,{branch},{count}\n" for (number, branch), count
                              in sorted(branches.items())) + "end_of_record\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    for option in ("list", "known", "lcovrc", "cover-points", "out"):
        parser.add_argument(f"--{option}", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("names", nargs="*", help="run only these rows")
    args = parser.parse_args()

    out = Path(args.out)
    tests = [test for test in read_tests(args.list) if not args.names or test[0] in args.names]
    ran, failed = run_rows(tests, read_known(args.known), out, args.jobs)
    data = [str(out / "rows" / name / "coverage.dat") for name in ran]
    if not data:
        print("FAILED   coverage: no row passed")
        return 1
    subprocess.run(["verilator_coverage", "--write", str(out / "merged.dat")] + data, check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(out / "merged.info"),
                    str(out / "merged.dat")], check=True, stdout=subprocess.DEVNULL)
    fold_info(out / "merged.info", out / "folded.info")

    # Lines and branches of rtl/ less the exclusions. A part of the list may build none of
    # the lines that an exclusion names. The command line replaces the errors that the
    # configuration ignores, so it repeats them. Verilator can also count a line as run
    # while the branch that holds it has no count (for example the late free of an ID in
    # mdl_link_ids.sv), which lcov calls inconsistent, and such a branch counts as missed.
    lcov = ["lcov", "--config-file", args.lcovrc, "--filter", "region,branch_region"]
    lcov += ["--ignore-errors", "mismatch,inconsistent" + (",unused" if args.names else "")]
    with (out / "lcov.log").open("w") as log:
        status = subprocess.run(lcov + ["-a", out / "folded.info", "-o", out / "rtl.info"],
                                stdout=log, stderr=log).returncode
    summary = ["lcov", "--rc", "branch_coverage=1", "--ignore-errors", "inconsistent", "--summary"]
    summary = subprocess.run(summary + [out / "rtl.info"], capture_output=True,
                             text=True).stdout if status == 0 else ""
    print(summary.strip())
    figures = [re.search(rf"^\s*{kind}\.*:\s*([\d.]+)%", summary, re.MULTILINE)
               for kind in ("lines", "branches")]
    if not all(figures):
        print(f"FAILED   coverage: no line and branch figures from lcov, see {out / 'lcov.log'}")
        return 1
    lines, branches = (float(figure.group(1)) for figure in figures)

    # A listed name stands for every cover property, coverpoint or bin whose dotted name
    # holds it, and is hit when each of them was
    counts = cover_points(out / "merged.dat")
    wanted = [name for name, _ in read_tests(args.cover_points)]
    missed = []
    for name in wanted:
        found = [count for point, count in counts if name in point.split(".")]
        state = "absent" if not found else "hit" if min(found) > 0 else "MISSED"
        missed += [name] if state != "hit" else []
        print(f"  {state:8s} {name} ({min(found) if found else 0})")

    verdict = (f"coverage: lines {lines:.1f}%, branches {branches:.1f}%, cover points "
               f"{len(wanted) - len(missed)} of {len(wanted)} hit, {len(ran)} of {len(tests)} "
               f"rows in the data, target {TARGET:g}%")
    if min(lines, branches) < TARGET or missed or failed:
        print(f"FAILED   {verdict}")
        return 1
    print(f"passed   {verdict}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
