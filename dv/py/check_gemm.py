#!/usr/bin/env python3
"""Small GEMMs of the C reference model against NumPy int64 and float64 results."""

import ctypes
import struct
import sys
from pathlib import Path

import ml_dtypes
import numpy as np

FP32_NAN = 0x7FC00000
E4M3_NAN = 0x7F
UNIT = 2.0**-24
RNG = np.random.default_rng(7)

IN_INT8, IN_INT4, IN_E4M3, IN_MXFP4 = range(4)
OUT_INT32, OUT_INT8, OUT_E4M3, OUT_FP32 = range(4)
ACT_NONE, ACT_RELU, ACT_CLAMP = range(3)
OUT_SIZE = {OUT_INT32: 4, OUT_INT8: 1, OUT_E4M3: 1, OUT_FP32: 4}
K_CHOICES = (1, 2, 3, 17, 31, 32, 33, 40, 63, 64, 65, 96, 97, 130, 257, 1000)


class MemPort(ctypes.Structure):
    _fields_ = [("read", ctypes.c_void_p), ("write_check", ctypes.c_void_p),
                ("context", ctypes.c_void_p), ("beat_bytes", ctypes.c_uint32)]


class Fault(ctypes.Structure):
    _fields_ = [("detail", ctypes.c_uint8), ("burst_address", ctypes.c_uint64),
                ("beat_address", ctypes.c_uint64)]


def load_model(build_dir):
    library = ctypes.CDLL(str(Path(build_dir).resolve() / "libabx_model.so"))
    library.abx_mem_create.restype = ctypes.c_void_p
    library.abx_mem_create.argtypes = []
    library.abx_mem_free.argtypes = [ctypes.c_void_p]
    library.abx_mem_clear.argtypes = [ctypes.c_void_p]
    library.abx_mem_write.argtypes = [ctypes.c_void_p, ctypes.c_uint64, ctypes.c_char_p, ctypes.c_uint64]
    library.abx_mem_port_init.argtypes = [ctypes.POINTER(MemPort), ctypes.c_void_p]
    library.abx_cmd_decode.argtypes = [ctypes.c_char_p, ctypes.c_void_p]
    library.abx_gemm.restype = ctypes.c_int
    library.abx_gemm.argtypes = [ctypes.c_void_p, ctypes.POINTER(MemPort), ctypes.c_void_p, ctypes.POINTER(Fault)]
    return library


def wrap_int32(values):
    return ((values.astype(np.int64) + 2**31) % 2**32 - 2**31).astype(np.int64)


def canonical_bits(values):
    values = np.asarray(values, dtype=np.float32)
    bits = values.view(np.uint32).copy()
    bits[np.isnan(values)] = FP32_NAN
    return bits


# ---------------------------------------------------------------------------
# Operand storage, written independently of the model from the command block layout


def ceil_div(value, divisor):
    return -(-value // divisor)


def pack_rows(rows, ld, nibbles):
    """Store a 2-D code array as rows ld elements apart, padding filled with junk."""
    count, extent = rows.shape
    if nibbles:
        elements = RNG.integers(0, 16, size=(count, ld), dtype=np.uint8)
        elements[:, :extent] = rows
        flat = elements.reshape(-1)
        return (flat[0::2] | (flat[1::2] << 4)).astype(np.uint8).tobytes()
    elements = RNG.integers(0, 256, size=(count, ld), dtype=np.uint8)
    elements[:, :extent] = rows
    return elements.tobytes()


def scale_layout(outer, k, ld, k_major):
    """
    MXFP4 scale matrix after the elements: stored rows, row pitch in bytes and
    extent. Along K the pitch is ceil(ld / 32), across K it is ld.
    """
    blocks = ceil_div(k, 32)
    if k_major:
        return outer, ceil_div(ld, 32), blocks
    return blocks, ld, outer


def store_operand(codes, k_major, ld, nibbles, scales):
    """codes is [outer][k]; returns the bytes placed at the operand address."""
    stored = codes if k_major else codes.T
    data = pack_rows(np.ascontiguousarray(stored), ld, nibbles)
    if scales is not None:
        rows, scale_ld, extent = scale_layout(codes.shape[0], codes.shape[1], ld, k_major)
        matrix = scales if k_major else scales.T
        padded = RNG.integers(0, 256, size=(rows, scale_ld), dtype=np.uint8)
        padded[:, :extent] = matrix
        data += padded.tobytes()
    return data


def command_block(m, n, k, fmt, lda, ldb, ldd, a, b, bias, scale, lo, hi):
    return struct.pack("<HHHHIIIIQQQQII", m, n, k, fmt, lda, ldb, ldd, 0, a, b, bias, scale, lo, hi)


# ---------------------------------------------------------------------------
# Independent references


def element_values(codes, in_fmt):
    if in_fmt == IN_INT8:
        return codes.astype(np.int8).astype(np.int64)
    if in_fmt == IN_INT4:
        return ((codes.astype(np.int64) ^ 8) - 8)
    if in_fmt == IN_E4M3:
        return codes.view(ml_dtypes.float8_e4m3fn).astype(np.float64)
    return codes.view(ml_dtypes.float4_e2m1fn).astype(np.float64)


def block_reference(a_vals, b_vals, a_scales, b_scales, k):
    """
    FP32 result in the model's accumulation order, computed with NumPy: block
    sums are exact in float64 (products of E4M3 or E2M1 values span fewer
    than 53 bits within 32 terms, and a power-of-two scale is exact), each is
    rounded once to FP32, then folded with FP32 adds in ascending K from +0.
    Also returns the sum of block-sum magnitudes used by the error bound and
    the outputs where a block sum or the running sum left the FP32 range.
    """
    m, n = a_vals.shape[0], b_vals.shape[1]
    total = np.zeros((m, n), dtype=np.float32)
    magnitude = np.zeros((m, n), dtype=np.float64)
    overflow = np.zeros((m, n), dtype=bool)
    with np.errstate(all="ignore"):
        for block in range(ceil_div(k, 32)):
            part = slice(32 * block, min(32 * block + 32, k))
            exact = a_vals[:, part] @ b_vals[part, :]
            if a_scales is not None:
                sa = a_scales[:, block].astype(np.int64)
                sb = b_scales[:, block].astype(np.int64)
                exponent = sa[:, None] + sb[None, :] - 254
                exact = np.ldexp(exact, exponent)
                exact[(sa == 255)[:, None] | (sb == 255)[None, :]] = np.nan
            rounded = exact.astype(np.float32)
            total = (total + rounded).astype(np.float32)
            overflow |= np.isinf(rounded) | np.isinf(total)
            magnitude += np.abs(exact)
    return total, magnitude, overflow


def post_reference(acc, in_fmt, out_fmt, act, scale, bias, lo, hi):
    """Scale, bias and activation in FP32, then the output conversion."""
    if out_fmt == OUT_INT32:
        return acc.astype(np.int64) & 0xFFFFFFFF
    with np.errstate(all="ignore"):
        value = acc.astype(np.float32) if in_fmt in (IN_INT8, IN_INT4) else acc
        if scale is not None:
            value = (value * scale[None, :]).astype(np.float32)
        if bias is not None:
            value = (value + bias[None, :]).astype(np.float32)
        nan = np.isnan(value)
        if act == ACT_RELU:
            value = np.where(value > 0, value, np.float32(0.0)).astype(np.float32)
        elif act == ACT_CLAMP:
            value = np.where(value < lo, lo, np.where(value > hi, hi, value)).astype(np.float32)
        value[nan] = np.nan
        if out_fmt == OUT_FP32:
            return canonical_bits(value).astype(np.int64)
        if out_fmt == OUT_INT8:
            rounded = np.rint(np.nan_to_num(value.astype(np.float64), nan=0.0, posinf=1e9, neginf=-1e9))
            return np.clip(rounded, -128, 127).astype(np.int64) & 0xFF
        codes = np.clip(value, -448.0, 448.0).astype(ml_dtypes.float8_e4m3fn).view(np.uint8).astype(np.int64)
        codes[nan] = E4M3_NAN
        return codes


# ---------------------------------------------------------------------------
# Cases


def clamp_bounds():
    """Clamp bounds, sometimes crossed, NaN or negative zero."""
    lo, hi = np.float32(-RNG.uniform(0, 100)), np.float32(RNG.uniform(0, 100))
    pick = RNG.integers(0, 8)
    if pick == 0:
        lo, hi = hi, lo
    elif pick == 1:
        lo = np.float32(np.nan)
    elif pick == 2:
        hi = np.float32(np.nan)
    elif pick == 3:
        hi = np.float32(-0.0)
    return lo, hi


class Runner:
    def __init__(self, model):
        self.model = model
        self.mem = model.abx_mem_create()
        self.port = MemPort()
        model.abx_mem_port_init(ctypes.byref(self.port), self.mem)
        self.passed = 0
        self.failed = 0
        self.bound_outputs = 0
        self.bound_skipped = 0

    def run_model(self, m, n, k, fmt, lda, ldb, a_bytes, b_bytes, bias, scale, lo, hi):
        model = self.model
        model.abx_mem_clear(self.mem)
        a_address = 0x10000 + int(RNG.integers(0, 64))
        b_address = 0x400000 + int(RNG.integers(0, 64))
        bias_address = 0x800000 + 4 * int(RNG.integers(0, 16))
        scale_address = 0x900000 + 4 * int(RNG.integers(0, 16))
        model.abx_mem_write(self.mem, a_address, a_bytes, len(a_bytes))
        model.abx_mem_write(self.mem, b_address, b_bytes, len(b_bytes))
        if bias is not None:
            data = bias.astype("<f4").tobytes()
            model.abx_mem_write(self.mem, bias_address, data, len(data))
        if scale is not None:
            data = scale.astype("<f4").tobytes()
            model.abx_mem_write(self.mem, scale_address, data, len(data))
        raw = command_block(m, n, k, fmt, lda, ldb, n, a_address, b_address, bias_address, scale_address,
                            int(np.float32(lo).view(np.uint32)), int(np.float32(hi).view(np.uint32)))
        cmd = ctypes.create_string_buffer(128)
        model.abx_cmd_decode(raw, cmd)
        out_fmt = (fmt >> 4) & 3
        size = OUT_SIZE[out_fmt]
        d = ctypes.create_string_buffer(m * n * size)
        fault = Fault()
        result = model.abx_gemm(cmd, ctypes.byref(self.port), d, ctypes.byref(fault))
        if result != 0:
            raise RuntimeError(f"model returned status {result}")
        dtype = {1: "<u1", 4: "<u4"}[size]
        return np.frombuffer(d.raw, dtype=dtype).reshape(m, n).astype(np.int64)

    def record(self, name, ok, detail=""):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
            print(f"FAIL {name} {detail}")

    def case(self, index, in_fmt, out_fmt=None, act=ACT_NONE, use_bias=False, use_scale=False, nan_rate=0.0,
             wide_scales=False):
        nibbles = in_fmt in (IN_INT4, IN_MXFP4)
        m = int(RNG.integers(1, 20))
        n = int(RNG.integers(1, 20))
        k = int(RNG.choice(K_CHOICES))
        trans_a = bool(RNG.integers(0, 2))
        trans_b = bool(RNG.integers(0, 2))
        integer = in_fmt in (IN_INT8, IN_INT4)
        if out_fmt is None:
            out_fmt = OUT_INT32 if integer else OUT_FP32

        # draw codes
        if in_fmt == IN_INT8:
            a_codes = RNG.integers(0, 256, size=(m, k), dtype=np.uint8)
            b_codes = RNG.integers(0, 256, size=(n, k), dtype=np.uint8)
        elif nibbles:
            a_codes = RNG.integers(0, 16, size=(m, k), dtype=np.uint8)
            b_codes = RNG.integers(0, 16, size=(n, k), dtype=np.uint8)
        else:
            a_codes = RNG.integers(0, 256, size=(m, k), dtype=np.uint8)
            b_codes = RNG.integers(0, 256, size=(n, k), dtype=np.uint8)
            for codes in (a_codes, b_codes):
                nan = (codes & 0x7F) == 0x7F
                codes[nan] = codes[nan] & 0xF0
                codes[RNG.random(codes.shape) < nan_rate] |= 0x7F
        a_scales = b_scales = None
        if in_fmt == IN_MXFP4:
            low, high = (0, 256) if wide_scales else (117, 138)
            a_scales = RNG.integers(low, high, size=(m, ceil_div(k, 32)), dtype=np.uint8)
            b_scales = RNG.integers(low, high, size=(n, ceil_div(k, 32)), dtype=np.uint8)
            if nan_rate > 0:
                a_scales[RNG.random(a_scales.shape) < nan_rate] = 255

        # lay out with random leading dimensions
        a_extent = m if trans_a else k
        b_extent = k if trans_b else n
        lda = a_extent + int(RNG.integers(0, 9) if RNG.random() < 0.6 else RNG.integers(30, 80))
        ldb = b_extent + int(RNG.integers(0, 9) if RNG.random() < 0.6 else RNG.integers(30, 80))
        if nibbles:
            lda += lda & 1
            ldb += ldb & 1
        a_bytes = store_operand(a_codes, not trans_a, lda, nibbles, a_scales)
        b_bytes = store_operand(b_codes, trans_b, ldb, nibbles, b_scales)

        bias = RNG.normal(0, 50, size=n).astype(np.float32) if use_bias else None
        scale = RNG.normal(0, 0.05, size=n).astype(np.float32) if use_scale else None
        lo, hi = clamp_bounds()
        fmt = (in_fmt | (trans_a << 2) | (trans_b << 3) | (out_fmt << 4) | (act << 6)
               | (use_bias << 8) | (use_scale << 9))
        name = (f"case {index}: in {in_fmt} out {out_fmt} act {act} {m}x{n}x{k} "
                f"ta {int(trans_a)} tb {int(trans_b)} lda {lda} ldb {ldb}")
        got = self.run_model(m, n, k, fmt, lda, ldb, a_bytes, b_bytes, bias, scale, lo, hi)

        a_vals = element_values(a_codes, in_fmt)
        b_vals = element_values(b_codes, in_fmt).T
        if integer:
            acc = wrap_int32(a_vals @ b_vals)
        else:
            acc, magnitude, overflow = block_reference(a_vals, b_vals, a_scales, b_scales, k)
            if out_fmt == OUT_FP32 and not use_bias and not use_scale and act == ACT_NONE:
                self.check_bound(name, got, a_vals, b_vals, a_scales, b_scales, k, magnitude, overflow)
        expected = post_reference(acc, in_fmt, out_fmt, act, scale, bias, lo, hi)
        bad = np.argwhere(got != expected)
        self.record(name, bad.size == 0,
                    "" if bad.size == 0 else
                    f"{len(bad)} outputs differ, first at {tuple(bad[0])}: "
                    f"model 0x{int(got[tuple(bad[0])]):x} expected 0x{int(expected[tuple(bad[0])]):x}")

    def check_bound(self, name, got, a_vals, b_vals, a_scales, b_scales, k, magnitude, overflow):
        """
        Error bound of the accumulation order against the float64 product.
        With nb blocks, each exact block sum S_j is rounded once to FP32
        (relative error u = 2^-24) and folded by nb FP32 adds (relative error
        u each on the running sum), so
            |D - A.B| <= ((1 + u)^(nb + 1) - 1) * sum_j |S_j| + (2 nb) 2^-150,
        the last term covering subnormal results. The float64 product itself
        is off by at most k 2^-53 times the sum of product magnitudes. The
        bound does not hold once a sum leaves the FP32 range, so such outputs
        are left to the exact comparison and counted here.
        """
        blocks = ceil_div(k, 32)
        if a_scales is not None:
            scale_a = np.where(a_scales == 255, np.nan, np.ldexp(1.0, a_scales.astype(np.int64) - 127))
            scale_b = np.where(b_scales == 255, np.nan, np.ldexp(1.0, b_scales.astype(np.int64) - 127))
            scale_a = np.repeat(scale_a, 32, axis=1)[:, :k]
            scale_b = np.repeat(scale_b, 32, axis=1)[:, :k]
            a_real = a_vals * scale_a
            b_real = b_vals * scale_b.T
        else:
            a_real, b_real = a_vals, b_vals
        with np.errstate(all="ignore"):
            exact = a_real @ b_real
            slack = k * 2.0**-53 * (np.abs(a_real) @ np.abs(b_real))
        bound = ((1.0 + UNIT) ** (blocks + 1) - 1.0) * magnitude + 2 * blocks * 2.0**-150 + slack
        value = got.astype(np.uint32).view(np.float32).astype(np.float64)
        finite = np.isfinite(exact) & np.isfinite(value)
        both_nan = np.isnan(exact) & np.isnan(value)
        error = np.abs(value - exact)
        ok = finite & (error <= bound)
        ok |= both_nan | overflow
        self.bound_outputs += int(np.sum(~overflow))
        self.bound_skipped += int(np.sum(overflow))
        self.record(name + " bound", bool(np.all(ok)),
                    f"{int(np.sum(~ok))} outputs outside the bound")


def main():
    build_dir = sys.argv[1] if len(sys.argv) > 1 else "."
    runner = Runner(load_model(build_dir))
    plans = [
        ("INT8 raw", 40, dict(in_fmt=IN_INT8)),
        ("INT4 raw", 40, dict(in_fmt=IN_INT4)),
        ("INT8 post to INT8", 15, dict(in_fmt=IN_INT8, out_fmt=OUT_INT8, use_scale=True, use_bias=True)),
        ("INT4 post to E4M3 with ReLU", 15, dict(in_fmt=IN_INT4, out_fmt=OUT_E4M3, act=ACT_RELU, use_scale=True)),
        ("INT8 post to FP32 with clamp", 15, dict(in_fmt=IN_INT8, out_fmt=OUT_FP32, act=ACT_CLAMP, use_bias=True)),
        ("E4M3 to FP32", 40, dict(in_fmt=IN_E4M3)),
        ("E4M3 with NaN elements", 10, dict(in_fmt=IN_E4M3, nan_rate=0.01)),
        ("E4M3 post to E4M3", 15, dict(in_fmt=IN_E4M3, out_fmt=OUT_E4M3, use_scale=True, use_bias=True)),
        ("E4M3 post to INT8 with clamp", 10, dict(in_fmt=IN_E4M3, out_fmt=OUT_INT8, act=ACT_CLAMP)),
        ("MXFP4 to FP32", 40, dict(in_fmt=IN_MXFP4)),
        ("MXFP4 with NaN scales", 10, dict(in_fmt=IN_MXFP4, nan_rate=0.05)),
        ("MXFP4 full scale range", 20, dict(in_fmt=IN_MXFP4, wide_scales=True)),
        ("MXFP4 post to FP32 with ReLU", 15, dict(in_fmt=IN_MXFP4, out_fmt=OUT_FP32, act=ACT_RELU,
                                                  use_scale=True, use_bias=True)),
    ]
    index = 0
    for title, count, arguments in plans:
        before = runner.failed
        for _ in range(count):
            runner.case(index, **arguments)
            index += 1
        print(f"{title}: {count} GEMMs, {runner.failed - before} failures")
    print(f"error bound held on {runner.bound_outputs} outputs, "
          f"{runner.bound_skipped} outside the FP32 range checked exactly only")
    print(f"{runner.passed} passed, {runner.failed} failed")
    return 1 if runner.failed else 0


if __name__ == "__main__":
    sys.exit(main())
