import subprocess
from pathlib import Path

from agmodel import constants as C
from agmodel.regs import Registers

ROOT = Path(__file__).resolve().parents[3]

ARRAYS = {prefix + "0" for prefix in C.REG_ARRAY}
SCALAR = [name for name in C.REG if name not in ARRAYS]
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
    "QUAL_WINDOW",
    "LOOP_GAIN",
    "ADAPT",
]
# Registers that reset to zero and have a reset macro of their own
ZERO_RESET = ["LOCK_WORDS", "QUAL_SUM", "QUAL_COUNT", "SNAP_STATUS"] + list(C.COUNTERS)
ZERO_RESET += [name for name in C.REG if name.startswith("SNAP_") and name not in ARRAYS]
ZERO_RESET.remove("SNAP_CTRL")
INTERRUPTS = {
    "LOCK_GAIN": C.IRQ_LOCK_GAIN,
    "DEFECT_START": C.IRQ_DEFECT_START,
    "DEFECT_END": C.IRQ_DEFECT_END,
    "DROP": C.IRQ_DROP,
    "COMMIT": C.IRQ_COMMIT,
    "LOCK_LOSS": C.IRQ_LOCK_LOSS,
    "CNT_SAT": C.IRQ_CNT_SAT,
    "QUAL": C.IRQ_QUAL,
    "SNAP": C.IRQ_SNAP,
}
FIELDS = {
    "SNAP_CTRL_TAKE": C.SNAP_TAKE,
    "SNAP_STATUS_BUSY": C.SS_BUSY,
    "SNAP_STATUS_VALID": C.SS_VALID,
    "SNAP_STATUS_SEQ": C.SS_SEQ,
}
for _bit, _name in enumerate(C.COUNTERS):
    FIELDS["CNT_CLEAR_" + _name[4:]] = _bit
for _name, _bit in INTERRUPTS.items():
    FIELDS["INT_" + _name] = _bit

# Snapshot fields whose width depends on the variant. The loop integrator
# holds 16 fraction bits below the DCO code or NCO step.
RATE_BITS = {variant: Registers(variant).rate_bits for variant in (C.VARIANT_S, C.VARIANT_A)}
VARIANT_MASKS = {
    "SNAP_DCO_WORD": RATE_BITS[C.VARIANT_S],
    "SNAP_DCO_NCO": RATE_BITS[C.VARIANT_A],
    "SNAP_INTEG_DCO": RATE_BITS[C.VARIANT_S] + 16,
    "SNAP_INTEG_NCO": RATE_BITS[C.VARIANT_A] + 16,
}


def header_values(tmp_path):
    lines = ['#include <stdio.h>', '#include "ag_prml_regs.h"', "int main(void) {"]
    for name in SCALAR:
        lines.append(f'  printf("{name} %u\\n", (unsigned)AG_{name}_OFFSET);')
    for prefix, count in C.REG_ARRAY.items():
        for i in range(count):
            lines.append(f'  printf("{prefix}{i} %u\\n", (unsigned)AG_{prefix}_OFFSET({i}));')
    for name in RESET + ZERO_RESET:
        lines.append(f'  printf("{name}_RESET %u\\n", (unsigned)AG_{name}_RESET);')
    for name in FIELDS:
        lines.append(f'  printf("{name}_SHIFT %u\\n", (unsigned)AG_{name}_SHIFT);')
    lines.append('  printf("INT_ALL_MASK %u\\n", (unsigned)AG_INT_ALL_MASK);')
    for name in VARIANT_MASKS:
        lines.append(f'  printf("{name}_MASK %u\\n", (unsigned)AG_{name}_MASK);')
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
    for name in SCALAR:
        assert values[name] == C.REG[name], name
    for prefix, count in C.REG_ARRAY.items():
        for i in range(count):
            assert values[f"{prefix}{i}"] == C.REG[prefix + "0"] + 4 * i, (prefix, i)
    for name in RESET:
        assert values[f"{name}_RESET"] == getattr(C, f"{name}_RESET"), name
    registers = Registers()
    for name in ZERO_RESET:
        assert values[f"{name}_RESET"] == registers.peek(name) == 0, name
    for name, bit in FIELDS.items():
        assert values[f"{name}_SHIFT"] == bit, name
    assert values["INT_ALL_MASK"] == (1 << C.NIRQ) - 1
    for name, width in VARIANT_MASKS.items():
        assert values[f"{name}_MASK"] == (1 << width) - 1, name
