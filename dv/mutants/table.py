# Mutant table and unit list

import csv
import glob
import io
import pathlib

ROOT = pathlib.Path(__file__).resolve().parents[2]
HERE = ROOT / "dv" / "mutants"
TABLE = HERE / "mutants.csv"
UNITS = HERE / "units.txt"
UNIT_LIST = ROOT / "rtl" / "qph_units.f"

COLUMNS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "status"]
HEADER = ("# Deliberate test bugs for mutation testing. Each row is applied to a copy of rtl/ "
          "by dv/mutants/run.py, never to the design itself.")

# Folders that hold unit sources, as opposed to shared cells and packages
UNIT_FOLDERS = ("rtl/tx/", "rtl/rx/", "rtl/mgmt/")


class Unit:
    def __init__(self, fields):
        self.name, self.testbench = fields[0], fields[1]
        self.control, self.data = int(fields[2]), int(fields[3])
        self.case, self.reset_case = fields[4], fields[5]
        self.ci = fields[6] == "yes"

    def test(self, reset):
        case = self.reset_case if reset and self.reset_case != "-" else self.case
        return f"{self.testbench}/{case if case != '-' else 'pending'}"


def load_units():
    units = {}
    for line in UNITS.read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            unit = Unit(line.split())
            units[unit.name] = unit
    return units


def unit_files(name):
    """Source files of a unit: its section of rtl/qph_units.f, else files named after it."""
    files, current = [], None
    for line in UNIT_LIST.read_text().splitlines():
        line = line.strip()
        if line.startswith("// unit:"):
            current = line.split(":", 1)[1].strip()
        elif current == name and line.startswith(UNIT_FOLDERS):
            files.append(line)
    if not files:
        for folder in UNIT_FOLDERS:
            files += sorted(str(pathlib.Path(path).relative_to(ROOT))
                            for path in glob.glob(str(ROOT / folder / f"{name}*.sv")))
    return files


def read_table(path=TABLE):
    if not path.exists():
        return []
    text = "".join(line for line in path.read_text().splitlines(keepends=True)
                   if not line.startswith("#"))
    return list(csv.DictReader(io.StringIO(text)))


def read_left(path=TABLE):
    """Comment lines of rows that left the table, one per row."""
    if not path.exists():
        return []
    return [line for line in path.read_text().splitlines() if line.startswith("# left ")]


def write_table(rows, path=TABLE, left=None):
    left = read_left(path) if left is None else left
    out = io.StringIO()
    out.write(HEADER + "\n")
    for line in left:
        out.write(line + "\n")
    writer = csv.DictWriter(out, COLUMNS, lineterminator="\n")
    writer.writeheader()
    for row in rows:
        writer.writerow({key: row[key] for key in COLUMNS})
    path.write_text(out.getvalue())


def id_number(row_id):
    return int(row_id.lstrip("M"))


def next_id(rows, path=TABLE):
    """Next row number; numbers of rows that left are never given again."""
    numbers = [id_number(row["id"]) for row in rows]
    numbers += [id_number(line.split()[2]) for line in read_left(path)]
    return max(numbers, default=0) + 1


def locate(row, tree=ROOT):
    """Line number (1-based) holding the row's old text, and a note on how it was found."""
    path = tree / row["file"]
    if not path.exists():
        return None, "file gone"
    lines = path.read_text().splitlines()
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return number, "ok"
    matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
    if len(matches) == 1:
        return matches[0], f"moved to line {matches[0]}"
    if matches:
        return None, f"line gone ({len(matches)} identical lines elsewhere)"
    return None, "line gone"


def apply(row, tree):
    """Write the row's new text over its old text in the copy under tree."""
    number, note = locate(row, tree)
    if number is None:
        return None, note
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    text = lines[number - 1]
    start = text.index(row["old"])
    lines[number - 1] = text[:start] + row["new"] + text[start + len(row["old"]):]
    path.write_text("".join(lines))
    return number, note
