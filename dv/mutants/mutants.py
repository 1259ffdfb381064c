"""Draws and runs the mutant table.

Every row of dv/mutants/table.tsv is a deliberate test bug: a one-line
fault planted in a copy of the RTL to show that its catching test fails.
The product RTL never contains them and has no switch for them.

  mutants.py draw N         add N rows drawn with shuf from units not yet drawn
  mutants.py draw N FILE..  add N rows drawn from new files of units already drawn
  mutants.py run NAME..     run the rows of the named units or row ids, each on its own copy
  mutants.py lines          move the line number of every row to where its code now is
"""

import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
FIELDS = ["id", "unit", "class", "file", "line", "old", "new", "test", "waiver", "code"]
HEADER = (
    "# Deliberate test bugs. Each row is a one-line fault applied to a copy\n"
    "# of the RTL, never to the product, to show that its test catches it.\n"
    "# The test column names the make target that must fail, or several,\n"
    "# run in order until the first failure, and - where a proof stands in.\n"
    "# The waiver column holds eqy or sby where a proof shows the row\n"
    "# equivalent, or the reason of a waiver (two at most). The code column\n"
    "# is the line before the fault, which finds the line again after the\n"
    "# file has moved. Rows M45 to M47 were written by hand, not drawn.\n"
    + "\t".join(FIELDS)
    + "\n"
)

# FIXED OPERATOR LIST, first match on the line wins
OPERATORS = [
    (" == ", " != "),
    (" != ", " == "),
    (" && ", " || "),
    (" || ", " && "),
    (" >= ", " > "),
    (" > ", " >= "),
    (" < ", " <= "),
    (" + ", " - "),
    (" - ", " + "),
    (" ^ ", " | "),
    (" & ", " | "),
    (" | ", " & "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("(!", "("),
    ("~", ""),
]

CONTROL = re.compile(
    r"valid|enable|state|pending|ready|req|ack|marker|lock|defect|drop|gap|"
    r"count|cnt|err|tvalid|tready|commit|clear|hold|repair|take|irq|\bif\b"
)
SKIP = re.compile(
    r"^\s*(//|`|input|output|inout|wire|reg|localparam|parameter|module|"
    r"endmodule|end|begin|else\s*$|case|endcase|default|always|assign\s+\w+\s*=\s*\w+;)"
)

# FIRST TEST OF A NEW ROW, by unit
UNIT_TEST = {"vit": "test-vit", "interp": "test-interp"}
DEFAULT_TEST = "test-e2e_directed"

TIMEOUT = int(os.environ.get("MUTANT_TIMEOUT", "1200"))


def unit_of(path):
    match = re.match(r"ag_(apb_bridge|[a-z]+)", path.stem)
    return match.group(1) if match else None


def candidates(units, files=()):
    rows = []
    for path in sorted((ROOT / "rtl").glob("ag_*.v")):
        unit = unit_of(path)
        if unit not in units and str(path.relative_to(ROOT)) not in files:
            continue
        for number, text in enumerate(path.read_text().splitlines(), 1):
            code = text.split("//")[0]
            if not code.strip() or SKIP.match(code) or "rst_n" in code:
                continue
            for old, new in OPERATORS:
                if old in code:
                    kind = "control" if CONTROL.search(code) else "data"
                    rel = path.relative_to(ROOT)
                    rows.append((unit, kind, str(rel), number, old, new, text.strip()))
                    break
    return rows


def read_table():
    if not TABLE.exists():
        return []
    lines = [l for l in TABLE.read_text().splitlines() if l and not l.startswith("#")]
    return [dict(zip(FIELDS, (l.split("\t") + [""] * len(FIELDS))[: len(FIELDS)])) for l in lines[1:]]


def write_table(rows):
    body = "".join("\t".join(row[f] for f in FIELDS) + "\n" for row in rows)
    TABLE.write_text(HEADER + body)


def shuf(lines, count, seed):
    if count <= 0 or not lines:
        return []
    source = ROOT / "build" / "mutants" / "random-source"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((seed * 4096).encode())
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(lines) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.splitlines()


def draw(count, names):
    table = read_table()
    drawn_units = {row["unit"] for row in table}
    drawn_files = {row["file"] for row in table}
    files = [n for n in names if n.endswith(".v") and n not in drawn_files]
    units = [u for u in names if not u.endswith(".v") and u not in drawn_units]
    pool = candidates(units, files)
    keyed = ["\t".join(map(str, row)) for row in pool]
    control = [k for k in keyed if k.split("\t")[1] == "control"]
    data = [k for k in keyed if k.split("\t")[1] == "data"]
    picked = shuf(control, (count + 1) // 2, "agapanthus-control")
    picked += shuf(data, count // 2, "agapanthus-data")
    next_id = 1 + max([int(r["id"][1:]) for r in table] or [0])
    for line in picked:
        unit, kind, path, number, old, new, code = line.split("\t")
        values = [f"M{next_id:02d}", unit, kind, path, number, old, new]
        values += [UNIT_TEST.get(unit, DEFAULT_TEST), "", code]
        table.append(dict(zip(FIELDS, values)))
        next_id += 1
    write_table(table)


def locate(row, lines):
    """Index of the row's line: the stated line if it still holds the code, else
    the only line that does. None when the code is gone, or when it moved and
    several lines hold it, where the row must be renumbered by hand."""
    stated = int(row["line"]) - 1
    found = [i for i, text in enumerate(lines) if text.strip() == row["code"]]
    if stated in found:
        index = stated
    elif len(found) == 1:
        index = found[0]
    else:
        return None
    return index if row["old"] in lines[index] else None


def renumber():
    table = read_table()
    for row in table:
        path = ROOT / row["file"]
        index = locate(row, path.read_text().splitlines()) if path.exists() else None
        if index is None:
            print(f"{row['id']}: code gone from {row['file']} or moved to several lines")
        elif index + 1 != int(row["line"]):
            print(f"{row['id']}: line {row['line']} -> {index + 1}")
            row["line"] = str(index + 1)
    write_table(table)
    return 0


def copy_tree(dest):
    if dest.exists():
        shutil.rmtree(dest)
    dest.mkdir(parents=True)
    for item in ("rtl", "dv", "formal", "syn", "Makefile", "README.md"):
        src = ROOT / item
        if src.is_dir():
            shutil.copytree(src, dest / item, ignore=shutil.ignore_patterns("__pycache__"))
        elif src.exists():
            shutil.copy2(src, dest / item)


def mutate(row, source):
    """The text of the file with the fault applied, or None when the line is gone."""
    lines = source.read_text().splitlines(keepends=True)
    index = locate(row, lines)
    if index is None:
        return None
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    return "".join(lines)


def run_logged(command, cwd, log):
    """Runs one command in its own process group. Returns its exit code, 124 on time-out."""
    with open(log, "a") as out:
        out.write(f"$ {' '.join(command)}\n")
        out.flush()
        process = subprocess.Popen(
            command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT, start_new_session=True
        )
        try:
            return process.wait(timeout=TIMEOUT)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return 124


EQY_CONFIG = """[gold]
read_slang -I {include} {gold} --top {module}
prep -top {module}
opt_clean -purge

[gate]
read_slang -I {include} {gate} --top {module}
prep -top {module}
opt_clean -purge

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
"""


def prove_eqy(row, dest, log):
    """Proves the module that holds the row equivalent to its mutant with eqy.

    Unused nets, the loop variables among them, are purged first, because a
    loop that runs one step further leaves its variable one higher.
    """
    module = Path(row["file"]).stem
    work = dest / "eqy"
    work.mkdir(parents=True, exist_ok=True)
    file_list = (ROOT / "rtl" / "ag_prml_a.f").read_text().split()
    sources = [entry for entry in file_list if entry.endswith(".v")]
    config = work / f"{row['id']}.eqy"
    config.write_text(
        EQY_CONFIG.format(
            include=ROOT / "rtl" / "include",
            gold=" ".join(str(ROOT / f) for f in sources),
            gate=" ".join(str(dest / f) for f in sources),
            module=module,
        )
    )
    code = run_logged(["eqy", "-j", "1", "-f", config.name], work, log)
    return code == 0 and "Successfully proved designs equivalent" in log.read_text()


def prove_sby(row, dest, text, log):
    """Runs the miter of formal/mutants on the unit and its mutant, renamed."""
    module = Path(row["file"]).stem
    work = dest / "formal" / "mutants"
    config = work / f"{module}.sby"
    if not config.exists():
        log.write_text(f"no miter {config.relative_to(dest)}\n")
        return False
    renamed = re.sub(rf"^module {module}\b", f"module {module}_mutant", text, count=1, flags=re.M)
    (work / f"{module}_mutant.v").write_text(renamed)
    code = run_logged(["sby", "-f", config.name, "--prefix", str(dest / "sby")], work, log)
    return code == 0 and "DONE (PASS" in log.read_text()


def build_target(test):
    name = test.removeprefix("test-")
    if name.startswith("vit"):
        return "vit-build", test
    if name.startswith("interp"):
        return "interp-build", test
    if name.startswith("va_"):
        return "tb-a-build", f"tb-run-{name}"
    if name == "fe_equal":
        return "tb-fe-build", f"tb-run-{name}"
    return "tb-build", f"tb-run-{name}"


def run_row(row):
    ident, waiver = row["id"], row["waiver"]
    dest = ROOT / "build" / "mutants" / ident
    copy_tree(dest)
    log = dest / "mutant.log"
    log.write_text("")
    text = mutate(row, ROOT / row["file"])
    if text is None:
        return ident, row["test"], "code gone or moved to several lines, see mutants.py lines", False
    if waiver == "sby":
        proved = prove_sby(row, dest, text, log)
        return ident, "sby", "proved equivalent" if proved else "equivalence not proved", proved

    (dest / row["file"]).write_text(text)
    if waiver == "eqy":
        proved = prove_eqy(row, dest, log)
        return ident, "eqy", "proved equivalent" if proved else "equivalence not proved", proved

    # The first failing test kills the row, so later tests are not run.
    make = ["make", "--no-print-directory", "BUILD=build", "TB_TIMEOUT=100000"]
    for test in row["test"].split(","):
        build, target = build_target(test)
        code = run_logged(make + [build], dest, log)
        if code == 124:
            return ident, test, "build time-out, not a kill", False
        if code != 0:
            return ident, test, "does not build, not a kill", False
        code = run_logged(make + [target], dest, log)
        if code == 124:
            return ident, test, "wall-clock time-out, not a kill", False
        if code != 0:
            return ident, test, "killed", True
    return ident, row["test"], "SURVIVED", False


def run(units):
    table = [r for r in read_table() if r["unit"] in units or r["id"] in units]
    if not table:
        print("no mutant rows for", " ".join(units))
        return 1
    workers = int(os.environ.get("MUTANT_JOBS", max(1, (os.cpu_count() or 2) // 2)))
    start = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        results = list(pool.map(run_row, table))
    waivers = {r["id"]: r["waiver"] for r in read_table() if r["waiver"] not in ("", "eqy", "sby")}
    passed = 0
    for ident, test, verdict, kill in results:
        if not kill and ident in waivers and verdict == "SURVIVED":
            verdict += f" (waived: {waivers[ident]})"
            kill = True
        print(f"{ident} {test}: {verdict}")
        passed += kill
    print(f"mutants: {passed} passed, {len(table) - passed} failed, {time.time() - start:.0f} s")
    if len(waivers) > 2:
        print("more than two waivers in the table")
        return 1
    return 0 if passed == len(table) else 1


if __name__ == "__main__":
    if len(sys.argv) < 2 or sys.argv[1] not in ("draw", "run", "lines"):
        print(__doc__)
        sys.exit(2)
    if sys.argv[1] == "lines":
        sys.exit(renumber())
    if len(sys.argv) < 3:
        print(__doc__)
        sys.exit(2)
    if sys.argv[1] == "draw":
        sys.exit(draw(int(sys.argv[2]), sys.argv[3:]))
    sys.exit(run(sys.argv[2:]))
