#!/usr/bin/env python3
"""Runs the lines of the test list in the simulator and reports each one."""

import argparse
import os
import subprocess
import sys
from pathlib import Path


def read_tests(path):
    tests = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        if any(name == words[0] for name, _ in tests):
            sys.exit(f"{path}:{number}: test {words[0]} is listed twice")
        tests.append((words[0], words[1:]))
    return tests


def read_known(path):
    known = {}
    if path and Path(path).exists():
        for line in Path(path).read_text().splitlines():
            words = line.split("#", 1)[0].split(None, 1)
            if words:
                known[words[0]] = words[1].strip() if len(words) > 1 else ""
    return known


def simulator_words(words):
    """Translates the list's own words and adds the default bench."""
    row = []
    for word in words:
        key, _, value = word.partition("=")
        if key == "random_start" and value:
            seed, _, module = value.partition(":")
            row += os.environ["SIM_RANDOM_START_WORDS"].replace("{seed}", seed).replace(
                "{module}", module or os.environ["TOP"]).split()
        else:
            row.append(word)
    if "-F" not in row and "-f" not in row:
        row = ["-F", os.environ["TB_LIST"]] + row
    if "--top" not in row:
        row += ["--top", os.environ["TB_TOP"]]
    return row


def run_batch(rows, out, jobs, root="."):
    """Runs one simulation a row; returns pass, fail or timeout for each."""
    if not rows:
        return []
    out = Path(out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    lanes = out / "rows.txt"
    lanes.write_text("".join(" ".join(row) + "\n" for row in rows))
    env = dict(os.environ, ROWS=str(lanes), OUT=str(out / "sim"), SIM_JOBS=str(jobs))
    subprocess.run(os.environ["SIM_BATCH"], shell=True, cwd=root, env=env, check=False)
    verdicts = ["missing"] * len(rows)
    results = out / "sim" / "results.txt"
    if results.exists():
        for line in results.read_text().splitlines():
            index, verdict = line.split()
            if int(index) < len(rows):
                verdicts[int(index)] = verdict
    return verdicts


def tail(folder, lines=12):
    text = []
    for name in ("stdout", "stderr"):
        path = folder / name
        if path.exists():
            text += path.read_text(errors="replace").splitlines()
    return text[-lines:]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default="dv/tests.list")
    parser.add_argument("--known", default="dv/known_issues.list")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("names", nargs="*", help="run only these tests")
    args = parser.parse_args()

    for needed in (args.list, os.environ["TB_LIST"]):
        if not Path(needed).exists():
            print(f"{needed} is missing")
            print("0 passed, 1 failed")
            return 1

    tests = read_tests(args.list)
    if args.names:
        unknown = set(args.names) - {name for name, _ in tests}
        if unknown:
            sys.exit(f"not in {args.list}: {' '.join(sorted(unknown))}")
        tests = [test for test in tests if test[0] in args.names]
    known = read_known(args.known)

    out = Path(args.out)
    verdicts = run_batch([simulator_words(words) for _, words in tests], out, args.jobs)

    passed = failed = known_failed = 0
    for index, ((name, _), verdict) in enumerate(zip(tests, verdicts)):
        folder = out / "sim" / "rows" / str(index)
        link = out / name
        if link.is_symlink():
            link.unlink()
        if folder.exists():
            link.symlink_to(Path("sim") / "rows" / str(index))
        if verdict == "pass":
            passed += 1
            note = "  (listed as a known issue, now passes)" if name in known else ""
            print(f"passed   {name}{note}")
            continue
        if name in known:
            known_failed += 1
            print(f"known    {name}: {verdict}, {known[name]}")
            continue
        failed += 1
        print(f"FAILED   {name}: {verdict}, see {link}")
        for line in tail(folder):
            print(f"    {line}")

    if known_failed:
        print(f"Known issues: {known_failed} listed tests still fail")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
