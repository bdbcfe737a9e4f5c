#!/usr/bin/env python3
"""Writes elk_qos_stride_rom.sv, the WFQ stride of every 8-bit class weight."""

import argparse
from pathlib import Path

STRIDE_W = 21
ZERO_WEIGHT_STRIDE = 1 << 16  # classes of weight 0 share among themselves as if of weight 1


def stride(weight):
    if weight == 0:
        return ZERO_WEIGHT_STRIDE
    return 65536 // weight


def render():
    lines = [
        "// WFQ strides of the class weights, written by rtl/qos/gen_stride_table.py.",
        "module elk_qos_stride_rom (",
        "    input  logic [ 7:0] weight_i,",
        f"    output logic [{STRIDE_W - 1}:0] stride_o",
        ");",
        "",
        "  always_comb begin",
        "    unique case (weight_i)",
    ]
    for weight in range(256):
        label = f"8'd{weight}:"
        lines.append(f"      {label:<8}stride_o = {STRIDE_W}'d{stride(weight)};")
    lines += [
        "    endcase",
        "  end",
        "",
        "endmodule",
        "",
    ]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    default = Path(__file__).with_name("elk_qos_stride_rom.sv")
    parser.add_argument("-o", "--output", type=Path, default=default)
    args = parser.parse_args()
    args.output.write_text(render())


if __name__ == "__main__":
    main()
