#!/usr/bin/env python3
"""Runs the test list in Verilator and reports line, branch and cover-point coverage of rtl/."""

import argparse
import fnmatch
import math
import os
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

from run_tests import read_known, read_tests

VERILATOR = ["verilator", "--cc", "--exe", "--main", "--timing", "--assert",
             "--coverage-line", "--coverage-user", "-Wno-fatal", "-Wno-lint", "-Wno-style",
             "-o", "sim"]


def split_row(words):
    """Splits a row of the test list into the words of its build and of its run."""
    compile_words, run_words, params = [], [], []
    index = 0
    while index < len(words):
        word = words[index]
        key, _, value = word.partition("=")
        if word in ("-F", "-f", "--top"):
            compile_words += words[index:index + 2]
            index += 1
        elif word.startswith("-G"):
            params.append(word)
        elif key == "random_start" and value:
            run_words += ["+verilator+rand+reset+2", f"+verilator+seed+{value}"]
        elif word.startswith("+"):
            run_words.append(word)
        else:
            raise ValueError(f"no Verilator form for '{word}'")
        index += 1
    if "-F" not in compile_words and "-f" not in compile_words:
        compile_words = ["-F", os.environ["TB_LIST"]] + compile_words
    if "--top" not in compile_words:
        compile_words += ["--top", os.environ["TB_TOP"]]
    return tuple(compile_words + sorted(params)), run_words


def verilate(folder, words):
    """Writes the model of one bench and parameter set into folder and returns its
    makefile, or None."""
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    (folder / "words.txt").write_text(" ".join(words) + "\n")
    top = words[words.index("--top") + 1]
    words = ["--top-module" if word == "--top" else word for word in words]
    with (folder / "build.log").open("w") as out:
        status = subprocess.run(VERILATOR + ["-Mdir", str(folder)] + words, stdout=out,
                                stderr=subprocess.STDOUT, check=False).returncode
    return f"V{top}.mk" if status == 0 else None


def build_all(groups, folder, jobs):
    """Verilates every group, then compiles all models under one make, so that
    they share its jobs. Returns the groups that built."""
    folder.mkdir(parents=True, exist_ok=True)
    with ThreadPoolExecutor(jobs) as pool:
        makefiles = dict(zip(groups, pool.map(lambda group: verilate(groups[group], group),
                                              groups)))
    names = [groups[group].name for group in groups if makefiles[group]]
    # The bench's tests inline into one coroutine of several megabytes. At -O0
    # the models build in a third of the time they take at -Os, and the tests
    # still run in seconds, so the whole target is faster unoptimized.
    rules = "".join(f"{groups[group].name}:\n\t$(MAKE) -C {groups[group].name} -f "
                    f"{makefiles[group]} OPT_FAST=-O0 >> {groups[group].name}/build.log 2>&1\n"
                    for group in groups if makefiles[group])
    (folder / "Makefile").write_text(f".PHONY: all {' '.join(names)}\nall: {' '.join(names)}\n"
                                     + rules)
    subprocess.run(["make", "-C", str(folder), "-k", f"-j{jobs}"], stdout=subprocess.DEVNULL,
                   stderr=subprocess.DEVNULL, check=False)
    return {group for group in groups if (groups[group] / "sim").exists()}


def run_row(binary, words, folder, timeout):
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    data = folder / "coverage.dat"
    with (folder / "run.log").open("w") as out:
        try:
            status = subprocess.run([str(binary)] + words + [f"+verilator+coverage+file+{data}"],
                                    cwd=folder, stdout=out, stderr=subprocess.STDOUT,
                                    timeout=timeout, check=False).returncode
        except subprocess.TimeoutExpired:
            return "timeout"
    return "pass" if status == 0 and data.exists() else "fail"


def read_points(path):
    """Reads a coverage data file into {(file, line, column, type, name, span): count}."""
    points = defaultdict(int)
    for line in Path(path).read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        key, count = line[3:].rsplit("' ", 1)
        fields = dict(item.partition("\x02")[::2] for item in key.split("\x01")[1:])
        kind = fields.get("t", "")
        if kind == "user":
            # Parameterized copies of a module carry a suffix such as __N40_M10
            module = fields["page"].split("/", 1)[1].split("__", 1)[0]
            name = module + "." + fields.get("o", "")
        elif kind == "covergroup":
            name = fields.get("h", "")
        else:
            name = fields.get("o", "")
        span = []
        for part in fields.get("S", fields.get("l", "0")).split(","):
            start, _, end = part.partition("-")
            span.append((int(start), int(end or start)))
        span = tuple(span)
        point = (os.path.normpath(fields.get("f", "")), int(fields.get("l", 0)),
                 fields.get("n", ""), kind, name, span)
        # Instances of one module share their source points
        points[point] = max(points[point], int(count))
    return points


def read_exclusions(path):
    """Reads 'file glob[:line] | source text | reason' lines. The source text may
    hold a bar of its own, the file and the reason may not."""
    entries = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        file, _, rest = line.partition("|")
        text, _, reason = rest.rpartition("|")
        if not file.strip() or not reason.strip() or "|" not in rest:
            sys.exit(f"{path}:{number}: expected 'file | source text | reason'")
        entries.append((f"{path}:{number}", file.strip(), text.strip()))
    return entries


OPENERS = ("`ifdef", "`ifndef", "begin", "function")
TOKENS = re.compile(r"`ifn?def\b|`endif\b|\b(?:begin|end|function|endfunction)\b")


def block_end(lines, start):
    """Last line of the block that line start opens (begin, function, `ifdef or
    `ifndef), or start itself when it opens none."""
    depth = 0
    for number in range(start, len(lines) + 1):
        code = re.sub(r'"[^"]*"', "", lines[number - 1].split("//", 1)[0])
        for token in TOKENS.findall(code):
            depth += 1 if token in OPENERS else -1
            if depth <= 0:
                return number
        if depth == 0:
            return start
    return start


def excluded_points(points, entries):
    """Maps each excluded point to its entry. An entry takes the points on every
    line of the file that holds its text, everything up to the end of a block that
    such a line opens, and the lines guarded by a branch that it takes."""
    sources = {}
    excluded = {}
    found, seen = set(), set()
    for where, pattern, text in entries:
        pattern, _, pinned = pattern.partition(":")
        for file in sorted({point[0] for point in points if fnmatch.fnmatch(point[0], pattern)}):
            seen.add(where)
            if not text:
                found.add(where)
                ranges = [(0, math.inf)]
            else:
                lines = sources.setdefault(file, Path(file).read_text().splitlines())
                ranges = []
                for number, source in enumerate(lines, 1):
                    if text in source and (not pinned or number == int(pinned)):
                        found.add(where)
                        ranges.append((number, block_end(lines, number)))
                for point in points:
                    if point[0] == file and point[3] == "branch" and \
                            any(low <= point[1] <= high for low, high in ranges):
                        ranges += point[5]
            for point in points:
                if point[0] == file and any(low <= point[1] <= high for low, high in ranges):
                    excluded.setdefault(point, where)
    return excluded, [where for where, _, _ in entries if where in seen and where not in found]


def line_figures(points):
    """Per file: {line: hit}, where a line is hit when every line point over it was."""
    lines = defaultdict(dict)
    for (file, _, _, kind, _, span), count in points.items():
        if kind == "line":
            for start, end in span:
                for number in range(start, end + 1):
                    lines[file][number] = lines[file].get(number, True) and count > 0
    return lines


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def figure(hit, total):
    return f"{percent(hit, total):5.1f}% ({hit}/{total})"


def run_in_verilator(tests, known, out, args):
    """Builds each bench and parameter set once, runs every row and returns the
    names that failed and the data files of the rows that passed."""
    rows, groups, failed = [], {}, []
    for name, words in tests:
        try:
            compile_words, run_words = split_row(words)
        except ValueError as error:
            failed.append(name)
            print(f"FAILED   {name}: {error}")
            continue
        groups.setdefault(compile_words, out / "build" / str(len(groups)))
        rows.append((name, compile_words, run_words))
    built = build_all(groups, out / "build", args.jobs)
    for words, folder in groups.items():
        if words not in built:
            print(f"FAILED   build of {' '.join(words)}, see {folder}/build.log")

    def run(row):
        name, compile_words, run_words = row
        if compile_words not in built:
            return "does not build"
        return run_row(groups[compile_words] / "sim", run_words, out / "rows" / name,
                       args.timeout)

    with ThreadPoolExecutor(args.jobs) as pool:
        verdicts = list(pool.map(run, rows))
    merged = []
    for (name, _, _), verdict in zip(rows, verdicts):
        if verdict == "pass":
            merged.append(str(out / "rows" / name / "coverage.dat"))
        elif name in known:
            print(f"known    {name}: {verdict} in Verilator, {known[name]}")
        else:
            failed.append(name)
            print(f"FAILED   {name}: {verdict} in Verilator, see {out / 'rows' / name}/run.log")
    return failed, merged


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--known", default="dv/known_issues.list")
    parser.add_argument("--exclusions", default="dv/coverage_exclusions.txt")
    parser.add_argument("--cover-points", default="dv/cover_points.list")
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--rtl", default="rtl/")
    parser.add_argument("--report-only", action="store_true",
                        help="report the merged data of the last run again")
    parser.add_argument("names", nargs="*", help="run only these tests")
    args = parser.parse_args()

    for needed in (args.list, args.exclusions, args.cover_points, os.environ["TB_LIST"]):
        if not Path(needed).exists():
            print(f"FAILED   coverage: {needed} is missing")
            return 1
    out = Path(args.out).resolve()
    tests = read_tests(args.list)
    if args.names:
        tests = [test for test in tests if test[0] in args.names]
    known = read_known(args.known)
    entries = read_exclusions(args.exclusions)
    wanted = [line.split("#", 1)[0].split()[0] for line in Path(args.cover_points).read_text()
              .splitlines() if line.split("#", 1)[0].strip()]

    failed, ran = [], ""
    if not args.report_only:
        failed, merged = run_in_verilator(tests, known, out, args)
        if not merged:
            print("FAILED   coverage: no test passed")
            return 1
        ran = f", {len(merged)} of {len(tests)} tests passed in Verilator"
        subprocess.run(["verilator_coverage", "--write", str(out / "merged.dat")] + merged,
                       check=True)
        subprocess.run(["verilator_coverage", "--write-info", str(out / "coverage.info"),
                        str(out / "merged.dat")], check=True, stdout=subprocess.DEVNULL)

    # Figures over rtl/, less the exclusions
    points = read_points(out / "merged.dat")
    design = {point: count for point, count in points.items()
              if point[0].startswith(args.rtl) and point[3] in ("line", "branch")}
    excluded, unused = excluded_points(design, entries)
    if args.names:
        # A part of the list may build none of the files that an entry means
        unused = []
    kept = {point: count for point, count in design.items() if point not in excluded}
    lines = line_figures(kept)
    branches = defaultdict(lambda: [0, 0])
    for point, count in kept.items():
        if point[3] == "branch":
            branches[point[0]][0] += count > 0
            branches[point[0]][1] += 1

    report = [f"{'File':34s} {'Lines':>20s} {'Branches':>20s}"]
    for file in sorted(set(lines) | set(branches)):
        hit = sum(lines[file].values())
        report.append(f"{file:34s} {figure(hit, len(lines[file])):>20s} "
                      f"{figure(*branches[file]):>20s}")
    line_hit = sum(sum(per_file.values()) for per_file in lines.values())
    line_total = sum(len(per_file) for per_file in lines.values())
    branch_hit = sum(hit for hit, _ in branches.values())
    branch_total = sum(total for _, total in branches.values())
    report.append(f"{'Total':34s} {figure(line_hit, line_total):>20s} "
                  f"{figure(branch_hit, branch_total):>20s}")
    report.append(f"Excluded: {sum(1 for point in excluded if point[3] == 'line')} line and "
                  f"{sum(1 for point in excluded if point[3] == 'branch')} branch points "
                  f"by {len(entries)} entries of {args.exclusions}")

    # Cover points. A listed name stands for every cover property, coverpoint or
    # bin whose dotted name holds it, and is hit when each of them was.
    covers = defaultdict(int)
    for point, count in points.items():
        if point[3] in ("user", "covergroup"):
            covers[point[4]] = max(covers[point[4]], count)

    def named(cover, name):
        return f".{name}." in f".{cover}."

    report.append("Cover points:")
    missed, absent = [], 0
    for name in wanted:
        under = [count for cover, count in covers.items() if named(cover, name)]
        if not under or min(under) == 0:
            missed.append(name)
        absent += not under
        state = "absent" if not under else "hit" if min(under) else "MISSED"
        report.append(f"  {state:8s} {name} ({min(under) if under else 0})")
    for cover in sorted(covers):
        if not any(named(cover, name) for name in wanted):
            report.append(f"  {'unlisted':8s} {cover} ({covers[cover]})")

    # Uncovered points, by file and line, with their source
    gaps, sources = [], {}
    for point in sorted(kept):
        file, number, _, kind, name, span = point
        if kept[point] == 0:
            text = sources.setdefault(file, Path(file).read_text().splitlines())[number - 1].strip()
            where = ",".join(f"{start}-{end}" if end > start else f"{start}" for start, end in span)
            gaps.append(f"{file}:{where} {kind} {name}: {text}")
    (out / "uncovered.txt").write_text("\n".join(gaps) + "\n")
    (out / "excluded.txt").write_text("".join(
        f"{point[0]}:{point[1]} {point[3]} {point[4]}: {where}\n"
        for point, where in sorted(excluded.items())))
    (out / "report.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    for where in unused:
        print(f"FAILED   exclusion {where}: its text is no longer on its line or in its files")

    line_percent, branch_percent = percent(line_hit, line_total), percent(branch_hit, branch_total)
    verdict = (f"coverage: lines {line_percent:.1f}%, branches {branch_percent:.1f}%, "
               f"cover points {len(wanted) - len(missed)} of {len(wanted)} hit"
               f"{f' ({absent} not in the testbench)' if absent else ''}{ran}, "
               f"target {args.target:g}%")
    if (line_percent < args.target or branch_percent < args.target or missed or unused or
            failed):
        print(f"FAILED   {verdict}")
        return 1
    print(f"passed   {verdict}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
