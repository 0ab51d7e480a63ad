#!/usr/bin/env python3
"""Reference vectors for the model's FP32 arithmetic, built on softfloatpy."""

import argparse
import math
import os
import random
import struct
import sys
from fractions import Fraction

import softfloatpy as sf

QNAN = 0x7FC00000
POS_INF = 0x7F800000
NEG_INF = 0xFF800000
FP_MAX = 0x7F7FFFFF
FP_ONE = 0x3F800000
MODES = [sf.RoundingMode.NEAR_EVEN, sf.RoundingMode.MIN_MAG, sf.RoundingMode.MIN, sf.RoundingMode.MAX]
RNE, RTZ, RDN, RUP = range(4)

# Child kinds that the box test tests: BOX, TRIANGLE, INSTANCE, PROCEDURAL, MOTION_INSTANCE, QTRIANGLE
TESTABLE_KINDS = (1, 2, 3, 4, 5, 6)

SPECIALS = [
    0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0x7F800001, 0xFFC00000,
    0x3F800000, 0xBF800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x00800000, 0x80800000, 0x00000001,
    0x80000001, 0x007FFFFF, 0x807FFFFF, 0x00400000, 0x3F800001, 0x3FFFFFFF, 0x4B800000,
    0x33800000, 0x7F000000, 0x00FFFFFF, 0x34000000, 0xB4000000,
]


# Conversions
def to_sf(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def from_sf(value):
    return canon(int.from_bytes(value.to_bytes(), "big"))


def canon(bits):
    return QNAN if is_nan(bits) else bits


def is_nan(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x7FFFFF) != 0


def is_inf(bits):
    return (bits & 0x7FFFFFFF) == 0x7F800000


def is_zero(bits):
    return (bits & 0x7FFFFFFF) == 0


def neg(bits):
    return bits ^ 0x80000000


def exact(bits):
    """Exact rational value of a finite FP32 value."""
    exponent = (bits >> 23) & 0xFF
    fraction = bits & 0x7FFFFF
    sig = fraction | (0x800000 if exponent else 0)
    value = Fraction(sig) * Fraction(2) ** (max(exponent, 1) - 150)
    return -value if bits >> 31 else value


def f64_to_f32(value):
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    wide = sf.Float64.from_bytes(struct.pack(">d", value))
    return from_sf(sf.f64_to_f32(wide))


# Arithmetic of the specification
def add(a, b, mode=RNE):
    sf.set_rounding_mode(MODES[mode])
    result = from_sf(sf.f32_add(to_sf(a), to_sf(b)))
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    return result


def sub(a, b):
    return add(a, neg(b))


def mul(a, b, mode=RNE):
    sf.set_rounding_mode(MODES[mode])
    result = from_sf(sf.f32_mul(to_sf(a), to_sf(b)))
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    return result


def lt(a, b):
    return sf.f32_lt_quiet(to_sf(a), to_sf(b))


def le(a, b):
    return sf.f32_le_quiet(to_sf(a), to_sf(b))


def eq(a, b):
    return sf.f32_eq(to_sf(a), to_sf(b))


def fmin(a, b):
    return b if lt(b, a) else a


def fmax(a, b):
    return b if lt(a, b) else a


def rcp_table(index):
    return (2**25 + 257 + 2 * index) // (2 * (257 + 2 * index))


def rcp(a):
    """Reciprocal by the table and two Newton-Raphson steps; returns (bits, overflow)."""
    sign = a & 0x80000000
    if is_nan(a):
        return QNAN, False
    if is_zero(a):
        return sign | POS_INF, False
    if is_inf(a):
        return sign, False
    exponent = (a >> 23) & 0xFF
    m = (a & 0x7FFFFF) | (0x800000 if exponent else 0)
    unbiased = max(exponent, 1) - 127
    while m < 0x800000:
        m <<= 1
        unbiased -= 1
    y = rcp_table((m >> 16) & 0x7F) << 16
    for _ in range(2):
        p = (m * y) >> 23
        e = 2**33 - p
        y = (y * e) >> 32

    # y < 2^34, so the double holds y x 2^(-32-E) exactly and rounds once to FP32
    result = f64_to_f32(math.ldexp(y, -32 - unbiased)) | sign
    return result, is_inf(result)


def to_fixed(s, g):
    limit = (1 << g) - 1
    if is_nan(s) or (s >> 31) or is_zero(s):
        return 0
    if is_inf(s) or exact(s) >= 1:
        return limit
    return min(math.floor(exact(s) * 2**g), limit)


def widen(x, k):
    if is_nan(x) or is_inf(x):
        return x
    ordinal = -(x & 0x7FFFFFFF) if x >> 31 else (x & 0x7FFFFFFF)
    ordinal += k
    if abs(ordinal) >= 0x7F800000:
        return NEG_INF if ordinal < 0 else POS_INF
    if ordinal == 0:
        return 0
    return (0x80000000 if ordinal < 0 else 0) | abs(ordinal)


def major_axis(v):
    axis = 0
    for a in (1, 2):
        if (v[a] & 0x7FFFFFFF) > (v[axis] & 0x7FFFFFFF):
            axis = a
    return axis


# Ray setup, box, triangle and instance tests
def ray_setup(org, dir):
    rcps = [rcp(d) for d in dir]
    overflow = [ovf and not is_zero(d) for (r, ovf), d in zip(rcps, dir)]
    kz = major_axis(dir)
    kx = (kz + 1) % 3
    ky = (kx + 1) % 3
    if dir[kz] >> 31:
        kx, ky = ky, kx
    rz = rcp(dir[kz])[0]
    return {
        "rcp": [r for r, _ in rcps], "ovf": overflow, "kx": kx, "ky": ky, "kz": kz,
        "sx": mul(dir[kx], rz), "sy": mul(dir[ky], rz), "sz": rz, "org": list(org),
    }


def byte_to_f32(q):
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    return from_sf(sf.ui32_to_f32(sf.UInt32.from_int(q)))


def parse_node(line):
    data = line.to_bytes(64, "little")
    word = lambda offset: int.from_bytes(data[offset:offset + 4], "little")
    node = {"org": [word(0), word(4), word(8)], "exp": [struct.unpack("b", data[12 + a:13 + a])[0] for a in range(3)],
            "planes": [], "child": []}
    for c in range(4):
        node["planes"].append(list(data[16 + 6 * c:22 + 6 * c]))
        node["child"].append(int.from_bytes(data[40 + 5 * c:45 + 5 * c], "little"))
    return node


def is_denormal(bits):
    return (bits & 0x7F800000) == 0 and (bits & 0x7FFFFF) != 0


def product_bounds(t, a, b, far_plane):
    """Bounds of one slab product t = a x b."""
    if is_nan(t):
        return NEG_INF, POS_INF
    toward_zero = away = t
    if is_inf(t) and not is_inf(a) and not is_inf(b):
        toward_zero = (t & 0x80000000) | FP_MAX
    if far_plane:
        away = (t & 0x80000000) | POS_INF
    return (away, toward_zero) if t >> 31 else (toward_zero, away)


def plane_interval(p, o, r, ovf, dir_sign):
    d = sub(p, o)
    far_plane = is_inf(d) and not is_inf(p) and not is_inf(o)
    if far_plane:
        d = (d & 0x80000000) | FP_MAX
    bounds = [product_bounds(mul(d, r), d, r, far_plane)]
    if ovf:
        limit = dir_sign | FP_MAX
        bounds.append(product_bounds(mul(d, limit), d, limit, far_plane))
    else:
        bounds.append(bounds[0])
    return fmin(bounds[0][0], bounds[1][0]), fmax(bounds[0][1], bounds[1][1])


def box_test(line, setup, dir, tmin, tc):
    node = parse_node(line)
    hits = []
    for c in range(4):
        kind = (node["child"][c] >> 34) & 7
        if kind not in TESTABLE_KINDS:
            continue
        near = []
        far = []
        for a in range(3):
            e = min(max(node["exp"][a], -126), 127)
            scale = (e + 127) << 23
            lo = add(node["org"][a], mul(byte_to_f32(node["planes"][c][2 * a]), scale, RDN), RDN)
            hi = add(node["org"][a], mul(byte_to_f32(node["planes"][c][2 * a + 1]), scale, RUP), RUP)
            ends = [plane_interval(p, setup["org"][a], setup["rcp"][a], setup["ovf"][a], dir[a] & 0x80000000)
                    for p in (lo, hi)]
            k = 16 if is_denormal(setup["rcp"][a]) else 4
            near.append(widen(fmin(ends[0][0], ends[1][0]), -k))
            far.append(widen(fmax(ends[0][1], ends[1][1]), k))
        entry = fmax(fmax(fmax(near[0], near[1]), near[2]), tmin)
        exit = fmin(fmin(fmin(far[0], far[1]), far[2]), tc)
        if le(entry, exit):
            position = len(hits)
            while position > 0 and lt(entry, hits[position - 1][1]):
                position -= 1
            hits.insert(position, (c, entry, exit))
    return hits


def tri_test(line, setup, tmin, tc, ray_flags, inst_flags):
    data = line.to_bytes(64, "little")
    word = lambda offset: int.from_bytes(data[offset:offset + 4], "little")
    verts = [[word(12 * v + 4 * a) for a in range(3)] for v in range(3)]
    tri_flags = data[40]
    kx, ky, kz = setup["kx"], setup["ky"], setup["kz"]
    org = setup["org"]
    rel = [[sub(v[k], org[k]) for k in (kx, ky, kz)] for v in verts]
    sxy = [(add(r[0], neg(mul(setup["sx"], r[2]))), add(r[1], neg(mul(setup["sy"], r[2])))) for r in rel]
    (ax, ay), (bx, by), (cx, cy) = sxy
    u = add(mul(cx, by), neg(mul(cy, bx)))
    v = add(mul(ax, cy), neg(mul(ay, cx)))
    w = add(mul(bx, ay), neg(mul(by, ax)))
    opaque = int(opaque_rule(ray_flags, inst_flags, tri_flags))
    miss = {"hit": 0, "t": 0, "u": 0, "v": 0, "front": 0, "opaque": opaque}
    edges = (u, v, w)
    if any(lt(x, 0) for x in edges) and any(lt(0, x) for x in edges):
        return miss
    det = add(add(u, v), w)
    if is_zero(det):
        return miss
    az, bz, cz = [mul(setup["sz"], r[2]) for r in rel]
    numer = add(add(mul(u, az), mul(v, bz)), mul(w, cz))
    rd = rcp(det)[0]
    t = mul(numer, rd)
    front = int(lt(0, det)) ^ ((inst_flags >> 1) & 1)
    culled = not (inst_flags & 1) and (((ray_flags >> 1) & 1 and not front) or ((ray_flags >> 2) & 1 and front))
    hit = int(not culled and le(tmin, t) and le(t, tc))
    return {"hit": hit, "t": t, "u": mul(v, rd), "v": mul(w, rd), "front": front, "opaque": opaque}


def opaque_rule(ray_flags, inst_flags, tri_flags):
    if ray_flags & 8:
        return True
    if ray_flags & 16:
        return False
    if inst_flags & 4:
        return True
    if inst_flags & 8:
        return False
    return bool(tri_flags & 1)


def pow2(e):
    """Exact FP32 2^e for -128 <= e <= 127, a denormal below -126."""
    return ((e + 127) << 23) if e >= -126 else 1 << (e + 149)


def deq(o, q, e):
    return add(o, mul(byte_to_f32(q), pow2(e)))


def parse_qtri(line):
    data = line.to_bytes(64, "little")
    word = lambda offset: int.from_bytes(data[offset:offset + 4], "little")
    index = int.from_bytes(data[56:61], "little")
    return {
        "org": [word(0), word(4), word(8)],
        "exp": [struct.unpack("b", data[12 + a:13 + a])[0] for a in range(3)],
        "opaque": data[15], "prim_base": word(16),
        "vtx": [struct.unpack("<3H", data[20 + 6 * k:26 + 6 * k]) for k in range(6)],
        "idx": [[(index >> (9 * j + 3 * v)) & 7 for v in range(3)] for j in range(4)],
    }


def qtri_test(line, j, setup, tmin, tc, ray_flags, inst_flags):
    """Triangle j of a quantized line, dequantized into a triangle record and tested as one."""
    q = parse_qtri(line)
    prim_id = (q["prim_base"] + j) & 0xFFFFFFFF
    tri_flags = (q["opaque"] >> j) & 1
    if any(k >= 6 for k in q["idx"][j]):
        miss = {"hit": 0, "t": 0, "u": 0, "v": 0, "front": 0,
                "opaque": int(opaque_rule(ray_flags, inst_flags, tri_flags))}
        return miss, prim_id
    record = bytearray(64)
    for v, k in enumerate(q["idx"][j]):
        for a in range(3):
            value = deq(q["org"][a], q["vtx"][k][a], q["exp"][a])
            record[12 * v + 4 * a:12 * v + 4 * a + 4] = value.to_bytes(4, "little")
    record[36:40] = prim_id.to_bytes(4, "little")
    record[40] = tri_flags
    return tri_test(int.from_bytes(bytes(record), "little"), setup, tmin, tc, ray_flags, inst_flags), prim_id


def inst_transform(line, org, dir, mask):
    data = line.to_bytes(64, "little")
    m = [[int.from_bytes(data[16 * r + 4 * c:16 * r + 4 * c + 4], "little") for c in range(4)] for r in range(3)]
    new_org = [add(add(add(mul(m[r][0], org[0]), mul(m[r][1], org[1])), mul(m[r][2], org[2])), m[r][3]) for r in range(3)]
    new_dir = [add(add(mul(m[r][0], dir[0]), mul(m[r][1], dir[1])), mul(m[r][2], dir[2])) for r in range(3)]
    return int((mask & data[60]) != 0), new_org, new_dir


KEY_BITS = 21
KEY_MASK = (1 << KEY_BITS) - 1


def magnitude(bits):
    """Exact magnitude, an infinity taken as 2^128 as its bits read."""
    if is_inf(bits):
        return Fraction(2) ** 128
    return abs(exact(bits))


def face_coordinate(minor, dominant):
    """Step of |minor| / |dominant| in quarters, the boundary going to the upper step."""
    top = magnitude(dominant)
    ratio = magnitude(minor) / top
    return sum(1 for k in (1, 2, 3) if ratio >= Fraction(k, 4))


def sort_key_bin(ray, build, regs):
    org = [(ray >> (32 * a)) & 0xFFFFFFFF for a in range(3)]
    dir = [(ray >> (128 + 32 * a)) & 0xFFFFFFFF for a in range(3)]
    scene_min, rcp_ext, grid, hash_mask, bin_range, release = regs
    cells = []
    for a in range(3):
        g = min(max((grid >> (4 * a)) & 7, 2), 4)
        s = mul(sub(org[a], scene_min[a]), rcp_ext[a])
        cells.append(to_fixed(s, g) << (4 - g))
    morton = 0
    for bit in range(4):
        morton |= ((cells[0] >> bit) & 1) << (3 * bit + 2)
        morton |= ((cells[1] >> bit) & 1) << (3 * bit + 1)
        morton |= ((cells[2] >> bit) & 1) << (3 * bit)
    octant = (dir[2] >> 31) << 2 | (dir[1] >> 31) << 1 | (dir[0] >> 31)
    face = major_axis(dir)
    u = face_coordinate(dir[(face + 1) % 3], dir[face])
    v = face_coordinate(dir[(face + 2) % 3], dir[face])
    key = (v << 19) | (u << 17) | (face << 15) | (octant << 12) | morton
    bins = 128 if build else 64
    base = bin_range & 0xFF
    if release & 2:
        return key, base % bins
    masked = key & hash_mask & KEY_MASK
    width = (bin_range >> 8) & 7
    fold = 0
    if width:
        for low in range(0, KEY_BITS, width):
            fold ^= (masked >> low) & ((1 << width) - 1)
    return key, (base + fold) % bins


# Operand generators
def random_bits(rng):
    return rng.getrandbits(32)


def random_float(rng, low_exp=-30, high_exp=30):
    sign = rng.getrandbits(1) << 31
    exponent = rng.randint(low_exp, high_exp) + 127
    return sign | (exponent << 23) | rng.getrandbits(23)


def random_denormal(rng):
    return (rng.getrandbits(1) << 31) | rng.randint(1, 0x7FFFFF)


def operand(rng):
    choice = rng.random()
    if choice < 0.3:
        return random_bits(rng)
    if choice < 0.4:
        return random_denormal(rng)
    if choice < 0.45:
        return rng.choice(SPECIALS)
    return random_float(rng)


def add_pair(rng):
    a = operand(rng)
    choice = rng.random()
    if choice < 0.25 or is_nan(a) or is_inf(a):
        return a, operand(rng)
    magnitude = a & 0x7FFFFFFF
    if choice < 0.5:
        b = (magnitude + rng.randint(-8, 8)) & 0x7FFFFFFF
        return a, b | ((a ^ 0x80000000) & 0x80000000)
    shift = rng.randint(0, 30) << 23
    b = max(magnitude - shift, 0) | (rng.getrandbits(23) if rng.random() < 0.5 else 0)
    return a, (b & 0x7FFFFFFF) | (rng.getrandbits(1) << 31)


def mul_pair(rng):
    choice = rng.random()
    if choice < 0.4:
        return operand(rng), operand(rng)
    total = rng.choice([rng.randint(-160, -120), rng.randint(120, 132), rng.randint(-5, 5)])
    first = rng.randint(-126, 127)
    second = max(min(total - first, 127), -126)
    a = random_float(rng, first, first)
    b = random_float(rng, second, second)
    return a, b


def direction(rng):
    comps = []
    for _ in range(3):
        choice = rng.random()
        if choice < 0.1:
            comps.append(rng.choice([0, 0x80000000]))
        elif choice < 0.15:
            comps.append(random_denormal(rng))
        elif choice < 0.2:
            comps.append(random_float(rng, 120, 127))
        else:
            comps.append(random_float(rng, -4, 4))
    if all(is_zero(c) for c in comps):
        comps[rng.randrange(3)] = random_float(rng, -2, 2)
    return comps


def f32_bits(value):
    """Bits of a nonnegative rational that FP32 holds exactly, or None."""
    try:
        bits = struct.unpack(">I", struct.pack(">f", float(value)))[0]
    except OverflowError:
        return None
    return bits if (bits & 0x7F800000) != 0x7F800000 and exact(bits) == value else None


def key_direction(rng):
    """Directions at the face coordinates' step boundaries and the key's other corners."""
    choice = rng.random()
    if choice < 0.5:
        # a dominant component and two minor ones on a quarter step, or one ulp beside it
        dominant = rng.choice([random_float(rng, -20, 20), random_float(rng, 120, 127), random_denormal(rng),
                               rng.randint(1, 64), 0x00800000, FP_MAX]) & 0x7FFFFFFF
        if rng.random() < 0.5:
            dominant = max(dominant & ~3, 4)
        comps = [dominant]
        for _ in range(2):
            steps = rng.choice([(1, 4), (1, 2), (3, 4), (1, 1), (0, 1), (1, 8), (7, 8)])
            minor = f32_bits(exact(dominant) * Fraction(*steps))
            if minor is None:
                minor = random_denormal(rng) & (dominant if dominant < 0x800000 else 0x7FFFFF)
            minor = max(0, min(minor + rng.choice([-1, 0, 0, 1]), dominant))
            comps.append(minor)
    elif choice < 0.65:
        comps = [random_denormal(rng) & 0x7FFFFFFF for _ in range(3)]
    elif choice < 0.8:
        comps = [POS_INF, rng.choice([POS_INF, FP_MAX, 0x7F000000, 0x7E800000, 0x7E7FFFFF, 0]),
                 rng.choice([POS_INF, FP_MAX, random_float(rng, -4, 4) & 0x7FFFFFFF])]
    else:
        equal = random_float(rng, -10, 10) & 0x7FFFFFFF
        comps = [equal, equal, rng.choice([equal, equal - 1, equal >> 1, 0])]
    rng.shuffle(comps)
    for a in range(3):
        comps[a] |= rng.getrandbits(1) << 31
    if all(is_zero(c) for c in comps):
        comps[rng.randrange(3)] = random_float(rng, -2, 2)
    return comps


def real32(value):
    return f64_to_f32(value)


def node_line(rng, ray_org, ray_dir):
    """A box node whose children lie around a point of the ray, with occasionally extreme scales."""
    data = bytearray(64)
    t = rng.uniform(-1, 10)
    point = [ray_org[a] + t * ray_dir[a] for a in range(3)]
    exponents = [rng.randint(-7, -3) for _ in range(3)]
    origin = [real32(point[a] - rng.uniform(0, 4)) for a in range(3)]
    cells = [min(max(int((point[a] - f32_value(origin[a])) / 2.0 ** exponents[a]), 0), 255) for a in range(3)]
    if rng.random() < 0.1:
        origin = [rng.choice([random_bits(rng) & 0xFF7FFFFF, random_float(rng)]) for _ in range(3)]
        exponents = [rng.randint(-128, 127) for _ in range(3)]
    for a in range(3):
        data[4 * a:4 * a + 4] = origin[a].to_bytes(4, "little")
        data[12 + a] = exponents[a] & 0xFF
    for c in range(4):
        for a in range(3):
            lo = max(cells[a] - rng.randint(0, 40), 0)
            hi = min(cells[a] + rng.randint(0, 40), 255)
            if rng.random() < 0.3:
                lo = rng.randint(0, 255)
                hi = rng.randint(lo, 255) if rng.random() < 0.95 else rng.randint(0, 255)
            data[16 + 6 * c + 2 * a] = lo
            data[17 + 6 * c + 2 * a] = hi
        kind = rng.choice([0, 1, 1, 2, 2, 3, 4, 5, 6, 6, 7])
        child = rng.getrandbits(34) | (kind << 34) | (rng.getrandbits(3) << 37)
        data[40 + 5 * c:45 + 5 * c] = child.to_bytes(5, "little")
    return int.from_bytes(bytes(data), "little")


def tri_line(rng, ray_org_f, ray_dir_f):
    data = bytearray(64)
    t = rng.uniform(0.5, 20)
    center = [ray_org_f[a] + t * ray_dir_f[a] for a in range(3)]
    size = rng.choice([0.01, 0.5, 3.0])
    verts = [[real32(center[a] + rng.uniform(-size, size)) for a in range(3)] for _ in range(3)]
    if rng.random() < 0.05:
        verts[2] = list(verts[1])
    for v in range(3):
        for a in range(3):
            data[12 * v + 4 * a:12 * v + 4 * a + 4] = verts[v][a].to_bytes(4, "little")
    data[36:40] = rng.getrandbits(32).to_bytes(4, "little")
    data[40] = rng.getrandbits(8)
    return int.from_bytes(bytes(data), "little")


def inst_line(rng):
    data = bytearray(64)
    for i in range(12):
        value = random_float(rng, -3, 3) if rng.random() < 0.9 else operand(rng)
        data[4 * i:4 * i + 4] = value.to_bytes(4, "little")
    data[48:53] = rng.getrandbits(34).to_bytes(5, "little")
    data[56:60] = rng.getrandbits(32).to_bytes(4, "little")
    data[60] = rng.getrandbits(8)
    data[61] = rng.getrandbits(4)
    return int.from_bytes(bytes(data), "little")


def f32_value(bits):
    return struct.unpack(">f", bits.to_bytes(4, "big"))[0]


def hex32(values):
    return " ".join(f"{v:08x}" for v in values)


# Vector sets
def write_arith(out, rng, count):
    print(f"check_softfloat: add, mul, compares, widen and to_fixed, {count} each")
    pairs = [(a, b) for a in SPECIALS for b in SPECIALS]
    for mode in range(4):
        for a, b in pairs + [add_pair(rng) for _ in range(count)]:
            out.write(f"add {mode} {a:08x} {b:08x} {add(a, b, mode):08x}\n")
        for a, b in pairs + [mul_pair(rng) for _ in range(count)]:
            out.write(f"mul {mode} {a:08x} {b:08x} {mul(a, b, mode):08x}\n")
    for a, b in pairs + [add_pair(rng) for _ in range(count)]:
        out.write(f"cmp {a:08x} {b:08x} {int(lt(a, b))} {int(le(a, b))} {int(eq(a, b))} "
                  f"{fmin(a, b):08x} {fmax(a, b):08x}\n")
    for _ in range(count):
        x = operand(rng) if rng.random() < 0.8 else rng.choice([0x7F7FFFFC, 0xFF7FFFFE, 0x00000002, 0x80000003])
        k = rng.randint(-6, 6)
        out.write(f"widen {x:08x} {k} {widen(x, k):08x}\n")
    for _ in range(count):
        g = rng.randint(1, 6)
        choice = rng.random()
        if choice < 0.5:
            s = real32(rng.random())
        elif choice < 0.6:
            s = real32(rng.randint(0, (1 << g) - 1) / (1 << g))
        else:
            s = operand(rng)
        out.write(f"fix {s:08x} {g} {to_fixed(s, g):08x}\n")


def write_rcp(out, rng, count):
    print(f"check_softfloat: reciprocal, {count} random values, every table entry and the specials")
    values = list(SPECIALS)
    for index in range(128):
        for low in (0, 0xFFFF, rng.getrandbits(16)):
            values.append((rng.randint(1, 254) << 23) | (index << 16) | low)
    values += [random_denormal(rng) for _ in range(count // 8)]
    values += [random_float(rng, 120, 127) for _ in range(count // 8)]
    values += [operand(rng) for _ in range(count)]
    for a in values:
        result, overflow = rcp(a)
        out.write(f"rcp {a:08x} {result:08x} {int(overflow)}\n")


def rcp_error_ulps(rng, count):
    """Largest distance in ulps between the reciprocal and the correctly rounded one."""
    worst = 0
    for _ in range(count):
        a = (rng.randint(1, 252) << 23) | rng.getrandbits(23)
        result, _ = rcp(a)
        sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
        correct = from_sf(sf.f32_div(to_sf(FP_ONE), to_sf(a)))
        worst = max(worst, abs(result - correct))
    return worst


def write_setup(out, rng, count):
    print(f"check_softfloat: ray setup, {count} directions")
    for _ in range(count):
        org = [random_float(rng, -3, 6) for _ in range(3)]
        dir = direction(rng)
        s = ray_setup(org, dir)
        ovf = sum(int(o) << a for a, o in enumerate(s["ovf"]))
        out.write(f"setup {hex32(org)} {hex32(dir)} {hex32(s['rcp'])} {ovf} {s['kx']} {s['ky']} {s['kz']} "
                  f"{s['sx']:08x} {s['sy']:08x} {s['sz']:08x}\n")


def write_box(out, rng, count):
    print(f"check_softfloat: box test, {count} nodes")
    for _ in range(count):
        org = [random_float(rng, -2, 3) for _ in range(3)]
        dir = direction(rng)
        org_f = [f32_value(o) for o in org]
        dir_f = [f32_value(d) for d in dir]
        scale = max(abs(d) for d in dir_f)
        line = node_line(rng, org_f, [d / scale for d in dir_f])
        tmin = rng.choice([0, 0x80000000, random_float(rng, -4, 1) & 0x7FFFFFFF, NEG_INF])
        tc = rng.choice([POS_INF, FP_MAX, random_float(rng, 0, 6) & 0x7FFFFFFF])
        if lt(tc, tmin):
            tmin, tc = tc, tmin
        s = ray_setup(org, dir)
        hits = box_test(line, s, dir, tmin, tc)
        fields = " ".join(f"{c} {entry:08x} {exit:08x}" for c, entry, exit in hits)
        pad = " 0 00000000 00000000" * (4 - len(hits))
        out.write(f"box {line:0128x} {hex32(org)} {hex32(dir)} {tmin:08x} {tc:08x} {len(hits)} {fields}{pad}\n")


def exact_slab_hit(line, org, dir, tmin, tc):
    """Slab test of the node's exact box in rational arithmetic."""
    node = parse_node(line)
    hits = set()
    for c in range(4):
        if (node["child"][c] >> 34) & 7 not in TESTABLE_KINDS:
            continue
        entry = exact(tmin) if not is_inf(tmin) else None
        exit = exact(tc) if not is_inf(tc) else None
        inside = True
        for a in range(3):
            e = min(max(node["exp"][a], -126), 127)
            lo = exact(node["org"][a]) + node["planes"][c][2 * a] * Fraction(2) ** e
            hi = exact(node["org"][a]) + node["planes"][c][2 * a + 1] * Fraction(2) ** e
            o = exact(org[a])
            if is_zero(dir[a]):
                inside = inside and lo <= o <= hi
                continue
            d = exact(dir[a])
            near, far = sorted(((lo - o) / d, (hi - o) / d))
            entry = near if entry is None else max(entry, near)
            exit = far if exit is None else min(exit, far)
        if inside and (entry is None or exit is None or entry <= exit):
            hits.add(c)
    return hits


def top_float(rng):
    return random_float(rng, 100, 127) if rng.random() < 0.8 else rng.choice([0x7F7FFFFF, 0xFF7FFFFF])


def write_box_top(out, rng, count):
    """Nodes and rays at the top of the FP32 range, checked against the exact slab test."""
    print(f"check_softfloat: box test at the top of the FP32 range, {count} nodes")
    culled = 0
    exact_hits = 0
    for _ in range(count):
        data = bytearray(64)
        exponents = [rng.choice([rng.randint(110, 127), rng.randint(-128, 127)]) for _ in range(3)]
        origin = [top_float(rng) if rng.random() < 0.7 else random_float(rng) for _ in range(3)]
        for a in range(3):
            data[4 * a:4 * a + 4] = origin[a].to_bytes(4, "little")
            data[12 + a] = exponents[a] & 0xFF
        for c in range(4):
            for a in range(3):
                lo = rng.randint(0, 255)
                data[16 + 6 * c + 2 * a] = lo
                data[17 + 6 * c + 2 * a] = rng.randint(lo, 255)
            kind = rng.choice([1, 2, 3, 4, 5, 6])
            data[40 + 5 * c:45 + 5 * c] = (rng.getrandbits(34) | (kind << 34)).to_bytes(5, "little")
        line = int.from_bytes(bytes(data), "little")

        # aim at a point of child 0 from an origin far away
        node = parse_node(line)
        target = []
        for a in range(3):
            e = min(max(node["exp"][a], -126), 127)
            q = (node["planes"][0][2 * a] + node["planes"][0][2 * a + 1]) / 2
            target.append(float(exact(node["org"][a])) + q * 2.0 ** e)
        org = [top_float(rng) if rng.random() < 0.6 else random_float(rng) for _ in range(3)]
        span = [target[a] - float(exact(org[a])) for a in range(3)]
        size = max(abs(x) for x in span) or 1.0
        magnitude = 2.0 ** rng.choice([rng.randint(100, 125), rng.uniform(126, 128), rng.randint(-149, -120),
                                       rng.randint(-4, 4)])
        dir = []
        for a in range(3):
            value = span[a] / size * magnitude
            value = math.copysign(min(abs(value), f32_value(FP_MAX)), value) if math.isfinite(value) else 0.0
            dir.append(0 if rng.random() < 0.1 else real32(value))
        if all(is_zero(d) for d in dir):
            dir[0] = FP_ONE
        tmin = rng.choice([0, NEG_INF, random_float(rng, 0, 30) & 0x7FFFFFFF])
        tc = rng.choice([POS_INF, FP_MAX, top_float(rng) & 0x7FFFFFFF])
        if lt(tc, tmin):
            tmin, tc = tc, tmin

        s = ray_setup(org, dir)
        hits = box_test(line, s, dir, tmin, tc)
        reference = exact_slab_hit(line, org, dir, tmin, tc)
        exact_hits += len(reference)
        missing = reference - {c for c, _, _ in hits}
        if missing:
            culled += len(missing)
            if culled <= 3:
                print(f"check_softfloat: box {line:0128x} org {hex32(org)} dir {hex32(dir)} "
                      f"children {sorted(missing)} hit exactly but culled")
        fields = " ".join(f"{c} {entry:08x} {exit:08x}" for c, entry, exit in hits)
        pad = " 0 00000000 00000000" * (4 - len(hits))
        out.write(f"box {line:0128x} {hex32(org)} {hex32(dir)} {tmin:08x} {tc:08x} {len(hits)} {fields}{pad}\n")
    print(f"check_softfloat: {culled} of {exact_hits} children hit by the exact slab test culled")
    return culled


def triangle_ray(rng):
    """A random ray, its origin as floats and its direction scaled to a largest component of 1."""
    org = [random_float(rng, -2, 3) for _ in range(3)]
    dir = direction(rng)
    org_f = [f32_value(o) for o in org]
    dir_f = [f32_value(d) for d in dir]
    scale = max(abs(d) for d in dir_f)
    return org, dir, org_f, [d / scale if scale else 0.0 for d in dir_f]


def triangle_limits(rng):
    """Random tmin and closest distance in order, and random ray and instance flags."""
    tmin = rng.choice([0, random_float(rng, -6, -1) & 0x7FFFFFFF])
    tc = rng.choice([POS_INF, random_float(rng, 0, 5) & 0x7FFFFFFF])
    if lt(tc, tmin):
        tmin, tc = tc, tmin
    ray_flags = rng.getrandbits(6) if rng.random() < 0.5 else 0
    inst_flags = rng.getrandbits(4) if rng.random() < 0.5 else 0
    return tmin, tc, ray_flags, inst_flags


def write_tri(out, rng, count):
    print(f"check_softfloat: triangle test, {count} triangles")
    for _ in range(count):
        org, dir, org_f, dir_n = triangle_ray(rng)
        line = tri_line(rng, org_f, dir_n)
        tmin, tc, ray_flags, inst_flags = triangle_limits(rng)
        s = ray_setup(org, dir)
        r = tri_test(line, s, tmin, tc, ray_flags, inst_flags)
        out.write(f"tri {line:0128x} {hex32(org)} {hex32(dir)} {tmin:08x} {tc:08x} {ray_flags:02x} {inst_flags:02x} "
                  f"{r['hit']} {r['t']:08x} {r['u']:08x} {r['v']:08x} {r['front']} {r['opaque']}\n")


def write_inst(out, rng, count):
    print(f"check_softfloat: instance transform, {count} instances")
    for _ in range(count):
        line = inst_line(rng)
        org = [operand(rng) if rng.random() < 0.1 else random_float(rng, -4, 6) for _ in range(3)]
        dir = direction(rng)
        mask = rng.getrandbits(8)
        enter, new_org, new_dir = inst_transform(line, org, dir, mask)
        out.write(f"inst {line:0128x} {hex32(org)} {hex32(dir)} {mask:02x} {enter} {hex32(new_org)} {hex32(new_dir)}\n")


MOTION_TIMES = [0x00000000, 0x80000000, 0x3F800000, 0x00000001, 0x00800000, 0x3F7FFFFF, 0x3F800001,
                0x3F000000, 0x3DCCCCCD, 0xBF800000, 0x40000000, 0x7F800000, 0xFF800000, 0x80000001]


def motion_element(m0, m1, raw_time):
    """Element at the ray's time: clamped to [0, 1], the ends selected, sub, mul, mul, add inside."""
    if raw_time >> 31:
        t = 0
    elif raw_time >= FP_ONE:
        t = FP_ONE
    else:
        t = raw_time
    if t == 0:
        return m0
    if t == FP_ONE:
        return m1
    return add(mul(sub(FP_ONE, t), m0), mul(t, m1))


def motion_time(rng):
    choice = rng.random()
    if choice < 0.3:
        return rng.choice(MOTION_TIMES)
    if choice < 0.8:
        return real32(rng.random())
    if choice < 0.9:
        return rng.randint(1, FP_ONE - 1)
    bits = operand(rng)
    return bits & 0xFF800000 if is_nan(bits) else bits


def motion_line(line0, line1, raw_time):
    """Line 0 with its matrix interpolated toward the one of line 1."""
    data0 = bytearray(line0.to_bytes(64, "little"))
    data1 = line1.to_bytes(64, "little")
    for e in range(12):
        m0 = int.from_bytes(data0[4 * e:4 * e + 4], "little")
        m1 = int.from_bytes(data1[4 * e:4 * e + 4], "little")
        data0[4 * e:4 * e + 4] = motion_element(m0, m1, raw_time).to_bytes(4, "little")
    return int.from_bytes(bytes(data0), "little")


def write_motion(out, rng, count):
    print(f"check_softfloat: motion interpolation, special operands at {len(MOTION_TIMES)} times, "
          f"{count} random elements and {count // 4} motion records")
    for t in MOTION_TIMES:
        for a in SPECIALS:
            for b in SPECIALS:
                out.write(f"lerp {a:08x} {b:08x} {t:08x} {motion_element(a, b, t):08x}\n")
    for _ in range(count):
        a, b = mul_pair(rng) if rng.random() < 0.3 else (operand(rng), operand(rng))
        if rng.random() < 0.1:
            b = a
        t = motion_time(rng)
        out.write(f"lerp {a:08x} {b:08x} {t:08x} {motion_element(a, b, t):08x}\n")
    for _ in range(count // 4):
        line0 = inst_line(rng)
        line1 = inst_line(rng) if rng.random() < 0.7 else line0 ^ rng.getrandbits(128) << 384
        org = [operand(rng) if rng.random() < 0.1 else random_float(rng, -4, 6) for _ in range(3)]
        dir = direction(rng)
        mask = rng.getrandbits(8)
        t = motion_time(rng)
        enter, new_org, new_dir = inst_transform(motion_line(line0, line1, t), org, dir, mask)
        out.write(f"minst {line0:0128x} {line1:0128x} {hex32(org)} {hex32(dir)} {mask:02x} {t:08x} {enter} "
                  f"{hex32(new_org)} {hex32(new_dir)}\n")


def write_key(out, rng, count):
    print(f"check_softfloat: sort key and bin, {count} rays")
    for _ in range(count):
        scene_min = [random_float(rng, -2, 6) for _ in range(3)]
        rcp_ext = [random_float(rng, -8, 0) & 0x7FFFFFFF for _ in range(3)]
        org = [add(scene_min[a], random_float(rng, -8, 8) & 0x7FFFFFFF) if rng.random() < 0.8 else operand(rng)
               for a in range(3)]
        dir = key_direction(rng) if rng.random() < 0.5 else direction(rng)
        if rng.random() < 0.1:
            dir[1] = dir[0] ^ (rng.getrandbits(1) << 31)

        # keep to valid rays, whose dominant component is not zero
        if all(is_zero(c) for c in dir):
            dir[2] = random_float(rng, -2, 2)
        tmin, tmax = 0, POS_INF
        ray = 0
        for i, word in enumerate(org + [tmin] + dir + [tmax]):
            ray |= word << (32 * i)
        ray |= rng.getrandbits(128) << 256
        grid = rng.getrandbits(3) | rng.getrandbits(3) << 4 | rng.getrandbits(3) << 8
        hash_mask = rng.choice([KEY_MASK, rng.getrandbits(KEY_BITS), 0x1E0000])
        bin_range = rng.getrandbits(11)
        release = rng.getrandbits(2) if rng.random() < 0.3 else 0
        build = rng.getrandbits(1)
        key, bin = sort_key_bin(ray, build, (scene_min, rcp_ext, grid, hash_mask, bin_range, release))
        out.write(f"key {ray:096x} {build} {hex32(scene_min)} {hex32(rcp_ext)} {grid:03x} {hash_mask:06x} "
                  f"{bin_range:03x} {release:x} {key:06x} {bin}\n")


DEQ_EXPONENTS = [-128, -127, -126, -125, -24, -1, 0, 1, 23, 126, 127]
DEQ_OFFSETS = [0, 1, 2, 3, 255, 256, 32768, 65534, 65535]


def deq_origin(rng):
    choice = rng.random()
    if choice < 0.4:
        return operand(rng)
    if choice < 0.6:
        return random_denormal(rng)
    return random_float(rng, -40, 40)


def write_deq(out, rng, count):
    print(f"check_softfloat: dequantization, {len(SPECIALS) * len(DEQ_OFFSETS) * len(DEQ_EXPONENTS)} "
          f"special and {count} random operands")
    for o in SPECIALS:
        for q in DEQ_OFFSETS:
            for e in DEQ_EXPONENTS:
                out.write(f"deq {o:08x} {q:04x} {e} {deq(o, q, e):08x}\n")
    for _ in range(count):
        o = deq_origin(rng)
        q = rng.choice([rng.randint(0, 65535), rng.choice(DEQ_OFFSETS)])
        e = rng.choice([rng.randint(-128, 127), rng.choice(DEQ_EXPONENTS), rng.randint(-30, 10)])
        out.write(f"deq {o:08x} {q:04x} {e} {deq(o, q, e):08x}\n")


def qtri_line(rng, ray_org_f, ray_dir_f, aimed):
    """Six vertices around a point of the ray, mostly on a modest grid, sometimes at extreme exponents.

    Triangle aimed, unless it is None, is mostly placed with its centroid near the point.
    """
    data = bytearray(64)
    t = rng.uniform(0.5, 20)
    point = [ray_org_f[a] + t * ray_dir_f[a] for a in range(3)]
    size = rng.choice([0.01, 0.5, 3.0])
    exponents = [math.floor(math.log2(size)) - rng.randint(4, 12) for _ in range(3)]
    origin = [real32(point[a] - size * rng.uniform(0, 2)) for a in range(3)]
    spread = [min(int(3 * size / 2.0 ** exponents[a]), 65535) for a in range(3)]
    if rng.random() < 0.15:
        origin = [deq_origin(rng) for _ in range(3)]
        exponents = [rng.choice([rng.randint(-128, 127)] + DEQ_EXPONENTS) for _ in range(3)]
        spread = [65535] * 3
    for a in range(3):
        data[4 * a:4 * a + 4] = origin[a].to_bytes(4, "little")
        data[12 + a] = exponents[a] & 0xFF
    data[15] = rng.getrandbits(8)
    data[16:20] = rng.choice([rng.getrandbits(32), 0xFFFFFFFF - rng.randint(0, 3)]).to_bytes(4, "little")
    for k in range(6):
        offsets = [rng.randint(0, spread[a]) for a in range(3)]
        data[20 + 6 * k:26 + 6 * k] = struct.pack("<3H", *offsets)
    index = 0
    for j in range(4):
        triple = rng.sample(range(6), 3)
        if rng.random() < 0.1:
            triple[rng.randrange(3)] = rng.choice([6, 7])
        elif j == aimed and spread[0] < 65535 and rng.random() < 0.7:
            # corners a, b and -(a + b) around the point, rounded onto the grid
            a = [rng.uniform(-size, size) for _ in range(3)]
            b = [rng.uniform(-size, size) for _ in range(3)]
            for k, corner in zip(triple, (a, b, [-a[i] - b[i] for i in range(3)])):
                cells = [round((point[i] + corner[i] - f32_value(origin[i])) / 2.0 ** exponents[i]) for i in range(3)]
                data[20 + 6 * k:26 + 6 * k] = struct.pack("<3H", *[min(max(c, 0), 65535) for c in cells])
        index |= (triple[0] | triple[1] << 3 | triple[2] << 6) << (9 * j)
    index |= rng.getrandbits(28) << 36
    data[56:64] = index.to_bytes(8, "little")
    return int.from_bytes(bytes(data), "little")


def write_qtri(out, rng, count):
    print(f"check_softfloat: quantized triangle lines, {count} triangles")
    for _ in range(count):
        org, dir, org_f, dir_n = triangle_ray(rng)
        j = rng.randrange(4)
        line = qtri_line(rng, org_f, dir_n, j)
        tmin, tc, ray_flags, inst_flags = triangle_limits(rng)
        s = ray_setup(org, dir)
        r, prim_id = qtri_test(line, j, s, tmin, tc, ray_flags, inst_flags)
        out.write(f"qtri {line:0128x} {j} {hex32(org)} {hex32(dir)} {tmin:08x} {tc:08x} {ray_flags:02x} "
                  f"{inst_flags:02x} {r['hit']} {r['t']:08x} {r['u']:08x} {r['v']:08x} {r['front']} {r['opaque']} "
                  f"{prim_id:08x}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="folder for vectors.txt")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=4000, help="random vectors per operation")
    args = parser.parse_args()

    rng = random.Random(args.seed)
    os.makedirs(args.out, exist_ok=True)

    # Check the reciprocal against the claim of the specification first
    worst = rcp_error_ulps(rng, args.count * 5)
    print(f"check_softfloat: reciprocal within {worst} ulp of the correctly rounded value "
          f"over {args.count * 5} normal operands")
    if worst > 1:
        print("check_softfloat: FAIL, the reciprocal is further than one ulp from the correctly rounded value")
        return 1

    path = os.path.join(args.out, "vectors.txt")
    with open(path, "w") as out:
        write_arith(out, rng, args.count)
        write_rcp(out, rng, args.count)
        write_setup(out, rng, args.count // 4)
        write_box(out, rng, args.count // 4)
        culled = write_box_top(out, rng, args.count // 4)
        write_tri(out, rng, args.count // 2)
        write_inst(out, rng, args.count // 4)
        write_motion(out, rng, args.count)
        write_key(out, rng, args.count // 2)
        write_deq(out, rng, args.count)
        write_qtri(out, rng, args.count)
    with open(path) as vectors:
        lines = sum(1 for _ in vectors)
    print(f"check_softfloat: wrote {lines} vectors to {path}")
    if culled:
        print("check_softfloat: FAIL, the box test culls children that the exact slab test hits")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
