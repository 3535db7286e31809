#!/usr/bin/env python3
"""Runs the test list in Verilator and checks line, branch and cover-point coverage of rtl/."""

import argparse
import hashlib
import os
import re
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

from run_tests import read_known, read_tests

# The testbench inlines its tests into one large coroutine, which builds far
# faster unoptimized and still runs each test in seconds
BUILD = ["verilator", "--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
         "-Wno-fatal", "-Wno-lint", "-Wno-style", "--build-jobs", "2", "-MAKEFLAGS", "OPT_FAST=-O0",
         "-o", "sim"]

# The simulator's random-start words, with {} for the seed and then the option
# that names a module. Verilator randomizes the state of every module instead.
START = os.environ["SIM_RANDOM_START_WORDS"].split()
START_SEED = re.compile(re.escape(START[0]).replace(r"\{\}", r"(\d+)"))


def split_row(words):
    """Splits a row of the test list into the words of its build and of its run."""
    build, run, rest = [], [], iter(words)
    for word in rest:
        seed = START_SEED.fullmatch(word) or re.fullmatch(r"random_start=(\d+)", word)
        if word in ("-F", "-f", "--top"):
            build += ["--top-module" if word == "--top" else word, next(rest)]
        elif word == START[1]:
            next(rest)
        elif seed:
            run += ["+verilator+rand+reset+2", f"+verilator+seed+{seed.group(1)}"]
        elif word.startswith("-G"):
            build.append(word)
        elif word.startswith("+"):
            run.append(word)
        else:
            raise ValueError(f"no Verilator form for '{word}'")
    if "-F" not in build and "-f" not in build:
        build = ["-F", os.environ["TB_LIST"]] + build
    if "--top-module" not in build:
        build += ["--top-module", os.environ["TB_TOP"]]
    return tuple(build), run


def command(words, folder, log, timeout=None):
    """Runs words in folder with their output in log; returns passed, failed or timed out."""
    log.parent.mkdir(parents=True, exist_ok=True)
    with log.open("w") as out:
        try:
            status = subprocess.run(words, cwd=folder, stdout=out, stderr=subprocess.STDOUT,
                                    timeout=timeout, check=False).returncode
        except subprocess.TimeoutExpired:
            return "timed out"
    return "passed" if status == 0 else "failed"


def run_rows(tests, known, out, jobs, timeout):
    """Builds each compile group once, runs every row and returns the failed rows and the
    coverage files of the rows that passed."""
    rows, failed = [], []
    for name, words in tests:
        try:
            rows.append((name, *split_row(words)))
        except ValueError as error:
            failed.append(name)
            print(f"FAILED   {name}: {error}")
    # A group keeps its folder from run to run, so that a rebuild can reuse it
    groups = {build: out / "build" / (build[build.index("--top-module") + 1] + "_" +
                                      hashlib.sha1(" ".join(build).encode()).hexdigest()[:8])
              for build in dict.fromkeys(row[1] for row in rows)}

    # Rows start as soon as their group is built
    builds = ThreadPoolExecutor(jobs)
    built = {build: builds.submit(command, BUILD + list(build) + ["-Mdir", str(folder.resolve())],
                                  Path.cwd(), folder / "build.log")
             for build, folder in groups.items()}

    def run(row):
        name, build, words = row
        data = (out / "rows" / name / "coverage.dat").resolve()
        data.parent.mkdir(parents=True, exist_ok=True)
        data.unlink(missing_ok=True)
        if built[build].result() != "passed":
            return "does not build", data
        verdict = command([str((groups[build] / "sim").resolve())] + words +
                          [f"+verilator+coverage+file+{data}"], data.parent, data.parent / "run.log",
                          timeout)
        return (verdict if data.exists() else "failed"), data

    merged = []
    with ThreadPoolExecutor(jobs) as pool:
        for (name, build, _), (verdict, data) in zip(rows, pool.map(run, rows)):
            if verdict == "passed":
                merged.append(str(data))
            elif name in known:
                print(f"known    {name}: {verdict} in Verilator and left out, {known[name]}")
            else:
                failed.append(name)
                where = groups[build] / "build.log" if verdict == "does not build" else data.parent
                print(f"FAILED   {name}: {verdict} in Verilator, see {where}")
    builds.shutdown()
    return failed, merged


def cover_points(path):
    """Counts of the cover properties and covergroup bins in a coverage file, by point.
    The instances of one cover property add up."""
    counts = {}
    for line in Path(path).read_text(errors="replace").splitlines():
        if line.startswith("C '"):
            key, count = line[3:].rsplit("' ", 1)
            fields = dict(item.partition("\x02")[::2] for item in key.split("\x01")[1:])
            if fields.get("t") == "user":
                point, name = (fields["f"], fields["l"], fields.get("n"), fields["o"]), fields["o"]
            elif fields.get("t") == "covergroup":
                point = name = fields["h"]
            else:
                continue
            counts.setdefault(point, [name, 0])[1] += int(count)
    return counts.values()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--known", default="dv/known_issues.list")
    parser.add_argument("--lcovrc", default="dv/coverage.lcovrc")
    parser.add_argument("--cover-points", default="dv/cover_points.list")
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("names", nargs="*", help="run only these rows")
    args = parser.parse_args()

    out = Path(args.out)
    tests = [test for test in read_tests(args.list) if not args.names or test[0] in args.names]
    failed, merged = run_rows(tests, read_known(args.known), out, args.jobs, args.timeout)
    if not merged:
        print("FAILED   coverage: no row passed")
        return 1
    subprocess.run(["verilator_coverage", "--write", str(out / "merged.dat")] + merged, check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(out / "merged.info"),
                    str(out / "merged.dat")], check=True, stdout=subprocess.DEVNULL)

    # Line and branch figures of rtl/, less the exclusions of the lcov configuration. A
    # part of the list may build none of the lines that an exclusion names.
    lcov = ["lcov", "--config-file", args.lcovrc, "--filter", "region,branch_region"]
    lcov += ["--ignore-errors", "unused"] if args.names else []
    filtered = subprocess.run(lcov + ["--add-tracefile", str(out / "merged.info"),
                                      "--output-file", str(out / "rtl.info")],
                              capture_output=True, text=True, check=False)
    (out / "lcov.log").write_text(filtered.stdout + filtered.stderr)
    summary = subprocess.run(["lcov", "--rc", "branch_coverage=1", "--summary",
                              str(out / "rtl.info")], capture_output=True, text=True,
                             check=False).stdout
    if filtered.returncode != 0:
        print(f"FAILED   coverage: lcov stopped, see {out / 'lcov.log'}")
        return 1
    print(summary.strip())
    figures = {}
    for kind in ("lines", "branches"):
        found = re.search(rf"^\s*{kind}\.*:\s*([\d.]+)%", summary, re.MULTILINE)
        if not found:
            print(f"FAILED   coverage: no {kind} figure in the lcov summary")
            return 1
        figures[kind] = float(found.group(1))

    # Cover points: a listed name stands for every cover property, coverpoint or bin whose
    # dotted name holds it, and is hit when each of them was
    counts = cover_points(out / "merged.dat")
    wanted = [line.split("#", 1)[0].strip() for line in Path(args.cover_points).read_text()
              .splitlines() if line.split("#", 1)[0].strip()]
    missed = []
    for name in wanted:
        found = [count for point, count in counts if name in point.split(".")]
        state = "absent" if not found else "hit" if min(found) > 0 else "MISSED"
        missed += [name] if state != "hit" else []
        print(f"  {state:8s} {name} {found}")

    verdict = (f"coverage: lines {figures['lines']:.1f}%, branches {figures['branches']:.1f}%, "
               f"cover points {len(wanted) - len(missed)} of {len(wanted)} hit, "
               f"{len(merged)} of {len(tests)} rows ran, target {args.target:g}%")
    if min(figures.values()) < args.target or missed or failed:
        print(f"FAILED   {verdict}")
        return 1
    print(f"passed   {verdict}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
