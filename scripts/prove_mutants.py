#!/usr/bin/env python3
"""Proves each mutant marked equivalent equal to the unchanged module, by Yosys's equiv passes
or, where the module has a miter in formal/mutants, by SymbiYosys under that miter's rules.
A module whose input rule is asserted by its user is proved by the equiv passes inside the
harness formal/mutants/MODULE_rules.sv, which takes that rule as an assumption."""

import argparse
import re
import shutil
import subprocess
import sys
from pathlib import Path

from run_mutants import apply_mutant, read_table

# The changed module against the unchanged one, flattened, with its registers matched by name.
# The changed signal itself differs by design, so an internal one is left out of the matching
# and every port and register is still compared. A changed _d signal also feeds its _q
# register, which is split into bits so that only the bits that differ are left out; their
# readers are then compared one cycle back, where both sides read matched signals. The
# RAM macros stay boxes, compared at their pins as in synthesis.
SCRIPT = """\
read_slang -D SYNTHESIS -F {gold}/mdl_l1d.f {harness}{boxes}--top {module}
proc; flatten; {memory}async2sync; {split}opt_clean; rename {module} gold; design -stash gold
read_slang -D SYNTHESIS -F {gate}/mdl_l1d.f {harness}{boxes}--top {module}
proc; flatten; {memory}async2sync; {split}opt_clean; rename {module} gate
design -copy-from gold -as gold gold
equiv_make -blacklist {blacklist} gold gate equiv
hierarchy -top equiv
{passes}
"""

SEARCH = "equiv_simple\nequiv_status"
PROOF = "equiv_simple -seq 2{assumes}\nequiv_induct -seq 2{assumes}\nequiv_status -assert"

# A harness holds the module as its user instantiates it, with the user's assertion on the
# module's inputs written as an assume, which the passes then take as given. Its memories
# are mapped to flops, so that every row is matched by name like a register.
HARNESS_NAMES = """\
read_slang -D SYNTHESIS -F {rtl}/mdl_l1d.f {harness} --top {module}
proc; flatten
tee -q -o {names} select -list {patterns}
"""

# A module whose inputs follow a rule that it asserts, and that the fault depends on, is proved
# in formal/mutants/MODULE.sv instead: the unchanged module and the mutated one, renamed
# MODULE_mutant, on the same inputs under that rule, with every output compared. Only the
# miter's own assertion is kept, and a model without it is no proof.
MITER_DEPTH = 3
MITER_BOUND = 900
MITER = """\
[options]
mode prove
depth {depth}

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -F rtl/mdl_l1d.f mutant.sv miter.sv --top {module}_miter
prep -top {module}_miter
chformal -assert -remove {module} {module}_mutant

[files]
rtl/ {rtl}/
mutant.sv {work}/mutant.sv
miter.sv {miter}
"""


def run_yosys(work, name, module, register, blacklist, passes, harness=None):
    script = work / f"{name}.ys"
    (work / f"{name}.blacklist").write_text("".join(entry + "\n" for entry in blacklist))
    script.write_text(SCRIPT.format(gold=Path("rtl").resolve(), gate=(work / "rtl").resolve(),
                                    module=module,
                                    harness=f"{harness.resolve()} " if harness else "",
                                    boxes="".join(f"--blackboxed-module {macro.stem} "
                                                  for macro in sorted(Path("rtl/macros").glob("*.sv"))),
                                    memory="memory_map; " if harness else "",
                                    split=f"splitnets -ports w:{register}; " if register else "",
                                    blacklist=work / f"{name}.blacklist", passes=passes))
    log = work / f"{name}.log"
    run = subprocess.run(["yosys", "-q", "-l", str(log), str(script)],
                         capture_output=True, text=True, check=False)
    return run.returncode == 0, log


def prove_miter(work, module, miter):
    source = (work / "rtl" / f"{module}.sv").read_text()
    renamed = re.sub(rf"^module {module}$", f"module {module}_mutant", source, flags=re.M)
    if renamed == source:
        return f"no module {module} to rename"
    (work / "mutant.sv").write_text(renamed)
    (work / "miter.sby").write_text(MITER.format(depth=MITER_DEPTH, module=module,
                                                 rtl=Path("rtl").resolve(), work=work,
                                                 miter=miter.resolve()))
    try:
        run = subprocess.run(["sby", "-f", "-d", str(work / "sby"), str(work / "miter.sby")],
                             capture_output=True, text=True, check=False, timeout=MITER_BOUND)
    except subprocess.TimeoutExpired:
        return f"not proved in {MITER_BOUND} s"
    (work / "sby.log").write_text(run.stdout + run.stderr)
    prep = work / "sby" / "model" / "design_prep.il"
    if not prep.exists() or not re.search(r"cell \$(assert|check) ", prep.read_text()):
        return f"no assertion in the miter, see {work / 'sby.log'}"
    if run.returncode != 0 or "DONE (PASS" not in run.stdout:
        return f"not proved, see {work / 'sby.log'}"
    return "proved"


def prove(index, row, out):
    work = out / f"m{index:02d}"
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree("rtl", work / "rtl")
    if not apply_mutant(work, row):
        return "line gone"

    module = Path(row["file"]).stem
    miter = Path("formal") / "mutants" / f"{module}.sv"
    if miter.exists():
        return prove_miter(work, module, miter)
    changed = re.split("<?=", row["old"])[0].replace("assign", "").split("[")[0].split(".")[0].strip()
    blacklist = [] if changed.endswith("_o") else [changed]
    register = changed[:-2] + "_q" if changed.endswith("_d") else ""

    rules = Path("formal") / "mutants" / f"{module}_rules.sv"
    if rules.exists():
        if register:
            return "a harness proof takes no register rows"
        names = harness_names(work, f"{module}_rules", rules, changed)
        if not names:
            return f"no signal {changed} in the harness {rules}"
        proved, log = run_yosys(work, "equiv", f"{module}_rules", "", names,
                                PROOF.format(assumes=" -set-assumes"), rules)
        return "proved" if proved else f"not proved, see {log}"

    # The register bits that a first pass cannot prove equal are the ones the fault changes
    if register:
        ran, log = run_yosys(work, "search", module, register, blacklist, SEARCH)
        if not ran:
            return f"not proved, see {log}"
        unproven = re.findall(r"Unproven \$equiv .* \\(" + re.escape(register) + r"\[\d+\])_gold",
                              log.read_text())
        blacklist += sorted(set(unproven))

    proved, log = run_yosys(work, "equiv", module, register, blacklist, PROOF.format(assumes=""))
    return "proved" if proved else f"not proved, see {log}"


def harness_names(work, top, harness, changed):
    """Flattened names of the changed signal inside the harness, which differ by design."""
    names = work / "names.txt"
    script = work / "names.ys"
    script.write_text(HARNESS_NAMES.format(rtl=Path("rtl").resolve(), harness=harness.resolve(),
                                        module=top, names=names,
                                        patterns=f"w:{changed} w:*.{changed}"))
    run = subprocess.run(["yosys", "-q", "-l", str(work / "names.log"), str(script)],
                         capture_output=True, text=True, check=False)
    if run.returncode != 0 or not names.exists():
        return []
    return [line.split("/", 1)[1] for line in names.read_text().splitlines() if "/" in line]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants.tsv")
    parser.add_argument("--out", default="build/mutant_proofs")
    args = parser.parse_args()

    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    rows = read_table(args.table)
    passed = failed = 0
    for index, row in enumerate(rows, 1):
        if not row["status"].startswith("equivalent"):
            continue
        result = prove(index, row, out)
        print(f"{'proved' if result == 'proved' else 'FAILED':8} m{index:02d} "
              f"{row['file']}:{row['line']}{'' if result == 'proved' else ': ' + result}", flush=True)
        if result == "proved":
            passed += 1
        else:
            failed += 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
