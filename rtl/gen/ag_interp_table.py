#!/usr/bin/env python3
"""Write rtl/ag_interp_table.v, the cubic Lagrange coefficient table."""

import argparse
from fractions import Fraction

PHASES = 64
SCALE = 256
OUTER_W = 5  # magnitude of h0 and h3, which are never positive
INNER_W = 8  # h1 and h2, which are never negative


def basis(u):
    return [
        -u * (u - 1) * (u - 2) / 6,
        (u + 1) * (u - 1) * (u - 2) / 2,
        -(u + 1) * u * (u - 2) / 2,
        (u + 1) * u * (u - 1) / 6,
    ]


def row(phase):
    u = Fraction(2 * phase + 1, 2 * PHASES)
    exact = [value * SCALE for value in basis(u)]
    rounded = []
    for value in exact:
        low = value.numerator // value.denominator
        if value - low == Fraction(1, 2):
            raise ValueError(f"tie in row {phase}")
        rounded.append(low + 1 if value - low > Fraction(1, 2) else low)
    # The rounding error goes to the largest tap, so every row passes DC exactly.
    largest = max(range(4), key=lambda tap: rounded[tap])
    rounded[largest] += SCALE - sum(rounded)
    return rounded


def table():
    rows = [row(phase) for phase in range(PHASES)]
    for phase in range(PHASES):
        assert rows[PHASES - 1 - phase] == rows[phase][::-1]
    return rows


def fields(taps):
    assert taps[0] <= 0 and taps[3] <= 0 and taps[1] >= 0 and taps[2] >= 0
    assert -taps[0] < (1 << OUTER_W) and -taps[3] < (1 << OUTER_W)
    assert taps[1] < (1 << INNER_W) and taps[2] < (1 << INNER_W)
    return [
        f"{OUTER_W}'d{-taps[3]}",
        f"{INNER_W}'d{taps[2]}",
        f"{INNER_W}'d{taps[1]}",
        f"{OUTER_W}'d{-taps[0]}",
    ]


def verilog(rows):
    lines = [
        "// Cubic Lagrange coefficients per phase, written by rtl/gen/ag_interp_table.py.",
        "module ag_interp_table (",
        "    interp_phase,",
        "    interp_coef",
        ");",
        "",
        "  `include \"ag_defs.vh\"",
        "",
        "  input wire [AG_INTERP_PHASE_W-1:0] interp_phase;",
        "  output reg [AG_INTERP_TABLE_W-1:0] interp_coef;  // -h3, h2, h1, -h0 from the top",
        "",
        "  always @(*) begin",
        "    case (interp_phase)",
    ]
    for phase, taps in enumerate(rows):
        lines.append(f"      6'd{phase}: interp_coef = {{{', '.join(fields(taps))}}};")
    lines += [
        "      default: interp_coef = {AG_INTERP_TABLE_W{1'b0}};",
        "    endcase",
        "  end",
        "",
        "endmodule",
    ]
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="rtl/ag_interp_table.v")
    parser.add_argument("--print", action="store_true", help="print the table as in the notes")
    args = parser.parse_args()
    rows = table()
    if args.print:
        for phase, taps in enumerate(rows):
            print(f"{phase:4d}" + "".join(f"{tap:6d}" for tap in taps))
        return
    with open(args.out, "w", encoding="ascii") as handle:
        handle.write(verilog(rows))


if __name__ == "__main__":
    main()
