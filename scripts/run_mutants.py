#!/usr/bin/env python3
"""Applies each mutant to a copy of the design and runs the test that should catch it."""

import argparse
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

from run_tests import read_tests, run_batch, simulator_words

COPIED = ("rtl", "dv", "formal")
PROOF_ROW = re.compile(r"^\s*(\w+):\d+:\w+:\w*\s*\\?$")


def read_proofs(makefile):
    """Job names of the proofs that the formal Makefile lists."""
    return {match.group(1) for line in Path(makefile).read_text().splitlines()
            if (match := PROOF_ROW.match(line))}


def run_proof(job, root, build):
    """Runs one formal job of root/formal; returns pass, fail (a counterexample), or why not."""
    build = Path(build).resolve()
    shutil.rmtree(build, ignore_errors=True)
    subprocess.run(["make", "--no-print-directory", "-C", str(Path(root) / "formal"), job,
                    f"FORMAL_BUILD={build}"], capture_output=True, text=True, check=False)
    verdict = build / f"{job}.verdict"
    log = build / f"{job}.log"
    if not verdict.exists() or not log.exists():
        return "no verdict"
    verdict = verdict.read_text().strip()
    if verdict == "pass":
        return "pass"
    if verdict == "timeout":
        return "timeout"
    # Only a counterexample counts; an error or an undecided induction is no verdict
    return "fail" if "DONE (FAIL" in log.read_text(errors="replace") else "no verdict"


def read_table(path):
    lines = [line for line in Path(path).read_text().splitlines() if line and not line.startswith("#")]
    columns = lines[0].split("\t")
    return [dict(zip(columns, line.split("\t"))) for line in lines[1:]]


def apply_mutant(copy, row):
    """Writes the row's new text over its line in the copy; False if the line is gone."""
    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        return False
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return True


def run_mutant(index, row, words, out):
    """Returns killed, survived, timeout, does not build, line gone or no verdict."""
    copy = out / f"m{index:02d}"
    shutil.rmtree(copy, ignore_errors=True)
    for folder in COPIED:
        shutil.copytree(folder, copy / folder)

    if not apply_mutant(copy, row):
        return "line gone"

    # A row that names a formal proof is killed by a counterexample on the mutated copy
    if words is None:
        verdict = run_proof(row["test"], copy, copy / "formal_build")
        return {"pass": "survived", "fail": "killed"}.get(verdict, verdict)

    env = dict(os.environ, WORDS=" ".join(words))
    build = subprocess.run(os.environ["SIM_CHECK"], shell=True, cwd=copy, env=env,
                           capture_output=True, text=True, check=False)
    (copy / "build.log").write_text(build.stdout + build.stderr)
    if build.returncode != 0:
        return "does not build"

    # The bench's own cycle watchdog fails the run; a wall-clock time-out does not count
    verdict = run_batch([words], copy / "run", 1, root=copy)[0]
    return {"pass": "survived", "fail": "killed"}.get(verdict, verdict)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants.tsv")
    parser.add_argument("--tests", default="dv/tests.list")
    parser.add_argument("--proofs", default="formal/Makefile")
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--all", action="store_true", help="also run rows that have not joined")
    args = parser.parse_args()

    for needed in (args.table, args.tests, args.proofs):
        if not Path(needed).exists():
            print(f"{needed} is missing")
            print("0 passed, 1 failed")
            return 1

    rows = read_table(args.table)
    tests = dict(read_tests(args.tests))
    proofs = read_proofs(args.proofs)
    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)

    chosen, reasons = [], {}
    for index, row in enumerate(rows, 1):
        status = row["status"]
        if status.startswith(("waived", "equivalent")):
            reasons[index] = status
        elif status == "joined" or args.all:
            chosen.append(index)

    # Each test and proof must pass on the unchanged design first
    names = sorted({rows[index - 1]["test"] for index in chosen})
    missing = [name for name in names if name not in tests and name not in proofs]
    jobs = sorted(name for name in names if name in proofs and name not in tests)
    names = [name for name in names if name in tests]
    clean = dict(zip(names, run_batch([simulator_words(tests[name]) for name in names],
                                      out / "clean", args.jobs)))
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        clean.update(zip(jobs, pool.map(
            lambda job: run_proof(job, ".", out / "clean_formal" / job), jobs)))
    for name in missing:
        clean[name] = "not in the test list or the formal proofs"

    def verdict(index):
        row = rows[index - 1]
        if clean[row["test"]] != "pass":
            return f"test {row['test']} fails on the unchanged design ({clean[row['test']]})"
        words = simulator_words(tests[row["test"]]) if row["test"] in tests else None
        return run_mutant(index, row, words, out)

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = dict(zip(chosen, pool.map(verdict, chosen)))

    passed = failed = 0
    report = ["id\tfile\tline\ttest\tresult"]
    for index, row in enumerate(rows, 1):
        place = f"m{index:02d} {row['file']}:{row['line']} ({row['test']})"
        if index in reasons:
            kind = reasons[index].split(":", 1)[0]
            print(f"{kind:<8} {place}: {reasons[index].split(':', 1)[-1].strip()}")
            result = reasons[index]
        elif index in results:
            result = results[index]
            if result == "killed":
                passed += 1
                print(f"killed   {place}")
            else:
                failed += 1
                print(f"FAILED   {place}: {result}")
        else:
            result = "not run, " + row["status"]
        report.append(f"m{index:02d}\t{row['file']}\t{row['line']}\t{row['test']}\t{result}")
    (out / "results.tsv").write_text("\n".join(report) + "\n")

    kinds = [reason.split(":", 1)[0] for reason in reasons.values()]
    print(f"{len(rows)} rows: {passed} killed, {kinds.count('equivalent')} equivalent "
          f"(make mutant-proofs), {kinds.count('waived')} waived, {failed} not killed, "
          f"{len(rows) - len(reasons) - len(results)} not run")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
