#!/usr/bin/env python3
import math
import sys
from fractions import Fraction
from pathlib import Path

import ml_dtypes
import numpy as np

FLUSH_LIMIT = 2.0**-126


def bits_to_bf16(code):
    return np.array([code], dtype=np.uint16).view(ml_dtypes.bfloat16)[0]


def bf16_bits(value):
    return int(np.array([value], dtype=ml_dtypes.bfloat16).view(np.uint16)[0])


def f32_bits(value):
    return int(np.array([value], dtype=np.float32).view(np.uint32)[0])


def bits_to_f32(code):
    return float(np.array([code], dtype=np.uint32).view(np.float32)[0])


def is_nan_f32(code):
    return (code >> 23) & 0xFF == 0xFF and code & 0x7FFFFF != 0


# Expected BF16 code of an FP32 input: nearest even with an unbounded exponent, then
# flush below 2^-126, subnormal inputs read as zero, and the canonical NaN.
def expected_cvtfb(code):
    sign = code >> 31
    exponent = (code >> 23) & 0xFF
    if exponent == 0xFF:
        return 0x7FC0 if code & 0x7FFFFF else code >> 16
    if exponent == 0:
        return sign << 15
    value = bits_to_f32(code)
    mantissa, power = math.frexp(abs(value))
    rounded = math.ldexp(round(math.ldexp(mantissa, 8)), power - 8)
    if rounded < FLUSH_LIMIT:
        return sign << 15
    reference = bf16_bits(np.float32(value))
    if rounded > float(ml_dtypes.finfo(ml_dtypes.bfloat16).max):
        return (sign << 15) | 0x7F80
    unbounded = bf16_bits(np.float32(math.copysign(rounded, value)))
    if rounded >= FLUSH_LIMIT * 2 and reference != unbounded:
        raise AssertionError(f"ml-dtypes and the unbounded rounding differ on {code:08x}")
    return reference


def check_kv(path):
    errors = 0
    for line in path.read_text().split("\n"):
        if not line:
            continue
        code, e4m3, int8 = (int(field, 16) for field in line.split())
        fp8 = np.array([code], dtype=np.uint8).view(ml_dtypes.float8_e4m3fn)[0]
        want = 0x7FC0 if np.isnan(float(fp8)) else bf16_bits(ml_dtypes.bfloat16(float(fp8)))
        if e4m3 != want:
            print(f"E4M3 {code:02x}: model {e4m3:04x}, ml-dtypes {want:04x}")
            errors += 1
        want = bf16_bits(np.array([code], dtype=np.uint8).view(np.int8).astype(ml_dtypes.bfloat16)[0])
        if int8 != want:
            print(f"INT8 {code:02x}: model {int8:04x}, ml-dtypes {want:04x}")
            errors += 1
    return errors


def check_cvtbf(path):
    errors = 0
    for line in path.read_text().split("\n"):
        if not line:
            continue
        code, result = (int(field, 16) for field in line.split())
        value = np.float32(bits_to_bf16(code))
        want = f32_bits(value)
        if (code >> 7) & 0xFF == 0:
            want = (code >> 15) << 31
        elif np.isnan(value):
            want = 0x7FC00000
        if result != want:
            print(f"CVTBF {code:04x}: model {result:08x}, expected {want:08x}")
            errors += 1
    return errors


def check_cvtfb(path):
    errors = 0
    for line in path.read_text().split("\n"):
        if not line:
            continue
        code, result = (int(field, 16) for field in line.split())
        want = expected_cvtfb(code)
        if result != want:
            print(f"CVTFB {code:08x}: model {result:04x}, expected {want:04x}")
            errors += 1
    return errors


def spec_exp2(code):
    if is_nan_f32(code):
        return 0x7FC00000
    if (code >> 23) & 0xFF == 0:
        code &= 0x80000000
    y = decode(code)
    if isinstance(y, tuple):
        if y[0] == "zero":
            y = Fraction(0)
        else:
            return 0x7F800000 if y[1] > 0 else 0
    if y >= 128:
        return 0x7F800000
    if y < -126:
        return 0
    whole = math.floor(y * 65536)
    exponent, fraction = whole >> 16, whole & 0xFFFF
    index, rest = fraction >> 10, fraction & 0x3FF
    u = (rest * 11629080) >> 16
    v = (u * u) >> 25
    p = (1 << 24) + u + v
    table = round_half_up(2 ** (index / 64) * 2**23)
    m = min((table * p) >> 24, (1 << 24) - 1)
    return ((exponent + 127) << 23) | (m - (1 << 23))


def round_half_up(value):
    return math.floor(value + 0.5)


def spec_recip(code):
    sign = code & 0x80000000
    exponent = (code >> 23) & 0xFF
    mantissa = code & 0x7FFFFF
    if exponent == 0xFF:
        return 0x7FC00000 if mantissa else sign
    if exponent == 0:
        return sign | 0x7F800000
    index, rest = mantissa >> 16, mantissa & 0xFFFF
    table = round_half_up(2**24 / (1 + index / 128))
    w = (rest * table) >> 23
    q = (w * w) >> 24
    y = (table * ((1 << 24) - w + q)) >> 24
    if y >= 1 << 24:
        biased, fraction = 254 - exponent, 0
    else:
        biased, fraction = 253 - exponent, max(y, 1 << 23) - (1 << 23)
    if biased <= 0:
        return sign
    return sign | (biased << 23) | fraction


def check_functions(path):
    worst = {"exp2": 0.0, "recip": 0.0}
    limit = {"exp2": 2.0**-20, "recip": 2.0**-18}
    errors = 0
    for line in path.read_text().split("\n"):
        if not line:
            continue
        name, argument, result = line.split()
        exact = (spec_exp2 if name == "exp2" else spec_recip)(int(argument, 16))
        if exact != int(result, 16):
            if errors < 10:
                print(f"{name} {argument}: model {result}, algorithm steps {exact:08x}")
            errors += 1
        x = bits_to_f32(int(argument, 16))
        got = bits_to_f32(int(result, 16))
        # The algorithm reads its argument to 2^-16, so compare with that argument.
        want = 2.0 ** (math.floor(x * 65536.0) / 65536.0) if name == "exp2" else 1.0 / x
        if name == "exp2" and x < -126.0:
            want = 0.0
        if name == "exp2" and x >= 128.0:
            want = math.inf
        if abs(want) < FLUSH_LIMIT:
            want = math.copysign(0.0, want)
        if math.isinf(want) or want == 0.0:
            if got != want:
                print(f"{name}({x!r}): model {got!r}, expected {want!r}")
                errors += 1
            continue
        error = abs(got - want) / abs(want)
        worst[name] = max(worst[name], error)
    for name, value in worst.items():
        print(f"{name}: largest relative error {value:.3e} (limit {limit[name]:.3e})")
        if value >= limit[name]:
            errors += 1
    return errors


# EXACT FP32 ARITHMETIC WITH FLUSH AND CANONICAL NAN
def decode(code):
    sign = -1 if code >> 31 else 1
    exponent = (code >> 23) & 0xFF
    if exponent == 0xFF:
        return "nan" if code & 0x7FFFFF else ("inf", sign)
    if exponent == 0:
        return ("zero", sign)
    return Fraction(sign * ((code & 0x7FFFFF) | 0x800000)) * Fraction(2) ** (exponent - 150)


def encode(value, negative_zero=False, bits=24):
    if value == 0:
        return 0x80000000 if negative_zero else 0
    sign = 0x80000000 if value < 0 else 0
    magnitude = abs(value)
    exponent = magnitude.numerator.bit_length() - magnitude.denominator.bit_length()
    if Fraction(2) ** exponent > magnitude:
        exponent -= 1
    scaled = magnitude / Fraction(2) ** (exponent - bits + 1)
    whole = math.floor(scaled)
    rest = scaled - whole
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and whole % 2):
        whole += 1
    if whole == 1 << bits:
        whole >>= 1
        exponent += 1
    biased = exponent + 127
    if biased <= 0:
        return sign
    if biased >= 255:
        return sign | 0x7F800000
    return sign | (biased << 23) | ((whole - (1 << (bits - 1))) << (24 - bits))


def ref_add(a, b):
    x, y = decode(a), decode(b)
    if x == "nan" or y == "nan":
        return 0x7FC00000
    if isinstance(x, tuple) and x[0] == "inf" and isinstance(y, tuple) and y[0] == "inf":
        return 0x7FC00000 if x[1] != y[1] else a
    if isinstance(x, tuple) and x[0] == "inf":
        return a
    if isinstance(y, tuple) and y[0] == "inf":
        return b
    if isinstance(x, tuple) and isinstance(y, tuple):
        return 0x80000000 if x[1] < 0 and y[1] < 0 else 0
    if isinstance(x, tuple):
        return b
    if isinstance(y, tuple):
        return a
    return encode(x + y)


def ref_mul(a, b):
    x, y = decode(a), decode(b)
    negative = (a ^ b) >> 31
    if x == "nan" or y == "nan":
        return 0x7FC00000
    infinite = (isinstance(x, tuple) and x[0] == "inf") or (isinstance(y, tuple) and y[0] == "inf")
    zero = (isinstance(x, tuple) and x[0] == "zero") or (isinstance(y, tuple) and y[0] == "zero")
    if infinite:
        return 0x7FC00000 if zero else (negative << 31) | 0x7F800000
    if zero:
        return negative << 31
    return encode(x * y)


def ref_max(a, b):
    x, y = decode(a), decode(b)
    if x == "nan" or y == "nan":
        return 0x7FC00000
    def key(v):
        if isinstance(v, tuple):
            return math.inf * v[1] if v[0] == "inf" else 0
        return v
    def flushed(code):
        return code & 0x80000000 if (code >> 23) & 0xFF == 0 else code
    if key(x) == 0 and key(y) == 0:
        return 0x80000000 if a >> 31 and b >> 31 else 0
    return flushed(a) if key(x) >= key(y) else flushed(b)


def ref_ceil(a):
    x = decode(a)
    if x == "nan":
        return 0x7FC00000
    if isinstance(x, tuple):
        return a & 0x80000000 if x[0] == "zero" else a
    if abs(x) >= 2**23:
        return a
    if -1 < x < 0:
        return 0x80000000
    return encode(Fraction(math.ceil(x)))


def ref_qk(pairs):
    products = []
    for q, k in pairs:
        if (q >> 7) & 0xFF == 0xFF or (k >> 7) & 0xFF == 0xFF:
            return 0x7FC00000
        if (q >> 7) & 0xFF == 0 or (k >> 7) & 0xFF == 0:
            continue
        significand = ((q & 0x7F) | 0x80) * ((k & 0x7F) | 0x80)
        exponent = ((q >> 7) & 0xFF) + ((k >> 7) & 0xFF) - 268
        products.append(((q ^ k) >> 15, significand, exponent))
    if not products:
        return 0
    top = max(exponent for _, _, exponent in products)
    total = 0
    for negative, significand, exponent in products:
        aligned = math.floor(Fraction(significand) * Fraction(2) ** (exponent - top + 14))
        total += -aligned if negative else aligned
    return encode(Fraction(total) * Fraction(2) ** (top - 14))


def check_arith(path):
    errors = 0
    counts = {}
    for line in path.read_text().split("\n"):
        fields = line.split()
        if not fields:
            continue
        name = fields[0]
        counts[name] = counts.get(name, 0) + 1
        if name == "qk":
            count = int(fields[1])
            codes = [int(field, 16) for field in fields[2:2 + 2 * count]]
            want = ref_qk(list(zip(codes[0::2], codes[1::2])))
            got = int(fields[-1], 16)
            argument = f"{count} pairs"
        else:
            codes = [int(field, 16) for field in fields[1:]]
            got = codes[-1]
            if name == "ceil":
                want = ref_ceil(codes[0])
            else:
                want = {"add": ref_add, "mul": ref_mul, "max": ref_max}[name](codes[0], codes[1])
            argument = " ".join(f"{code:08x}" for code in codes[:-1])
        if got != want:
            if errors < 10:
                print(f"{name} {argument}: model {got:08x}, exact {want:08x}")
            errors += 1
    print("arithmetic: " + ", ".join(f"{count} {name}" for name, count in counts.items()))
    return errors


# EXP2B AND ROW REDUCTIONS, AS INSTRUCTIONS
def cvtbf(code):
    if (code >> 7) & 0xFF == 0:
        return (code >> 15) << 31
    value = np.float32(bits_to_bf16(code))
    return 0x7FC00000 if np.isnan(value) else f32_bits(value)


def row_result(name, vl, imm, row, source):
    if name == "EXP2B":
        out = bytearray()
        for e in range(vl):
            x = int.from_bytes(source[4 * e:4 * e + 4], "little")
            bias = int.from_bytes(row[4 * (e % 8):4 * (e % 8) + 4], "little")
            out += expected_cvtfb(spec_exp2(ref_add(ref_mul(x, imm), bias))).to_bytes(2, "little")
        return out
    out = bytearray()
    for r in range(8):
        if name == "RSUMB":
            values = [cvtbf(int.from_bytes(source[2 * e:2 * e + 2], "little")) for e in range(r, vl, 8)]
        else:
            values = [int.from_bytes(source[4 * e:4 * e + 4], "little") for e in range(r, vl, 8)]
        if name == "RMAX":
            total = 0xFF800000
            for value in values:
                total = ref_max(total, value)
        else:
            parts = [0, 0, 0, 0]
            for j, value in enumerate(values):
                parts[j % 4] = ref_add(parts[j % 4], value)
            total = ref_add(ref_add(parts[0], parts[1]), ref_add(parts[2], parts[3]))
        out += total.to_bytes(4, "little")
    return out


def check_rows(path):
    errors = 0
    counts = {}
    worst = 0.0
    register_bytes = None
    for line in path.read_text().split("\n"):
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "register":
            register_bytes = int(fields[1])
            continue
        name, n, vl, vd, imm, cause = fields[0].removeprefix("OP_"), *(int(field) for field in fields[1:4]), \
            int(fields[4], 16), int(fields[5])
        row, source, result = (bytes.fromhex(field) for field in fields[6:9])
        counts[name] = counts.get(name, 0) + 1
        written = {"EXP2B": (n + 1) // 2}.get(name, 1)
        limit = n * register_bytes // (2 if name == "RSUMB" else 4)
        illegal = vl == 0 or vl > limit or vd + written > 32
        if illegal:
            if cause != 1 or result != bytes([0xEE]) * len(result):
                if errors < 10:
                        print(f"{name} n {n} vl {vl} vd {vd}: expected an illegal instruction, model cause {cause}")
                errors += 1
            continue
        want = bytearray(row_result(name, vl, imm, row, source))
        want += bytes(written * register_bytes - len(want))
        want += bytes([0xEE]) * (len(result) - len(want))
        if cause != 0 or bytes(want) != result:
            if errors < 10:
                print(f"{name} n {n} vl {vl} vd {vd} imm {imm:08x}: model cause {cause}, "
                      f"first difference at byte {next(i for i in range(len(want)) if i >= len(result) or want[i] != result[i])}")
            errors += 1
            continue
        if name == "RSUMB":
            for r in range(8):
                values = [float(np.float32(bits_to_f32(cvtbf(int.from_bytes(source[2 * e:2 * e + 2], "little")))))
                          for e in range(r, vl, 8)]
                if not values or not all(math.isfinite(value) for value in values):
                    continue
                exact = math.fsum(values)
                got = bits_to_f32(int.from_bytes(result[4 * r:4 * r + 4], "little"))
                scale = math.fsum(abs(value) for value in values)
                if scale > 0:
                    worst = max(worst, abs(got - exact) / scale)
    print("row instructions: " + ", ".join(f"{count} {name}" for name, count in counts.items())
          + f", RSUMB error against float64 at most {worst:.2e} of the sum of magnitudes")
    if worst > 2.0**-20:
        errors += 1
    return errors


def main():
    folder = Path(sys.argv[1] if len(sys.argv) > 1 else ".")
    errors = 0
    errors += check_kv(folder / "fmt_kv.txt")
    errors += check_cvtbf(folder / "fmt_cvtbf.txt")
    errors += check_cvtfb(folder / "fmt_cvtfb.txt")
    errors += check_functions(folder / "fmt_func.txt")
    errors += check_arith(folder / "fmt_arith.txt")
    errors += check_rows(folder / "fmt_rows.txt")
    print(f"{'PASS' if errors == 0 else 'FAIL'} formats ({errors} errors)")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
