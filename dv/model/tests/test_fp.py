#!/usr/bin/env python3
"""FP32 operators of the C model against Berkeley SoftFloat (softfloatpy)."""

import ctypes
import random
import struct
import sys

import softfloatpy as sf

OPERANDS_PER_OPERATOR = 100_000
SEED_FP_OPERATORS = 20261220

QNAN = 0x7FC00000
SIGN = 0x80000000

CORNERS = [
    0x00000000, 0x80000000,  # zeros
    0x00000001, 0x807FFFFF, 0x00400000, 0x80000001,  # subnormals
    0x00800000, 0x80800000, 0x00800001, 0x00FFFFFF, 0x01000000,  # smallest normals
    0x3F800000, 0xBF800000, 0x3FC00000, 0x40000000, 0x3F7FFFFF, 0x3F800001,
    0x33800000, 0x1F800000, 0x5F800000, 0x20000000, 0x1F000000,
    0x7F000000, 0x7F7FFFFF, 0xFF7FFFFF, 0x7E800000,  # large
    0x7F800000, 0xFF800000,  # infinities
    0x7FC00000, 0x7F800001, 0xFFC00001, 0x7FFFFFFF,  # NaNs
]


def f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def bits_of(value):
    return int.from_bytes(value.to_bytes(), "big")


def float_bits(value):
    return struct.unpack(">I", struct.pack(">f", value))[0]


def daz(bits):
    if (bits >> 23) & 0xFF == 0:
        return bits & SIGN
    return bits


def finish(bits, flags):
    """Canonical NaN, then flush of results that are tiny after rounding."""
    exponent = (bits >> 23) & 0xFF
    if exponent == 0xFF and bits & 0x7FFFFF:
        return QNAN
    if flags & int(sf.ExceptionFlag.UNDERFLOW) or exponent == 0:
        return bits & SIGN
    return bits


def reference_binary(function, a, b):
    sf.set_exception_flags(0)
    result = function(f32(daz(a)), f32(daz(b)))
    return finish(bits_of(result), sf.get_exception_flags())


def reference_unary(function, a):
    sf.set_exception_flags(0)
    result = function(f32(daz(a)))
    return finish(bits_of(result), sf.get_exception_flags())


def reference_recip(a):
    return reference_binary(sf.f32_div, 0x3F800000, a)


def reference_i2f(value):
    sf.set_exception_flags(0)
    return finish(bits_of(sf.i64_to_f32(sf.Int64.from_int(value))), sf.get_exception_flags())


def reference_f2i16(a, shift):
    a = daz(a)
    if (a >> 23) & 0xFF == 0xFF and a & 0x7FFFFF:
        return 0
    wide = sf.f32_to_f64(f32(a))
    scale = sf.Float64.from_bytes(((1023 + shift) << 52).to_bytes(8, "big"))
    scaled = sf.f64_mul(wide, scale)
    value = sf.f64_to_i64(scaled, sf.RoundingMode.NEAR_EVEN, False).to_int()
    return max(-32768, min(32767, value))


def reference_cmac(acc, a, b, conj_b, sub):
    b_im = b[1] ^ SIGN if conj_b else b[1]
    p_rr = reference_binary(sf.f32_mul, a[0], b[0])
    p_ii = reference_binary(sf.f32_mul, a[1], b_im)
    p_ri = reference_binary(sf.f32_mul, a[0], b_im)
    p_ir = reference_binary(sf.f32_mul, a[1], b[0])
    s_re = reference_binary(sf.f32_sub, p_rr, p_ii)
    s_im = reference_binary(sf.f32_add, p_ri, p_ir)
    if sub:
        return (reference_binary(sf.f32_sub, acc[0], s_re), reference_binary(sf.f32_sub, acc[1], s_im))
    return (reference_binary(sf.f32_add, acc[0], s_re), reference_binary(sf.f32_add, acc[1], s_im))


# Operand generators

def with_exponent(rng, low, high):
    return (rng.getrandbits(1) << 31) | (rng.randint(low, high) << 23) | rng.getrandbits(23)


def random_word(rng):
    choice = rng.random()
    if choice < 0.05:
        return rng.choice(CORNERS)
    if choice < 0.45:
        return rng.getrandbits(32)
    if choice < 0.75:
        return with_exponent(rng, 110, 144)
    return with_exponent(rng, 0, 255)


def pairs_add(rng, count):
    pairs = [(a, b) for a in CORNERS for b in CORNERS]
    while len(pairs) < count:
        choice = rng.random()
        if choice < 0.5:
            pairs.append((random_word(rng), random_word(rng)))
        elif choice < 0.7:
            # Cancellation near the smallest normal
            a = with_exponent(rng, 1, 4)
            b = (a ^ SIGN) + rng.randint(-64, 64)
            pairs.append((a, b & 0xFFFFFFFF))
        elif choice < 0.85:
            # Cancellation anywhere
            a = with_exponent(rng, 1, 254)
            b = (a ^ SIGN) ^ rng.getrandbits(rng.randint(1, 23))
            pairs.append((a, b))
        else:
            # Close exponents, rounding ties
            a = with_exponent(rng, 120, 130)
            b = with_exponent(rng, 120, 130)
            pairs.append((a, b))
    return pairs[:count]


def pair_below_threshold(rng):
    """Product within half an ulp below 2^-126, where tininess before and after rounding differ."""
    while True:
        mantissa_a = rng.randint(1 << 23, (1 << 24) - 1)
        target = 1 << rng.choice((47, 48))
        mantissa_b = target // mantissa_a + rng.randint(0, 1)
        if not (1 << 23) <= mantissa_b < (1 << 24):
            continue
        exponent_sum = 127 if target == 1 << 47 else 126
        exponent_a = rng.randint(max(1, exponent_sum - 254), min(254, exponent_sum - 1))
        exponent_b = exponent_sum - exponent_a
        sign = rng.getrandbits(1) << 31
        a = sign | (exponent_a << 23) | (mantissa_a - (1 << 23))
        b = (exponent_b << 23) | (mantissa_b - (1 << 23))
        return (a, b)


def pairs_mul(rng, count):
    pairs = [(a, b) for a in CORNERS for b in CORNERS]
    while len(pairs) < count:
        choice = rng.random()
        if choice < 0.5:
            pairs.append((random_word(rng), random_word(rng)))
        elif choice < 0.65:
            pairs.append(pair_below_threshold(rng))
        elif choice < 0.8:
            # Product near the smallest normal
            exponent_a = rng.randint(1, 254)
            exponent_b = max(1, min(254, 127 - 126 - (exponent_a - 127) + 127 + rng.randint(-2, 1)))
            pairs.append((with_exponent(rng, exponent_a, exponent_a), with_exponent(rng, exponent_b, exponent_b)))
        else:
            # Product near overflow
            exponent_a = rng.randint(1, 254)
            exponent_b = max(1, min(254, 127 + 128 - (exponent_a - 127) + rng.randint(-2, 1)))
            pairs.append((with_exponent(rng, exponent_a, exponent_a), with_exponent(rng, exponent_b, exponent_b)))
    return pairs[:count]


def pairs_div(rng, count):
    pairs = [(a, b) for a in CORNERS for b in CORNERS]
    while len(pairs) < count:
        choice = rng.random()
        if choice < 0.5:
            pairs.append((random_word(rng), random_word(rng)))
        elif choice < 0.8:
            # Quotient near the smallest normal
            exponent_b = rng.randint(1, 254)
            exponent_a = max(1, min(254, exponent_b - 126 + rng.randint(-2, 1)))
            pairs.append((with_exponent(rng, exponent_a, exponent_a), with_exponent(rng, exponent_b, exponent_b)))
        else:
            # Quotient near overflow
            exponent_b = rng.randint(1, 254)
            exponent_a = max(1, min(254, exponent_b + 128 + rng.randint(-2, 1)))
            pairs.append((with_exponent(rng, exponent_a, exponent_a), with_exponent(rng, exponent_b, exponent_b)))
    return pairs[:count]


def words_recip(rng, count):
    words = list(CORNERS)
    while len(words) < count:
        choice = rng.random()
        if choice < 0.6:
            words.append(random_word(rng))
        else:
            words.append(with_exponent(rng, 250, 254))
    return words[:count]


def words_sqrt(rng, count):
    words = list(CORNERS)
    while len(words) < count:
        choice = rng.random()
        if choice < 0.5:
            words.append(random_word(rng))
        else:
            words.append(with_exponent(rng, 0, 254) & 0x7FFFFFFF)
    return words[:count]


def values_i2f(rng, count):
    limit = 1 << 39
    values = [0, 1, -1, limit - 1, -limit, (1 << 24) + 1, (1 << 25) + 2, (1 << 25) + 6,
              -(1 << 25) - 2, (1 << 38) + (1 << 14), (1 << 38) + (1 << 14) + 1, (1 << 38) + (3 << 14)]
    while len(values) < count:
        choice = rng.random()
        if choice < 0.4:
            values.append(rng.randint(-limit, limit - 1))
        elif choice < 0.7:
            length = rng.randint(0, 39)
            value = rng.getrandbits(length) if length else 0
            values.append(-value if rng.getrandbits(1) else value)
        else:
            # Exact ties between two binary32 neighbours
            length = rng.randint(25, 39)
            drop = length - 24
            value = (rng.getrandbits(24) | (1 << 23)) << drop | (1 << (drop - 1))
            values.append(-value if rng.getrandbits(1) else min(value, limit - 1))
    return values[:count]


def cases_f2i16(rng, count):
    cases = [(a, s) for a in CORNERS for s in (-128, -24, -1, 0, 1, 15, 16, 127)]
    edges = [32767.0, 32767.5, 32766.5, 32768.0, -32768.0, -32768.5, -32767.5, 0.5, 1.5, 2.5, -0.5, -2.5]
    for value in edges:
        cases.append((float_bits(value), 0))
    while len(cases) < count:
        choice = rng.random()
        shift = rng.randint(-128, 127)
        if choice < 0.6:
            # Scaled value near the int16 range
            exponent = max(0, min(254, 127 + rng.randint(-3, 16) - shift))
            cases.append((with_exponent(rng, exponent, exponent), shift))
        elif choice < 0.8:
            # Halves
            value = rng.randint(-40000, 40000) * 2 + 1
            cases.append((float_bits(value / 2.0), 0))
        else:
            cases.append((random_word(rng), shift))
    return cases[:count]


def cases_cmac(rng, count):
    cases = []
    for acc in (0x00000000, 0x80000000, 0x7F800000, 0x00400000):
        for a in CORNERS[::3]:
            for b in CORNERS[::3]:
                cases.append(((acc, acc ^ SIGN), (a, b), (b, a), 0, 0))
    while len(cases) < count:
        if rng.random() < 0.5:
            words = [with_exponent(rng, 115, 139) for _ in range(6)]
        else:
            words = [random_word(rng) for _ in range(6)]
        cases.append(((words[0], words[1]), (words[2], words[3]), (words[4], words[5]),
                      rng.getrandbits(1), rng.getrandbits(1)))
    return cases[:count]


def main():
    if len(sys.argv) != 2:
        print("usage: test_fp.py libmsv_model.so")
        print("0 passed, 1 failed")
        return 1

    library = ctypes.CDLL(sys.argv[1])
    word = ctypes.c_uint32
    for name in ("msv_fp_add", "msv_fp_sub", "msv_fp_mul", "msv_fp_div"):
        getattr(library, name).argtypes = [word, word]
        getattr(library, name).restype = word
    for name in ("msv_fp_recip", "msv_fp_sqrt"):
        getattr(library, name).argtypes = [word]
        getattr(library, name).restype = word
    library.msv_fp_i2f.argtypes = [ctypes.c_int64]
    library.msv_fp_i2f.restype = word
    library.msv_fp_f2i16.argtypes = [word, ctypes.c_int32]
    library.msv_fp_f2i16.restype = ctypes.c_int32
    pair = word * 2
    library.msv_fp_cmac_words.argtypes = [pair, pair, pair, ctypes.c_int, ctypes.c_int, pair]
    library.msv_fp_cmac_words.restype = None

    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    rng = random.Random(SEED_FP_OPERATORS)
    count = OPERANDS_PER_OPERATOR

    def cmac_model(acc, a, b, conj_b, sub):
        out = pair()
        library.msv_fp_cmac_words(pair(*acc), pair(*a), pair(*b), conj_b, sub, out)
        return (out[0], out[1])

    plans = [
        ("add", pairs_add(rng, count), library.msv_fp_add, lambda a, b: reference_binary(sf.f32_add, a, b)),
        ("sub", pairs_add(rng, count), library.msv_fp_sub, lambda a, b: reference_binary(sf.f32_sub, a, b)),
        ("mul", pairs_mul(rng, count), library.msv_fp_mul, lambda a, b: reference_binary(sf.f32_mul, a, b)),
        ("div", pairs_div(rng, count), library.msv_fp_div, lambda a, b: reference_binary(sf.f32_div, a, b)),
        ("recip", [(a,) for a in words_recip(rng, count)], library.msv_fp_recip, reference_recip),
        ("sqrt", [(a,) for a in words_sqrt(rng, count)], library.msv_fp_sqrt,
         lambda a: reference_unary(sf.f32_sqrt, a)),
        ("i2f", [(v,) for v in values_i2f(rng, count)], library.msv_fp_i2f, reference_i2f),
        ("f2i16", cases_f2i16(rng, count), library.msv_fp_f2i16, reference_f2i16),
        ("cmac", cases_cmac(rng, count), cmac_model, reference_cmac),
    ]

    passed = 0
    failed = 0
    for name, cases, model, reference in plans:
        mismatches = []
        for case in cases:
            got = model(*case)
            want = reference(*case)
            if got != want:
                mismatches.append((case, want, got))
        status = "ok" if not mismatches else "FAIL"
        print(f"{name:6s} {len(cases)} operand sets, {len(mismatches)} mismatches {status}")
        for case, want, got in mismatches[:5]:
            print(f"  operands {case}: expected {want}, model {got}")
        if len(cases) < OPERANDS_PER_OPERATOR:
            print(f"  only {len(cases)} operand sets generated")
            failed += 1
        elif mismatches:
            failed += 1
        else:
            passed += 1

    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
