#!/usr/bin/env python3
# Instance transform vectors

import argparse
import os
import random
import struct

import softfloatpy as sf

QNAN = 0x7FC00000
POS_INF = 0x7F800000
MAG_MASK = 0x7FFFFFFF
SIGN_BIT = 0x80000000
NUM_SLOTS = 256
LINE_PTR_MASK = (1 << 34) - 1

SPECIALS = [
    0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00001,
    0x00000001, 0x80000001, 0x007FFFFF, 0x00400000, 0x80000003, 0x00800000,
    0x7F7FFFFF, 0xFF7FFFFF, 0x3F800000, 0xBF800000, 0x3F800001, 0x33800000,
]


def progress(message):
    print(f"gen_inst_vectors: {message}", flush=True)


# Arithmetic of the specification, round to nearest even, canonical quiet NaN


def is_nan(a):
    return (a & 0x7F800000) == 0x7F800000 and (a & 0x007FFFFF) != 0


def canon(a):
    return QNAN if is_nan(a) else a


def to_sf(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def from_sf(value):
    return int.from_bytes(value.to_bytes(), "big")


def add(a, b):
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    return canon(from_sf(sf.f32_add(to_sf(a), to_sf(b))))


def mul(a, b):
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    return canon(from_sf(sf.f32_mul(to_sf(a), to_sf(b))))


def round_to_fp32(negative, num, exp2):
    """Round num * 2**exp2 (num > 0) to FP32, nearest even; returns (bits, overflow)."""
    sign = SIGN_BIT if negative else 0
    top = num.bit_length() - 1 + exp2
    unit = max(top, -126) - 23
    shift = unit - exp2
    if shift > 0:
        kept = num >> shift
        dropped = num & ((1 << shift) - 1)
        half = 1 << (shift - 1)
        if dropped > half or (dropped == half and kept & 1):
            kept += 1
    else:
        kept = num << -shift
    if kept == 1 << 24:
        kept >>= 1
        unit += 1
    if kept < 1 << 23:
        return sign | kept, False
    biased = unit + 23 + 127
    if biased >= 255:
        return sign | POS_INF, True
    return sign | (biased << 23) | (kept & 0x7FFFFF), False


def rcp(a):
    """Table lookup and two Newton-Raphson steps; returns (bits, overflow)."""
    sign = a & SIGN_BIT
    if is_nan(a):
        return QNAN, False
    if a & MAG_MASK == 0:
        return sign | POS_INF, False
    if a & MAG_MASK == POS_INF:
        return sign, False
    exponent = (a >> 23) & 0xFF
    fraction = a & 0x7FFFFF
    if exponent:
        m = fraction | (1 << 23)
        e = exponent - 127
    else:
        shift = 24 - fraction.bit_length()
        m = fraction << shift
        e = -126 - shift
    index = (m >> 16) & 0x7F
    y = ((2**25 + 257 + 2 * index) // (2 * (257 + 2 * index))) << 16
    for _ in range(2):
        p = (m * y) >> 23
        y = (y * (2**33 - p)) >> 32
    return round_to_fp32(sign != 0, y, -32 - e)


def transform_row(row, org, direction):
    m0, m1, m2, m3 = row
    o = add(add(add(mul(m0, org[0]), mul(m1, org[1])), mul(m2, org[2])), m3)
    d = add(add(mul(m0, direction[0]), mul(m1, direction[1])), mul(m2, direction[2]))
    return o, d


def ray_setup(direction):
    rcps = []
    overflow = 0
    for axis in range(3):
        value, over = rcp(direction[axis])
        rcps.append(value)
        if over and direction[axis] & MAG_MASK:
            overflow |= 1 << axis
    magnitudes = [d & MAG_MASK for d in direction]
    kz = 0
    for axis in (1, 2):
        if magnitudes[axis] > magnitudes[kz]:
            kz = axis
    kx = (kz + 1) % 3
    ky = (kx + 1) % 3
    if direction[kz] & SIGN_BIT:
        kx, ky = ky, kx
    rz = rcps[kz]
    shear = (mul(direction[kx], rz), mul(direction[ky], rz), rz)
    return rcps, overflow, (kx, ky, kz), shear


# Operands


def f32_bits(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def random_bits(rng):
    return rng.getrandbits(32)


def random_value(rng, scale):
    return f32_bits(rng.uniform(-scale, scale))


def operand(rng, scale, special_rate):
    draw = rng.random()
    if draw < special_rate:
        return rng.choice(SPECIALS)
    if draw < 2 * special_rate:
        return random_bits(rng)
    return random_value(rng, scale)


def matrix(rng, special_rate):
    kind = rng.randrange(4)
    elements = []
    for r in range(3):
        for c in range(4):
            if kind == 0:
                value = f32_bits(1.0) if r == c else 0
                if c == 3:
                    value = random_value(rng, 50.0)
            elif kind == 1:
                value = random_value(rng, 2.0) if c < 3 else random_value(rng, 100.0)
            elif kind == 2:
                value = operand(rng, 1e3, special_rate)
            else:
                value = random_value(rng, 1.0) if rng.random() < 0.7 else 0
            elements.append(value)
    # Some instances scale far up or down, into the denormal and overflow range
    if rng.random() < special_rate:
        scale = f32_bits(rng.choice([1e-30, 1e-38, 1e30, 3e38]))
        elements = [mul(value, scale) if i % 4 != 3 else value for i, value in enumerate(elements)]
    return elements


def vector(rng, index, special_rate):
    slot = (index * 37 + 11) % NUM_SLOTS
    org = [operand(rng, 100.0, special_rate) for _ in range(3)]
    direction = [operand(rng, 1.0, special_rate) for _ in range(3)]
    tmin = operand(rng, 1.0, special_rate)
    ray_mask = rng.choice([0xFF, 0x01, 0x80, rng.getrandbits(8)])
    ray_flags = rng.getrandbits(8)
    elements = matrix(rng, special_rate)
    blas_root = rng.getrandbits(34)
    inst_id = rng.getrandbits(32)
    inst_mask = rng.choice([0xFF, 0x00, rng.getrandbits(8)])
    inst_flags = rng.getrandbits(8)

    enter = 1 if ray_mask & inst_mask else 0
    new_org = []
    new_dir = []
    for r in range(3):
        o, d = transform_row(elements[4 * r:4 * r + 4], org, direction)
        new_org.append(o)
        new_dir.append(d)
    rcps, overflow, axes, shear = ray_setup(new_dir)

    fields = [slot, *org, *direction, tmin, ray_mask, ray_flags, *elements, blas_root & LINE_PTR_MASK,
              inst_id, inst_mask, inst_flags, enter, *new_org, *rcps, overflow, *axes, *shear]
    return " ".join(f"{value:x}" for value in fields)


def main():
    parser = argparse.ArgumentParser(description="Instance transform vectors")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=4000)
    parser.add_argument("--special-rate", type=float, default=0.08)
    parser.add_argument("--out", required=True)
    options = parser.parse_args()

    rng = random.Random(options.seed)
    os.makedirs(os.path.dirname(os.path.abspath(options.out)), exist_ok=True)
    progress(f"writing {options.count} vectors with seed {options.seed} to {options.out}")
    entered = 0
    with open(options.out, "w") as out:
        for index in range(options.count):
            line = vector(rng, index, options.special_rate)
            entered += int(line.split()[26], 16)
            out.write(line + "\n")
    progress(f"{entered} of {options.count} instances are entered")


if __name__ == "__main__":
    main()
