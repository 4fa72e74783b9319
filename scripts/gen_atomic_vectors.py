#!/usr/bin/env python3
"""Write the atomic ALU test vectors. Floating-point results come from Berkeley SoftFloat
(softfloatpy), integer results from Python integers."""
import random
import sys

import softfloatpy as sf

AOP = {"ADD": 0, "SMIN": 1, "SMAX": 2, "UMIN": 3, "UMAX": 4, "AND": 5, "OR": 6,
       "XOR": 7, "XCHG": 8, "CAS": 9, "FADD": 10, "FMIN": 11, "FMAX": 12}
ATYPE = {"I32": 0, "I64": 1, "F32": 2, "F16": 3, "BF16": 4}
SIZE = {"I32": 4, "I64": 8, "F32": 4, "F16": 2, "BF16": 2}

# Exponent and fraction widths, canonical quiet NaN
FMT = {"F32": (8, 23, 0x7FC00000), "F16": (5, 10, 0x7E00), "BF16": (8, 7, 0x7FC0)}


def is_nan(fmt, v):
    e, m, _ = FMT[fmt]
    return (v >> m) & ((1 << e) - 1) == (1 << e) - 1 and v & ((1 << m) - 1) != 0


def to_sf(fmt, v):
    if fmt == "F32":
        return sf.Float32.from_bytes(v.to_bytes(4, "big"))
    if fmt == "F16":
        return sf.Float16.from_bytes(v.to_bytes(2, "big"))
    return sf.bf16_to_f32(sf.BFloat16.from_bytes(v.to_bytes(2, "big")))


def from_sf(x):
    return int.from_bytes(x.to_bytes(), "big")


def fadd(fmt, a, b):
    if fmt == "F32":
        r = from_sf(sf.f32_add(to_sf(fmt, a), to_sf(fmt, b)))
    elif fmt == "F16":
        r = from_sf(sf.f16_add(to_sf(fmt, a), to_sf(fmt, b)))
    else:
        # fp32 holds more than twice bf16's precision, so one rounding to bf16 is exact
        r = from_sf(sf.f32_to_bf16(sf.f32_add(to_sf(fmt, a), to_sf(fmt, b))))
    return FMT[fmt][2] if is_nan(fmt, r) else r


def lt(fmt, a, b):
    if fmt == "F16":
        return sf.f16_lt_quiet(to_sf(fmt, a), to_sf(fmt, b))
    return sf.f32_lt_quiet(to_sf(fmt, a), to_sf(fmt, b))


def fminmax(fmt, a, b, want_min):
    if is_nan(fmt, a) and is_nan(fmt, b):
        return FMT[fmt][2]
    if is_nan(fmt, a):
        return b
    if is_nan(fmt, b):
        return a
    if lt(fmt, a, b):
        return a if want_min else b
    if lt(fmt, b, a):
        return b if want_min else a
    # Equal: identical encodings, or zeros of either sign with -0 below +0
    sign_bit = 1 << (SIZE[fmt] * 8 - 1)
    a_neg = bool(a & sign_bit)
    if want_min:
        return a if a_neg else b
    return b if a_neg else a


def sext(v, bits):
    return v - (1 << bits) if v >> (bits - 1) else v


def int_op(op, ty, a, b, cmp):
    bits = SIZE[ty] * 8
    mask = (1 << bits) - 1
    if op == "ADD":
        return (a + b) & mask
    if op == "SMIN":
        return a if sext(a, bits) <= sext(b, bits) else b
    if op == "SMAX":
        return a if sext(a, bits) >= sext(b, bits) else b
    if op == "UMIN":
        return min(a, b)
    if op == "UMAX":
        return max(a, b)
    if op == "AND":
        return a & b
    if op == "OR":
        return a | b
    if op == "XOR":
        return a ^ b
    if op == "XCHG":
        return b
    return b if a == (cmp & mask) else a


def fp_specials(fmt):
    e, m, qnan = FMT[fmt]
    top = (1 << e) - 1
    sign = 1 << (e + m)
    one = (((1 << (e - 1)) - 1) << m)
    max_norm = ((top - 1) << m) | ((1 << m) - 1)
    pos = [0, 1, (1 << m) - 1, 1 << m, one, one + 1, one | (1 << (m - 1)), max_norm,
           top << m, qnan, (top << m) | 1]
    return pos + [v | sign for v in pos]


def fp_random(fmt, rng, near=None):
    e, m, _ = FMT[fmt]
    if near is not None and rng.random() < 0.7:
        # Close exponent, for cancellation and alignment within the significand
        ex = (near >> m) & ((1 << e) - 1)
        ex = max(0, min((1 << e) - 2, ex + rng.randint(-(m + 4), m + 4)))
        return (rng.getrandbits(1) << (e + m)) | (ex << m) | rng.getrandbits(m)
    return rng.getrandbits(e + m + 1)


def fp_ties(fmt, rng):
    """Pairs whose exact sum lies halfway between two neighbours, or just off it."""
    e, m, _ = FMT[fmt]
    out = []
    for _ in range(40):
        ex = rng.randint(m + 3, (1 << e) - 3)
        a = (ex << m) | rng.getrandbits(m)
        shift = m + 1
        b = (ex - shift) << m
        for delta in (0, 1):
            out.append((a, b | delta))
            out.append((a | (1 << (e + m)), (b | delta) | (1 << (e + m))))
        # Subtraction tie and the borrow into a smaller exponent
        out.append((a, ((ex - shift - 1) << m) | (1 << (e + m))))
    # Subnormal and normal boundary, rounding out of range
    top = (1 << e) - 1
    max_norm = ((top - 1) << m) | ((1 << m) - 1)
    half_ulp_max = (top - 2 - m) << m
    out += [(max_norm, half_ulp_max), (max_norm, half_ulp_max | 1), (max_norm, max_norm),
            ((1 << m) - 1, 1), ((1 << m) - 1, (1 << m) - 1), (1 << m, 1 | (1 << (e + m))),
            ((1 << m) | 1, (1 << m) | (1 << (e + m))), (1, 1 | (1 << (e + m)))]
    return out


def word(rng, size, offset, value):
    mask = ((1 << (size * 8)) - 1) << (offset * 8)
    return (rng.getrandbits(64) & ~mask) | (value << (offset * 8))


def main():
    rng = random.Random(20251220)
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    rows = []

    def emit(op, ty, a, b, cmp, new):
        size = SIZE[ty]
        offset = rng.randrange(0, 8, size)
        old_word = word(rng, size, offset, a)
        opd_word = word(rng, size, offset, b)
        mask = ((1 << (size * 8)) - 1) << (offset * 8)
        new_word = (old_word & ~mask) | (new << (offset * 8))
        rows.append(f"{AOP[op]:x} {ATYPE[ty]:x} {offset:x} {old_word:016x} {opd_word:016x} "
                    f"{cmp:016x} {new_word:016x} {op}.{ty}")

    # Integers: boundaries of every operation and width, then random operands
    for ty in ("I32", "I64"):
        bits = SIZE[ty] * 8
        edges = [0, 1, 2, (1 << (bits - 1)) - 1, 1 << (bits - 1), (1 << (bits - 1)) + 1,
                 (1 << bits) - 1, (1 << bits) - 2, 0x5555_5555_5555_5555 & ((1 << bits) - 1)]
        for op in ("ADD", "SMIN", "SMAX", "UMIN", "UMAX", "AND", "OR", "XOR", "XCHG", "CAS"):
            pairs = [(a, b) for a in edges for b in edges]
            pairs += [(rng.getrandbits(bits), rng.getrandbits(bits)) for _ in range(20)]
            for a, b in pairs:
                if op == "CAS":
                    cmp = a if rng.random() < 0.5 else rng.getrandbits(bits)
                    if rng.random() < 0.3:
                        cmp = a ^ (1 << rng.randrange(bits))
                    # The compare value's upper half is ignored for I32
                    cmp |= rng.getrandbits(32) << 32 if bits == 32 else 0
                else:
                    cmp = rng.getrandbits(64)
                emit(op, ty, a, b, cmp, int_op(op, ty, a, b, cmp))

    # Floating point: every pair of special values, ties and boundaries, random pairs
    for ty in ("F32", "F16", "BF16"):
        specials = fp_specials(ty)
        pairs = [(a, b) for a in specials for b in specials]
        pairs += fp_ties(ty, rng)
        for _ in range(300):
            a = fp_random(ty, rng)
            pairs.append((a, fp_random(ty, rng, near=a)))
        for a, b in pairs:
            emit("FADD", ty, a, b, rng.getrandbits(64), fadd(ty, a, b))
        minmax_pairs = pairs[:len(specials) ** 2] + pairs[-100:]
        for a, b in minmax_pairs:
            emit("FMIN", ty, a, b, rng.getrandbits(64), fminmax(ty, a, b, True))
            emit("FMAX", ty, a, b, rng.getrandbits(64), fminmax(ty, a, b, False))

    out = sys.argv[1] if len(sys.argv) > 1 else "dv/tests/cases/atomic_alu_vectors.txt"
    with open(out, "w") as f:
        f.write("# Generated by scripts/gen_atomic_vectors.py with softfloatpy; do not edit.\n")
        f.write("# aop atype offset old_word operand_word compare expected_word name\n")
        f.write("\n".join(rows) + "\n")
    print(f"{len(rows)} vectors written to {out}")


if __name__ == "__main__":
    main()
