#!/usr/bin/env python3
# Box tester vectors

import argparse
import os
import random
import sys

import ray_model as rm
from vector_stream import LEVELS, Stream, f32, f32_value, hex_line, rand_exp_float


def progress(msg):
    print(f"gen_box_vectors: {msg}", flush=True)


def pack_child(kind, count, ptr):
    return (count << 37) | (kind << 34) | ptr


class BoxCase:
    def __init__(self, stream, stats):
        self.stream = stream
        self.stats = stats

    def emit(self, level, slot, ray, node, tc, check64):
        num_hit, hits, _ = rm.box_test(node, ray, tc)
        mask64 = 0
        if check64:
            ray_in = ray["ray_in"]
            mask = rm.box_float64(node, ray_in["org"], ray_in["direction"], ray_in["tmin"], tc)
            for child, hit in enumerate(mask):
                if hit:
                    mask64 |= 1 << child
            hit_set = {child for child, _ in hits}
            for child in range(4):
                if (mask64 >> child) & 1 and child not in hit_set:
                    progress(f"reference culls child {child} that float64 hits: "
                             f"org {node['org']} exp {node['exp']} ray {ray_in} tc {tc:08x}")
                    self.stats["f64_fail"] += 1
            self.stats["f64_checked"] += 1
        wait_wr, wait_res = self.stream.request(level, slot, tc)
        children = [pack_child(node["kind"][c], node["count"][c], node["ptr"][c]) for c in range(4)]
        out_child = [0] * 4
        out_entry = [0] * 4
        for place, (child, entry) in enumerate(hits):
            out_child[place] = children[child]
            out_entry[place] = entry
        plane_bytes = [q for child in node["planes"] for axis in child for q in axis]
        fields = [
            "B", level, slot, wait_wr, wait_res, tc,
            *node["org"], *[e & 0xFF for e in node["exp"]], *plane_bytes, *children,
            num_hit, *out_child, *out_entry, mask64,
        ]
        self.stream.lines.append(hex_line(fields))
        self.stats["nodes"] += 1
        self.stats["hits"] += num_hit
        self.stats["qtri_hits"] += sum(node["kind"][child] == rm.KIND_QTRI for child, _ in hits)
        self.stats["kind7"] += node["kind"].count(7)


def make_node(rng, org, exp, planes, kinds=None):
    assert all(-128 <= e <= 127 for e in exp), "scale exponents are signed 8-bit"
    if kinds is None:
        kinds = [rm.KIND_BOX, rm.KIND_TRI, rm.KIND_INST, rm.KIND_PROC]
    return {
        "org": list(org),
        "exp": list(exp),
        "planes": planes,
        "kind": list(kinds),
        "count": [rng.getrandbits(3) for _ in range(4)],
        "ptr": [(rng.getrandbits(32) << 2) | c for c in range(4)],
    }


def random_planes(rng, lo_range=(0, 255)):
    planes = []
    for _ in range(4):
        axes = []
        for _ in range(3):
            a = rng.randint(*lo_range)
            b = rng.randint(*lo_range)
            axes.append((min(a, b), max(a, b)))
        planes.append(axes)
    return planes


def random_direction(rng):
    mode = rng.random()
    comps = []
    for _ in range(3):
        pick = rng.random()
        if mode < 0.55:
            comps.append(f32(rng.uniform(-1.0, 1.0)))
        elif mode < 0.65:
            comps.append(huge_component(rng))
        elif pick < 0.15:
            comps.append(rng.choice([rm.POS_ZERO, rm.NEG_ZERO]))
        elif pick < 0.3:
            comps.append(rand_exp_float(rng, -149, -120))
        elif pick < 0.35:
            comps.append(rng.choice([rm.POS_INF, rm.NEG_INF]))
        else:
            comps.append(rand_exp_float(rng, -40, 40))
    if all(rm.is_zero(c) for c in comps):
        comps[rng.randrange(3)] = rm.POS_ZERO | f32(1.0)
    return comps


def huge_component(rng):
    """A direction component of magnitude 2^126 and above, whose reciprocal is denormal."""
    pick = rng.random()
    if pick < 0.1:
        return rng.choice([rm.FP_MAX, f32(2.0 ** 126)]) | (rng.getrandbits(1) << 31)
    if pick < 0.8:
        return rand_exp_float(rng, 126, 127)
    return f32(rng.uniform(-1.0, 1.0))


def finite_ray(ray_in):
    values = list(ray_in["org"]) + list(ray_in["direction"]) + [ray_in["tmin"]]
    return not any(rm.is_inf(v) or rm.is_nan(v) for v in values)


def aimed_node(rng, ray_in, spread):
    """A node whose children sit around a point of the ray."""
    t0 = rng.uniform(0.0, 20.0)
    largest = max(abs(f32_value(d)) for d in ray_in["direction"])
    if 1e30 < largest < float("inf"):
        t0 /= largest
    org = []
    exps = []
    for axis in range(3):
        o = f32_value(ray_in["org"][axis])
        d = f32_value(ray_in["direction"][axis])
        point = o + t0 * d if abs(d) < 1e30 else o
        if abs(point) > 1e30:
            point = 0.0
        exp = rng.randint(-6, 3) + spread
        exps.append(exp)
        org.append(f32(point - 128.0 * 2.0 ** exp + rng.uniform(-4, 4) * 2.0 ** exp))
    planes = []
    for _ in range(4):
        around = rng.random() < 0.6
        axes = []
        for _ in range(3):
            if around:
                lo = rng.randint(0, 123)
                hi = rng.randint(133, 255)
            else:
                lo = rng.randint(60, 140)
                hi = rng.randint(lo, min(255, lo + rng.randint(0, 120)))
            axes.append((lo, hi))
        planes.append(axes)
    return make_node(rng, org, exps, planes, random_kinds(rng))


# Kinds drawn for random children. QTRIANGLE stays with the rare kinds, so that a seed draws the
# same nodes as before it was live.
DRAWN_KINDS = (rm.KIND_BOX, rm.KIND_TRI, rm.KIND_INST, rm.KIND_PROC, rm.KIND_MINST)
RARE_KINDS = (rm.KIND_EMPTY, rm.KIND_QTRI, 7)


def random_kinds(rng):
    kinds = []
    for _ in range(4):
        if rng.random() < 0.85:
            kinds.append(rng.choice(DRAWN_KINDS))
        else:
            kinds.append(rng.choice(RARE_KINDS))
    return kinds


def random_tc(rng, tmin):
    pick = rng.random()
    if pick < 0.5:
        return f32(rng.uniform(1.0, 40.0))
    if pick < 0.7:
        return rm.POS_INF
    if pick < 0.8:
        return tmin
    if pick < 0.9:
        return f32(rng.uniform(0.0, 5.0))
    return rand_exp_float(rng, -30, 30, sign=0)


def random_ray(rng):
    pick = rng.random()
    if pick < 0.7:
        org = [f32(rng.uniform(-10.0, 10.0)) for _ in range(3)]
    elif pick < 0.9:
        org = [rand_exp_float(rng, -140, 60) for _ in range(3)]
    elif pick < 0.95:
        org = [rand_exp_float(rng, 100, 127) for _ in range(3)]
    else:
        org = [rng.choice([rm.POS_INF, rm.NEG_INF, f32(1.0)]) for _ in range(3)]
    tmin = rng.choice([rm.POS_ZERO, rm.POS_ZERO, rm.NEG_ZERO, f32(rng.uniform(0.0, 2.0)),
                       f32(rng.uniform(-2.0, 0.0))])
    return {"org": org, "direction": random_direction(rng), "tmin": tmin}


def directed(rng):
    """Hand-picked rays and nodes at the edges of the arithmetic."""
    cases = []
    one = f32(1.0)

    # Denormal direction whose reciprocal overflows, the ray must hit z 2..3
    ray = {"org": [f32(-(2.0 ** -130)), f32(0.5), rm.POS_ZERO],
           "direction": [f32(2.0 ** -130), rm.POS_ZERO, one], "tmin": rm.POS_ZERO}
    node = make_node(rng, [rm.POS_ZERO, rm.POS_ZERO, f32(2.0)], [0, 0, 0],
                     [[(0, 1), (0, 1), (0, 1)]] * 4)
    cases.append((ray, node, f32(10.0)))

    # The same ray with the other signs of the denormal
    for sx in (1.0, -1.0):
        for ox in (-(2.0 ** -130), 2.0 ** -130, 0.5):
            ray = {"org": [f32(ox), f32(0.5), rm.POS_ZERO],
                   "direction": [f32(sx * 2.0 ** -130), rm.NEG_ZERO, one], "tmin": rm.POS_ZERO}
            cases.append((ray, node, f32(10.0)))

    # Signed zero directions, origin inside, outside and exactly on the planes
    for dz in (rm.POS_ZERO, rm.NEG_ZERO):
        for ox in (0.0, 1.0, 0.5, -0.0, 1.5, -0.5):
            ray = {"org": [f32(ox), f32(0.25), f32(-1.0)],
                   "direction": [dz, dz ^ rm.SIGN_BIT, one], "tmin": rm.POS_ZERO}
            cases.append((ray, node, f32(10.0)))

    # Planes at signed zeros and the origin on them
    zero_node = make_node(rng, [rm.NEG_ZERO, rm.NEG_ZERO, rm.NEG_ZERO], [0, -3, 5],
                          [[(0, 0), (0, 4), (0, 1)], [(0, 1), (0, 0), (0, 1)],
                           [(0, 2), (0, 2), (0, 0)], [(0, 0), (0, 0), (0, 0)]])
    for d in ([one, one, one], [rm.NEG_ZERO, one, f32(-1.0)], [one, rm.POS_ZERO, rm.NEG_ZERO]):
        for o in ([rm.POS_ZERO] * 3, [rm.NEG_ZERO] * 3, [f32(-1.0)] * 3):
            ray = {"org": o, "direction": d, "tmin": rm.NEG_ZERO}
            cases.append((ray, zero_node, rm.POS_INF))

    # Infinite directions and origins, zero times infinity
    for d in ([rm.POS_INF, one, one], [rm.NEG_INF, rm.POS_ZERO, one], [rm.POS_INF] * 3):
        for o in ([f32(0.5), f32(0.5), f32(-1.0)], [rm.POS_INF, f32(0.5), f32(0.5)],
                  [f32(1.0), f32(1.0), f32(2.0)]):
            ray = {"org": o, "direction": d, "tmin": rm.POS_ZERO}
            cases.append((ray, node, rm.POS_INF))

    # Equal entries: identical children, ties broken by index
    tie_node = make_node(rng, [rm.POS_ZERO] * 3, [0, 0, 0], [[(2, 5), (2, 5), (2, 5)]] * 4)
    for tmin in (rm.POS_ZERO, rm.NEG_ZERO, f32(3.0), f32(10.0)):
        ray = {"org": [f32(-1.0), f32(3.0), f32(3.0)], "direction": [one, rm.POS_ZERO,
                                                                      rm.NEG_ZERO], "tmin": tmin}
        cases.append((ray, tie_node, f32(20.0)))

    # Origin exactly on a plane with a nonzero direction: entry of zero
    for sign in (1.0, -1.0):
        ray = {"org": [f32(2.0), f32(3.0), f32(3.0)], "direction": [f32(sign), f32(0.25),
                                                                     f32(-0.5)],
               "tmin": rm.NEG_ZERO}
        cases.append((ray, tie_node, f32(20.0)))

    # Clamped exponents and overflowing planes
    for exps in ([-128, -127, -126], [127, 120, -128], [100, 0, -100]):
        big = make_node(rng, [f32(1.0), f32(-3.0e30), f32(2.0 ** -140)], exps,
                        random_planes(rng))
        ray = {"org": [f32(0.5), f32(-1.0), f32(0.0)], "direction": [one, f32(1.0e20), f32(0.5)],
               "tmin": rm.POS_ZERO}
        cases.append((ray, big, rm.POS_INF))

    # Dominant axis ties, negative dominant components and equal magnitudes of both signs
    m_one = f32(-1.0)
    for d in ([one, one, one], [m_one, one, m_one], [one, m_one, m_one], [rm.POS_ZERO, m_one, one],
              [f32(2.0), f32(-2.0), f32(-2.0)], [rm.POS_INF, rm.NEG_INF, one],
              [f32(2.0 ** -140), f32(-(2.0 ** -140)), rm.NEG_ZERO], [m_one, rm.NEG_ZERO, rm.POS_ZERO],
              [rm.NEG_ZERO, rm.NEG_ZERO, f32(-3.0)]):
        ray = {"org": [f32(0.5), f32(0.5), f32(-1.0)], "direction": d, "tmin": rm.POS_ZERO,
               "ray_flags": rng.getrandbits(8), "inst_id": rng.getrandbits(32),
               "inst_flags": rng.getrandbits(8)}
        cases.append((ray, node, rm.POS_INF))

    # Interval edges: tc below tmin, equal, and negative tmin
    for tmin, tc in ((f32(5.0), f32(4.0)), (f32(2.0), f32(2.0)), (f32(-3.0), rm.POS_ZERO)):
        ray = {"org": [f32(-1.0), f32(3.0), f32(3.0)], "direction": [one, f32(0.001), one],
               "tmin": tmin}
        cases.append((ray, tie_node, tc))
    return cases


def clamp_finite(value):
    largest = f32_value(rm.FP_MAX)
    return max(-largest, min(largest, value))


def extreme_case(rng):
    """A ray from near one end of the FP32 range aimed at a box near either end."""
    org = []
    direction = []
    node_org = []
    exps = []
    scale = 2.0 ** rng.randint(-12, 12)
    for _ in range(3):
        origin = f32_value(rand_exp_float(rng, 124, 127))
        target = f32_value(rand_exp_float(rng, 124, 127))
        if rng.random() < 0.3:
            target = rng.uniform(-4.0, 4.0)
        exp = max(int(abs(target)).bit_length() - rng.randint(10, 24), -20)
        corner = clamp_finite(target - rng.randint(20, 235) * 2.0 ** exp)
        step = clamp_finite((target - origin) / scale)
        org.append(f32(origin))
        direction.append(f32(step))
        node_org.append(f32(corner))
        exps.append(exp)
    ray = {"org": org, "direction": direction, "tmin": rm.POS_ZERO}
    planes = []
    for _ in range(4):
        axes = []
        for _ in range(3):
            lo = rng.randint(0, 250)
            axes.append((lo, rng.randint(lo, 255)))
        planes.append(axes)
    node = make_node(rng, node_org, exps, planes, random_kinds(rng))
    return ray, node


def limit_cases(rng):
    """Boxes and distances at the top of the FP32 range."""
    cases = []
    zero = rm.POS_ZERO

    # A lower plane whose scaled offset overflows although the plane itself is finite
    for lo_q, hi_q in ((2, 3), (2, 2), (3, 255)):
        node = make_node(rng, [rm.FP_MAX | rm.SIGN_BIT, f32(-1.0), f32(-1.0)], [127, 0, 0],
                         [[(lo_q, hi_q), (0, 2), (0, 2)]] * 4)
        ray = {"org": [zero, zero, zero], "direction": [f32(1.0), zero, zero], "tmin": zero}
        cases.append((ray, node, rm.FP_MAX))

    # A near distance just below the largest finite value that rounds up to infinity
    for d, plane in ((0x3EE39789, 0x7EE39788), (0x3F6D9B53, 0x7F6D9B52),
                     (0x3F6DB39E, 0x7F6DB39D)):
        node = make_node(rng, [plane, f32(-1.0), f32(-1.0)], [100, 0, 0],
                         [[(0, 1), (0, 2), (0, 2)]] * 4)
        ray = {"org": [zero, zero, zero], "direction": [d, zero, zero], "tmin": zero}
        cases.append((ray, node, rm.FP_MAX))

    # Direction components of 2^126 and above, whose reciprocals are denormal
    huge = [f32(2.0 ** 126), f32(1.5 * 2.0 ** 126), f32(2.0 ** 127), f32(1.9 * 2.0 ** 127),
            rm.FP_MAX]
    for d in huge:
        for sign in (0, rm.SIGN_BIT):
            for t0 in (2.0 ** -126, 2.0 ** -100, 0.5, 1.0):
                step = f32_value(d | sign)
                point = step * t0
                if abs(point) > 2.0 ** 127:
                    continue
                exp = max(int(abs(point)).bit_length() - 12, -140)
                near = [f32(point - 128 * 2.0 ** exp), f32(-2.0), f32(-2.0)]
                for lo_q, hi_q in ((127, 129), (128, 128), (0, 127), (129, 255)):
                    node = make_node(rng, near, [exp, 0, 0], [[(lo_q, hi_q), (0, 4), (0, 4)]] * 4)
                    ray = {"org": [zero, f32(0.5), f32(-0.5)], "direction": [d | sign, zero, zero],
                           "tmin": zero}
                    tc = f32(t0 * (1.0 + 2.0 ** -20))
                    cases.append((ray, node, tc))

    # Reciprocals halfway between two denormals, and a closest distance just at the exact entry
    for index in range(48):
        steps = 2 ** 21 + 1 + index * 37
        d = f32(float(rm.Fraction(2 ** 149) / (rm.Fraction(steps) + rm.Fraction(1, 2))))
        t0 = 1.0 - 2.0 ** -rng.randint(8, 14)
        point = f32_value(d) * t0
        exp = int(point).bit_length() - 12
        corner = f32(point - 128 * 2.0 ** exp)
        entry = (f32_value(corner) + 128 * 2.0 ** exp) / f32_value(d)
        tc = f32(entry)
        if f32_value(tc) < entry:
            tc += 1
        node = make_node(rng, [corner, f32(-2.0), f32(-2.0)], [exp, 0, 0],
                         [[(128, 128), (0, 4), (0, 4)]] * 4)
        ray = {"org": [zero, f32(0.5), f32(-0.5)], "direction": [d, zero, zero], "tmin": zero}
        cases.append((ray, node, tc))

    # Differences of plane and origin that overflow although both are finite
    for sign in (0, rm.SIGN_BIT):
        flip = -1.0 if sign else 1.0
        for d in (f32(2.0 ** 127), f32(2.0 ** 126), f32(1.0), rm.FP_MAX):
            plane = f32(flip * 2.0 ** 127)
            origin = f32(-flip * 1.75 * 2.0 ** 127)
            node = make_node(rng, [plane, f32(-2.0), f32(-2.0)], [100, 0, 0],
                             [[(0, 3), (0, 4), (0, 4)], [(1, 255), (0, 4), (0, 4)],
                              [(0, 0), (0, 4), (0, 4)], [(200, 255), (0, 4), (0, 4)]])
            ray = {"org": [origin, f32(0.5), f32(-0.5)], "direction": [d | sign, zero, zero],
                   "tmin": zero}
            distance = (f32_value(plane) - f32_value(origin)) / f32_value(d | sign)
            for tc in (rm.POS_INF, rm.FP_MAX, f32(min(distance * 1.01, 3.0e38))):
                cases.append((ray, node, tc))

    # Random rays from one end of the range to boxes at either end
    for _ in range(200):
        ray, node = extreme_case(rng)
        cases.append((ray, node, rng.choice([rm.POS_INF, rm.FP_MAX, f32(1.0e10)])))

    # An upper plane whose scaled offset overflows to infinity, on each axis, for a ray far above
    # the node origin that only the infinite plane keeps inside the box
    for axis in range(3):
        node_org = [f32(-2.0)] * 3
        node_org[axis] = rm.FP_MAX | rm.SIGN_BIT
        exps = [0, 0, 0]
        exps[axis] = 127
        axes = [(0, 4)] * 3
        axes[axis] = (0, 3)
        node = make_node(rng, node_org, exps, [axes] * 4)
        org = [f32(0.5), f32(-0.5), f32(0.25)]
        org[axis] = f32(1.0e30)
        direction = [zero, zero, zero]
        direction[axis] = f32(1.0)
        ray = {"org": org, "direction": direction, "tmin": zero}
        for tc in (rm.FP_MAX, rm.POS_INF):
            cases.append((ray, node, tc))
    return cases


def nesting_cases(rng):
    """Instance and motion instance children, which the tester reports by kind at either level."""
    one = f32(1.0)
    ray = {"org": [f32(-1.0), f32(3.0), f32(3.0)], "direction": [one, f32(0.125), f32(-0.0625)],
           "tmin": rm.POS_ZERO}
    nodes = [
        make_node(rng, [rm.POS_ZERO] * 3, [0, 0, 0], [[(2, 5), (2, 5), (2, 5)]] * 4,
                  [rm.KIND_INST, rm.KIND_MINST, rm.KIND_INST, rm.KIND_MINST]),
        make_node(rng, [rm.POS_ZERO] * 3, [0, 0, 0],
                  [[(4, 9), (1, 6), (1, 6)], [(2, 5), (2, 5), (2, 5)], [(3, 8), (2, 5), (1, 5)],
                   [(1, 7), (0, 6), (0, 6)]],
                  [rm.KIND_MINST, rm.KIND_BOX, rm.KIND_INST, rm.KIND_TRI]),
    ]
    return [(ray, node, f32(20.0)) for node in nodes]


def quantized_kind_cases(rng):
    """QTRIANGLE and kind 7 children beside the other kinds, each node also with TRIANGLE."""
    one = f32(1.0)
    ray = {"org": [f32(-1.0), f32(3.0), f32(3.0)], "direction": [one, f32(0.125), f32(-0.0625)],
           "tmin": rm.POS_ZERO}
    spread = [[(4, 9), (1, 6), (1, 6)], [(2, 5), (2, 5), (2, 5)], [(3, 8), (2, 5), (1, 5)],
              [(1, 7), (0, 6), (0, 6)]]
    tied = [[(2, 5), (2, 5), (2, 5)]] * 4
    apart = [[(2, 5), (2, 5), (2, 5)], [(0, 1), (9, 12), (0, 1)], [(6, 8), (2, 5), (2, 5)],
             [(1, 3), (2, 5), (2, 5)]]
    qtri, tri = rm.KIND_QTRI, rm.KIND_TRI
    layouts = [
        (spread, [qtri, 7, tri, qtri]),
        (spread, [7, qtri, rm.KIND_EMPTY, qtri]),
        (tied, [qtri, qtri, qtri, qtri]),
        (tied, [7, qtri, 7, qtri]),
        (tied, [7, 7, 7, 7]),
        (apart, [qtri, qtri, 7, qtri]),
        (apart, [qtri, rm.KIND_BOX, qtri, rm.KIND_INST]),
        (spread, [rm.KIND_MINST, qtri, rm.KIND_PROC, 7]),
    ]
    cases = []
    for planes, kinds in layouts:
        node = make_node(rng, [rm.POS_ZERO] * 3, [0, 0, 0], planes, kinds)
        twin = dict(node, kind=[tri if k == qtri else k for k in kinds])
        for tc in (f32(20.0), f32(3.5), rm.POS_INF):
            cases.append((ray, node, twin, tc))
    return cases


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--nodes", type=int, default=2000)
    parser.add_argument("--limits", action="store_true",
                        help="only the cases at the top of the FP32 range")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    stream = Stream()
    stats = {"nodes": 0, "hits": 0, "f64_checked": 0, "f64_fail": 0, "qtri_hits": 0,
             "kind7": 0}
    box = BoxCase(stream, stats)

    if args.limits:
        for ray_in, node, tc in limit_cases(rng):
            slot = stream.new_slot()
            ray = stream.write(0, slot, ray_in)
            box.emit(0, slot, ray, node, tc, True)
        args.nodes = 0

    progress(f"seed {args.seed}, {args.nodes} random nodes")
    for ray_in, node, tc in ([] if args.limits else directed(rng)):
        level = rng.randrange(LEVELS)
        slot = stream.new_slot()
        ray = stream.write(level, slot, ray_in)
        stream.write(1 - level, slot, random_ray(rng))
        box.emit(level, slot, ray, node, tc, finite_ray(ray_in))
    progress(f"{stats['nodes']} directed nodes")

    # Give each nesting case a ray at both levels, with its own generator so the random part stays
    nested_hits = 0
    for ray_in, node, tc in ([] if args.limits else nesting_cases(random.Random(args.seed + 1))):
        for level in range(LEVELS):
            slot = stream.new_slot()
            ray = stream.write(level, slot, ray_in)
            box.emit(level, slot, ray, node, tc, True)
            _, hits, _ = rm.box_test(node, ray, tc)
            if level == 1:
                nested_hits += sum(node["kind"][child] in (rm.KIND_INST, rm.KIND_MINST)
                                   for child, _ in hits)
    if not args.limits:
        progress(f"{nested_hits} instance children hit at level 1")
        if nested_hits < 6:
            progress("the nesting cases lost their instance hits at level 1")
            return 1

    # Give QTRIANGLE and kind 7 children a ray at both levels, beside a twin node with TRIANGLE
    quant_hits = [0, 0]
    for ray_in, node, twin, tc in ([] if args.limits else
                                    quantized_kind_cases(random.Random(args.seed + 2))):
        for level in range(LEVELS):
            slot = stream.new_slot()
            ray = stream.write(level, slot, ray_in)
            box.emit(level, slot, ray, node, tc, True)
            box.emit(level, slot, ray, twin, tc, True)
            _, hits, _ = rm.box_test(node, ray, tc)
            _, twin_hits, _ = rm.box_test(twin, ray, tc)
            if hits != twin_hits:
                progress("the reference tests a QTRIANGLE child unlike a TRIANGLE child")
                return 1
            if any(node["kind"][child] == 7 for child, _ in hits):
                progress("the reference hits a child of kind 7")
                return 1
            quant_hits[level] += sum(node["kind"][child] == rm.KIND_QTRI for child, _ in hits)
    if not args.limits:
        progress(f"{quant_hits[0]} QTRIANGLE children hit at level 0 and {quant_hits[1]} at "
                 f"level 1")
        if min(quant_hits) < 10:
            progress("the QTRIANGLE cases lost their hits")
            return 1

    for index in range(args.nodes):
        slot = stream.new_slot()
        level = rng.randrange(LEVELS)
        ray_in = random_ray(rng)
        ray = stream.write(level, slot, ray_in)
        if rng.random() < 0.5:
            stream.write(1 - level, slot, random_ray(rng))
        repeats = 1 if rng.random() < 0.7 else rng.randint(2, 12)
        shared_tc = random_tc(rng, ray_in["tmin"]) if rng.random() < 0.7 else None
        for _ in range(repeats):
            pick = rng.random()
            if pick < 0.03:
                ray_extreme, node = extreme_case(rng)
                ray = stream.write(level, slot, ray_extreme)
                ray_in = ray_extreme
            elif pick < 0.6:
                node = aimed_node(rng, ray_in, 0)
            elif pick < 0.8:
                node = aimed_node(rng, ray_in, rng.randint(-20, 20))
            else:
                top = 127 if rng.random() < 0.2 else 40
                org = [rand_exp_float(rng, -130, top) for _ in range(3)]
                exps = [rng.randint(-128, 127) if rng.random() < 0.3 else rng.randint(-10, 10)
                        for _ in range(3)]
                node = make_node(rng, org, exps, random_planes(rng), random_kinds(rng))
            tc = shared_tc if shared_tc is not None else random_tc(rng, ray_in["tmin"])
            box.emit(level, slot, ray, node, tc, finite_ray(ray_in))
        if (index + 1) % 500 == 0:
            progress(f"{index + 1} random rays")

    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    with open(args.out, "w") as out:
        out.write("\n".join(stream.lines) + "\n")
    progress(f"{stats['nodes']} nodes, {stats['hits']} child hits, {stream.writes} ray writes")
    progress(f"{stats['qtri_hits']} QTRIANGLE children hit, {stats['kind7']} children of kind 7")
    progress(f"float64 check on {stats['f64_checked']} nodes, {stats['f64_fail']} culled hits")
    if stats["f64_fail"]:
        progress("the reference culls children that float64 hits; the testbench reports them")
    return 0


if __name__ == "__main__":
    sys.exit(main())
