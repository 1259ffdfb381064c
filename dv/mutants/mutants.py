"""Draws and runs the mutant table.

Every row of dv/mutants/table.tsv is a deliberate test bug: a one-line
fault planted in a copy of the RTL to show that its catching test fails.
The product RTL never contains them and has no switch for them.

  mutants.py draw N      add N rows drawn with shuf from units not yet drawn
  mutants.py draw N FILE..  add N rows drawn from new files of units already drawn
  mutants.py run NAME..  run the rows of the named units or row ids, each on its own copy
"""

import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "table.tsv"
HEADER = (
    "# Deliberate test bugs. Each row is a one-line fault applied to a copy\n"
    "# of the RTL, never to the product, to show that its test catches it.\n"
    "id\tunit\tclass\tfile\tline\told\tnew\ttest\twaiver\n"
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

# CATCHING TEST OF EACH UNIT, with the target that builds it
UNIT_TEST = {
    "vit": ("vit-build", "test-vit"),
    "interp": ("interp-build", "test-interp"),
}
DEFAULT_TEST = ("tb-build", "test-top-func")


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
                    rows.append((unit, kind, str(rel), number, old, new))
                    break
    return rows


def read_table():
    if not TABLE.exists():
        return []
    lines = [l for l in TABLE.read_text().splitlines() if l and not l.startswith("#")]
    return [(l.split("\t") + [""])[:9] for l in lines[1:]]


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
    drawn_units = {row[1] for row in table}
    drawn_files = {row[3] for row in table}
    files = [n for n in names if n.endswith(".v") and n not in drawn_files]
    units = [u for u in names if not u.endswith(".v") and u not in drawn_units]
    pool = candidates(units, files)
    keyed = ["\t".join(map(str, row)) for row in pool]
    control = [k for k in keyed if k.split("\t")[1] == "control"]
    data = [k for k in keyed if k.split("\t")[1] == "data"]
    picked = shuf(control, (count + 1) // 2, "agapanthus-control")
    picked += shuf(data, count // 2, "agapanthus-data")
    next_id = 1 + max([int(r[0][1:]) for r in table] or [0])
    out = TABLE.read_text() if TABLE.exists() else HEADER
    for line in picked:
        unit, kind, path, number, old, new = line.split("\t")
        test = UNIT_TEST.get(unit, DEFAULT_TEST)[1]
        out += f"M{next_id:02d}\t{unit}\t{kind}\t{path}\t{number}\t{old}\t{new}\t{test}\t\n"
        next_id += 1
    TABLE.write_text(out)


def apply_copy(row, dest):
    path, number, old, new = row[3], row[4], row[5], row[6]
    if dest.exists():
        shutil.rmtree(dest)
    dest.mkdir(parents=True)
    for item in ("rtl", "dv", "formal", "syn", "Makefile", "README.md"):
        src = ROOT / item
        if src.is_dir():
            shutil.copytree(src, dest / item, ignore=shutil.ignore_patterns("__pycache__"))
        elif src.exists():
            shutil.copy2(src, dest / item)
    target = dest / path
    lines = target.read_text().splitlines(keepends=True)
    index = int(number) - 1
    if old not in lines[index]:
        return False
    lines[index] = lines[index].replace(old, new, 1)
    target.write_text("".join(lines))
    return True


EQY_CONFIG = """[gold]
read_slang -I {include} {gold} --top {module}
prep -top {module}

[gate]
read_slang -I {include} {gate} --top {module}
prep -top {module}

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
"""


def prove_row(row, dest):
    """Proves the mutated unit equivalent to the original with eqy."""
    ident, path = row[0], row[3]
    module = Path(path).stem
    work = dest / "eqy"
    work.mkdir(parents=True, exist_ok=True)
    config = work / f"{ident}.eqy"
    config.write_text(
        EQY_CONFIG.format(
            include=ROOT / "rtl" / "include",
            gold=ROOT / path,
            gate=dest / path,
            module=module,
        )
    )
    result = subprocess.run(
        ["timeout", "1200", "eqy", "-f", config.name],
        cwd=work,
        capture_output=True,
        text=True,
    )
    (dest / "mutant.log").write_text(result.stdout + result.stderr)
    if result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout:
        return ident, "eqy", "proved equivalent", True
    return ident, "eqy", "equivalence not proved", False


def run_row(row):
    ident, test = row[0], row[7]
    dest = ROOT / "build" / "mutants" / ident
    if not apply_copy(row, dest):
        return ident, test, "line changed, row must be redrawn", False
    if row[8] == "eqy":
        return prove_row(row, dest)
    build = {t: b for b, t in UNIT_TEST.values()}.get(test, DEFAULT_TEST[0])
    env = dict(os.environ, BUILD="build")
    steps = []
    for target in (build, test):
        steps.append(
            subprocess.run(
                ["timeout", "1200", "make", "-C", str(dest), target, "BUILD=build", "TB_JOBS=3"],
                capture_output=True,
                text=True,
                env=env,
            )
        )
        if steps[-1].returncode != 0:
            break
    log = "".join(step.stdout + step.stderr for step in steps)
    (dest / "mutant.log").write_text(log)
    if steps[0].returncode != 0:
        return ident, test, "does not build, not a kill", False
    if steps[-1].returncode == 124:
        return ident, test, "wall-clock time-out, not a kill", False
    if steps[-1].returncode != 0:
        return ident, test, "killed", True
    return ident, test, "SURVIVED", False


def run(units):
    table = [r for r in read_table() if r[1] in units or r[0] in units]
    if not table:
        print("no mutant rows for", " ".join(units))
        return 1
    workers = int(os.environ.get("MUTANT_JOBS", max(1, (os.cpu_count() or 2) // 3)))
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        results = list(pool.map(run_row, table))
    waivers = {row[0]: row[8] for row in table if row[8] and row[8] != "eqy"}
    killed = waived = 0
    for ident, test, verdict, kill in results:
        if not kill and ident in waivers and verdict == "SURVIVED":
            verdict += f" (waived: {waivers[ident]})"
            waived += 1
        print(f"{ident} {test}: {verdict}")
        killed += kill
    failed = len(table) - killed - waived
    print(f"mutants: {killed + waived} passed, {failed} failed")
    if len(waivers) > 2:
        print("more than two waivers in the table")
        return 1
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    if len(sys.argv) < 3 or sys.argv[1] not in ("draw", "run"):
        print(__doc__)
        sys.exit(2)
    if sys.argv[1] == "draw":
        sys.exit(draw(int(sys.argv[2]), sys.argv[3:]))
    sys.exit(run(sys.argv[2:]))
