#!/usr/bin/env python3
"""FMA lane vectors from softfloat: one line per lane, 'rm a b c result flags' in hex,
sixteen lines per element group. Every vector appears once in a mixed group and once
alone among lanes that compute an exact a*0+c, so its own flags are visible. Groups on
both sides of the early overflow bound follow. A second file holds random operands,
fp32 and widened bf16, one vector a line in the same form."""

import random
import struct
import sys

import softfloatpy as sf

LANES = 16
MIXED_GROUPS = 420
RANDOM_VECTORS = 20000
EDGE_GROUPS = 40
QNAN = 0x7FC00000
MODES = [sf.RoundingMode.NEAR_EVEN, sf.RoundingMode.MIN_MAG, sf.RoundingMode.MIN,
         sf.RoundingMode.MAX, sf.RoundingMode.NEAR_MAX_MAG]

rng = random.Random(20240611)
random_rng = random.Random(20240612)
edge_rng = random.Random(20240613)


def to_f32(bits):
    return sf.Float32.from_bytes(struct.pack('>I', bits))


def to_bits(value):
    return struct.unpack('>I', value.to_bytes())[0]


def reference(rm, a, b, c):
    sf.set_rounding_mode(MODES[rm])
    sf.set_exception_flags(0)
    result = to_bits(sf.f32_mul_add(to_f32(a), to_f32(b), to_f32(c)))
    flags = sf.get_exception_flags()
    if (result >> 23) & 0xFF == 0xFF and result & 0x7FFFFF:
        result = QNAN
    return result, flags


def pack(sign, exp, frac):
    return (sign << 31) | ((exp & 0xFF) << 23) | (frac & 0x7FFFFF)


def normal(exp_lo=1, exp_hi=254):
    return pack(rng.getrandbits(1), rng.randint(exp_lo, exp_hi), rng.getrandbits(23))


def subnormal():
    return pack(rng.getrandbits(1), 0, rng.randint(1, 0x7FFFFF))


def widened():
    return rng.getrandbits(16) << 16


def nudge(bits, span=3):
    # step a finite value a few ulps, staying inside its sign
    magnitude = max(0, min(0x7F7FFFFF, (bits & 0x7FFFFFFF) + rng.randint(-span, span)))
    return (bits & 0x80000000) | magnitude


def neg(bits):
    return bits ^ 0x80000000


SPECIALS = [0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00000,
            0x7FC01234, 0x7F800001, 0xFFA00000, 0x7FBFFFFF, 0x00000001, 0x80000001,
            0x007FFFFF, 0x807FFFFF, 0x00800000, 0x80800000, 0x7F7FFFFF, 0xFF7FFFFF,
            0x3F800000, 0xBF800000, 0x7F000000, 0x01000000]


def case_random(rm):
    return rng.getrandbits(32), rng.getrandbits(32), rng.getrandbits(32)


def case_near(rm):
    a = normal(64, 190)
    b = normal(64, 190)
    prod_exp = ((a >> 23) & 0xFF) + ((b >> 23) & 0xFF) - 127
    c_exp = max(1, min(254, prod_exp + rng.randint(-40, 40)))
    return a, b, normal(c_exp, c_exp)


def case_widened(rm):
    a = widened()
    b = widened()
    prod_exp = ((a >> 23) & 0xFF) + ((b >> 23) & 0xFF) - 127
    if rng.random() < 0.7 and 1 <= prod_exp <= 254:
        c = normal(max(1, prod_exp - 30), min(254, prod_exp + 30))
    else:
        c = rng.getrandbits(32)
    return a, b, c


def case_special(rm):
    pick = lambda: rng.choice(SPECIALS) if rng.random() < 0.6 else rng.getrandbits(32)
    return pick(), pick(), pick()


def case_infinity(rm):
    def pick(zero_weight):
        roll = rng.random()
        if roll < 0.4:
            return rng.choice([0x7F800000, 0xFF800000])
        if roll < 0.4 + zero_weight:
            return rng.choice([0x00000000, 0x80000000])
        if roll < 0.9:
            return rng.choice([normal(), subnormal()])
        return rng.choice([0x7FC00000, 0xFFC00001, 0x7F800001, 0xFFBFFFFF])
    return pick(0.15), pick(0.15), pick(0.05)


def case_subnormal(rm):
    kind = rng.randrange(4)
    if kind == 0:
        return subnormal(), normal(), rng.choice([subnormal(), normal(1, 40), 0])
    if kind == 1:
        return subnormal(), subnormal(), rng.choice([subnormal(), 0, 0x80000000])
    # product near or below the smallest normal
    a_exp = rng.randint(1, 126)
    b_exp = max(1, min(254, 127 - a_exp + rng.randint(-30, 4)))
    a = pack(rng.getrandbits(1), a_exp, rng.getrandbits(23))
    b = pack(rng.getrandbits(1), b_exp, rng.getrandbits(23))
    c = rng.choice([0, 0x80000000, subnormal(), normal(1, 3)])
    return a, b, c


def case_overflow(rm):
    a_exp = rng.randint(130, 254)
    b_exp = max(1, min(254, 254 + 127 - a_exp + rng.randint(-3, 6)))
    a = pack(rng.getrandbits(1), a_exp, rng.getrandbits(23))
    b = pack(rng.getrandbits(1), b_exp, rng.getrandbits(23))
    c = rng.choice([0, normal(1, 254), normal(250, 254), 0x7F7FFFFF, 0xFF7FFFFF])
    return a, b, c


def case_product_beyond_range(rm):
    # a*b in [2**128, 2**129), c of the opposite sign in [2**127, 2**128)
    a_exp = rng.randint(128, 254)
    b_exp = 255 - a_exp + 127
    a = pack(rng.getrandbits(1), a_exp, rng.getrandbits(21))
    b = pack(rng.getrandbits(1), b_exp, rng.getrandbits(21))
    sign = ((a ^ b) >> 31) ^ 1
    return a, b, pack(sign, 254, rng.getrandbits(23))


def case_cancel(rm):
    a = normal(40, 210)
    b = normal(max(1, 127 - ((a >> 23) & 0xFF) + 60), min(254, 127 - ((a >> 23) & 0xFF) + 200))
    sf.set_rounding_mode(MODES[rng.randrange(5)])
    product = to_bits(sf.f32_mul(to_f32(a), to_f32(b)))
    if (product >> 23) & 0xFF in (0, 0xFF):
        return a, b, neg(product)
    return a, b, nudge(neg(product), rng.choice([0, 0, 1, 2, 40]))


def case_exact_zero(rm):
    a = widened() & 0x7FFF0000 | rng.getrandbits(1) << 31
    b = widened() & 0x7FFF0000 | rng.getrandbits(1) << 31
    if rng.random() < 0.5:
        zero_a = rng.choice([0, 0x80000000])
        return zero_a, b, rng.choice([0, 0x80000000])
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    product = to_bits(sf.f32_mul(to_f32(a), to_f32(b)))
    return a, b, neg(product)


def case_underflow_edge(rm):
    # a*b within a few ulps of 2**-126, c zero or a few subnormal steps
    b = normal(100, 160)
    sf.set_rounding_mode(MODES[rng.randrange(5)])
    a = to_bits(sf.f32_div(to_f32(0x00800000), to_f32(b & 0x7FFFFFFF)))
    a = nudge(a, 2) | rng.getrandbits(1) << 31
    c = rng.choice([0, 0x80000000, rng.randint(1, 4), 0x80000000 | rng.randint(1, 4),
                    0x00800000, 0x80800000, 0x007FFFFF, 0x807FFFFF])
    return a, b, c


def case_tie(rm):
    # c plus a product worth a half or one and a half ulps of c
    c_exp = rng.randint(30, 230)
    c = pack(rng.getrandbits(1), c_exp, rng.getrandbits(23))
    a = pack(rng.getrandbits(1), c_exp - 24, 0)
    b = rng.choice([0x3F800000, 0x40400000, 0xBF800000, 0xC0400000])
    return a, b, c


CASES = [(case_random, 3), (case_near, 3), (case_widened, 4), (case_special, 2), (case_infinity, 2),
         (case_subnormal, 3), (case_overflow, 2), (case_product_beyond_range, 2),
         (case_cancel, 3), (case_exact_zero, 1), (case_underflow_edge, 2), (case_tie, 2)]
CASE_FUNCS = [case for case, weight in CASES for _ in range(weight)]


def neutral(rm):
    a = rng.choice([0, 0x80000000])
    b = rng.choice([normal(), subnormal(), widened() & 0x7F7F0000])
    c = rng.choice([normal(), subnormal()])
    return a, b, c


def edge_product():
    # exponent fields summing to 379 or 380, large significands, an addend of the product's sign
    a_exp = edge_rng.randint(126, 254)
    b_exp = max(1, min(254, edge_rng.choice([379, 380]) - a_exp))
    sign = edge_rng.getrandbits(1)
    a = pack(sign, a_exp, edge_rng.getrandbits(23) | 0x600000)
    b = pack(edge_rng.getrandbits(1), b_exp, edge_rng.getrandbits(23) | 0x600000)
    product_sign = sign ^ (b >> 31)
    if edge_rng.random() < 0.3:
        return a, b, product_sign << 31
    return a, b, pack(product_sign, edge_rng.randint(250, 253), edge_rng.getrandbits(23))


def edge_addend():
    # an addend with field 253 or 254 near the top of its binade and a product of its sign
    c = pack(edge_rng.getrandbits(1), edge_rng.choice([253, 254]), 0x7FFFFF - edge_rng.randint(0, 3))
    a_exp = edge_rng.randint(100, 254)
    b_exp = max(1, min(254, edge_rng.randint(300, 379) - a_exp))
    a = pack(edge_rng.getrandbits(1), a_exp, edge_rng.getrandbits(23))
    b = pack((c >> 31) ^ (a >> 31), b_exp, edge_rng.getrandbits(23))
    return a, b, c


def main():
    out = open(sys.argv[1], 'w')
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    vectors = []
    for group in range(MIXED_GROUPS):
        rm = group % len(MODES)
        lanes = []
        for _ in range(LANES):
            a, b, c = rng.choice(CASE_FUNCS)(rm)
            lanes.append((a, b, c))
        vectors.append((rm, lanes))
    solo = []
    for rm, lanes in vectors:
        for vector in lanes:
            group = [neutral(rm) for _ in range(LANES)]
            group[rng.randrange(LANES)] = vector
            solo.append((rm, group))
    edge = []
    for group in range(EDGE_GROUPS):
        case = edge_product if group % 2 == 0 else edge_addend
        edge.append((group % len(MODES), [case() for _ in range(LANES)]))
    for rm, lanes in vectors + solo + edge:
        for a, b, c in lanes:
            result, flags = reference(rm, a, b, c)
            out.write('%d %08x %08x %08x %08x %02x\n' % (rm, a, b, c, result, flags))
    out.close()

    # random operands on their own generator, so the vectors above stay as they are
    out = open(sys.argv[2], 'w')
    for index in range(RANDOM_VECTORS):
        rm = index % len(MODES)
        if index % 2:
            a, b = random_rng.getrandbits(16) << 16, random_rng.getrandbits(16) << 16
        else:
            a, b = random_rng.getrandbits(32), random_rng.getrandbits(32)
        c = random_rng.getrandbits(32)
        result, flags = reference(rm, a, b, c)
        out.write('%d %08x %08x %08x %08x %02x\n' % (rm, a, b, c, result, flags))
    out.close()


if __name__ == '__main__':
    main()
