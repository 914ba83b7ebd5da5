#!/usr/bin/env python3
"""Run the testbench cases listed in dv/tb/*/cases.txt."""

import argparse
import os
import pathlib
import subprocess
import sys
import threading
import time
import zlib

ROOT = pathlib.Path(__file__).resolve().parent.parent
PASS_MARK = "TEST PASSED"


def load_known():
    known = {}
    path = ROOT / "dv" / "known_failures.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def load_cases(tb):
    cases = []
    path = ROOT / "dv" / "tb" / tb / "cases.txt"
    for line in path.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split()
        timeout = 600
        suite = "short"
        args = []
        for field in fields[1:]:
            if field.startswith("timeout="):
                timeout = int(field.split("=", 1)[1])
            elif field.startswith("suite="):
                suite = field.split("=", 1)[1]
            else:
                args.append(field)
        cases.append((f"{tb}/{fields[0]}", args, timeout, suite))
    return cases


def coverage_file(build, name):
    """Coverage data file of one case, in the case's own folder."""
    tb, case_name = name.split("/", 1)
    return build / tb / case_name / "coverage.dat"


def case_command(build, name, args):
    """Command line of one case: its model, its seed and its coverage data file."""
    tb = name.split("/", 1)[0]
    seed = zlib.crc32(name.encode()) & 0x7FFFFFFF
    return [str(build / tb / "Vtb"), f"+verilator+seed+{seed}", "+verilator+rand+reset+2",
            f"+verilator+coverage+file+{coverage_file(build, name)}"] + args


def run_case(build, case):
    """Run one case, then return its name, verdict, wall-clock and CPU seconds and log."""
    name, args, timeout, _ = case
    tb, case_name = name.split("/", 1)
    log = build / tb / f"{case_name}.log"
    cmd = case_command(build, name, args)

    # Remove the data file of an earlier run, so that a case that stops early leaves none
    data = coverage_file(build, name)
    data.parent.mkdir(parents=True, exist_ok=True)
    data.unlink(missing_ok=True)
    start = time.time()
    timed_out = False
    with open(log, "w") as out:
        out.write(" ".join(cmd) + "\n")
        out.flush()
        try:
            proc = subprocess.Popen(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT)
        except OSError as exc:
            out.write(f"cannot start the model: {exc}\n")
            return name, False, 0.0, 0.0, log

        # Reap the model with wait4 to get its CPU time
        while True:
            pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
            if pid:
                break
            if time.time() - start > timeout:
                proc.kill()
                _, status, usage = os.wait4(proc.pid, 0)
                timed_out = True
                break
            time.sleep(0.1)
        proc.returncode = os.waitstatus_to_exitcode(status)
        if timed_out:
            out.write(f"\nwall-clock limit of {timeout} s reached\n")
    code = -1 if timed_out else proc.returncode
    lines = log.read_text(errors="replace").splitlines()[1:]
    passed = code == 0 and any(PASS_MARK in l for l in lines) \
        and not any(l.startswith(("%Error", "%Fatal")) or "TEST FAILED" in l for l in lines)
    return name, passed, time.time() - start, usage.ru_utime + usage.ru_stime, log


def make_env():
    """Environment of a model build: MAKEFLAGS without the job server of the calling make."""
    env = dict(os.environ)
    flags = [flag for flag in env.get("MAKEFLAGS", "").split()
             if not flag.startswith(("-j", "--jobserver"))]
    env["MAKEFLAGS"] = " ".join(flags)
    env.pop("MFLAGS", None)
    return env


def build_model(build, tb):
    """Build the model of one testbench and its inputs with make, one compile at a time.

    Returns whether the build passed, its wall-clock and CPU seconds."""
    log = build / tb / "make.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    cmd = ["make", "--no-print-directory", f"BUILD={os.path.relpath(build, ROOT)}",
           "MODEL_BUILD_JOBS=1", f"tb-{tb}"]
    start = time.time()
    with open(log, "w") as out:
        proc = subprocess.Popen(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                env=make_env())
        _, status, usage = os.wait4(proc.pid, 0)
    passed = os.waitstatus_to_exitcode(status) == 0
    return passed, time.time() - start, usage.ru_utime + usage.ru_stime


class Scheduler:
    """Model builds and cases on a fixed number of jobs.

    Builds go first, in the order given, and a case starts once its model is
    built, so the cases fill the jobs that the last builds leave idle."""

    def __init__(self, build, jobs, cases, builds):
        self.build, self.jobs = build, jobs
        self.builds = list(builds)
        self.built = {tb: True for tb in {c[0].split("/", 1)[0] for c in cases}
                      if tb not in self.builds}
        self.pending = list(cases)
        self.lock = threading.Condition()
        self.results = []
        self.build_cpu = 0.0

    def next_task(self):
        """Next build, else the longest case whose model is ready, else None when all is done."""
        with self.lock:
            while True:
                if self.builds:
                    return "build", self.builds.pop(0)
                for index, case in enumerate(self.pending):
                    if case[0].split("/", 1)[0] in self.built:
                        return "case", self.pending.pop(index)
                if not self.pending:
                    return None
                self.lock.wait()

    def worker(self):
        while True:
            task = self.next_task()
            if task is None:
                return
            kind, item = task
            if kind == "build":
                print(f"build: {item}", flush=True)
                try:
                    passed, secs, cpu = build_model(self.build, item)
                except OSError as exc:
                    print(f"build: {item}: {exc}", flush=True)
                    passed, secs, cpu = False, 0.0, 0.0
                log = (self.build / item / "make.log").relative_to(ROOT)
                word = "built" if passed else "BUILD FAILED"
                print(f"{word} {item} {secs:6.1f}s cpu {cpu:6.1f}s"
                      + ("" if passed else f" (log {log})"), flush=True)
                with self.lock:
                    self.build_cpu += cpu
                    self.built[item] = passed
                    self.lock.notify_all()
                continue
            tb = item[0].split("/", 1)[0]
            result = (item[0], False, 0.0, 0.0, self.build / tb / "make.log")
            if self.built[tb]:
                try:
                    result = run_case(self.build, item)
                except OSError as exc:
                    print(f"{item[0]}: {exc}", flush=True)
                    result = (item[0], False, 0.0, 0.0, self.build / tb / f"{item[0].split('/')[1]}.log")
            with self.lock:
                self.results.append(result)
                report(result)

    def run(self):
        threads = [threading.Thread(target=self.worker) for _ in range(self.jobs)]
        for thread in threads:
            thread.start()
        for thread in threads:
            thread.join()
        return self.results


KNOWN = {}
COUNTS = {"pass": 0, "fail": 0, "xfail": 0, "xpass": 0}


def report(result):
    name, passed, secs, cpu, log = result
    if name in KNOWN:
        tag = "XPASS" if passed else "XFAIL"
        COUNTS["xpass" if passed else "xfail"] += 1
        note = f" (known issue: {KNOWN[name]})"
    else:
        tag = "PASS" if passed else "FAIL"
        COUNTS["pass" if passed else "fail"] += 1
        note = "" if passed else f" (log {log.relative_to(ROOT)})"
    print(f"{tag:5} {name} {secs:6.1f}s cpu {cpu:6.1f}s{note}", flush=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--only", default="")
    parser.add_argument("--suite", default="short", choices=["short", "long", "all"],
                        help="cases marked suite=long in cases.txt run only with long or all")
    parser.add_argument("--make", action="store_true",
                        help="build each model with make tb-<name> on the same jobs as the cases")
    parser.add_argument("tbs", nargs="+")
    opts = parser.parse_args()
    build = (ROOT / opts.build).resolve()
    KNOWN.update(load_known())
    cases = [c for tb in opts.tbs for c in load_cases(tb)
             if (not opts.only or opts.only in c[0])
             and opts.suite in ("all", c[3])]
    # Fail a selection that holds no case, which would otherwise pass unseen
    if not cases:
        print(f"no case of {' '.join(opts.tbs)} matches the selection"
              + (f" --only {opts.only}" if opts.only else "") + f" --suite {opts.suite}")
        return 1
    # Start the longest cases first, so that short ones fill the gaps
    cases.sort(key=lambda c: -c[2])
    builds = [tb for tb in opts.tbs if any(c[0].startswith(tb + "/") for c in cases)] \
        if opts.make else []
    print(f"running {len(cases)} cases on {opts.jobs} jobs"
          + (f" after {len(builds)} model builds" if builds else ""), flush=True)
    start = time.time()
    scheduler = Scheduler(build, opts.jobs, cases, builds)
    results = scheduler.run()
    cpu_total = sum(result[3] for result in results)
    if COUNTS["xfail"] or COUNTS["xpass"]:
        print(f"known issues: {COUNTS['xfail']} still failing, "
              f"{COUNTS['xpass']} now passing (see dv/known_failures.txt)")
    total_pass = COUNTS["pass"] + COUNTS["xpass"]
    models = f" and {len(builds)} models" if builds else ""
    print(f"{len(cases)} cases{models} in {time.time() - start:.0f} s on {opts.jobs} jobs, "
          f"{cpu_total:.0f} s of CPU time in the cases"
          + (f", {scheduler.build_cpu:.0f} s in the builds" if builds else ""))
    print(f"{total_pass} passed, {COUNTS['fail']} failed")
    failed_builds = [tb for tb, passed in scheduler.built.items() if not passed]
    if failed_builds:
        print(f"models not built: {' '.join(failed_builds)}")
    return 1 if COUNTS["fail"] or failed_builds else 0


if __name__ == "__main__":
    sys.exit(main())
