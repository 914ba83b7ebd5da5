#!/usr/bin/env python3
"""Run the testbench cases listed in dv/tb/*/cases.txt."""

import argparse
import concurrent.futures
import os
import pathlib
import subprocess
import sys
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


def run_case(build, case):
    """Run one case, then return its name, verdict, wall-clock and CPU seconds and log."""
    name, args, timeout, _ = case
    tb, case_name = name.split("/", 1)
    model = build / tb / "Vtb"
    log = build / tb / f"{case_name}.log"
    seed = zlib.crc32(name.encode()) & 0x7FFFFFFF
    cmd = [str(model), f"+verilator+seed+{seed}", "+verilator+rand+reset+2"] + args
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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--only", default="")
    parser.add_argument("--suite", default="short", choices=["short", "long", "all"],
                        help="cases marked suite=long in cases.txt run only with long or all")
    parser.add_argument("tbs", nargs="+")
    opts = parser.parse_args()
    build = (ROOT / opts.build).resolve()
    known = load_known()
    cases = [c for tb in opts.tbs for c in load_cases(tb)
             if (not opts.only or opts.only in c[0])
             and opts.suite in ("all", c[3])]
    # Start the longest cases first, so that short ones fill the gaps
    cases.sort(key=lambda c: -c[2])
    print(f"running {len(cases)} cases on {opts.jobs} jobs", flush=True)
    results = {"pass": 0, "fail": 0, "xfail": 0, "xpass": 0}
    start = time.time()
    cpu_total = 0.0
    with concurrent.futures.ThreadPoolExecutor(opts.jobs) as pool:
        for name, passed, secs, cpu, log in pool.map(lambda c: run_case(build, c), cases):
            cpu_total += cpu
            if name in known:
                tag = "XPASS" if passed else "XFAIL"
                results["xpass" if passed else "xfail"] += 1
                note = f" (known issue: {known[name]})"
            else:
                tag = "PASS" if passed else "FAIL"
                results["pass" if passed else "fail"] += 1
                note = "" if passed else f" (log {log.relative_to(ROOT)})"
            print(f"{tag:5} {name} {secs:6.1f}s cpu {cpu:6.1f}s{note}", flush=True)
    if results["xfail"] or results["xpass"]:
        print(f"known issues: {results['xfail']} still failing, "
              f"{results['xpass']} now passing (see dv/known_failures.txt)")
    total_pass = results["pass"] + results["xpass"]
    print(f"{len(cases)} cases in {time.time() - start:.0f} s on {opts.jobs} jobs, "
          f"{cpu_total:.0f} s of CPU time")
    print(f"{total_pass} passed, {results['fail']} failed")
    return 1 if results["fail"] else 0


if __name__ == "__main__":
    sys.exit(main())
