#!/usr/bin/env python3
"""Draws RTL lines with shuf and gives each one fault from a fixed list."""

import argparse
import hashlib
import re
import subprocess
import sys
from pathlib import Path

HEADER = """\
# Deliberate test bugs. Each row is one fault that is applied to a copy of
# rtl/ under build/ and never to the design, to show that its test fails.
# test: a row of dv/tests.list, or a proof of formal/Makefile, killed by a counterexample.
# status: pending until the unit's own tests pass, then joined (run in CI).
# A waived or equivalent row gives its reason after a colon. A survived row is
# not run in CI and stands in the README's known issues until a test catches it.
"""
COLUMNS = ["file", "line", "old", "new", "test", "status"]
OPERATORS = ["invert", "equality", "constant", "and_or", "drop_term", "stuck_bit"]
SEED = b"meadowlands-l1d mutants"

# Test names that exercise a unit whose name they do not carry
TOPICS = {"arr": "hit", "pipe": "hit", "csr": "apb", "snp": "snoop", "wb": "evict", "victim": "evict",
          "ufill": "adopt", "link": "id_limit", "ras": "error", "secded": "ecc", "pf": "fill_stream"}

IF_LINE = re.compile(r"^(?:end\s+else\s+if|else\s+if|if)\s*\(")
ASSIGN_LINE = re.compile(r"^(assign\s+)?([A-Za-z_][\w.\[\]:+\-' ]*?)\s*(<=|=)\s*(.+);$")
BOOLEAN = re.compile(r"==|!=|&&|\|\||(?<![<>=!])[<>](?!=)|<=|>=|!(?!=)")
DECLARATION = re.compile(r"^(logic|bit|int|integer|wire|reg|localparam|parameter|genvar|typedef|for)\b")
CONSTANT_FUNCTION = re.compile(r"^function\s+automatic\s.*\(\s*(int|integer)\b[^,]*(,\s*(int|integer)\b[^,]*)*\)\s*;")
CONSTANT = re.compile(r"\b(\d+)'([bdh])([0-9a-fA-F_]+)\b|(?<!['\w])(\d+)(?!['\w])")


def matching_paren(text, start):
    depth = 0
    for index in range(start, len(text)):
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        if depth == 0:
            return index
    return -1


def split_line(code):
    """Returns (prefix, expression, suffix, kind) of an if or assignment."""
    if IF_LINE.match(code):
        start = code.index("(")
        end = matching_paren(code, start)
        if end > 0:
            return code[: start + 1], code[start + 1 : end], code[end:], "condition"
    match = ASSIGN_LINE.match(code)
    if match and not DECLARATION.match(code):
        start = match.start(4)
        return code[:start], match.group(4), ";", "assignment"
    return None


def top_level_split(expression, operator):
    parts, depth, last, index = [], 0, 0, 0
    while index < len(expression):
        char = expression[index]
        depth += {"(": 1, ")": -1, "{": 1, "}": -1, "[": 1, "]": -1}.get(char, 0)
        if depth == 0 and expression.startswith(operator, index):
            before = expression[index - 1] if index else ""
            after = expression[index + len(operator) : index + len(operator) + 1]
            single = len(operator) == 1 and (before in "&|^~" or after in "&|=")
            if index and not single:
                parts.append(expression[last:index])
                last = index + len(operator)
                index = last
                continue
        index += 1
    parts.append(expression[last:])
    return parts


def bumped(match):
    if match.group(4):
        return str(int(match.group(4)) + 1)
    width, base, digits = int(match.group(1)), match.group(2), match.group(3).replace("_", "")
    radix = {"b": 2, "d": 10, "h": 16}[base]
    value = int(digits, radix) + 1
    if value >= 1 << width:
        value -= 2
    text = {"b": format(value, "b"), "d": str(value), "h": format(value, "x")}[base]
    return f"{width}'{base}{text}"


def mutate(operator, expression, kind, uses):
    """Returns the faulty expression, or None where the operator does not apply."""
    if operator == "invert":
        choice = top_level_split(expression, "?")
        if len(choice) > 1:
            return f"!({choice[0].strip()}) ? " + "?".join(choice[1:]).lstrip()
        if kind == "condition" or BOOLEAN.search(expression):
            return f"!({expression})"
    elif operator == "equality":
        match = re.search(r"(?<![=!<>])(==|!=)(?!=)", expression)
        if match:
            swap = "!=" if match.group(1) == "==" else "=="
            return expression[: match.start()] + swap + expression[match.end() :]
    elif operator == "constant":
        for match in CONSTANT.finditer(expression):
            depth = expression.count("[", 0, match.start()) - expression.count("]", 0, match.start())
            if depth == 0:
                return expression[: match.start()] + bumped(match) + expression[match.end() :]
    elif operator == "and_or":
        for old, new in (("&&", "||"), ("||", "&&")):
            if old in expression:
                return expression.replace(old, new, 1)
    elif operator == "drop_term":
        if "?" in expression:
            return None
        for symbol in ("||", "&&", "|", "^", "&", "+"):
            parts = top_level_split(expression, symbol)
            if len(parts) > 1 and all(part.strip() for part in parts):
                return symbol.join(parts[:-1]).rstrip()
    elif operator == "stuck_bit":
        if kind == "condition":
            return "1'b1" if uses % 2 else "1'b0"
        return f"({expression}) | 1'b1"
    return None


def candidates(files):
    """Lines that carry a whole if condition or assignment, outside assertions."""
    control, data = [], []
    for path in files:
        skip_depth, elaboration = 0, False
        for number, line in enumerate(path.read_text().splitlines(), 1):
            code = line.split("//", 1)[0].strip()
            # A function of integers alone sizes things at elaboration and holds no logic
            if CONSTANT_FUNCTION.match(code):
                elaboration = True
            elif code.startswith("endfunction"):
                elaboration = False
            if elaboration:
                continue
            if re.match(r"`ifn?def\s+SYNTHESIS", code) or (skip_depth and code.startswith("`if")):
                skip_depth += 1
            elif skip_depth and code.startswith("`endif"):
                skip_depth -= 1
                continue
            if skip_depth or not code or "`" in code or "$" in code:
                continue
            parts = split_line(code)
            if not parts:
                continue
            # Conditions on parameters alone choose generate branches
            if parts[3] == "condition" and not re.search(r"\b[a-z]\w*", parts[1]):
                continue
            if parts[3] == "condition" and "rst_ni" in parts[1]:
                continue
            # A lone named constant is mostly a state or enum, which no operator fits
            if re.fullmatch(r"[A-Z][A-Z0-9_]*", parts[1].strip()):
                continue
            target = control if parts[3] == "condition" or BOOLEAN.search(parts[1]) else data
            target.append(f"{path}:{number}")
    return control, data


def shuffled(items, count, workdir):
    source = workdir / "random_source"
    source.write_bytes(b"".join(hashlib.sha256(SEED + bytes([i % 256, i // 256])).digest() for i in range(32768)))
    listing = workdir / "lines.txt"
    listing.write_text("".join(item + "\n" for item in items))
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}", str(listing)],
                            check=True, capture_output=True, text=True)
    return result.stdout.split()


def instances(source):
    return set(re.findall(r"^\s*(mdl_\w+)\s+(?:#\s*\(|\w+\s*\()", source.read_text(), re.M))


def bench_modules(tests, rtl):
    """The RTL modules under each unit bench's top, by their instances."""
    reach = {}
    for name, words in tests:
        if "--top" not in words or not any(word.startswith("dv/unit/") for word in words):
            continue
        top = words[words.index("--top") + 1]
        found, todo = set(), [next(Path("dv/unit").glob(f"*/{top}.sv"))]
        while todo:
            for module in instances(todo.pop()) - found:
                found.add(module)
                if (rtl / f"{module}.sv").exists():
                    todo.append(rtl / f"{module}.sv")
        reach[name] = found
    return reach


def pick_test(path, tests, reach):
    """The first unit bench row that holds the module, else a test on its topic."""
    held = [name for name, modules in reach.items() if path.stem in modules]
    if held:
        return held[0]
    unit = path.stem.removeprefix("mdl_")
    keys = [unit, unit.split("_")[0]]
    keys += [TOPICS[key] for key in keys if key in TOPICS]
    for key in keys:
        for name, words in tests:
            if any(f"/{key}/" in word for word in words):
                return name
        for name, _ in tests:
            if key in name:
                return name
    return next((name for name, _ in tests if name.startswith("random")), tests[0][0])


def follow(table):
    """Moves each row whose old text is not at its line to the nearest line that holds it."""
    text, moved, lost = table.read_text().splitlines(), 0, []
    for index, line in enumerate(text):
        row = line.split("\t")
        if line.startswith("#") or row[0] == "file" or len(row) < 6:
            continue
        lines = [code.strip() for code in Path(row[0]).read_text().splitlines()]
        number = int(row[1])
        if number <= len(lines) and lines[number - 1] == row[2]:
            continue
        places = sorted((abs(place - number), place) for place, code in enumerate(lines, 1) if code == row[2])
        if not places or (len(places) > 1 and places[0][0] == places[1][0]):
            lost.append(f"{row[0]}:{row[1]}")
            continue
        row[1] = str(places[0][1])
        text[index] = "\t".join(row)
        moved += 1
    table.write_text("".join(line + "\n" for line in text))
    print(f"{moved} rows moved" + (f", no single line for {' '.join(lost)}" if lost else ""))
    return 1 if lost else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants.tsv")
    parser.add_argument("--tests", default="dv/tests.list")
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--add", action="store_true", help="add rows to an existing table")
    parser.add_argument("--min-per-file", type=int, default=0,
                        help="first draw rows in every file that holds fewer, then the rest of --count")
    parser.add_argument("--exclude", action="append", default=[], help="an RTL file to leave out")
    parser.add_argument("--follow", action="store_true",
                        help="move rows whose text has left its line to the nearest line with that text")
    parser.add_argument("--workdir", default="build/mutants/draw")
    parser.add_argument("--files", nargs="+", help="draw only from these RTL files")
    args = parser.parse_args()

    if args.follow:
        return follow(Path(args.table))

    table = Path(args.table)
    if table.exists() and not args.add:
        sys.exit(f"{table} exists: the draw is made once, and later draws only add rows (--add)")
    old_rows = []
    if table.exists():
        old_rows = [line.split("\t") for line in table.read_text().splitlines()
                    if line and not line.startswith("#")][1:]
    taken = {(row[0], row[2]) for row in old_rows}

    tests = []
    for line in Path(args.tests).read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if words:
            tests.append((words[0], words[1:]))

    excluded = {Path(name) for name in args.exclude}
    files = sorted(path for path in Path(args.rtl).glob("mdl_*.sv") if path not in excluded)
    if args.files:
        wanted = {Path(name).resolve() for name in args.files}
        files = [path for path in files if path.resolve() in wanted]
        if len(files) != len(wanted):
            sys.exit("--files names an RTL file that is not in the draw")
    control, data = candidates(files)
    lines = {}
    for item in control + data:
        path, number = item.rsplit(":", 1)
        lines[item] = Path(path).read_text().splitlines()[int(number) - 1]
    control = [item for item in control if (item.rsplit(":", 1)[0], lines[item].strip()) not in taken]
    data = [item for item in data if (item.rsplit(":", 1)[0], lines[item].strip()) not in taken]

    workdir = Path(args.workdir)
    workdir.mkdir(parents=True, exist_ok=True)

    # Files short of the minimum first, taking control and data lines in turn over the
    # whole draw, then the rest from every file, so that half the draw is control
    drawn, kinds = [], {"control": control, "data": data}
    held = {path: sum(row[0] == str(path) for row in old_rows) for path in files}
    picked = {"control": 0, "data": 0}
    for path in files:
        mine = {kind: shuffled([item for item in items if item.startswith(f"{path}:")], 10**6, workdir)
                for kind, items in kinds.items()}
        for _ in range(max(0, args.min_per_file - held[path])):
            order = sorted(kinds, key=lambda kind: (picked[kind], kind != "control"))
            kind = next((kind for kind in order if mine[kind]), None)
            if kind:
                drawn.append(mine[kind].pop(0))
                picked[kind] += 1
    rest = max(0, args.count - len(drawn))
    half = min(max(0, args.count // 2 - picked["control"]), rest)
    drawn += shuffled([item for item in control if item not in drawn], half, workdir)
    drawn += shuffled([item for item in data if item not in drawn], rest - half, workdir)

    reach = bench_modules(tests, Path(args.rtl))
    uses = {operator: 0 for operator in OPERATORS}
    rows = []
    for item in drawn:
        path, number = item.rsplit(":", 1)
        text = lines[item]
        code, _, comment = text.partition("//")
        prefix, expression, suffix, kind = split_line(code.strip())
        for operator in sorted(OPERATORS, key=lambda name: (uses[name], OPERATORS.index(name))):
            faulty = mutate(operator, expression, kind, uses[operator])
            if faulty is not None and faulty != expression:
                uses[operator] += 1
                new = prefix + faulty + suffix
                rows.append([path, number, text.strip(), new, pick_test(Path(path), tests, reach), "pending"])
                break

    body = "".join("\t".join(row) + "\n" for row in rows)
    if old_rows:
        table.write_text(table.read_text() + body)
    else:
        table.write_text(HEADER + "\t".join(COLUMNS) + "\n" + body)
    print(f"{len(rows)} rows written to {table}: " + ", ".join(f"{name} {count}" for name, count in uses.items()))
    return 0


if __name__ == "__main__":
    sys.exit(main())
