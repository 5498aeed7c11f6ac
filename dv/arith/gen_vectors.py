#!/usr/bin/env python3
"""Arithmetic reference vectors from softfloatpy and ml-dtypes.

Line format, hex fields: kind rm operands... expected flags. Kinds: F fp32
fused multiply-add, B the same on widened bf16 operands, N narrowing, M RNE
narrowing from ml-dtypes (flags "-", not checked), W widening.
"""

import random
import sys

import ml_dtypes
import numpy as np
import softfloatpy as sf

SEED = 20240611
MODES = [
    sf.RoundingMode.NEAR_EVEN,
    sf.RoundingMode.MIN_MAG,
    sf.RoundingMode.MIN,
    sf.RoundingMode.MAX,
    sf.RoundingMode.NEAR_MAX_MAG,
]
F32_NAN = 0x7FC00000
BF16_NAN = 0x7FC0

F32_CORNERS = [
    0x00000000, 0x80000000, 0x00000001, 0x807FFFFF, 0x00800000, 0x3F800000,
    0xBFC00000, 0x7F7FFFFF, 0xFF800000, 0x7F800000, 0x7FC00001, 0xFF800001,
]
BF16_CORNERS = [
    0x0000, 0x8000, 0x0001, 0x807F, 0x0080, 0x3F80, 0xBFC0, 0x7F7F, 0xFF80,
    0x7F80, 0x7FC1, 0xFF81,
]


def f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def bits32(value):
    return int.from_bytes(value.to_bytes(), "big")


def is_nan32(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x7FFFFF) != 0


def is_nan16(bits):
    return (bits & 0x7F80) == 0x7F80 and (bits & 0x7F) != 0


def run(mode, function, *args):
    sf.set_rounding_mode(mode)
    sf.set_exception_flags(0)
    result = function(*args)
    return result, sf.get_exception_flags()


def fma_line(kind, mode, a, b, c):
    result, flags = run(mode, sf.f32_mul_add, f32(a), f32(b), f32(c))
    value = bits32(result)
    if is_nan32(value):
        value = F32_NAN
    return f"{kind} {int(mode)} {a:08x} {b:08x} {c:08x} {value:08x} {flags:02x}"


def narrow_line(mode, x):
    result, flags = run(mode, sf.f32_to_bf16, f32(x))
    value = int.from_bytes(result.to_bytes(), "big")
    if is_nan16(value):
        value = BF16_NAN
    return f"N {int(mode)} {x:08x} {value:04x} {flags:02x}"


def random_f32(rng):
    choice = rng.random()
    if choice < 0.3:
        return rng.getrandbits(32)
    sign = rng.getrandbits(1) << 31
    if choice < 0.6:
        exponent = rng.randrange(96, 160)
    else:
        exponent = rng.choice([0, 0, 1, 2, 3, 100, 126, 127, 128, 150, 252, 253, 254, 254, 255])
    fraction_style = rng.random()
    if fraction_style < 0.5:
        fraction = rng.getrandbits(23)
    elif fraction_style < 0.7:
        fraction = (rng.getrandbits(7) << 16) | rng.choice([0x0000, 0x7FFF, 0x8000, 0x8001, 0xFFFF])
    else:
        fraction = rng.choice([0, 1, 0x7FFFFF, 0x400000, 0x3FFFFF, 1 << rng.randrange(23)])
    return sign | (exponent << 23) | fraction


def random_bf16(rng):
    return random_f32(rng) >> 16


def finite_f32(rng, low, high):
    sign = rng.getrandbits(1) << 31
    return sign | (rng.randrange(low, high) << 23) | rng.getrandbits(23)


def finite_bf16(rng, low, high):
    return finite_f32(rng, low, high) >> 16


def fma_vectors(rng):
    lines = []
    for mode in MODES:
        for a in F32_CORNERS:
            for b in F32_CORNERS:
                for c in F32_CORNERS:
                    lines.append(fma_line("F", mode, a, b, c))
        for a in BF16_CORNERS:
            for b in BF16_CORNERS:
                for c in F32_CORNERS[::2]:
                    lines.append(fma_line("B", mode, a << 16, b << 16, c))

    # random operands
    for mode in MODES:
        for _ in range(1500):
            lines.append(fma_line("F", mode, random_f32(rng), random_f32(rng), random_f32(rng)))
        for _ in range(1500):
            lines.append(fma_line("B", mode, random_bf16(rng) << 16, random_bf16(rng) << 16,
                                  random_f32(rng)))

    # cancellation against the rounded product
    for mode in MODES:
        for index in range(400):
            if index % 2:
                kind, a, b = "B", finite_bf16(rng, 90, 165) << 16, finite_bf16(rng, 90, 165) << 16
            else:
                kind, a, b = "F", finite_f32(rng, 90, 165), finite_f32(rng, 90, 165)
            product, _ = run(sf.RoundingMode.NEAR_EVEN, sf.f32_mul, f32(a), f32(b))
            c = (bits32(product) ^ 0x80000000) + rng.randrange(-3, 4)
            lines.append(fma_line(kind, mode, a, b, c & 0xFFFFFFFF))

    # products beyond the fp32 range with a large addend of the opposite sign
    for mode in MODES:
        for index in range(300):
            exponent_a = rng.randrange(127, 254)
            exponent_b = 254 - exponent_a + 127 + rng.randrange(0, 3)
            a = (exponent_a << 23) | rng.getrandbits(23)
            b = (min(exponent_b, 254) << 23) | rng.getrandbits(23)
            if index % 2:
                a &= 0xFFFF0000
                b &= 0xFFFF0000
            sign = rng.getrandbits(1) << 31
            c = (sign ^ 0x80000000) | (rng.choice([253, 254, 254]) << 23) | rng.getrandbits(23)
            lines.append(fma_line("B" if index % 2 else "F", mode, a | sign, b, c))

    # results near and below the smallest normal
    for mode in MODES:
        for index in range(300):
            exponent_a = rng.randrange(1, 127)
            exponent_b = max(1, min(254, 127 - exponent_a + rng.randrange(-26, 3)))
            a = finite_f32(rng, exponent_a, exponent_a + 1)
            b = finite_f32(rng, exponent_b, exponent_b + 1)
            c = rng.choice([0, 0x80000000, rng.getrandbits(23), rng.getrandbits(24) | 0x80000000,
                            finite_f32(rng, 1, 3)])
            if index % 3 == 0:
                a, b = (a & 0xFFFF0000), (b & 0xFFFF0000)
            lines.append(fma_line("F", mode, a, b, c))

    # results near the largest finite value
    for mode in MODES:
        for _ in range(200):
            exponent_a = rng.randrange(100, 254)
            exponent_b = max(1, min(254, 254 - exponent_a + 127 + rng.randrange(-1, 2)))
            a = finite_f32(rng, exponent_a, exponent_a + 1)
            b = finite_f32(rng, exponent_b, exponent_b + 1)
            c = rng.choice([0, finite_f32(rng, 250, 255), finite_f32(rng, 200, 230), 0x7F7FFFFF,
                            0xFF7FFFFF])
            lines.append(fma_line("F", mode, a, b, c))
    return lines


def narrow_inputs(rng):
    inputs = list(F32_CORNERS)
    inputs += [0x7F7F0000, 0x7F7F0001, 0x7F7F7FFF, 0x7F7F8000, 0x7F7F8001, 0x7F7FFFFF,
               0x7F7EFFFF, 0x7F7E8000, 0x007F8000, 0x007FFFFF, 0x00008000, 0x00018000,
               0x00000001, 0x7FBFFFFF, 0x7F810000]
    inputs += [x | 0x80000000 for x in inputs]
    for _ in range(1200):
        inputs.append(random_f32(rng))
    for _ in range(300):
        inputs.append(rng.choice([0x7F7F0000, 0x7F7E0000, 0xFF7F0000, 0x7F000000])
                      | rng.getrandbits(16))
    for _ in range(300):
        inputs.append((rng.getrandbits(32) & 0xFFFF0000) | 0x8000)
    for _ in range(300):
        inputs.append((rng.getrandbits(1) << 31) | (rng.randrange(0, 3) << 23)
                      | rng.getrandbits(23))
    return inputs


def narrow_vectors(rng):
    inputs = narrow_inputs(rng)
    lines = [narrow_line(mode, x) for mode in MODES for x in inputs]

    # ml-dtypes rounds to nearest even
    array = np.array(inputs, dtype=np.uint32).view(np.float32)
    with np.errstate(invalid="ignore"):
        narrowed = array.astype(ml_dtypes.bfloat16).view(np.uint16)
    for x, value in zip(inputs, narrowed):
        value = int(value)
        if is_nan16(value):
            value = BF16_NAN
        lines.append(f"M 0 {x:08x} {value:04x} -")
    return lines


def widen_vectors():
    lines = []
    for x in range(0x10000):
        result, flags = run(sf.RoundingMode.NEAR_EVEN, sf.bf16_to_f32,
                            sf.BFloat16.from_bytes(x.to_bytes(2, "big")))
        value = bits32(result)
        if is_nan32(value):
            value = F32_NAN
        lines.append(f"W 0 {x:04x} {value:08x} {flags:02x}")
    return lines


def main():
    rng = random.Random(SEED)
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    lines = fma_vectors(rng) + narrow_vectors(rng) + widen_vectors()
    with open(sys.argv[1], "w", encoding="ascii") as out:
        out.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
