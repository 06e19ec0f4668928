# =============================================================================
# fp.py : FP32 helpers on bit patterns through SoftFloat
# =============================================================================

import struct

import softfloatpy as sf

QNAN = 0x7FC00000
POS_INF = 0x7F800000
NEG_INF = 0xFF800000
POS_ZERO = 0x00000000
NEG_ZERO = 0x80000000
MAX_NORMAL = 0x7F7FFFFF


def _f32(bits):
    return sf.Float32.from_bytes((bits & 0xFFFFFFFF).to_bytes(4, "big"))


def _bits(value):
    return int.from_bytes(value.to_bytes(), "big")


def _flagged(function, *args):
    sf.set_exception_flags(0)
    result = function(*args)
    return _bits(result), sf.get_exception_flags()


# -----------------------------------------------------------------------------
# Arithmetic, each returning (bits, flags)
# -----------------------------------------------------------------------------

def add(a, b):
    return _flagged(sf.f32_add, _f32(a), _f32(b))


def sub(a, b):
    return _flagged(sf.f32_sub, _f32(a), _f32(b))


def mul(a, b):
    return _flagged(sf.f32_mul, _f32(a), _f32(b))


def mul_add(a, b, c):
    return _flagged(sf.f32_mul_add, _f32(a), _f32(b), _f32(c))


def bf16_to_f32(half):
    value = sf.bf16_to_f32(sf.BFloat16.from_bytes((half & 0xFFFF).to_bytes(2, "big")))
    return _bits(value)


def lt_quiet(a, b):
    return bool(sf.f32_lt_quiet(_f32(a), _f32(b)))


# -----------------------------------------------------------------------------
# Fixed point to FP32
# -----------------------------------------------------------------------------

def from_fixed(raw, signed, wide, frac):
    """Converts a raw integer field, rounding to nearest even, then scales by 2^-frac."""
    if wide:
        if signed:
            integer = sf.i64_to_f32(sf.Int64.from_int(_signed(raw, 64)))
        else:
            integer = sf.ui64_to_f32(sf.UInt64.from_int(raw & (2**64 - 1)))
    else:
        if signed:
            integer = sf.i32_to_f32(sf.Int32.from_int(_signed(raw, 32)))
        else:
            integer = sf.ui32_to_f32(sf.UInt32.from_int(raw & 0xFFFFFFFF))
    scale = (127 - frac) << 23
    return _bits(sf.f32_mul(integer, _f32(scale)))


def _signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


# -----------------------------------------------------------------------------
# Classification and ordering
# -----------------------------------------------------------------------------

def is_nan(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x007FFFFF) != 0


def exponent(bits):
    return (bits >> 23) & 0xFF


def total_key(bits):
    magnitude = bits & 0x7FFFFFFF
    return -magnitude - 1 if bits & 0x80000000 else magnitude


def lt_total(a, b):
    """IEEE 754 totalOrder, strict."""
    return total_key(a) < total_key(b)


def from_float(value):
    return struct.unpack(">I", struct.pack(">f", value))[0]
