#!/usr/bin/env python3
"""Proves each mutant marked equivalent equal to the unchanged module, by Yosys's equiv passes."""

import argparse
import shutil
import subprocess
import sys
from pathlib import Path

from run_mutants import apply_mutant, read_table

# The slang front end takes no $onehot, so the SECDED coders stay black boxes, whose
# inputs are compared
BLACKBOX = "--blackboxed-module mdl_secded_dec --blackboxed-module mdl_secded_enc"

# The changed module against the unchanged one, flattened, with its registers matched by name.
# The changed signal itself differs by design, so an internal one is left out of the matching
# and every port and register is still compared.
SCRIPT = """\
read_slang -D SYNTHESIS {blackbox} -F {gold}/mdl_l1d.f --top {module}
proc; flatten; async2sync; opt_clean; rename {module} gold; design -stash gold
read_slang -D SYNTHESIS {blackbox} -F {gate}/mdl_l1d.f --top {module}
proc; flatten; async2sync; opt_clean; rename {module} gate
design -copy-from gold -as gold gold
equiv_make -blacklist {blacklist} gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
"""


def prove(index, row, out):
    work = out / f"m{index:02d}"
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree("rtl", work / "rtl")
    if not apply_mutant(work, row):
        return "line gone"

    module = Path(row["file"]).stem
    changed = row["old"].split("=")[0].replace("assign", "").split("[")[0].split(".")[0].strip()
    blacklist = work / "blacklist.txt"
    blacklist.write_text("" if changed.endswith("_o") else changed + "\n")
    script = work / "equiv.ys"
    script.write_text(SCRIPT.format(gold=Path("rtl").resolve(), gate=(work / "rtl").resolve(),
                                    module=module, blackbox=BLACKBOX,
                                    blacklist=blacklist))
    run = subprocess.run(["yosys", "-q", "-l", str(work / "equiv.log"), str(script)],
                         capture_output=True, text=True, check=False)
    return "proved" if run.returncode == 0 else f"not proved, see {work / 'equiv.log'}"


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
              f"{row['file']}:{row['line']}{'' if result == 'proved' else ': ' + result}")
        if result == "proved":
            passed += 1
        else:
            failed += 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
