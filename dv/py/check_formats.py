#!/usr/bin/env python3
"""Element format conversions of the C reference model against ml_dtypes and NumPy."""

import ctypes
import sys
from pathlib import Path

import ml_dtypes
import numpy as np

FP32_NAN = 0x7FC00000
E4M3_NAN = 0x7F
RNG = np.random.default_rng(20261220)


def load_model(build_dir):
    library = ctypes.CDLL(str(Path(build_dir).resolve() / "libabx_model.so"))
    u8, u32, i32 = ctypes.c_uint8, ctypes.c_uint32, ctypes.c_int32
    signatures = {
        "abx_e4m3_to_fp32": (u32, [u8]),
        "abx_e2m1_to_fp32": (u32, [u8]),
        "abx_e8m0_to_fp32": (u32, [u8]),
        "abx_fp32_to_e4m3": (u8, [u32]),
        "abx_fp32_to_int8": (ctypes.c_int8, [u32]),
        "abx_fp32_add": (u32, [u32, u32]),
        "abx_fp32_mul": (u32, [u32, u32]),
        "abx_fp32_from_int32": (u32, [i32]),
        "abx_fp32_from_fixed": (u32, [ctypes.c_int64, ctypes.c_int]),
    }
    for name, (result, arguments) in signatures.items():
        function = getattr(library, name)
        function.restype = result
        function.argtypes = arguments
    return library


def bits_of(values):
    """FP32 bit patterns, with every NaN replaced by the canonical one."""
    values = np.asarray(values, dtype=np.float32)
    bits = values.view(np.uint32).copy()
    bits[np.isnan(values)] = FP32_NAN
    return bits


def boundary_fp32():
    """FP32 values at and around every E4M3 and INT8 rounding boundary."""
    codes = np.arange(256, dtype=np.uint8)
    e4m3 = codes.view(ml_dtypes.float8_e4m3fn).astype(np.float64)
    e4m3 = np.unique(e4m3[np.isfinite(e4m3)])
    midpoints = (e4m3[:-1] + e4m3[1:]) / 2
    integers = np.arange(-140, 141, dtype=np.float64)
    halves = integers + 0.5
    anchors = np.concatenate(
        [
            e4m3,
            midpoints,
            halves,
            integers,
            [448.0, 464.0, 479.0, 480.0, 496.0, 512.0, 1e30, 2.0**-10, 2.0**-11],
            [2.0**-149, 2.0**-126, 3.4e38],
        ]
    )
    anchors = np.concatenate([anchors, -anchors]).astype(np.float32)
    neighbours = [anchors]
    for step in (1, 2):
        bits = anchors.view(np.int32)
        neighbours.append((bits + step).view(np.float32))
        neighbours.append((bits - step).view(np.float32))
    special = np.array([np.inf, -np.inf, np.nan, -np.nan, 0.0, -0.0], dtype=np.float32)
    specials = np.concatenate([special, np.array([0x7F800001, 0xFFBFFFFF], np.uint32).view(np.float32)])
    values = np.concatenate(neighbours + [specials])
    return values[np.isfinite(values) | np.isnan(values) | np.isinf(values)]


def random_fp32(count):
    """Random FP32 patterns, half of them in the E4M3 and INT8 ranges."""
    raw = RNG.integers(0, 2**32, size=count, dtype=np.uint64).astype(np.uint32)
    near = RNG.uniform(-600.0, 600.0, size=count).astype(np.float32)
    small = (RNG.uniform(-1.0, 1.0, size=count) * 2.0 ** RNG.integers(-20, 0, size=count)).astype(np.float32)
    return np.concatenate([raw.view(np.float32), near, small])


class Checker:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def compare(self, name, inputs, got, expected):
        got = np.asarray(got, dtype=np.uint64)
        expected = np.asarray(expected, dtype=np.uint64)
        bad = np.nonzero(got != expected)[0]
        if bad.size == 0:
            self.passed += 1
            print(f"PASS {name}: {got.size} values")
        else:
            self.failed += 1
            print(f"FAIL {name}: {bad.size} of {got.size} values differ")
            for index in bad[:8]:
                print(f"  input {inputs[index]!r}: model 0x{int(got[index]):x} expected 0x{int(expected[index]):x}")


def check_decode(model, checker):
    codes = np.arange(256, dtype=np.uint8)

    # E4M3, every code
    expected = bits_of(codes.view(ml_dtypes.float8_e4m3fn).astype(np.float32))
    got = [model.abx_e4m3_to_fp32(int(code)) for code in codes]
    checker.compare("E4M3 decode", codes, got, expected)

    # E2M1, every nibble
    nibbles = np.arange(16, dtype=np.uint8)
    expected = bits_of(nibbles.view(ml_dtypes.float4_e2m1fn).astype(np.float32))
    got = [model.abx_e2m1_to_fp32(int(code)) for code in nibbles]
    checker.compare("E2M1 decode", nibbles, got, expected)

    # E8M0, every code
    expected = bits_of(codes.view(ml_dtypes.float8_e8m0fnu).astype(np.float32))
    got = [model.abx_e8m0_to_fp32(int(code)) for code in codes]
    checker.compare("E8M0 decode", codes, got, expected)


def expected_e4m3(values):
    """RNE with saturation to +-448 and NaN to 0x7F: clipping first saturates identically."""
    with np.errstate(invalid="ignore"):
        clipped = np.clip(values.astype(np.float32), -448.0, 448.0)
        codes = clipped.astype(ml_dtypes.float8_e4m3fn).view(np.uint8).copy()
    codes[np.isnan(values)] = E4M3_NAN
    return codes


def expected_int8(values):
    """RNE with saturation and NaN to 0, through float64 where the rounding is exact."""
    with np.errstate(invalid="ignore"):
        wide = values.astype(np.float64)
    rounded = np.rint(np.nan_to_num(wide, nan=0.0, posinf=1e9, neginf=-1e9))
    return np.clip(rounded, -128, 127).astype(np.int64).astype(np.uint8)


def check_narrow(model, checker):
    for label, values in (("boundary", boundary_fp32()), ("random", random_fp32(100000))):
        bits = values.view(np.uint32)
        got = [model.abx_fp32_to_e4m3(int(b)) for b in bits]
        checker.compare(f"FP32 to E4M3, {label}", values, got, expected_e4m3(values))
        got = [model.abx_fp32_to_int8(int(b)) & 0xFF for b in bits]
        checker.compare(f"FP32 to INT8, {label}", values, got, expected_int8(values))

    # every finite E4M3 value survives the round trip
    codes = np.array([c for c in range(256) if (c & 0x7F) != 0x7F], dtype=np.uint8)
    got = [model.abx_fp32_to_e4m3(model.abx_e4m3_to_fp32(int(c))) for c in codes]
    checker.compare("E4M3 round trip", codes, got, codes)


def check_arithmetic(model, checker):
    count = 100000
    a = random_fp32(count)
    b = random_fp32(count)
    with np.errstate(all="ignore"):
        b[::4] = -a[::4] * np.float32(1.0000001)
        total = a + b
        product = a * b
    a_bits = a.view(np.uint32)
    b_bits = b.view(np.uint32)
    got = [model.abx_fp32_add(int(x), int(y)) for x, y in zip(a_bits, b_bits)]
    checker.compare("FP32 add", list(zip(a, b)), got, bits_of(total))
    got = [model.abx_fp32_mul(int(x), int(y)) for x, y in zip(a_bits, b_bits)]
    checker.compare("FP32 multiply", list(zip(a, b)), got, bits_of(product))

    integers = RNG.integers(-(2**31), 2**31, size=count, dtype=np.int64)
    integers >>= RNG.integers(0, 31, size=count)
    integers = np.concatenate([integers, [2**24 + 1, 2**24 + 3, -(2**31), 2**31 - 1, 0, -1]])
    integers = integers.astype(np.int32)
    got = [model.abx_fp32_from_int32(int(v)) for v in integers]
    checker.compare("INT32 to FP32", integers, got, bits_of(integers.astype(np.float32)))

    # fixed point S x 2^E, exact in float64, then one rounding to FP32
    sums = RNG.integers(-(2**42), 2**42, size=count, dtype=np.int64)
    sums >>= RNG.integers(0, 42, size=count)
    exponents = RNG.integers(-300, 120, size=count)
    exact = np.ldexp(sums.astype(np.float64), exponents)
    with np.errstate(all="ignore"):
        expected = bits_of(exact.astype(np.float32))
    got = [model.abx_fp32_from_fixed(int(s), int(e)) for s, e in zip(sums, exponents)]
    checker.compare("fixed point to FP32", list(zip(sums, exponents)), got, expected)


def main():
    build_dir = sys.argv[1] if len(sys.argv) > 1 else "."
    model = load_model(build_dir)
    checker = Checker()
    print("checking element decode")
    check_decode(model, checker)
    print("checking narrowing conversions")
    check_narrow(model, checker)
    print("checking FP32 arithmetic")
    check_arithmetic(model, checker)
    print(f"{checker.passed} passed, {checker.failed} failed")
    return 1 if checker.failed else 0


if __name__ == "__main__":
    sys.exit(main())
