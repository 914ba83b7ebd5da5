#!/usr/bin/env python3
"""Merge the coverage data of the cases of make test and check it."""

import argparse
import fnmatch
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

HERE = ROOT / "dv" / "coverage"
TOP_LISTS = [ROOT / "rtl" / "qph_gmii_top.f", ROOT / "rtl" / "qph_axis_top.f"]
TARGET = 90.0
BRANCH_ARMS = ("if", "elsif", "else", "case")
PLAN = ROOT / "doc" / "verification.rst"
PLAN_TITLE = "Cover points"


class ReportError(Exception):
    pass


def read_list(path):
    """Files of a Verilator file list, with the lists that it includes."""
    files = []
    for line in path.read_text().splitlines():
        line = line.split("//", 1)[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            files += read_list(ROOT / line[3:].strip())
        elif not line.startswith(("-", "+")):
            files.append(line)
    return files


def read_units():
    """Unit of every shipped RTL file, from units.txt."""
    patterns = []
    for line in (HERE / "units.txt").read_text().splitlines():
        fields = line.split("#", 1)[0].split()
        if fields:
            patterns += [(fields[0], "rtl/" + pattern) for pattern in fields[1:]]
    shipped = sorted({name for path in TOP_LISTS for name in read_list(path)})
    units = {}
    for name in shipped:
        matches = {unit for unit, pattern in patterns if fnmatch.fnmatch(name, pattern)}
        if len(matches) != 1:
            raise ReportError(f"{name} matches {len(matches)} units in units.txt")
        units[name] = matches.pop()
    return units


def parse_data(path):
    """Points of a Verilator coverage data file as (attributes, count)."""
    points = []
    lines = path.read_text(errors="replace").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise ReportError(f"{path}: not a coverage data file")
    for number, line in enumerate(lines[1:], 2):
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse: {line[:80]!r}")
        attrs = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            attrs[key] = value
        for key in ("f", "l", "page"):
            if key not in attrs:
                raise ReportError(f"{path}:{number}: point without {key!r}")
        points.append((attrs, int(match.group(2))))
    return points


def read_exclusions():
    """Exclusions as (file, first line, last line, kind, reason)."""
    exclusions = []
    path = HERE / "exclusions.txt"
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        match = re.fullmatch(r"(rtl/\S+):(\d+)(?:-(\d+))?\s+(off|line|branch(?::\w+)?)\s+(.*)", line)
        if not match or not match.group(5).strip():
            raise ReportError(f"exclusions.txt:{number}: needs file:line, kind and a reason")
        first = int(match.group(2))
        last = int(match.group(3) or first)
        exclusions.append((match.group(1), first, last, match.group(4), match.group(5)))
    return exclusions


def read_plan():
    """Cover points of the test plan, each with the cases that it names."""
    text = PLAN.read_text()
    match = re.search(rf"^{PLAN_TITLE}\n-+\n(.*?)(?=^\S[^\n]*\n[-=~^]+\n)", text, re.M | re.S)
    if not match:
        raise ReportError(f"no section {PLAN_TITLE!r} in the test plan")
    # Take the table alone, up to the first line outside its indentation
    table = re.search(r"^\.\. list-table::.*?\n(.*?)(?=^\S|\Z)", match.group(1), re.M | re.S)
    if not table:
        raise ReportError(f"the section {PLAN_TITLE!r} of the test plan has no table")
    plan = {}
    # Skip the header row of the table
    for row in re.split(r"^\s*\* - ", table.group(1), flags=re.M)[2:]:
        cells = [cell.strip() for cell in re.split(r"^\s*- ", row, flags=re.M)]
        names = re.findall(r"``([^`]+)``", cells[0])
        cases = re.findall(r"``([^`]+/[^`]+)``", cells[-1]) if len(cells) > 1 else []
        # A point that no case reaches yet names none
        if len(names) == 1 and len(cells) > 1 and cells[-1] == "none":
            plan[names[0]] = []
            continue
        if len(names) != 1 or not cases:
            raise ReportError(f"a row of {PLAN_TITLE!r} needs one cover point and a case: {cells[0][:60]!r}")
        plan[names[0]] = cases
    if not plan:
        raise ReportError(f"the section {PLAN_TITLE!r} of the test plan lists no cover point")
    return plan


def cover_name(attrs):
    """Name of a cover point of dv/coverage: its label. Verilator keeps one
    counter per source line over every instance, so labels are unique."""
    if attrs["f"].startswith("dv/coverage/") and attrs.get("o"):
        return attrs["o"]
    return None


def statement_lines(attrs):
    """Source lines of the statements that a point counts, from its S attribute."""
    if not attrs.get("S"):
        return [int(attrs["l"])]
    result = []
    for part in attrs["S"].split(","):
        first, _, last = part.partition("-")
        if not first.isdigit() or last and not last.isdigit():
            raise ReportError(f"cannot parse the statement lines {attrs['S']!r}")
        result += range(int(first), int(last or first) + 1)
    return result


def listed_failure(log):
    """Whether a case log ends in the verdict of its own testbench, a failure,
    rather than a crash, a time-out or a pass."""
    lines = log.read_text(errors="replace").splitlines()[1:]
    if any(line.startswith("wall-clock limit of ") for line in lines):
        return False
    if any(run_tests.PASS_MARK in line for line in lines):
        return False
    return any("TEST FAILED" in line for line in lines)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--partial", action="store_true",
                        help="check only the cases of the testbenches given, without the targets")
    parser.add_argument("tbs", nargs="+")
    opts = parser.parse_args()
    build = (ROOT / opts.build).resolve()
    out = build / "coverage"
    out.mkdir(parents=True, exist_ok=True)
    errors = []

    # Find the data file of every case of make test
    cases = [case for tb in opts.tbs for case in run_tests.load_cases(tb) if case[3] == "short"]
    known = run_tests.load_known()
    files = {}
    for name, _, _, _ in cases:
        data = run_tests.coverage_file(build, name)
        model = build / name.split("/", 1)[0] / "Vtb"
        log = build / name.split("/", 1)[0] / (name.split("/", 1)[1] + ".log")
        ran = log.exists() and model.exists() and log.stat().st_mtime >= model.stat().st_mtime
        if not data.exists() and name in known and ran and listed_failure(log):
            # A listed failure that stops on $fatal writes no data
            print(f"coverage: {name}: no data file, listed in dv/known_failures.txt", flush=True)
        elif not data.exists():
            errors.append(f"{name}: no coverage data file ({data.relative_to(ROOT)})")
        elif not model.exists() or data.stat().st_mtime < model.stat().st_mtime:
            errors.append(f"{name}: coverage data file older than its model")
        else:
            files[name] = data
    print(f"coverage: {len(files)} data files of {len(cases)} cases", flush=True)
    if not files:
        raise ReportError("no coverage data to merge")

    # Merge them, and write an lcov file beside for browsing with genhtml
    merged = out / "merged.dat"
    info = out / "merged.info"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(f) for f in files.values()],
                   cwd=ROOT, check=True, stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--write-info", str(info), str(merged)],
                   cwd=ROOT, check=True, stdout=subprocess.DEVNULL)

    units = read_units()
    exclusions = read_exclusions()
    used = [False] * len(exclusions)

    def excluded(name, line, kind):
        for index, (ex_file, first, last, ex_kind, _) in enumerate(exclusions):
            if ex_file != name or not first <= line <= last:
                continue
            if ex_kind in ("off", kind) or ex_kind == "branch" and kind.startswith("branch"):
                used[index] = True
                return True
        return False

    # Gather the points of the RTL per statement line and per branch arm, hit
    # when any instance reaches them
    lines, arms = {}, {}
    for attrs, count in parse_data(merged):
        name = attrs["f"]
        page = attrs["page"].split("/", 1)[0]
        if name not in units or page not in ("v_line", "v_branch"):
            continue
        line = int(attrs["l"])
        for statement in statement_lines(attrs):
            lines[(name, statement)] = max(lines.get((name, statement), 0), count)
        arm = attrs.get("o", "")
        if page == "v_branch" or arm in BRANCH_ARMS:
            key = (name, line, attrs.get("n", ""), arm)
            arms[key] = max(arms.get(key, 0), count)

    # Count the lines and the branch arms: if and else of every if, both
    # sides of every conditional operator and every case item
    figures = {unit: {"lines": [0, 0], "branches": [0, 0], "excluded": 0} for unit in sorted(set(units.values()))}
    missed = {}
    for (name, line), count in sorted(lines.items()):
        if excluded(name, line, "line"):
            continue
        figures[units[name]]["lines"][1] += 1
        figures[units[name]]["lines"][0] += count > 0
        if not count:
            missed.setdefault(name, []).append(f"{line} line")
    for (name, line, _, arm), count in sorted(arms.items()):
        if excluded(name, line, f"branch:{arm}"):
            continue
        figures[units[name]]["branches"][1] += 1
        figures[units[name]]["branches"][0] += count > 0
        if not count:
            missed.setdefault(name, []).append(f"{line} {arm}")

    # An exclusion must name a shipped file, and one that is instrumented a point
    for index, (ex_file, first, last, ex_kind, _) in enumerate(exclusions):
        if ex_file not in units:
            errors.append(f"exclusion {ex_file}:{first} names no shipped RTL file")
            continue
        figures[units[ex_file]]["excluded"] += 1
        if ex_kind != "off" and not used[index]:
            errors.append(f"exclusion {ex_file}:{first} {ex_kind} matches no point")

    # Print the figures per unit and in total
    total = {"lines": [0, 0], "branches": [0, 0], "excluded": 0}
    print(f"{'unit':10} {'lines':>15} {'branches':>15} {'excluded':>9}")
    for unit, figure in figures.items():
        for key in ("lines", "branches"):
            total[key][0] += figure[key][0]
            total[key][1] += figure[key][1]
        total["excluded"] += figure["excluded"]
    for unit, figure in list(figures.items()) + [("total", total)]:
        lines, branches = figure["lines"], figure["branches"]
        print(f"{unit:10} {lines[0]:5}/{lines[1]:5} {percent(*lines):5.1f}% "
              f"{branches[0]:5}/{branches[1]:5} {percent(*branches):5.1f}% {figure['excluded']:9}")
    with open(out / "missed.txt", "w") as listing:
        for name in sorted(missed):
            listing.write(f"{name}: {', '.join(missed[name])}\n")
    print(f"coverage: points never reached are listed in {(out / 'missed.txt').relative_to(ROOT)}")
    for key in ("lines", "branches"):
        if opts.partial:
            continue
        if percent(*total[key]) < TARGET:
            errors.append(f"{key} of the RTL at {percent(*total[key]):.1f}% against {TARGET:.0f}%")

    # Check the cover points of the test plan against each case
    plan = read_plan()
    hits = {}
    for case, data in files.items():
        for attrs, count in parse_data(data):
            if not attrs["page"].startswith("v_user/"):
                continue
            point = cover_name(attrs)
            if point is None:
                continue
            hits.setdefault(point, set())
            if count:
                hits[point].add(case)
    for point in sorted(hits):
        if not any(fnmatch.fnmatchcase(point, pattern) for pattern in plan):
            errors.append(f"cover point {point} is not in the test plan")
    selected = set(opts.tbs)
    for pattern, named in plan.items():
        points = sorted(point for point in hits if fnmatch.fnmatchcase(point, pattern))

        # A partial report checks the points whose cases all ran
        if opts.partial and (not named or any(case.split("/", 1)[0] not in selected for case in named)):
            print(f"cover {pattern:44} not checked, its cases are outside the testbenches given")
            continue
        if not points:
            errors.append(f"cover point {pattern} of the test plan is in no model")
            continue
        for point in points:
            cases_hit = sorted(hits[point])
            if not cases_hit:
                errors.append(f"cover point {point}: no case hits it")
                continue
            for case in named:
                if case in files and case not in hits[point]:
                    errors.append(f"cover point {point}: {case}, named in the test plan, does not hit it")
            shown = ", ".join(cases_hit[:3]) + (f" and {len(cases_hit) - 3} more" if len(cases_hit) > 3 else "")
            print(f"cover {point:44} {shown}")

    for error in errors:
        print(f"coverage: {error}")
    scope = "partial report" if opts.partial else "coverage"
    print(f"coverage: {scope} {'FAILED' if errors else 'passed'}")
    return 1 if errors else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (ReportError, subprocess.CalledProcessError, OSError) as exc:
        print(f"coverage: {exc}")
        print("coverage: FAILED")
        sys.exit(1)
