#!/usr/bin/env python3
# Equivalence proofs of surviving mutants

import argparse
import os
import re
import shutil
import subprocess
import sys

import table

ROOT = table.ROOT
PROOFS = table.HERE / "proofs"


def design_files(row):
    """Design files of the row's testbench, in their order, as paths under rtl/."""
    testbench = row["test"].split("/", 1)[0]
    files = []
    for line in (ROOT / "dv" / "tb" / testbench / "files.f").read_text().splitlines():
        for token in line.split():
            if token.startswith("rtl/") and token.endswith(".sv"):
                files.append(token)
    return files


def module_of(path):
    match = re.search(r"^\s*module\s+(\w+)", path.read_text(), re.M)
    return match.group(1)


def prepare(row, work):
    """Copy rtl/ with the row's mutation into work/gate and return the placeholders."""
    shutil.rmtree(work, ignore_errors=True)
    (work / "gate").mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", work / "gate" / "rtl")
    number, note = table.apply(row, work / "gate")
    if number is None:
        raise RuntimeError(f"{row['id']}: {note}")
    module = module_of(ROOT / row["file"])
    files = design_files(row)
    return {
        "gold": str(ROOT),
        "gate": str(work / "gate"),
        "module": module,
        "gold_files": " ".join(str(ROOT / name) for name in files),
        "gate_files": " ".join(str(work / "gate" / name) for name in files),
        "proofs": str(PROOFS),
    }


def rename_gate_module(work, row, module):
    """Give the mutated module its own name, so that gold and gate load side by side."""
    path = work / "gate" / row["file"]
    text = path.read_text()
    path.write_text(re.sub(rf"^(\s*module\s+){module}\b", rf"\g<1>{module}_mutant", text,
                           count=1, flags=re.M))


def prove(row, build):
    work = build / row["id"]
    templates = sorted(PROOFS.glob(f"{row['id']}.*"))
    templates = [path for path in templates if path.suffix in (".eqy", ".sby")]
    if not templates:
        return "no proof", f"no dv/mutants/proofs/{row['id']}.eqy or .sby"
    template = templates[0]
    values = prepare(row, work)
    if template.suffix == ".sby":
        rename_gate_module(work, row, values["module"])
    config = work / template.name
    config.write_text(template.read_text().format(**values))
    tool = "eqy" if template.suffix == ".eqy" else "sby"
    with open(work / f"{tool}.log", "w") as log:
        result = subprocess.run([tool, "-f", config.name, "-d", "run"], cwd=work, stdout=log,
                                stderr=subprocess.STDOUT, env=dict(os.environ, TMPDIR="/tmp"))
    text = (work / f"{tool}.log").read_text()
    if result.returncode == 0 and re.search(r"DONE \(PASS", text):
        return "proved", f"{tool} {template.name}"
    status = re.findall(r"DONE \((\w+)", text)
    return "not proved", f"{tool} {status[-1] if status else 'error'}, see {work}/{tool}.log"


def main():
    parser = argparse.ArgumentParser(description="Prove mutants equivalent with eqy or sby")
    parser.add_argument("ids", nargs="*", help="rows to prove (default: every row with a proof)")
    parser.add_argument("--build", default="build/mutants/proofs")
    opts = parser.parse_args()

    rows = table.read_table()
    with_proof = {path.stem for path in PROOFS.glob("M*.*") if path.suffix in (".eqy", ".sby")}
    selected = [row for row in rows if row["id"] in (opts.ids or with_proof)]
    build = (ROOT / opts.build).resolve()
    failed = 0
    for row in selected:
        print(f"prove: {row['id']} {row['file']}:{row['line']}", flush=True)
        outcome, detail = prove(row, build)
        print(f"prove: {row['id']} {outcome} ({detail})", flush=True)
        failed += outcome != "proved"
    print(f"prove: {len(selected) - failed} proved, {failed} not proved")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
