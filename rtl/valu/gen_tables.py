#!/usr/bin/env python3
"""Write elk_valu_tables_pkg.sv, the exp2 and reciprocal seed tables of the vector ALU.

T[i] = round(2^(i/64) * 2^23) for i < 64 and R[i] = round(2^24 / (1 + i/128)) for i < 128,
halves rounded up. Usage: gen_tables.py OUTPUT.sv
"""
import sys
from decimal import Decimal, getcontext, ROUND_HALF_UP
from fractions import Fraction

getcontext().prec = 60


def exp2_seed(i):
    value = (Decimal(2) ** (Decimal(i) / Decimal(64))) * (Decimal(2) ** 23)
    return int(value.quantize(Decimal(1), rounding=ROUND_HALF_UP))


def recip_seed(i):
    value = Fraction(2 ** 24 * 128, 128 + i)
    return int(value + Fraction(1, 2)) if value.denominator != 1 else int(value)


def case_lines(name, width, index_width, values):
    lines = [f"  function automatic logic [{width - 1}:0] {name}(input logic [{index_width - 1}:0] index);",
             "    unique case (index)"]
    for index, value in enumerate(values):
        lines.append(f"      {index_width}'d{index}: return {width}'h{value:x};")
    lines += [f"      default: return {width}'h0;", "    endcase", "  endfunction"]
    return lines


def main():
    exp2 = [exp2_seed(i) for i in range(64)]
    recip = [recip_seed(i) for i in range(128)]
    assert all(2 ** 23 <= value < 2 ** 24 for value in exp2)
    assert recip[0] == 2 ** 24 and all(2 ** 23 < value <= 2 ** 24 for value in recip)
    out = ["// Exp2 and reciprocal seed tables written by rtl/valu/gen_tables.py.",
           "package elk_valu_tables_pkg;", ""]
    out += case_lines("exp2_seed", 24, 6, exp2)
    out.append("")
    out += case_lines("recip_seed", 25, 7, recip)
    out += ["", "endpackage", ""]
    with open(sys.argv[1], "w") as handle:
        handle.write("\n".join(out))


if __name__ == "__main__":
    main()
