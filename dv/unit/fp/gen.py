#!/usr/bin/env python3
# =============================================================================
# gen.py : FP32 arithmetic vectors from SoftFloat
# =============================================================================

import random
import sys
from pathlib import Path

import softfloatpy as sf

# Operand sets per unit (random part), on fixed seeds
COUNTS = {"add": 320000, "mul": 220000, "fma": 320000, "fix": 160000, "lt": 100000}
SEED = 20261220

F32_SPECIALS = [
    0x00000000, 0x80000000,                          # zeros
    0x00000001, 0x80000001, 0x007FFFFF, 0x807FFFFF,  # subnormal extremes
    0x00400000, 0x00000002,
    0x00800000, 0x80800000, 0x00800001, 0x00FFFFFF,  # smallest normals
    0x7F7FFFFF, 0xFF7FFFFF, 0x7F000000, 0x7EFFFFFF,  # largest normals
    0x3F800000, 0xBF800000, 0x3F800001, 0x3FFFFFFF, 0x40000000, 0x33800000,
    0x7F800000, 0xFF800000,                          # infinities
    0x7FC00000, 0xFFC00000, 0x7FC12345,              # quiet NaNs
    0x7F800001, 0xFFBFFFFF, 0x7FA00000,              # signalling NaNs
]

BF16_SPECIALS = [
    0x0000, 0x8000, 0x0001, 0x8001, 0x007F, 0x0040, 0x0080, 0x0081, 0x00FF,
    0x7F7F, 0xFF7F, 0x7F00, 0x3F80, 0xBF80, 0x3F81, 0x4000, 0x3400, 0x0D00,
    0x7F80, 0xFF80, 0x7FC0, 0xFFC0, 0x7FC1, 0x7F81, 0xFFBF, 0x7FA0,
]


def f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def bf16(bits):
    return sf.BFloat16.from_bytes(bits.to_bytes(2, "big"))


def bits32(value):
    return int.from_bytes(value.to_bytes(), "big")


def run(func, *args):
    sf.set_exception_flags(0)
    result = func(*args)
    return bits32(result), sf.get_exception_flags()


# ---------------------------------------------------------------------------
# Operand generators
# ---------------------------------------------------------------------------

def rand_exp(rng):
    pick = rng.random()
    if pick < 0.25:
        return rng.choice([0, 0, 1, 2, 3, 253, 254, 254, 255])
    if pick < 0.45:
        return rng.randint(0, 30)
    if pick < 0.65:
        return rng.randint(225, 255)
    if pick < 0.85:
        return rng.randint(100, 154)
    return rng.randint(0, 255)


def rand_mant(rng, width):
    pick = rng.random()
    full = (1 << width) - 1
    if pick < 0.1:
        return 0
    if pick < 0.15:
        return full
    if pick < 0.2:
        return 1 << rng.randrange(width)
    if pick < 0.25:
        return full ^ (1 << rng.randrange(width))
    if pick < 0.3:
        return rng.randint(0, 7)
    return rng.getrandbits(width)


def rand_f32(rng):
    pick = rng.random()
    if pick < 0.05:
        return rng.choice(F32_SPECIALS)
    if pick < 0.35:
        return rng.getrandbits(32)
    exp = rand_exp(rng)
    if exp == 255 and rng.random() < 0.7:
        exp = 254
    return (rng.getrandbits(1) << 31) | (exp << 23) | rand_mant(rng, 23)


def rand_bf16(rng):
    pick = rng.random()
    if pick < 0.05:
        return rng.choice(BF16_SPECIALS)
    if pick < 0.35:
        return rng.getrandbits(16)
    exp = rand_exp(rng)
    if exp == 255 and rng.random() < 0.7:
        exp = 254
    return (rng.getrandbits(1) << 15) | (exp << 7) | rand_mant(rng, 7)


def near(rng, bits):
    """An operand close in exponent to bits, often its negation."""
    exp = (bits >> 23) & 0xFF
    pick = rng.random()
    if pick < 0.2:
        return (bits ^ 0x80000000) ^ rng.choice([0, 1, 2, 3, 0x10])
    new_exp = min(255, max(0, exp + rng.randint(-30, 30)))
    if pick < 0.5:
        new_exp = min(255, max(0, exp + rng.randint(-2, 2)))
    if new_exp == 255:
        new_exp = 254
    return (rng.getrandbits(1) << 31) | (new_exp << 23) | rand_mant(rng, 23)


def half_ulp(rng, bits):
    """An operand of exactly half an ULP of bits (a rounding tie)."""
    exp = (bits >> 23) & 0xFF
    if exp < 26 or exp > 253:
        return near(rng, bits)
    return (rng.getrandbits(1) << 31) | ((exp - 24) << 23) | (rng.choice([0, 0x400000]))


# ---------------------------------------------------------------------------
# Units
# ---------------------------------------------------------------------------

def gen_add(rng, out):
    def emit(a, b, sub):
        func = sf.f32_sub if sub else sf.f32_add
        result, flags = run(func, f32(a), f32(b))
        out.write(f"{sub:x} {a:08x} {b:08x} {result:08x} {flags:02x}\n")

    for a in F32_SPECIALS:
        for b in F32_SPECIALS:
            emit(a, b, 0)
            emit(a, b, 1)
    for _ in range(COUNTS["add"]):
        a = rand_f32(rng)
        pick = rng.random()
        if pick < 0.35:
            b = rand_f32(rng)
        elif pick < 0.85:
            b = near(rng, a)
        else:
            b = half_ulp(rng, a)
        emit(a, b, rng.getrandbits(1))


def gen_mul(rng, out):
    def emit(a, b):
        sf.set_exception_flags(0)
        result = bits32(sf.f32_mul(f32(a), sf.bf16_to_f32(bf16(b))))
        flags = sf.get_exception_flags()
        out.write(f"{a:08x} {b:04x} {result:08x} {flags:02x}\n")

    for a in F32_SPECIALS:
        for b in BF16_SPECIALS:
            emit(a, b)
    for _ in range(COUNTS["mul"]):
        a = rand_f32(rng)
        b = rand_bf16(rng)
        if rng.random() < 0.3:
            # Product near the overflow or underflow threshold
            exp_a = (a >> 23) & 0xFF
            if 0 < exp_a < 255:
                target = rng.choice([rng.randint(1, 30), rng.randint(225, 260)])
                exp_b = min(254, max(0, target - exp_a + 127))
                b = (b & 0x807F) | (exp_b << 7)
        emit(a, b)


def gen_fma(rng, out):
    def emit(a, b, c):
        sf.set_exception_flags(0)
        result = bits32(sf.f32_mul_add(sf.bf16_to_f32(bf16(a)), f32(b), f32(c)))
        flags = sf.get_exception_flags()
        out.write(f"{a:04x} {b:08x} {c:08x} {result:08x} {flags:02x}\n")

    small = F32_SPECIALS[::2] + [0x7FC00000, 0x7F800001, 0x7F800000, 0xFF800000]
    for a in BF16_SPECIALS:
        for b in small:
            for c in small:
                emit(a, b, c)
    for _ in range(COUNTS["fma"]):
        a = rand_bf16(rng)
        b = rand_f32(rng)
        pick = rng.random()
        if pick < 0.3:
            c = rand_f32(rng)
        else:
            sf.set_exception_flags(0)
            prod = bits32(sf.f32_mul(sf.bf16_to_f32(bf16(a)), f32(b)))
            if (prod >> 23) & 0xFF == 0xFF:
                c = rand_f32(rng)
            elif pick < 0.65:
                c = near(rng, prod)
            elif pick < 0.8:
                c = half_ulp(rng, prod)
            else:
                c = prod ^ 0x80000000
                if rng.random() < 0.5:
                    c ^= rng.randint(1, 255)
        emit(a, b, c)


def fixed_expected(value, signed, wide, frac):
    if wide:
        conv = sf.i64_to_f32 if signed else sf.ui64_to_f32
        kind = sf.Int64 if signed else sf.UInt64
        integer = conv(kind.from_bytes(value.to_bytes(8, "big")))
    else:
        conv = sf.i32_to_f32 if signed else sf.ui32_to_f32
        kind = sf.Int32 if signed else sf.UInt32
        integer = conv(kind.from_bytes((value & 0xFFFFFFFF).to_bytes(4, "big")))
    scale = f32((127 - frac) << 23)
    return bits32(sf.f32_mul(integer, scale))


def gen_fix(rng, out):
    def emit(value, signed, wide, frac):
        result = fixed_expected(value, signed, wide, frac)
        out.write(f"{value:016x} {signed:x} {wide:x} {frac:02x} {result:08x}\n")

    extremes = [0, 1, 2, 3, 0x7FFFFFFF, 0x80000000, 0xFFFFFFFF, 0xFFFFFF80, 0x01000001,
                0x7FFFFFFFFFFFFFFF, 0x8000000000000000, 0xFFFFFFFFFFFFFFFF,
                0x0000000100000000, 0x00FFFFFF80000000, 0x8000000000000001]
    for value in extremes:
        for signed in (0, 1):
            for wide in (0, 1):
                for frac in (0, 1, 31, 32, 63):
                    emit(value, signed, wide, frac)
    for _ in range(COUNTS["fix"]):
        value = rng.getrandbits(64) >> rng.randrange(64)
        if rng.random() < 0.3:
            value ^= 0xFFFFFFFFFFFFFFFF
        if rng.random() < 0.1:
            # Exact tie patterns for 64-bit rounding
            shift = rng.randrange(40)
            value = ((rng.getrandbits(24) | 0x800001) << (shift + 1)) | (1 << shift)
        emit(value & 0xFFFFFFFFFFFFFFFF, rng.getrandbits(1), rng.getrandbits(1), rng.randrange(64))


def total_lt(a, b):
    """IEEE 754 totalOrder(a, b) and a != b, by its definition."""
    if a == b:
        return 0
    nan_a = (a & 0x7FFFFFFF) > 0x7F800000
    nan_b = (b & 0x7FFFFFFF) > 0x7F800000
    sign_a = a >> 31
    sign_b = b >> 31
    if nan_a or nan_b:
        if nan_a and nan_b:
            if sign_a != sign_b:
                return sign_a
            # Same sign: payload order, signalling below quiet
            key_a = ((a >> 22) & 1, a & 0x3FFFFF)
            key_b = ((b >> 22) & 1, b & 0x3FFFFF)
            return int(key_a > key_b) if sign_a else int(key_a < key_b)
        return sign_a if nan_a else 1 - sign_b
    if (a & 0x7FFFFFFF) == 0 and (b & 0x7FFFFFFF) == 0:
        return int(sign_a > sign_b)
    return int(sf.f32_lt_quiet(f32(a), f32(b)))


def gen_lt(rng, out):
    def emit(a, b):
        out.write(f"{a:08x} {b:08x} {total_lt(a, b):x}\n")

    for a in F32_SPECIALS:
        for b in F32_SPECIALS:
            emit(a, b)
    for _ in range(COUNTS["lt"]):
        a = rand_f32(rng)
        pick = rng.random()
        if pick < 0.1:
            b = a
        elif pick < 0.6:
            b = near(rng, a)
        else:
            b = rand_f32(rng)
        emit(a, b)


def main():
    out_dir = Path(sys.argv[1]) if len(sys.argv) > 1 else Path(".")
    out_dir.mkdir(parents=True, exist_ok=True)
    units = [("add", gen_add), ("mul", gen_mul), ("fma", gen_fma), ("fix", gen_fix),
             ("lt", gen_lt)]
    for offset, (name, func) in enumerate(units):
        rng = random.Random(SEED + offset)
        with open(out_dir / f"{name}.vec", "w") as out:
            func(rng, out)


if __name__ == "__main__":
    main()
