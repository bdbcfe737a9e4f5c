#!/usr/bin/env python3
import math
import sys
from pathlib import Path

import ml_dtypes
import numpy as np

KV_FP8 = 1
KV_INT8 = 2
NAMES = {KV_FP8: "E4M3", KV_INT8: "INT8"}
E4M3_MAX = 448.0
INT8_MAX = 127.0


def bf16_values(codes):
    codes = np.asarray(codes, dtype=np.uint16)
    with np.errstate(invalid="ignore"):
        values = codes.view(ml_dtypes.bfloat16).astype(np.float64)
    # Subnormal inputs are read as zero of the same sign.
    subnormal = (codes & 0x7F80) == 0
    return np.where(subnormal, np.copysign(0.0, values), values)


# Exact product of two BF16 values, which float64 holds without rounding.
def products(sources, multipliers):
    return bf16_values(sources) * bf16_values(multipliers)


def expected_int8(product):
    nan = np.isnan(product)
    rounded = np.rint(np.where(nan, 0.0, product))
    saturated = nan | (np.abs(rounded) > INT8_MAX)
    codes = np.clip(rounded, -INT8_MAX, INT8_MAX).astype(np.int8).view(np.uint8)
    return codes, saturated


# E4M3 value of each product with an unbounded exponent, four significant bits from 2^-6 up
# and steps of 2^-9 below.
def unbounded_e4m3(product):
    magnitude = np.abs(np.where(np.isfinite(product), product, 0.0))
    _, exponent = np.frexp(magnitude)
    quantum = np.ldexp(1.0, np.maximum(exponent - 4, -9))
    return np.rint(magnitude / quantum) * quantum


def expected_e4m3(product):
    nan = np.isnan(product)
    saturated = nan | np.isinf(product) | (unbounded_e4m3(product) > E4M3_MAX)
    clipped = np.clip(np.where(nan, 0.0, product), -E4M3_MAX, E4M3_MAX)
    codes = clipped.astype(ml_dtypes.float8_e4m3fn).view(np.uint8).copy()
    codes[nan] = 0x7F
    return codes, saturated


def read_dump(path):
    rows = []
    for line in path.read_text().split("\n"):
        fields = line.split()
        if fields:
            rows.append((int(fields[0]), int(fields[1], 16), int(fields[2], 16), int(fields[3], 16),
                         int(fields[4])))
    return rows


def read_cases(path):
    cases = []
    for line in path.read_text().split("\n"):
        fields = line.split(maxsplit=2)
        if len(fields) >= 2:
            cases.append((int(fields[0], 16), int(fields[1], 16), fields[2] if len(fields) > 2 else ""))
    return cases


def check(rows, fmt):
    picked = [row for row in rows if row[0] == fmt]
    sources = np.array([row[1] for row in picked], dtype=np.uint16)
    multipliers = np.array([row[2] for row in picked], dtype=np.uint16)
    seen = np.array([row[3] for row in picked], dtype=np.uint8)
    seen_saturated = np.array([row[4] for row in picked], dtype=bool)
    with np.errstate(invalid="ignore"):
        product = products(sources, multipliers)
    want, want_saturated = (expected_int8 if fmt == KV_INT8 else expected_e4m3)(product)
    bad = np.nonzero((seen != want) | (seen_saturated != want_saturated))[0]
    for i in bad[:10]:
        print(f"{NAMES[fmt]} {sources[i]:04x} x {multipliers[i]:04x} = {product[i]!r}: model "
              f"{seen[i]:02x} saturated {int(seen_saturated[i])}, expected {want[i]:02x} saturated "
              f"{int(want_saturated[i])}")
    print(f"{NAMES[fmt]}: {len(picked)} conversions, {int(want_saturated.sum())} saturated, "
          f"{len(bad)} differ")
    return len(bad) + (1 if not picked else 0)


def main():
    if len(sys.argv) != 3:
        print("usage: check_quant.py FORMATS_DIR CASES")
        return 2
    rows = read_dump(Path(sys.argv[1]) / "fmt_quant.txt")
    errors = 0

    # Every special case must be in the dump for both formats
    present = {(row[0], row[1], row[2]) for row in rows}
    cases = read_cases(Path(sys.argv[2]))
    for source, multiplier, note in cases:
        for fmt in NAMES:
            if (fmt, source, multiplier) not in present:
                print(f"special case {source:04x} x {multiplier:04x} ({note}) missing for {NAMES[fmt]}")
                errors += 1
    print(f"{len(cases)} special cases")

    for fmt in NAMES:
        errors += check(rows, fmt)
    print(f"{'PASS' if errors == 0 else 'FAIL'} quantize ({errors} errors)")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
