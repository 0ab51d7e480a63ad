# Ray setup, box and triangle test model

import functools
from fractions import Fraction

import softfloatpy as sf

QNAN = 0x7FC00000
POS_INF = 0x7F800000
NEG_INF = 0xFF800000
POS_ZERO = 0x00000000
NEG_ZERO = 0x80000000
FP_MAX = 0x7F7FFFFF
MAG_MASK = 0x7FFFFFFF
SIGN_BIT = 0x80000000

WIDEN_ULPS = 4
DENORMAL_WIDEN_ULPS = 16

RAY_FLAG_CULL_BACK = 1
RAY_FLAG_CULL_FRONT = 2
RAY_FLAG_FORCE_OPAQUE = 3
RAY_FLAG_FORCE_NON_OPAQUE = 4
INST_FLAG_CULL_DISABLE = 0
INST_FLAG_FLIP_FACING = 1
INST_FLAG_FORCE_OPAQUE = 2
INST_FLAG_FORCE_NON_OPAQUE = 3
TRI_FLAG_OPAQUE = 0

KIND_EMPTY = 0
KIND_BOX = 1
KIND_TRI = 2
KIND_INST = 3
KIND_PROC = 4
KIND_MINST = 5
KIND_QTRI = 6

LIVE_KINDS = (KIND_BOX, KIND_TRI, KIND_INST, KIND_PROC, KIND_MINST, KIND_QTRI)

ROUNDING = {
    "rne": sf.RoundingMode.NEAR_EVEN,
    "rd": sf.RoundingMode.MIN,
    "ru": sf.RoundingMode.MAX,
}


# Bit-level helpers


def to_sf(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def from_sf(value):
    return int.from_bytes(value.to_bytes(), "big")


def is_nan(a):
    return (a & 0x7F800000) == 0x7F800000 and (a & 0x007FFFFF) != 0


def is_inf(a):
    return (a & MAG_MASK) == POS_INF


def is_zero(a):
    return (a & MAG_MASK) == 0


def is_finite(a):
    return (a & POS_INF) != POS_INF


def is_denormal(a):
    return (a & POS_INF) == 0 and (a & 0x007FFFFF) != 0


def sign_of(a):
    return a >> 31


def neg(a):
    return a ^ SIGN_BIT


def canon(a):
    return QNAN if is_nan(a) else a


def bits_to_fraction(a):
    """Exact value of a finite FP32 pattern."""
    exp = (a >> 23) & 0xFF
    man = a & 0x7FFFFF
    if exp == 0:
        value = Fraction(man, 1 << 149)
    else:
        value = Fraction(man | (1 << 23)) * Fraction(2) ** (exp - 150)
    return -value if sign_of(a) else value


# Arithmetic of the specification: IEEE binary32, canonical quiet NaN


def add(a, b, mode="rne"):
    sf.set_rounding_mode(ROUNDING[mode])
    result = from_sf(sf.f32_add(to_sf(a), to_sf(b)))
    sf.set_rounding_mode(ROUNDING["rne"])
    return canon(result)


def sub(a, b):
    return add(a, neg(b))


def mul(a, b, mode="rne"):
    sf.set_rounding_mode(ROUNDING[mode])
    result = from_sf(sf.f32_mul(to_sf(a), to_sf(b)))
    sf.set_rounding_mode(ROUNDING["rne"])
    return canon(result)


def ordered(a):
    mag = a & MAG_MASK
    return -mag if sign_of(a) else mag


def lt(a, b):
    if is_nan(a) or is_nan(b):
        return False
    return ordered(a) < ordered(b)


def le(a, b):
    if is_nan(a) or is_nan(b):
        return False
    return ordered(a) <= ordered(b)


def fmin(a, b):
    return b if lt(b, a) else a


def fmax(a, b):
    return b if lt(a, b) else a


def widen(x, ulps, down):
    if is_nan(x) or is_inf(x):
        return x
    value = ordered(x) + (-ulps if down else ulps)
    if value == 0:
        return POS_ZERO
    sign = SIGN_BIT if value < 0 else 0
    mag = abs(value)
    if mag >= POS_INF:
        return sign | POS_INF
    return sign | mag


def round_rne(negative, num, exp2):
    """Round num * 2^exp2 (num > 0) to FP32 with round to nearest even."""
    sign = SIGN_BIT if negative else 0
    top = num.bit_length() - 1 + exp2
    quantum = max(top, -126) - 23
    shift = quantum - exp2
    if shift > 0:
        sig = num >> shift
        rest = num - (sig << shift)
        half = 1 << (shift - 1)
        if rest > half or (rest == half and (sig & 1)):
            sig += 1
    else:
        sig = num << (-shift)
    if sig == 1 << 24:
        sig >>= 1
        quantum += 1
    if sig >= 1 << 23:
        biased = quantum + 23 + 127
        if biased >= 255:
            return sign | POS_INF, True
        return sign | (biased << 23) | (sig & 0x7FFFFF), False
    return sign | sig, False


def rcp(a):
    """Table and two Newton-Raphson steps; returns (result, overflow)."""
    if is_nan(a):
        return QNAN, False
    sign = a & SIGN_BIT
    if is_zero(a):
        return sign | POS_INF, False
    if is_inf(a):
        return sign, False
    exp = (a >> 23) & 0xFF
    man = a & 0x7FFFFF
    if exp == 0:
        shift = 24 - man.bit_length()
        m = man << shift
        e = -126 - shift
    else:
        m = man | (1 << 23)
        e = exp - 127
    i = (m >> 16) & 0x7F
    table = (2**25 + 257 + 2 * i) // (2 * (257 + 2 * i))
    y = table << 16
    for _ in range(2):
        p = (m * y) >> 23
        err = 2**33 - p
        assert err > 0
        y = (y * err) >> 32
    return round_rne(sign != 0, y, -32 - e)


# Ray setup


def setup(org, direction, tmin, ray_flags=0, inst_id=0xFFFFFFFF, inst_flags=0):
    rcps = []
    overflow = []
    for axis in range(3):
        value, ovf = rcp(direction[axis])
        rcps.append(value)
        overflow.append(ovf and not is_zero(direction[axis]))
    mags = [d & MAG_MASK for d in direction]
    kz = 0
    for axis in (1, 2):
        if mags[axis] > mags[kz]:
            kz = axis
    kx = (kz + 1) % 3
    ky = (kx + 1) % 3
    if sign_of(direction[kz]):
        kx, ky = ky, kx
    rz = rcps[kz]
    return {
        "org": list(org),
        "tmin": tmin,
        "rcp": rcps,
        "ovf": overflow,
        "dir": list(direction),
        "kx": kx,
        "ky": ky,
        "kz": kz,
        "sx": mul(direction[kx], rz),
        "sy": mul(direction[ky], rz),
        "sz": rz,
        "ray_flags": ray_flags,
        "inst_id": inst_id,
        "inst_flags": inst_flags,
    }


# Box test


def plane_scale(exp):
    clamped = min(max(exp, -126), 127)
    return (clamped + 127) << 23


def int_to_f32(q):
    sf.set_rounding_mode(ROUNDING["rne"])
    return from_sf(sf.ui32_to_f32(sf.UInt32.from_int(q)))


def dequantize(node):
    """Planes of every child: [child][axis] = (lo, hi)."""
    planes = []
    for child in range(4):
        axes = []
        for axis in range(3):
            scale = plane_scale(node["exp"][axis])
            lo_q, hi_q = node["planes"][child][axis]
            lo = add(node["org"][axis], mul(int_to_f32(lo_q), scale, "rd"), "rd")
            hi = add(node["org"][axis], mul(int_to_f32(hi_q), scale, "ru"), "ru")
            axes.append((lo, hi))
        planes.append(axes)
    return planes


def product_bounds(diff, factor, far):
    """Bounds of one product: a NaN brackets everything, an overflow keeps its side."""
    t = mul(diff, factor)
    if is_nan(t):
        return NEG_INF, POS_INF
    low, high = t, t
    if is_inf(t) and is_finite(diff) and is_finite(factor):
        if sign_of(t):
            high = FP_MAX | SIGN_BIT
        else:
            low = FP_MAX
    if far:
        if sign_of(t):
            low = NEG_INF
        else:
            high = POS_INF
    return low, high


def plane_interval(plane, ray, axis):
    org = ray["org"][axis]
    diff = add(plane, neg(org))
    far = is_inf(diff) and is_finite(plane) and is_finite(org)
    if far:
        diff = FP_MAX | (diff & SIGN_BIT)
    t1_low, t1_high = product_bounds(diff, ray["rcp"][axis], far)
    if ray["ovf"][axis]:
        limit = FP_MAX | (ray["dir"][axis] & SIGN_BIT)
        t2_low, t2_high = product_bounds(diff, limit, far)
    else:
        t2_low, t2_high = t1_low, t1_high
    return fmin(t1_low, t2_low), fmax(t1_high, t2_high)


def widen_ulps(ray, axis):
    return DENORMAL_WIDEN_ULPS if is_denormal(ray["rcp"][axis]) else WIDEN_ULPS


def box_child(planes, ray, tc):
    near = []
    far = []
    for axis in range(3):
        lo, hi = planes[axis]
        lo_near, lo_far = plane_interval(lo, ray, axis)
        hi_near, hi_far = plane_interval(hi, ray, axis)
        ulps = widen_ulps(ray, axis)
        near.append(widen(fmin(lo_near, hi_near), ulps, True))
        far.append(widen(fmax(lo_far, hi_far), ulps, False))
    entry = fmax(fmax(fmax(near[0], near[1]), near[2]), ray["tmin"])
    exit_ = fmin(fmin(fmin(far[0], far[1]), far[2]), tc)
    return entry, exit_


def box_test(node, ray, tc):
    """Returns (num_hit, [(child index, entry)] in order, per-child hit list)."""
    planes = dequantize(node)
    hits = []
    hit_mask = []
    for child in range(4):
        kind = node["kind"][child]
        if kind not in LIVE_KINDS:
            hit_mask.append(False)
            continue
        entry, exit_ = box_child(planes[child], ray, tc)
        hit = le(entry, exit_)
        hit_mask.append(hit)
        if hit:
            hits.append((child, entry))

    def order(left, right):
        if lt(left[1], right[1]):
            return -1
        if lt(right[1], left[1]):
            return 1
        return 0

    hits.sort(key=functools.cmp_to_key(order))
    return len(hits), hits, hit_mask


# Float64 slab test, the accuracy oracle


def f32_to_f64(a):
    return float(bits_to_fraction(a)) if not is_inf(a) else (
        float("-inf") if sign_of(a) else float("inf"))


def box_float64(node, org, direction, tmin, tc):
    """Children that a float64 slab test hits; inputs must be finite except tc."""
    hit_mask = []
    for child in range(4):
        kind = node["kind"][child]
        if kind not in LIVE_KINDS:
            hit_mask.append(False)
            continue
        entry = f32_to_f64(tmin)
        exit_ = f32_to_f64(tc)
        for axis in range(3):
            scale = 2.0 ** min(max(node["exp"][axis], -126), 127)
            base = f32_to_f64(node["org"][axis])
            lo_q, hi_q = node["planes"][child][axis]
            lo = base + lo_q * scale
            hi = base + hi_q * scale
            o = f32_to_f64(org[axis])
            d = f32_to_f64(direction[axis])
            if d == 0.0:
                if not lo <= o <= hi:
                    entry = float("inf")
                continue
            t_lo = (lo - o) / d
            t_hi = (hi - o) / d
            entry = max(entry, min(t_lo, t_hi))
            exit_ = min(exit_, max(t_lo, t_hi))
        hit_mask.append(entry <= exit_)
    return hit_mask


# Triangle test


def tri_test(tri, ray, tc):
    """Returns the tester's result fields for one triangle."""
    org = ray["org"]
    kx, ky, kz = ray["kx"], ray["ky"], ray["kz"]
    sx, sy, sz = ray["sx"], ray["sy"], ray["sz"]
    rel = [[sub(vertex[c], org[c]) for c in range(3)] for vertex in tri["v"]]
    sheared = []
    for vertex in rel:
        x = sub(vertex[kx], mul(sx, vertex[kz]))
        y = sub(vertex[ky], mul(sy, vertex[kz]))
        sheared.append((x, y))
    (ax, ay), (bx, by), (cx, cy) = sheared
    u_edge = sub(mul(cx, by), mul(cy, bx))
    v_edge = sub(mul(ax, cy), mul(ay, cx))
    w_edge = sub(mul(bx, ay), mul(by, ax))
    edges = (u_edge, v_edge, w_edge)
    below = any(lt(e, POS_ZERO) for e in edges)
    above = any(lt(POS_ZERO, e) for e in edges)
    det = add(add(u_edge, v_edge), w_edge)
    az = mul(sz, rel[0][kz])
    bz = mul(sz, rel[1][kz])
    cz = mul(sz, rel[2][kz])
    t_num = add(add(mul(u_edge, az), mul(v_edge, bz)), mul(w_edge, cz))
    rd, _ = rcp(det)
    t = mul(t_num, rd)
    u = mul(v_edge, rd)
    v = mul(w_edge, rd)

    ray_flags = ray["ray_flags"]
    inst_flags = ray["inst_flags"]
    front = lt(POS_ZERO, det) != bool((inst_flags >> INST_FLAG_FLIP_FACING) & 1)
    culled = False
    if not (inst_flags >> INST_FLAG_CULL_DISABLE) & 1:
        if (ray_flags >> RAY_FLAG_CULL_BACK) & 1 and not front:
            culled = True
        if (ray_flags >> RAY_FLAG_CULL_FRONT) & 1 and front:
            culled = True
    if (ray_flags >> RAY_FLAG_FORCE_OPAQUE) & 1:
        opaque = True
    elif (ray_flags >> RAY_FLAG_FORCE_NON_OPAQUE) & 1:
        opaque = False
    elif (inst_flags >> INST_FLAG_FORCE_OPAQUE) & 1:
        opaque = True
    elif (inst_flags >> INST_FLAG_FORCE_NON_OPAQUE) & 1:
        opaque = False
    else:
        opaque = bool((tri["flags"] >> TRI_FLAG_OPAQUE) & 1)

    hit = (not (below and above)) and not is_zero(det) and not culled
    hit = hit and le(ray["tmin"], t) and le(t, tc)
    return {
        "hit": hit,
        "opaque": opaque and hit,
        "front": front and hit,
        "t": t if hit else 0,
        "u": u if hit else 0,
        "v": v if hit else 0,
        "prim_id": tri["prim_id"],
        "inst_id": ray["inst_id"],
        "det": det,
        "edges": edges,
    }


# Dequantization of quantized triangle lines, in exact arithmetic


QTRI_PER_LINE = 4
QTRI_VERTICES = 6
QTRI_MISS_INDEX = 6


def pow2(exp):
    """FP32 pattern of 2^exp, exp from -149 to 127."""
    if exp >= -126:
        return (exp + 127) << 23
    return 1 << (exp + 149)


def fraction_to_f32(value):
    """Round an exact value with a power-of-two denominator to FP32, to nearest even."""
    if value == 0:
        return POS_ZERO
    mag = abs(value)
    assert mag.denominator & (mag.denominator - 1) == 0
    return round_rne(value < 0, mag.numerator, 1 - mag.denominator.bit_length())[0]


def deq(org, q, exp):
    """add(org, mul(q, 2^exp)) rounded to nearest even, for any origin and exp of -128 to 127."""
    product = fraction_to_f32(Fraction(q) * Fraction(2) ** exp)
    if is_nan(org):
        return QNAN
    if is_inf(product):
        return QNAN if org == NEG_INF else POS_INF
    if is_inf(org):
        return org
    total = bits_to_fraction(org) + bits_to_fraction(product)
    if total == 0:
        return NEG_ZERO if org == NEG_ZERO and product == NEG_ZERO else POS_ZERO
    return fraction_to_f32(total)


def deq_softfloat(org, q, exp):
    """The same through softfloat, for the cross-check."""
    return add(org, mul(int_to_f32(q), pow2(exp)))


def deq_exact(org, q, exp):
    """True when neither the product nor the sum rounds."""
    if not is_finite(org):
        return False
    value = bits_to_fraction(org) + Fraction(q) * Fraction(2) ** exp
    result = deq(org, q, exp)
    return is_finite(result) and bits_to_fraction(result) == value


# Quantized triangle line, 16 little-endian words


def qtri_encode(line):
    """Words of a line dict: org, exp, opaque, prim_base, vtx, idx and reserved noise."""
    data = bytearray(64)
    for axis in range(3):
        data[4 * axis:4 * axis + 4] = line["org"][axis].to_bytes(4, "little")
        data[12 + axis] = line["exp"][axis] & 0xFF
    data[15] = (line["opaque"] & 0xF) | ((line.get("noise_opaque", 0) & 0xF) << 4)
    data[16:20] = line["prim_base"].to_bytes(4, "little")
    for k in range(QTRI_VERTICES):
        for axis in range(3):
            base = 20 + 6 * k + 2 * axis
            data[base:base + 2] = line["vtx"][k][axis].to_bytes(2, "little")
    idx = 0
    for j in range(QTRI_PER_LINE):
        for corner in range(3):
            idx |= (line["idx"][j][corner] & 7) << (9 * j + 3 * corner)
    idx |= (line.get("noise_tail", 0) & ((1 << 28) - 1)) << 36
    data[56:64] = idx.to_bytes(8, "little")
    return [int.from_bytes(data[4 * k:4 * k + 4], "little") for k in range(16)]


def qtri_decode(words):
    data = b"".join(w.to_bytes(4, "little") for w in words)

    def signed8(b):
        return b - 256 if b & 0x80 else b

    idx = int.from_bytes(data[56:64], "little")
    return {
        "org": [int.from_bytes(data[4 * a:4 * a + 4], "little") for a in range(3)],
        "exp": [signed8(data[12 + a]) for a in range(3)],
        "opaque": data[15] & 0xF,
        "prim_base": int.from_bytes(data[16:20], "little"),
        "vtx": [[int.from_bytes(data[20 + 6 * k + 2 * a:22 + 6 * k + 2 * a], "little")
                 for a in range(3)] for k in range(QTRI_VERTICES)],
        "idx": [[(idx >> (9 * j + 3 * c)) & 7 for c in range(3)] for j in range(QTRI_PER_LINE)],
    }


def qtri_vertex(line, k):
    return [deq(line["org"][a], line["vtx"][k][a], line["exp"][a]) for a in range(3)]


def qtri_triangle(line, j):
    """Triangle j of a decoded line, with no vertices when an index is 6 or 7."""
    prim_id = (line["prim_base"] + j) & 0xFFFFFFFF
    flags = (line["opaque"] >> j) & 1
    corners = line["idx"][j]
    if any(k >= QTRI_MISS_INDEX for k in corners):
        return {"v": None, "prim_id": prim_id, "flags": flags}
    return {"v": [qtri_vertex(line, k) for k in corners], "prim_id": prim_id, "flags": flags}


def qtri_test(words, j, ray, tc):
    """Result of the triangle step that picks triangle j of a quantized line."""
    tri = qtri_triangle(qtri_decode(words), j)
    if tri["v"] is None:
        return {"hit": False, "opaque": False, "front": False, "t": 0, "u": 0, "v": 0,
                "prim_id": tri["prim_id"], "inst_id": ray["inst_id"], "det": None,
                "edges": None}
    return tri_test(tri, ray, tc)
