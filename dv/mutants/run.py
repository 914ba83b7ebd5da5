#!/usr/bin/env python3
# Mutant runner

import argparse
import concurrent.futures
import csv
import os
import pathlib
import re
import shlex
import shutil
import subprocess
import sys
import time

import table

sys.path.insert(0, str(table.ROOT / "dv"))
import run_tests  # noqa: E402

ROOT = table.ROOT
BUILD_LIMIT = 1200

# Folders that a build reads beside rtl/, linked into each copy
LINKED = ("dv",)
FAIL_MARKS = ("TEST FAILED", "%Error", "%Fatal")

# Outcomes that are not a kill and leave the mutant unjudged
NOT_RUN = ("line gone", "build error", "build timeout", "wrong sources", "wall-clock timeout",
           "no verdict", "no test", "baseline fails")


def verilator_flags(jobs):
    """VFLAGS of the Makefile, with each build given its part of the job count."""
    result = subprocess.run(
        ["make", "-s", "--no-print-directory", "--eval", ".qph-vflags: ; $(info $(VFLAGS))",
         ".qph-vflags"], cwd=ROOT, capture_output=True, text=True, check=True)
    flags = shlex.split(result.stdout.strip())
    if "--build-jobs" in flags:
        index = flags.index("--build-jobs")
        flags[index + 1] = str(max(1, int(flags[index + 1]) // jobs))
    return flags


def read_design_itself(work, model_dir):
    """Sources of the build that lie in the repository's rtl/ rather than the copy."""
    leaks = []
    design = (ROOT / "rtl").resolve()
    for depend in model_dir.glob("*__ver.d"):
        sources = depend.read_text().split(":", 1)[-1].split()
        leaks += [name for name in sources
                  if (work / name).resolve().is_relative_to(design)]
    return leaks


def ccache_flags():
    """Compile through ccache when it is installed and no other wrapper is chosen."""
    if os.environ.get("OBJCACHE", "ccache") != "ccache" or not shutil.which("ccache"):
        return []
    return ["-MAKEFLAGS", "OBJCACHE=ccache"]


def failure_line(text):
    """First complaint in a failed log, or an empty string if the test did not fail itself."""
    lines = text.splitlines()[1:]
    if not any(mark in line for line in lines for mark in FAIL_MARKS):
        return ""
    for line in lines:
        if re.search(r"error|fail|watchdog|mismatch", line, re.I):
            return line.strip()[:120]
    return "TEST FAILED"


def judge(passed, log):
    """Outcome of a finished case from its verdict and log."""
    text = log.read_text(errors="replace")
    if passed:
        return "survived", ""
    if "wall-clock limit of" in text:
        return "wall-clock timeout", ""
    reason = failure_line(text)
    if reason:
        return "killed", reason
    return "no verdict", f"see {log.relative_to(ROOT)}"


def build_detail(failed, work):
    if failed == "wrong sources":
        return "the build read the repository's rtl/ instead of the copy"
    return f"see {work.relative_to(ROOT)}/build.log"


def top_module(testbench):
    """Top module of a testbench as the Makefile picks it."""
    text = (ROOT / "dv" / "tb" / testbench / "files.f").read_text()
    match = re.search(r"^// top: *(\S+)", text, re.M)
    return match.group(1) if match else f"tb_{testbench}"


def earlier_pass(model, case):
    """Whether make test has already passed the case on this very model.

    Its log must start with the command that run_tests gives the case, be newer
    than the model, hold the pass mark and no failure, and end with the
    simulator's closing report, which it prints only after a clean finish."""
    name, args, _, _ = case
    log = model.parent / f"{name.split('/', 1)[1]}.log"
    if not log.exists() or log.stat().st_mtime < model.stat().st_mtime:
        return False
    command = run_tests.case_command(model.parent.parent, name, args)
    lines = log.read_text(errors="replace").splitlines()
    if len(lines) < 2 or lines[0] != " ".join(command):
        return False
    if not lines[-1].startswith("- Verilator: cpu "):
        return False
    return any(run_tests.PASS_MARK in line for line in lines[1:]) and not any(
        line.startswith(("%Error", "%Fatal")) or "TEST FAILED" in line for line in lines[1:])


class Runner:
    def __init__(self, build, jobs, keep, vectors, models):
        self.build, self.keep, self.shared_vectors = build, keep, vectors
        self.shared_models = models
        self.flags = verilator_flags(jobs) + ccache_flags()
        self.cases = {}
        self.vector_folders = {}

        # A mutant builds in a folder of its own under the same relative paths
        # as the model of make test, so that the generated code and the
        # compiler commands stay the same and ccache serves every unchanged file
        self.model_root = pathlib.Path("build")
        if models and models.is_relative_to(ROOT):
            self.model_root = models.relative_to(ROOT)

    def case(self, test):
        testbench, name = test.split("/", 1)
        if testbench not in self.cases:
            path = ROOT / "dv" / "tb" / testbench / "cases.txt"
            self.cases[testbench] = run_tests.load_cases(testbench) if path.exists() else []
        for case in self.cases[testbench]:
            if case[0] == test:
                return case
        return None

    def vectors(self, testbench):
        """Folder of the testbench's vectors: those of make test, else made here once."""
        generator = ROOT / "dv" / "tb" / testbench / "gen_vectors.py"
        if self.shared_vectors and (self.shared_vectors / testbench / "vectors.done").exists():
            return self.shared_vectors / testbench
        folder = self.build / "vectors" / testbench
        done = folder / "vectors.done"
        if generator.exists() and not done.exists():
            folder.mkdir(parents=True, exist_ok=True)
            print(f"vectors: {testbench}", flush=True)
            with open(folder / "vectors.log", "w") as log:
                subprocess.run([sys.executable, str(generator), "--out", str(folder)], cwd=ROOT,
                               stdout=log, stderr=subprocess.STDOUT, check=True)
            done.touch()
        return folder

    def build_model(self, work, testbench):
        """Build the testbench in work, against the copy of rtl/ there."""
        model_dir = work / self.model_root / testbench
        vectors = self.vector_folders[testbench]
        command = (["verilator"] + self.flags +
                   ["-f", f"dv/tb/{testbench}/files.f", "--top-module", top_module(testbench),
                    f'-DQPH_TB_BUILD_DIR="{os.path.relpath(vectors, ROOT)}"',
                    "-Mdir", str(self.model_root / testbench), "-o", "Vtb"])
        model_dir.mkdir(parents=True, exist_ok=True)
        with open(work / "build.log", "w") as log:
            try:
                result = subprocess.run(command, cwd=work, stdout=log, stderr=subprocess.STDOUT,
                                        timeout=BUILD_LIMIT)
            except subprocess.TimeoutExpired:
                return "build timeout"
        if result.returncode != 0 or not (model_dir / "Vtb").exists():
            return "build error"
        if read_design_itself(work, model_dir):
            return "wrong sources"
        return None

    def prepare(self, name):
        """Copy rtl/ into a fresh work folder and link the rest of the tree beside it."""
        work = self.build / name
        shutil.rmtree(work, ignore_errors=True)
        work.mkdir(parents=True)
        shutil.copytree(ROOT / "rtl", work / "rtl")
        for folder in LINKED:
            (work / folder).symlink_to(ROOT / folder, target_is_directory=True)
        return work

    def outcome(self, model_root, case):
        """Run one case on the model under model_root and judge the log."""
        _, passed, _, _, log = run_tests.run_case(model_root, case)
        return judge(passed, log)

    def baseline(self, testbench, tests):
        """Run each test on the unchanged design: the model of make test, else a copy built once.

        A test that make test has already passed on the same model is not run again."""
        start = time.time()
        if not (ROOT / "dv" / "tb" / testbench / "files.f").exists():
            return {test: ("no test", f"dv/tb/{testbench} has no files.f") for test in tests}, 0.0
        shared = self.shared_models / testbench / "Vtb" if self.shared_models else None
        if shared and shared.exists():
            work = self.build / f"base-{testbench}"
            shutil.rmtree(work, ignore_errors=True)
            (work / testbench).mkdir(parents=True)
            (work / testbench / "Vtb").symlink_to(shared)
            model_root = work
            failed = None
        else:
            work = self.prepare(f"base-{testbench}")
            model_root = work / self.model_root
            failed = self.build_model(work, testbench)
        results = {}
        for test in tests:
            case = self.case(test)
            if failed:
                results[test] = (failed, build_detail(failed, work))
            elif case is None:
                results[test] = ("no test", f"{test} is not in cases.txt")
            elif shared and shared.exists() and earlier_pass(shared, case):
                results[test] = ("survived", "(passed in make test)")
            else:
                results[test] = self.outcome(model_root, case)
        self.clean(work)
        return results, time.time() - start

    def run(self, row):
        """Build the row's mutant in a copy of rtl/ and run its test."""
        start = time.time()
        work = self.prepare(row["id"])
        case = self.case(row["test"])
        number, note = table.apply(row, work)
        if number is None:
            outcome, detail = "line gone", note
        else:
            (work / "mutant.diff").write_text(
                f"{row['file']}:{number}\n- {row['old']}\n+ {row['new']}\n")
            failed = self.build_model(work, row["test"].split("/", 1)[0])
            if failed:
                outcome, detail = failed, build_detail(failed, work)
            else:
                outcome, detail = self.outcome(work / self.model_root, case)
        self.clean(work)
        return row, outcome, detail, time.time() - start

    def clean(self, work):
        """Drop the copy, the links and the models, keep logs."""
        if self.keep:
            return
        for item in list(work.iterdir()):
            if item.is_symlink():
                item.unlink()
        shutil.rmtree(work / "rtl", ignore_errors=True)
        for root, folders, files in os.walk(work):
            for name in files:
                path = pathlib.Path(root) / name
                if path.suffix != ".log" and path.parent != work:
                    path.unlink()
            folders[:] = [name for name in folders if not (pathlib.Path(root) / name).is_symlink()]


def table_problems(rows):
    """Waivers beyond two or without a reason, and equivalence claims without a proof."""
    waived = [row for row in rows if row["status"].startswith("waived")]
    problems = []
    for row in rows:
        if row["status"].startswith("equivalent") and not any(
                (table.HERE / "proofs" / f"{row['id']}{suffix}").exists()
                for suffix in (".eqy", ".sby")):
            problems.append(f"{row['id']} is marked equivalent without a proof in proofs/")
    if len(waived) > 2:
        problems.append(f"{len(waived)} waived rows, at most 2 are allowed")
    for row in waived:
        if not row["status"].partition(":")[2].strip():
            problems.append(f"{row['id']} is waived without a reason")
    return problems


def verdict(row, outcome):
    """Whether the outcome is accepted, and the word that says so."""
    status = row["status"]
    if outcome == "killed":
        if status.startswith("equivalent"):
            return False, "killed, yet marked equivalent"
        return True, "killed"
    if outcome == "survived":
        if status.startswith("equivalent"):
            return True, "survived, proved equivalent"
        if status.startswith("waived"):
            return True, "survived, waived"
        return False, "survived"
    return False, outcome


def main():
    parser = argparse.ArgumentParser(description="Run the mutants of dv/mutants/mutants.csv")
    parser.add_argument("units", nargs="*", help="units to run (default: the CI units)")
    parser.add_argument("--ids", nargs="+", default=[], help="run only these rows")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--vectors", help="build folder of make test, to reuse its vectors")
    parser.add_argument("--models", help="build folder of make test, to run the unchanged "
                        "design on its models instead of building a copy")
    parser.add_argument("--keep", action="store_true", help="keep copies and models")
    opts = parser.parse_args()

    units = table.load_units()
    rows = table.read_table()
    selected_units = opts.units or [name for name, unit in units.items() if unit.ci]
    unknown = [name for name in selected_units if name not in units]
    if unknown:
        print(f"mutants: unknown units {' '.join(unknown)}")
        return 1
    selected = [row for row in rows if row["unit"] in selected_units
                and (not opts.ids or row["id"] in opts.ids)]
    if not selected:
        print("mutants: no rows selected")
        return 0

    problems = table_problems(rows)
    for problem in problems:
        print(f"mutants: {problem}")
    changes = subprocess.run(["git", "status", "--porcelain", "--", str(table.TABLE)], cwd=ROOT,
                             capture_output=True, text=True).stdout
    if changes.strip():
        print("mutants: note that the table is not committed as it stands")

    build = (ROOT / opts.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    vectors = (ROOT / opts.vectors).resolve() if opts.vectors else None
    models = (ROOT / opts.models).resolve() if opts.models else None
    runner = Runner(build, opts.jobs, opts.keep, vectors, models)
    print(f"mutants: {len(selected)} rows of {len(selected_units)} units on {opts.jobs} jobs",
          flush=True)

    # Make the vectors, then run every test on the unchanged copy
    tests = sorted({row["test"] for row in selected})
    testbenches = sorted({test.split("/", 1)[0] for test in tests})
    for testbench in testbenches:
        try:
            runner.vector_folders[testbench] = runner.vectors(testbench)
        except subprocess.CalledProcessError:
            print(f"mutants: vectors of {testbench} failed, see "
                  f"{opts.build}/vectors/{testbench}/vectors.log")
            return 1
    baseline = {}
    with concurrent.futures.ThreadPoolExecutor(opts.jobs) as pool:
        jobs = {testbench: pool.submit(runner.baseline, testbench,
                                       [test for test in tests if test.startswith(testbench + "/")])
                for testbench in testbenches}
        for testbench, job in jobs.items():
            outcomes, seconds = job.result()
            for test, (outcome, detail) in outcomes.items():
                baseline[test] = outcome
                word = "passes" if outcome == "survived" else f"FAILS ({outcome})"
                print(f"baseline {test} {word} {seconds:5.1f}s {detail}".rstrip(), flush=True)

    results = []
    pending = [row for row in selected if baseline[row["test"]] == "survived"]
    for row in selected:
        if baseline[row["test"]] != "survived":
            outcome = "no test" if baseline[row["test"]] == "no test" else "baseline fails"
            results.append((row, outcome, f"{row['test']} does not pass unchanged", 0.0))
            print(f"{row['id']} {row['unit']:13} {row['test']:28} {outcome}", flush=True)
    # Start the rows with the longest cases first, so that short ones fill the gaps
    pending.sort(key=lambda row: -runner.case(row["test"])[2])
    with concurrent.futures.ThreadPoolExecutor(opts.jobs) as pool:
        jobs = [pool.submit(runner.run, row) for row in pending]
        for job in concurrent.futures.as_completed(jobs):
            row, outcome, detail, seconds = job.result()
            results.append((row, outcome, detail, seconds))
            _, word = verdict(row, outcome)
            print(f"{row['id']} {row['unit']:13} {row['test']:28} {word:28} {seconds:5.1f}s"
                  f" {detail}".rstrip(), flush=True)

    # Write the results and the summary
    results.sort(key=lambda result: table.id_number(result[0]["id"]))
    with open(build / "results.csv", "w", newline="") as out:
        writer = csv.writer(out)
        writer.writerow(["id", "unit", "test", "outcome", "detail", "seconds"])
        for row, outcome, detail, seconds in results:
            writer.writerow([row["id"], row["unit"], row["test"], outcome, detail,
                             f"{seconds:.1f}"])
    counts = {}
    for row, outcome, _, _ in results:
        counts[outcome] = counts.get(outcome, 0) + 1
    survivors = [row for row, outcome, _, _ in results if outcome == "survived"]
    equivalent = sum(1 for row in survivors if row["status"].startswith("equivalent"))
    waived = sum(1 for row in survivors if row["status"].startswith("waived"))
    line = f"{counts.get('killed', 0)} killed, {len(survivors)} survived"
    if survivors:
        line += (f" ({equivalent} proved equivalent, {waived} waived, "
                 f"{len(survivors) - equivalent - waived} open)")
    for outcome in NOT_RUN:
        if counts.get(outcome):
            line += f", {counts[outcome]} {outcome}"
    print(line)
    failed = [row for row, outcome, _, _ in results if not verdict(row, outcome)[0]]
    if failed:
        print(f"mutants: FAILED for {' '.join(row['id'] for row in failed)}")
    return 1 if failed or problems else 0


if __name__ == "__main__":
    sys.exit(main())
