#!/usr/bin/env python3
# Run the SymbiYosys proofs

import argparse
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent


def tasks_of(path):
    """Tasks of an .sby file with their kind, such as prove or bmc depth 40."""
    text = path.read_text()
    names = []
    section = None
    options = {}
    for line in text.splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        header = re.fullmatch(r"\[(\w+)\]", line)
        if header:
            section = header.group(1)
            continue
        if section == "tasks":
            names.append(line.split()[0])
        elif section == "engines":
            match = re.fullmatch(r"(?:(\w+)\s*:\s*)?(.+)", line)
            task, engine = match.groups()
            options.setdefault(task, {})["engine"] = engine.split()[-1]
        elif section == "options":
            match = re.fullmatch(r"(?:(\w+)\s*:\s*)?(\w+)\s+(\S+)", line)
            if match:
                task, key, value = match.groups()
                options.setdefault(task, {})[key] = value
    result = []
    for name in names or [None]:
        settings = dict(options.get(None, {}))
        settings.update(options.get(name, {}))
        mode = settings.get("mode", "bmc")
        depth = settings.get("depth", "20")
        if mode != "prove":
            kind = f"{mode} depth {depth}"
        elif settings.get("engine") == "pdr":
            kind = "prove pdr"
        else:
            kind = f"prove k-ind {depth}"
        label = path.stem if name is None else f"{path.stem}_{name}"
        result.append((label, path, name, kind))
    return result


def run(entry, build, timeout):
    label, path, task, kind = entry
    work = build / label
    command = ["sby", "-f", path.name]
    if task:
        command.append(task)
    command += ["-d", str(work)]
    work.parent.mkdir(parents=True, exist_ok=True)
    log = build / f"{label}.log"
    start = time.monotonic()
    try:
        with open(log, "w") as handle:
            subprocess.run(command, cwd=HERE, stdout=handle, stderr=subprocess.STDOUT,
                           timeout=timeout, env=dict(os.environ, TMPDIR="/tmp"))
        text = log.read_text()
        status = re.findall(r"DONE \((\w+)", text)
        result = status[-1] if status else "ERROR"
    except subprocess.TimeoutExpired:
        result = "TIMEOUT"
    seconds = time.monotonic() - start
    print(f"formal: {label:<32} {kind:<16} {result:<8} {seconds:6.1f} s", flush=True)
    return label, result


def main():
    parser = argparse.ArgumentParser(description="Run the SymbiYosys proofs of dv/formal")
    parser.add_argument("--build", default="build/formal", type=Path)
    parser.add_argument("--jobs", default=2, type=int)
    parser.add_argument("--timeout", default=240, type=int, help="seconds per proof")
    parser.add_argument("names", nargs="*", help="proofs to run, all by default")
    args = parser.parse_args()

    build = args.build.resolve()
    entries = [entry for path in sorted(HERE.glob("*.sby")) for entry in tasks_of(path)]
    if args.names:
        entries = [entry for entry in entries
                   if entry[0] in args.names or entry[1].stem in args.names]
    if not entries:
        print("formal: no proof selected")
        return 1
    if subprocess.run(["which", "sby"], capture_output=True).returncode != 0:
        print("formal: sby not found")
        return 1

    print(f"formal: {len(entries)} proofs on {args.jobs} jobs, logs in {build}", flush=True)
    start = time.monotonic()
    with ThreadPoolExecutor(args.jobs) as pool:
        results = list(pool.map(lambda entry: run(entry, build, args.timeout), entries))
    failed = [label for label, result in results if result != "PASS"]
    print(f"formal: {len(results) - len(failed)} of {len(results)} passed "
          f"in {time.monotonic() - start:.0f} s", flush=True)
    for label in failed:
        print(f"formal: FAILED {label}, see {build / label}.log")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
