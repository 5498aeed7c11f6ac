#!/usr/bin/env python3
"""Reference vectors for the convert unit testbench.

Expected values come from softfloatpy (RISC-V specialization, tininess after
rounding). Round-to-nearest-even narrowing and all widening results are
cross-checked against ml-dtypes before anything is written.
"""

import random
import sys

import ml_dtypes
import numpy as np
import softfloatpy as sf

RANDOM_PER_MODE = 6000
SEED = 20240611

EXTREMES = [
    # zeros and bf16 subnormal boundaries
    0x00000000, 0x00000001, 0x00007FFF, 0x00008000, 0x00008001, 0x0000FFFF,
    0x00010000, 0x00017FFF, 0x00018000, 0x00018001, 0x00400000, 0x00408000,
    # tininess boundary below the smallest normal
    0x007F0000, 0x007F4000, 0x007F7FFF, 0x007F8000, 0x007F8001, 0x007FA000,
    0x007FBFFF, 0x007FC000, 0x007FC001, 0x007FFFFF,
    # smallest normals
    0x00800000, 0x00800001, 0x00807FFF, 0x00808000, 0x00808001, 0x00818000,
    0x00FFFFFF, 0x3F800000, 0x3F808000, 0x3F818000, 0x3F80FFFF,
    # between the bf16 maximum and the rounding boundary
    0x7F7E8000, 0x7F7EFFFF, 0x7F7F0000, 0x7F7F0001, 0x7F7F4000, 0x7F7F7FFF,
    0x7F7F8000, 0x7F7F8001, 0x7F7FC000, 0x7F7FFFFF,
    # infinity and NaNs, signalling ones whose upper half looks like infinity
    0x7F800000, 0x7F800001, 0x7F80FFFF, 0x7F810000, 0x7FBFFFFF, 0x7FC00000,
    0x7FC00001, 0x7FFF0000, 0x7FFFFFFF,
]

LOW_HALVES = [0x0000, 0x0001, 0x7FFF, 0x8000, 0x8001, 0xFFFF]


def narrow(bits, mode):
    sf.set_rounding_mode(sf.RoundingMode(mode))
    sf.set_exception_flags(0)
    out = sf.f32_to_bf16(sf.Float32.from_bytes(bits.to_bytes(4, "big")))
    return int.from_bytes(out.to_bytes(), "big"), sf.get_exception_flags()


def widen(bits):
    sf.set_exception_flags(0)
    out = sf.bf16_to_f32(sf.BFloat16.from_bytes(bits.to_bytes(2, "big")))
    return int.from_bytes(out.to_bytes(), "big"), sf.get_exception_flags()


def canonical_narrow(bits, result):
    is_nan = (bits >> 23) & 0xFF == 0xFF and bits & 0x7FFFFF
    return 0x7FC0 if is_nan else result


def corner_inputs():
    inputs = set()
    for sign in (0, 0x80000000):
        for bits in EXTREMES:
            inputs.add(sign | bits)
        # ties and their neighbours in every binade, both bf16 lsb values
        for exponent in range(255):
            for lsb in (0, 1):
                upper = (exponent << 23) | (0x7E << 16) | (lsb << 16)
                for low in (0x7FFF, 0x8000, 0x8001):
                    inputs.add(sign | upper | low)
    return sorted(inputs)


def random_inputs(rng):
    inputs = []
    for _ in range(RANDOM_PER_MODE):
        bits = rng.getrandbits(32)
        if rng.random() < 0.5:
            bits = (bits & 0xFFFF0000) | rng.choice(LOW_HALVES)
        if rng.random() < 0.1:
            bits = (bits & 0x8000FFFF) | 0x7F7F0000
        elif rng.random() < 0.2:
            exponent = rng.choice([0, 1, 2, 253, 254, 255])
            bits = (bits & 0x807FFFFF) | (exponent << 23)
        inputs.append(bits)
    return inputs


def cross_check(rows):
    inputs = np.array([row[1] for row in rows], dtype=np.uint32)
    expected = np.array([row[2] for row in rows], dtype=np.uint16)
    with np.errstate(invalid="ignore"):
        cast = inputs.view(np.float32).astype(ml_dtypes.bfloat16).view(np.uint16)
    is_nan = np.isnan(inputs.view(np.float32))
    bad = (~is_nan & (cast != expected)) | (is_nan & ~np.isnan(cast.view(ml_dtypes.bfloat16)))
    for index in np.flatnonzero(bad)[:10]:
        print(f"ml-dtypes disagrees: {inputs[index]:08x} -> {cast[index]:04x}, softfloat {expected[index]:04x}")
    return int(bad.sum())


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: cvt_vectors.py OUTPUT")
    rng = random.Random(SEED)
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    corners = corner_inputs()
    lines = []
    mismatches = 0

    for mode in range(5):
        rows = []
        for corner, inputs in ((1, corners), (0, random_inputs(rng))):
            for bits in inputs:
                result, flags = narrow(bits, mode)
                rows.append((corner, bits, canonical_narrow(bits, result), flags))
        if mode == 0:
            mismatches += cross_check(rows)
        lines += [f"N {mode} {bits:08x} {result:04x} {flags:02x} {corner}" for corner, bits, result, flags in rows]

    bf16 = np.arange(1 << 16, dtype=np.uint16)
    cast = bf16.view(ml_dtypes.bfloat16).astype(np.float32).view(np.uint32)
    for bits in range(1 << 16):
        result, flags = widen(bits)
        nan = (bits >> 7) & 0xFF == 0xFF and bits & 0x7F
        if nan:
            result = 0x7FC00000
        elif cast[bits] != result:
            print(f"ml-dtypes disagrees: {bits:04x} -> {cast[bits]:08x}, softfloat {result:08x}")
            mismatches += 1
        lines.append(f"W 0 {bits:04x} {result:08x} {flags:02x} 1")

    if mismatches:
        sys.exit(f"{mismatches} reference mismatches")
    with open(sys.argv[1], "w", encoding="ascii") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"{len(lines)} vectors written to {sys.argv[1]}")


if __name__ == "__main__":
    main()
