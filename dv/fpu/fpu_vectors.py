#!/usr/bin/env python3
"""Write FP32 operator test vectors with results from Berkeley SoftFloat.

Every expected value is computed with softfloatpy and the rules of the
Numerics chapter on top: subnormal inputs read as signed zero, results that
are tiny after rounding flushed to signed zero, and one canonical NaN.
"""
import argparse
import os
import random

import softfloatpy as sf

QNAN = 0x7FC00000
SIGN = 0x80000000
EXP_MASK = 0x7F800000
FRAC_MASK = 0x007FFFFF


def f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def bits32(value):
    return int.from_bytes(value.to_bytes(), "big")


def f64(bits):
    return sf.Float64.from_bytes(bits.to_bytes(8, "big"))


def flush_input(bits):
    if bits & EXP_MASK == 0:
        return bits & SIGN
    return bits


def is_nan(bits):
    return (bits & EXP_MASK) == EXP_MASK and (bits & FRAC_MASK) != 0


def settle(bits, flags):
    """Canonical NaN and flush of results that are tiny after rounding."""
    if is_nan(bits):
        return QNAN
    if (bits & EXP_MASK) == 0 or flags & sf.ExceptionFlag.UNDERFLOW:
        return bits & SIGN
    return bits


def call(function, *operands):
    sf.set_exception_flags(0)
    result = function(*[f32(flush_input(x)) for x in operands])
    return settle(bits32(result), sf.get_exception_flags())


def ref_add(a, b, sub):
    return call(sf.f32_sub if sub else sf.f32_add, a, b)


def ref_mul(a, b):
    return call(sf.f32_mul, a, b)


def ref_div(a, b):
    return call(sf.f32_div, a, b)


def ref_recip(a):
    return call(sf.f32_div, 0x3F800000, a)


def ref_sqrt(a):
    return call(sf.f32_sqrt, a)


def ref_i2f(value):
    return bits32(sf.i64_to_f32(sf.Int64.from_int(value)))


def ref_f2i16(a, shift):
    if is_nan(a):
        return 0
    wide = sf.f32_to_f64(f32(flush_input(a)))
    scale = f64((1023 + shift) << 52)
    scaled = sf.f64_mul(wide, scale)
    value = sf.f64_to_i64(scaled, sf.RoundingMode.NEAR_EVEN, False).to_int()
    return max(-32768, min(32767, value))


def ref_cmac(acc, a, b, conj_b, sub):
    """Complex multiply-add in the documented order, each step rounded."""
    acc_re, acc_im = acc
    a_re, a_im = a
    b_re, b_im = b
    if conj_b:
        b_im ^= SIGN
    p_rr = ref_mul(a_re, b_re)
    p_ii = ref_mul(a_im, b_im)
    p_ri = ref_mul(a_re, b_im)
    p_ir = ref_mul(a_im, b_re)
    s_re = ref_add(p_rr, p_ii, 1)
    s_im = ref_add(p_ri, p_ir, 0)
    return ref_add(acc_re, s_re, sub), ref_add(acc_im, s_im, sub)


# Operand sources
def pack(sign, exp, frac):
    return (sign << 31) | (exp << 23) | frac


SPECIALS = []
for s in (0, 1):
    SPECIALS += [
        pack(s, 0, 0),                  # zero
        pack(s, 0, 1),                  # smallest subnormal
        pack(s, 0, FRAC_MASK),          # largest subnormal
        pack(s, 1, 0),                  # 2^-126
        pack(s, 1, 1),
        pack(s, 1, FRAC_MASK),
        pack(s, 2, 0),
        pack(s, 127, 0),                # 1
        pack(s, 127, 1),
        pack(s, 127, FRAC_MASK),
        pack(s, 126, FRAC_MASK),
        pack(s, 150, 0),                # 2^23
        pack(s, 254, FRAC_MASK),        # largest finite
        pack(s, 254, 0),
        pack(s, 253, FRAC_MASK),
        pack(s, 255, 0),                # infinity
        pack(s, 255, 0x400000),         # quiet NaN
        pack(s, 255, 1),                # signalling NaN
    ]


def random_raw(rng):
    return rng.getrandbits(32)


def random_normal(rng, exp_low=1, exp_high=254):
    return pack(rng.getrandbits(1), rng.randint(exp_low, exp_high), rng.getrandbits(23))


def random_frac(rng):
    """Mantissas with long runs of ones or zeros, where rounding carries."""
    kind = rng.randrange(4)
    if kind == 0:
        return rng.getrandbits(23)
    if kind == 1:
        return FRAC_MASK ^ rng.getrandbits(rng.randint(0, 6))
    if kind == 2:
        return rng.getrandbits(rng.randint(0, 6))
    return rng.getrandbits(23) & ~rng.getrandbits(23)


def random_operand(rng, exp_low=1, exp_high=254):
    pick = rng.randrange(16)
    if pick == 0:
        return random_raw(rng)
    if pick == 1:
        return rng.choice(SPECIALS)
    return pack(rng.getrandbits(1), rng.randint(exp_low, exp_high), random_frac(rng))


def near(rng, base, spread):
    exp = (base >> 23) & 0xFF
    exp = min(254, max(1, exp + rng.randint(-spread, spread)))
    return pack(rng.getrandbits(1), exp, random_frac(rng))


def add_vectors(rng, count):
    vectors = [(a, b, s) for a in SPECIALS for b in SPECIALS for s in (0, 1)]
    # Ties, carries, cancellation and the flush boundary
    one = 0x3F800000
    vectors += [(one, 0x33800000, 0), (one, 0x33C00000, 0), (0x3F800001, 0x33800000, 0),
                (0x3FFFFFFF, 0x34000000, 0), (0x7F7FFFFF, 0x73800000, 0),
                (0x7F7FFFFF, 0x73000000, 0), (0x00C00000, 0x00800000, 1),
                (0x00800001, 0x00800000, 1), (0x01000000, 0x00FFFFFF, 1),
                (0x00FFFFFF, 0x00800000, 1), (one, one, 1), (0x80000000, 0x80000000, 0),
                (0x80000000, 0x00000000, 1), (0x80000000, 0x00000000, 0)]
    while len(vectors) < count:
        mode = rng.randrange(4)
        a = random_operand(rng)
        if mode == 0:
            b = random_operand(rng)
        elif mode == 1:
            b = near(rng, a, 2)
        elif mode == 2:
            a = random_operand(rng, 1, 30)
            b = near(rng, a, 1)
        else:
            b = near(rng, a, 30)
        vectors.append((a, b, rng.getrandbits(1)))
    return [((s << 64) | (a << 32) | b, ref_add(a, b, s)) for a, b, s in vectors]


def product_pair(rng, low, high):
    a = random_operand(rng)
    ea = (a >> 23) & 0xFF
    target = rng.randint(low, high)
    eb = target + 127 - ea
    if 1 <= eb <= 254:
        return a, pack(rng.getrandbits(1), eb, random_frac(rng))
    return a, random_operand(rng)


def mul_vectors(rng, count):
    vectors = [(a, b) for a in SPECIALS for b in SPECIALS]
    vectors += [(0x00800000, 0x3F7FFFFF), (0x00800001, 0x3F7FFFFF), (0x00FFFFFF, 0x3F000000),
                (0x3FFFFFFF, 0x3FFFFFFF), (0x7F7FFFFF, 0x3F800001), (0x5F800000, 0x5F800000)]
    while len(vectors) < count:
        mode = rng.randrange(4)
        if mode == 0:
            vectors.append((random_operand(rng), random_operand(rng)))
        elif mode == 1:
            vectors.append(product_pair(rng, -2, 1))
        elif mode == 2:
            vectors.append(product_pair(rng, 125, 128))
        else:
            vectors.append(product_pair(rng, -126, 127))
    return [((a << 32) | b, ref_mul(a, b)) for a, b in vectors]


def quotient_pair(rng, low, high):
    a = random_operand(rng)
    ea = (a >> 23) & 0xFF
    eb = ea + 127 - rng.randint(low, high)
    if 1 <= eb <= 254:
        return a, pack(rng.getrandbits(1), eb, random_frac(rng))
    return a, random_operand(rng)


def div_vectors(rng, count):
    vectors = [(a, b) for a in SPECIALS for b in SPECIALS]
    while len(vectors) < count:
        mode = rng.randrange(5)
        if mode == 0:
            vectors.append((random_operand(rng), random_operand(rng)))
        elif mode == 1:
            vectors.append(quotient_pair(rng, -2, 1))
        elif mode == 2:
            vectors.append(quotient_pair(rng, 125, 128))
        elif mode == 3:
            # exact quotients
            b = random_normal(rng, 60, 190)
            k = rng.randint(1, 4096)
            a = ref_mul(b, bits32(sf.i32_to_f32(sf.Int32.from_int(k))))
            vectors.append((a, b))
        else:
            vectors.append(quotient_pair(rng, -126, 127))
    return [((a << 32) | b, ref_div(a, b)) for a, b in vectors]


def recip_vectors(rng, count):
    vectors = list(SPECIALS)
    vectors += [pack(0, e, 0) for e in range(1, 255)]
    vectors += [pack(1, e, FRAC_MASK) for e in range(1, 255)]
    while len(vectors) < count:
        vectors.append(random_operand(rng) if rng.randrange(4) else random_normal(rng, 250, 254))
    return [(a, ref_recip(a)) for a in vectors]


def sqrt_vectors(rng, count):
    vectors = list(SPECIALS)
    for root in range(1, 4097):
        vectors.append(bits32(sf.i32_to_f32(sf.Int32.from_int(root * root))))
    while len(vectors) < count:
        vectors.append(random_operand(rng) if rng.randrange(3) else random_normal(rng) & 0x7FFFFFFF)
    return [(a, ref_sqrt(a)) for a in vectors]


def i2f_vectors(rng, count):
    limit = 1 << 39
    values = [0, 1, -1, limit - 1, -limit, -limit + 1, (1 << 24) + 1, (1 << 24) + 3,
              (1 << 25) + 2, (1 << 25) + 6, -((1 << 24) + 1), (1 << 39) - (1 << 15)]
    values += [1 << k for k in range(39)] + [-(1 << k) for k in range(40)]
    while len(values) < count:
        width = rng.randint(1, 40)
        value = rng.getrandbits(width)
        if value >= limit:
            value -= 1 << 40
        elif rng.getrandbits(1):
            value = -value
        values.append(value)
    return [(v & ((1 << 40) - 1), ref_i2f(v)) for v in values]


def f2i16_vectors(rng, count):
    def from_float(x):
        return bits32(sf.Float32.from_float(x))
    pairs = [(a, s) for a in SPECIALS for s in (-128, -1, 0, 1, 127)]
    for x in (-32768.0, -32768.5, -32769.0, -32767.5, 32767.0, 32767.5, 32767.49,
              0.5, 1.5, 2.5, -0.5, -1.5, -2.5, 0.49999997, -0.75, 0.25):
        pairs += [(from_float(x), 0), (from_float(x / 4), 2), (from_float(x * 8), -3)]
    while len(pairs) < count:
        shift = rng.randint(-128, 127)
        if rng.randrange(4):
            exp = min(254, max(1, 127 - shift + rng.randint(-3, 16)))
            a = pack(rng.getrandbits(1), exp, random_frac(rng))
        else:
            a = random_operand(rng)
        pairs.append((a, shift))
    return [(((s & 0xFF) << 32) | a, ref_f2i16(a, s) & 0xFFFF) for a, s in pairs]


def cmac_vectors(rng, count):
    vectors = []
    while len(vectors) < count:
        mode = rng.randrange(3)
        if mode == 0:
            words = [random_operand(rng) for _ in range(6)]
        else:
            base = random_normal(rng, 100, 154)
            words = [near(rng, base, 4) for _ in range(6)]
            if mode == 2:
                words[0] = 0
                words[1] = 0
        vectors.append((words, rng.getrandbits(1), rng.getrandbits(1)))
    lines = []
    for words, conj_b, sub in vectors:
        acc_re, acc_im, a_re, a_im, b_re, b_im = words
        y_re, y_im = ref_cmac((acc_re, acc_im), (a_re, a_im), (b_re, b_im), conj_b, sub)
        packed = (conj_b << 193) | (sub << 192) | (acc_im << 160) | (acc_re << 128)
        packed |= (a_im << 96) | (a_re << 64) | (b_im << 32) | b_re
        lines.append((packed, (y_im << 32) | y_re))
    return lines


GENERATORS = {
    "add": add_vectors,
    "mul": mul_vectors,
    "cmac": cmac_vectors,
    "div": div_vectors,
    "recip": recip_vectors,
    "sqrt": sqrt_vectors,
    "i2f": i2f_vectors,
    "f2i16": f2i16_vectors,
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--count", type=int, default=200000)
    parser.add_argument("--seed", type=int, default=20261220)
    args = parser.parse_args()
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    os.makedirs(args.out, exist_ok=True)
    for index, (name, generate) in enumerate(GENERATORS.items()):
        rng = random.Random(args.seed + index)
        lines = generate(rng, args.count)
        with open(os.path.join(args.out, name + ".hex"), "w") as handle:
            for stimulus, expected in lines:
                handle.write(f"{stimulus:x} {expected:x}\n")
        print(f"{name}: {len(lines)} vectors")


if __name__ == "__main__":
    main()
