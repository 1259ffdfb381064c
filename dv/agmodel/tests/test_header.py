import subprocess
from pathlib import Path

from agmodel import constants as C

ROOT = Path(__file__).resolve().parents[3]

SCALAR = [name for name in C.REG if name not in ("COEF0", "LEVEL0")]
RESET = [
    "TARGET",
    "DCO_INIT",
    "DCO_MIN",
    "DCO_MAX",
    "DEFECT_LEVEL",
    "DEFECT_TIME",
    "LOCK_CFG",
    "LOCK_TIME",
    "NCO_INIT",
    "NCO_MAX",
    "PREFILTER",
    "LOOP_GAIN",
    "ADAPT",
]


def header_values(tmp_path):
    lines = ['#include <stdio.h>', '#include "ag_prml_regs.h"', "int main(void) {"]
    for name in SCALAR:
        lines.append(f'  printf("{name} %u\\n", (unsigned)AG_{name}_OFFSET);')
    lines.append('  printf("COEF0 %u\\n", (unsigned)AG_COEF_OFFSET(0));')
    lines.append('  printf("LEVEL0 %u\\n", (unsigned)AG_LEVEL_OFFSET(0));')
    for name in RESET:
        lines.append(f'  printf("{name}_RESET %u\\n", (unsigned)AG_{name}_RESET);')
    lines.append("  return 0;\n}")
    source = tmp_path / "dump.c"
    source.write_text("\n".join(lines))
    binary = tmp_path / "dump"
    subprocess.run(
        ["gcc", "-Wall", "-Werror", "-I", str(ROOT / "sw"), str(source), "-o", str(binary)],
        check=True,
    )
    output = subprocess.run([str(binary)], capture_output=True, text=True, check=True).stdout
    return {key: int(value) for key, value in (line.split() for line in output.splitlines())}


def test_header_matches_register_map(tmp_path):
    values = header_values(tmp_path)
    for name, address in C.REG.items():
        assert values[name] == address, name
    for name in RESET:
        assert values[f"{name}_RESET"] == getattr(C, f"{name}_RESET"), name
