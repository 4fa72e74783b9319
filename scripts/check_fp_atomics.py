#!/usr/bin/env python3
"""Replay floating-point atomics in commit order against softfloatpy.

Each line of the log is one of:
  W <addr> <type> <initial>             a word and its value before its first atomic
  A <addr> <op> <operand> <returned>    an atomic in commit order and the old value it returned
  F <addr> <final>                      the value read back after the last atomic
Values are hexadecimal bit patterns, types and operations the interface codes.
"""
import sys

import softfloatpy as sf

F32, F16, BF16 = 2, 3, 4
FADD, FMIN, FMAX = 10, 11, 12
CANONICAL_NAN = {F32: 0x7FC00000, F16: 0x7E00, BF16: 0x7FC0}
SIGN = {F32: 0x80000000, F16: 0x8000, BF16: 0x8000}
WIDTH = {F32: 4, F16: 2, BF16: 2}


def to_f32(kind, bits):
    """Exact widening to binary32, for comparisons and bf16 arithmetic."""
    if kind == F32:
        return sf.Float32.from_bytes(bits.to_bytes(4, "big"))
    if kind == F16:
        return sf.Float16.from_bytes(bits.to_bytes(2, "big")).to_f32()
    return sf.BFloat16.from_bytes(bits.to_bytes(2, "big")).to_f32()


def is_nan(kind, bits):
    return to_f32(kind, bits).is_nan()


def fadd(kind, a, b):
    if is_nan(kind, a) or is_nan(kind, b):
        return CANONICAL_NAN[kind]
    if kind == F32:
        r = sf.f32_add(to_f32(kind, a), to_f32(kind, b)).to_bytes()
    elif kind == F16:
        x = sf.Float16.from_bytes(a.to_bytes(2, "big"))
        y = sf.Float16.from_bytes(b.to_bytes(2, "big"))
        r = sf.f16_add(x, y).to_bytes()
    else:
        # The fp32 sum of two bf16 values rounded once to bf16 is correctly rounded
        r = sf.f32_add(to_f32(kind, a), to_f32(kind, b)).to_bf16().to_bytes()
    r = int.from_bytes(r, "big")
    return CANONICAL_NAN[kind] if is_nan(kind, r) else r


def less(kind, a, b):
    """a below b, with -0 below +0."""
    x, y = to_f32(kind, a), to_f32(kind, b)
    if sf.f32_eq(x, y):
        return (a & SIGN[kind]) != 0 and (b & SIGN[kind]) == 0
    return sf.f32_lt_quiet(x, y)


def fminmax(kind, a, b, want_max):
    nan_a, nan_b = is_nan(kind, a), is_nan(kind, b)
    if nan_a and nan_b:
        return CANONICAL_NAN[kind]
    if nan_a:
        return b
    if nan_b:
        return a
    if want_max:
        return b if less(kind, a, b) else a
    return b if less(kind, b, a) else a


def apply(op, kind, old, operand):
    if op == FADD:
        return fadd(kind, old, operand)
    if op in (FMIN, FMAX):
        return fminmax(kind, old, operand, op == FMAX)
    raise ValueError(f"operation {op} is not a floating-point atomic")


def check(path):
    try:
        with open(path) as log:
            lines = log.read().splitlines()
    except OSError as err:
        print(f"fp atomics: cannot read {path}: {err}")
        return 2
    state, kinds, finals = {}, {}, set()
    errors = atomics = 0
    for number, line in enumerate(lines, 1):
        fields = line.split()
        try:
            if fields[0] == "W" and len(fields) == 4:
                addr, kind, value = int(fields[1], 16), int(fields[2]), int(fields[3], 16)
                if kind not in WIDTH or value >> (8 * WIDTH[kind]):
                    raise ValueError("bad type or value")
                kinds[addr], state[addr] = kind, value
                finals.discard(addr)
            elif fields[0] == "A" and len(fields) == 5:
                addr, op = int(fields[1], 16), int(fields[2])
                operand, returned = int(fields[3], 16), int(fields[4], 16)
                kind = kinds[addr]
                if returned != state[addr]:
                    print(f"line {number}: word {addr:x} returned {returned:x}, "
                          f"expected {state[addr]:x}")
                    errors += 1
                state[addr] = apply(op, kind, state[addr], operand)
                atomics += 1
            elif fields[0] == "F" and len(fields) == 3:
                addr, value = int(fields[1], 16), int(fields[2], 16)
                if value != state[addr]:
                    print(f"line {number}: word {addr:x} ends at {value:x}, "
                          f"expected {state[addr]:x}")
                    errors += 1
                finals.add(addr)
            else:
                raise ValueError("unknown record")
        except (ValueError, KeyError, IndexError) as err:
            print(f"line {number}: cannot parse '{line}': {err}")
            return 2
    missing = set(state) - finals
    if atomics == 0 or missing:
        print(f"fp atomics: {atomics} atomics, {len(missing)} words without a final value")
        return 2
    print(f"fp atomics: {atomics} atomics on {len(state)} words replayed, {errors} mismatches")
    return 1 if errors else 0


if __name__ == "__main__":
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    if len(sys.argv) != 2:
        print("usage: check_fp_atomics.py LOG")
        sys.exit(2)
    sys.exit(check(sys.argv[1]))
