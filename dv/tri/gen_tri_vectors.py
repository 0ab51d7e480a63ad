#!/usr/bin/env python3
# Triangle tester vectors

import argparse
import math
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "box"))

import ray_model as rm  # noqa: E402
from vector_stream import LEVELS, Stream, f32, f32_value, hex_line, rand_exp_float  # noqa: E402

ALL_FLAGS = 0x3F


def progress(msg):
    print(f"gen_tri_vectors: {msg}", flush=True)


def next_up(a):
    return rm.widen(a, 1, False)


def next_down(a):
    return rm.widen(a, 1, True)


class TriCase:
    def __init__(self, stream, stats):
        self.stream = stream
        self.stats = stats
        self.groups = {}
        self.deqs = set()

    def emit(self, level, slot, ray, tri, tc, group=0):
        res = rm.tri_test(tri, ray, tc)
        wait_wr, wait_res = self.stream.request(level, slot, tc)
        verts = [c for v in tri["v"] for c in v]
        fields = [
            "T", level, slot, wait_wr, wait_res, tc, *verts, tri["prim_id"], tri["flags"],
            int(res["hit"]), int(res["opaque"]), int(res["front"]), res["t"], res["u"], res["v"],
            res["inst_id"], group,
        ]
        self.stream.lines.append(hex_line(fields))
        self.stats["tests"] += 1
        self.stats["hits"] += int(res["hit"])
        if group:
            self.groups[group] = self.groups.get(group, 0) + int(res["hit"])
        return res

    def emit_quant(self, level, slot, ray, line, index, tc, group=0):
        words = rm.qtri_encode(line)
        decoded = rm.qtri_decode(words)
        if any(decoded[field] != line[field] for field in decoded):
            raise RuntimeError("a quantized line does not decode to its fields")
        res = rm.qtri_test(words, index, ray, tc)
        wait_wr, wait_res = self.stream.request(level, slot, tc)
        fields = [
            "Q", level, slot, wait_wr, wait_res, tc, *words, index, res["prim_id"],
            int(res["hit"]), int(res["opaque"]), int(res["front"]), res["t"], res["u"], res["v"],
            res["inst_id"], group,
        ]
        self.stream.lines.append(hex_line(fields))
        self.stats["quant"] += 1
        self.stats["quant_hits"] += int(res["hit"])
        self.stats["tests"] += 1
        self.stats["hits"] += int(res["hit"])
        if res["det"] is None:
            self.stats["index_misses"] += 1
        if res["prim_id"] < line["prim_base"]:
            self.stats["wraps"] += 1
        for k in set(c for c in line["idx"][index] if c < rm.QTRI_MISS_INDEX):
            for axis in range(3):
                self.deqs.add((line["org"][axis], line["vtx"][k][axis], line["exp"][axis]))
        if group:
            self.groups[group] = self.groups.get(group, 0) + int(res["hit"])
        return res


def random_flags(rng):
    ray_flags = rng.getrandbits(8) if rng.random() < 0.5 else 0
    inst_flags = rng.getrandbits(8) if rng.random() < 0.5 else 0
    return ray_flags, inst_flags


def random_vec(rng, lo, hi):
    return [f32(rng.uniform(lo, hi)) for _ in range(3)]


def random_ray(rng, level):
    pick = rng.random()
    if pick < 0.8:
        org = random_vec(rng, -10.0, 10.0)
    else:
        org = [rand_exp_float(rng, -60, 60) for _ in range(3)]
    pick = rng.random()
    if pick < 0.8:
        direction = random_vec(rng, -1.0, 1.0)
    elif pick < 0.9:
        direction = [rng.choice([rm.POS_ZERO, rm.NEG_ZERO, f32(rng.uniform(-1, 1))])
                     for _ in range(3)]
    else:
        direction = [rand_exp_float(rng, -140, 40) for _ in range(3)]
    if all(rm.is_zero(d) for d in direction):
        direction[rng.randrange(3)] = f32(-1.0)
    ray_flags, inst_flags = random_flags(rng)
    tmin = rng.choice([rm.POS_ZERO, rm.NEG_ZERO, f32(rng.uniform(0.0, 3.0)),
                       f32(rng.uniform(-3.0, 0.0))])
    return {
        "org": org,
        "direction": direction,
        "tmin": tmin,
        "ray_flags": ray_flags,
        "inst_id": rng.getrandbits(32) if level else 0xFFFFFFFF,
        "inst_flags": inst_flags if level else 0,
    }


def aimed_triangle(rng, ray_in):
    """A triangle around a point of the ray, hit or just missed."""
    t0 = rng.uniform(0.1, 20.0)
    point = []
    for axis in range(3):
        o = f32_value(ray_in["org"][axis])
        d = f32_value(ray_in["direction"][axis])
        value = o + t0 * d
        point.append(value if math.isfinite(value) and abs(value) < 1e30 else o)
    scale = 2.0 ** rng.randint(-12, 4)
    if rng.random() < 0.5:
        # Put the point at the centroid, so that the ray crosses the triangle
        first = [rng.uniform(-1.0, 1.0) * scale for _ in range(3)]
        second = [rng.uniform(-1.0, 1.0) * scale for _ in range(3)]
        offsets = [first, second, [-first[a] - second[a] for a in range(3)]]
    else:
        offsets = [[rng.uniform(-1.0, 1.0) * scale for _ in range(3)] for _ in range(3)]
    verts = [[f32(point[a] + offset[a]) for a in range(3)] for offset in offsets]
    return make_tri(rng, verts)


def make_tri(rng, verts):
    return {"v": verts, "prim_id": rng.getrandbits(32),
            "flags": rng.getrandbits(8)}


def random_tc(rng):
    pick = rng.random()
    if pick < 0.5:
        return rm.POS_INF
    if pick < 0.8:
        return f32(rng.uniform(0.0, 25.0))
    return rand_exp_float(rng, -20, 20, sign=rng.getrandbits(1) if rng.random() < 0.1 else 0)


# Closed meshes


def octahedron():
    verts = [(1, 0, 0), (-1, 0, 0), (0, 1, 0), (0, -1, 0), (0, 0, 1), (0, 0, -1)]
    faces = []
    for sx in (0, 1):
        for sy in (2, 3):
            for sz in (4, 5):
                tri = [sx, sy, sz]
                # Wind every face outward
                parity = (sx == 1) ^ (sy == 3) ^ (sz == 5)
                faces.append(tri if not parity else [sx, sz, sy])
    return verts, faces


def subdivided_cube(n):
    index = {}
    verts = []

    def vertex(p):
        if p not in index:
            index[p] = len(verts)
            verts.append(p)
        return index[p]

    faces = []
    for axis in range(3):
        for side in (0, n):
            u_axis = (axis + 1) % 3
            v_axis = (axis + 2) % 3
            for i in range(n):
                for j in range(n):
                    quad = []
                    for di, dj in ((0, 0), (1, 0), (1, 1), (0, 1)):
                        p = [0, 0, 0]
                        p[axis] = side
                        p[u_axis] = i + di
                        p[v_axis] = j + dj
                        quad.append(vertex(tuple(c * 2.0 / n - 1.0 for c in p)))
                    if side == 0:
                        quad.reverse()
                    if (i + j) % 2:
                        faces.append([quad[0], quad[1], quad[2]])
                        faces.append([quad[0], quad[2], quad[3]])
                    else:
                        faces.append([quad[0], quad[1], quad[3]])
                        faces.append([quad[1], quad[2], quad[3]])
    return verts, faces


def random_rotation(rng):
    a, b, c = (rng.uniform(0, 2 * math.pi) for _ in range(3))
    ca, sa, cb, sb, cc, sc = math.cos(a), math.sin(a), math.cos(b), math.sin(b), math.cos(c), \
        math.sin(c)
    return [
        [cb * cc, -cb * sc, sb],
        [sa * sb * cc + ca * sc, -sa * sb * sc + ca * cc, -sa * cb],
        [-ca * sb * cc + sa * sc, ca * sb * sc + sa * cc, ca * cb],
    ]


def place_mesh(rng, verts):
    """Rotate, scale and move the mesh; vertices are rounded to FP32 once."""
    rot = random_rotation(rng)
    scale = 2.0 ** rng.uniform(-6, 6)
    offset = [rng.uniform(-20, 20) for _ in range(3)]
    placed64 = []
    for p in verts:
        q = [sum(rot[r][k] * p[k] for k in range(3)) * scale + offset[r] for r in range(3)]
        placed64.append(q)
    placed = [[f32(c) for c in q] for q in placed64]
    return placed, offset, scale


def watertight_rays(rng, verts, faces, centre, scale, count):
    """Rays from inside and outside the mesh through its shared vertices and edges."""
    edges = sorted({tuple(sorted((f[i], f[(i + 1) % 3]))) for f in faces for i in range(3)})
    rays = []
    for _ in range(count):
        if rng.random() < 0.4:
            target = [f32_value(c) for c in verts[rng.randrange(len(verts))]]
        else:
            a, b = edges[rng.randrange(len(edges))]
            w = rng.choice([0.5, rng.random()])
            target = [f32_value(verts[a][k]) * (1 - w) + f32_value(verts[b][k]) * w
                      for k in range(3)]
        inner = [centre[k] + rng.uniform(-0.2, 0.2) * scale for k in range(3)]
        if rng.random() < 0.5:
            org = inner
            aim = target
        else:
            reach = rng.uniform(0.5, 4.0)
            org = [target[k] + reach * (target[k] - inner[k]) for k in range(3)]
            aim = inner
        org32 = [f32(c) for c in org]
        direction = [f32(aim[k] - f32_value(org32[k])) for k in range(3)]
        rays.append((org32, direction))
    return rays


def mesh_ray(rng, stream, org, direction, inst_id):
    """Write a ray through a closed mesh on a random level, with flags that keep every edge hit."""
    level = rng.randrange(LEVELS)
    slot = stream.new_slot()
    ray_flags = rng.choice([0, 1 << rm.RAY_FLAG_FORCE_OPAQUE, 1 << 0])
    inst_flags = rng.choice([0, 1 << rm.INST_FLAG_FLIP_FACING]) if level else 0
    ray_in = {"org": org, "direction": direction, "tmin": rm.POS_ZERO,
              "ray_flags": ray_flags, "inst_id": inst_id if level else 0xFFFFFFFF,
              "inst_flags": inst_flags}
    return level, slot, stream.write(level, slot, ray_in)


def mesh_groups(rng, case, stream, count_meshes, rays_per_mesh, first_group):
    group = first_group
    for mesh_index in range(count_meshes):
        base_verts, faces = octahedron() if mesh_index % 2 == 0 else subdivided_cube(
            rng.choice([2, 3]))
        verts, centre, scale = place_mesh(rng, base_verts)
        tris = [make_tri(rng, [verts[i] for i in face]) for face in faces]
        for org, direction in watertight_rays(rng, verts, faces, centre, scale, rays_per_mesh):
            level, slot, ray = mesh_ray(rng, stream, org, direction, 7)
            group += 1
            for tri in tris:
                case.emit(level, slot, ray, tri, rm.POS_INF, group)
    return group


# Directed cases


def flag_cases(rng, case, stream):
    """Every combination of the culling and opacity flags on a hit and its mirror.

    Each instance flag value is sent with reserved bits 7:4 clear and set, which must not matter.
    """
    tri = {"v": [[f32(-1.0), f32(-1.0), f32(5.0)], [f32(1.0), f32(-1.0), f32(5.0)],
                 [f32(0.0), f32(1.0), f32(5.0)]], "prim_id": 11, "flags": 0}
    mirror = {"v": [tri["v"][0], tri["v"][2], tri["v"][1]], "prim_id": 12, "flags": 1}
    inst_flag_values = [defined | reserved for defined in range(16) for reserved in (0x00, 0xF0)]
    for ray_flags in range(0, ALL_FLAGS + 1):
        for inst_flags in inst_flag_values:
            level = 1
            slot = stream.new_slot()
            ray_in = {"org": [f32(0.1), f32(0.1), rm.POS_ZERO],
                      "direction": [rm.POS_ZERO, rm.NEG_ZERO, f32(1.0)], "tmin": rm.POS_ZERO,
                      "ray_flags": ray_flags, "inst_id": inst_flags, "inst_flags": inst_flags}
            ray = stream.write(level, slot, ray_in)
            case.emit(level, slot, ray, tri, rm.POS_INF)
            case.emit(level, slot, ray, mirror, rm.POS_INF)
        slot = stream.new_slot()
        ray_in = {"org": [f32(0.1), f32(0.1), f32(10.0)],
                  "direction": [rm.POS_ZERO, f32(0.01), f32(-1.0)], "tmin": rm.POS_ZERO,
                  "ray_flags": ray_flags}
        ray = stream.write(0, slot, ray_in)
        case.emit(0, slot, ray, tri, rm.POS_INF)
        case.emit(0, slot, ray, mirror, rm.POS_INF)


def range_cases(rng, case, stream, count):
    """Hit distances exactly at tmin and tc and one ulp outside."""
    made = 0
    while made < count:
        level = rng.randrange(LEVELS)
        ray_in = random_ray(rng, level)
        ray_in["ray_flags"] &= ~((1 << rm.RAY_FLAG_CULL_BACK) | (1 << rm.RAY_FLAG_CULL_FRONT))
        ray_in["tmin"] = rm.NEG_INF
        tri = aimed_triangle(rng, ray_in)
        res = rm.tri_test(tri, rm.setup(**ray_in), rm.POS_INF)
        if not res["hit"]:
            continue
        t = res["t"]
        made += 1
        for tmin, tcs in ((t, (t, next_up(t), rm.POS_INF)),
                          (next_up(t), (rm.POS_INF,)),
                          (next_down(t), (t, next_down(t))),
                          (rm.NEG_INF, (next_down(t),))):
            slot = stream.new_slot()
            ray_in = dict(ray_in, tmin=tmin)
            ray = stream.write(level, slot, ray_in)
            for tc in tcs:
                case.emit(level, slot, ray, tri, tc)


def special_cases(rng, case, stream):
    """Degenerate triangles, rays in the triangle's plane, infinities and NaNs."""
    one = f32(1.0)
    flat = [[f32(0.0), f32(0.0), f32(5.0)], [f32(1.0), f32(1.0), f32(5.0)],
            [f32(2.0), f32(2.0), f32(5.0)]]
    point = [[f32(1.0), f32(1.0), f32(5.0)]] * 3
    in_plane = [[f32(-1.0), f32(0.0), f32(-1.0)], [f32(1.0), f32(0.0), f32(-1.0)],
                [f32(0.0), f32(0.0), f32(2.0)]]
    huge = [[f32(-3e38), f32(-3e38), f32(5.0)], [f32(3e38), f32(-3e38), f32(5.0)],
            [f32(0.0), f32(3e38), f32(5.0)]]
    infinite = [[rm.NEG_INF, f32(-1.0), f32(5.0)], [f32(1.0), f32(-1.0), f32(5.0)],
                [f32(0.0), f32(1.0), f32(5.0)]]
    nan = [[rm.QNAN, f32(-1.0), f32(5.0)], [f32(1.0), f32(-1.0), f32(5.0)],
           [f32(0.0), f32(1.0), f32(5.0)]]
    tiny = [[f32(2.0 ** -140), 0, f32(5.0)], [f32(2.0 ** -139), 0, f32(5.0)],
            [0, f32(2.0 ** -139), f32(5.0)]]
    shapes = [flat, point, in_plane, huge, infinite, nan, tiny]
    rays = [
        ([f32(0.5), rm.POS_ZERO, f32(-5.0)], [rm.POS_ZERO, rm.POS_ZERO, one]),
        ([f32(1.0), f32(1.0), rm.POS_ZERO], [rm.NEG_ZERO, rm.POS_ZERO, one]),
        ([f32(-5.0), rm.POS_ZERO, rm.POS_ZERO], [one, rm.POS_ZERO, rm.POS_ZERO]),
        ([rm.POS_ZERO, rm.POS_ZERO, rm.POS_ZERO], [f32(2.0 ** -130), f32(2.0 ** -131), one]),
        ([rm.POS_ZERO, rm.POS_ZERO, rm.POS_ZERO], [one, one, one]),
        ([rm.POS_INF, rm.POS_ZERO, rm.POS_ZERO], [rm.NEG_INF, rm.POS_ZERO, one]),
    ]
    for org, direction in rays:
        for level in range(LEVELS):
            slot = stream.new_slot()
            ray_in = {"org": org, "direction": direction, "tmin": rm.NEG_INF,
                      "inst_id": 3 if level else 0xFFFFFFFF}
            ray = stream.write(level, slot, ray_in)
            for shape in shapes:
                case.emit(level, slot, ray, make_tri(rng, shape), rm.POS_INF)


# Quantized triangle lines


def new_line(rng, org, exp, vtx, idx, opaque=None, prim_base=None):
    if prim_base is None:
        prim_base = rng.getrandbits(32) if rng.random() < 0.75 else 0xFFFFFFFC + rng.randrange(4)
    return {
        "org": list(org),
        "exp": list(exp),
        "opaque": rng.getrandbits(4) if opaque is None else opaque,
        "prim_base": prim_base,
        "vtx": [list(v) for v in vtx],
        "idx": [list(i) for i in idx],
        "noise_opaque": rng.getrandbits(4),
        "noise_tail": rng.getrandbits(28),
    }


def random_index(rng, miss_rate=0.1):
    corners = rng.sample(range(rm.QTRI_VERTICES), 3)
    if rng.random() < miss_rate:
        corners[rng.randrange(3)] = rng.choice([6, 7])
    return corners


def grid_origin(value, exp):
    """The grid point at or below value when it is an FP32 value, else value rounded to FP32."""
    step = 2.0 ** exp
    snapped = math.floor(value / step) * step
    if math.isfinite(snapped) and f32_value(f32(snapped)) == snapped:
        return f32(snapped)
    return f32(value)


def aimed_line(rng, ray_in):
    """A line whose first triangles surround a point of the ray, on its grid or off it."""
    t0 = rng.uniform(0.1, 20.0)
    point = []
    for axis in range(3):
        o = f32_value(ray_in["org"][axis])
        d = f32_value(ray_in["direction"][axis])
        value = o + t0 * d
        point.append(value if math.isfinite(value) and abs(value) < 1e30 else o)
    size = rng.randint(-12, 4)
    on_grid = rng.random() < 0.7
    org = []
    exp = []
    for axis in range(3):
        e = max(-128, min(127, size - rng.randint(6, 13)))
        start = point[axis] - 32768 * 2.0 ** e
        org.append(grid_origin(start, e) if on_grid else f32(start))
        exp.append(e)
    reach = [min(16000, max(1, int(2.0 ** (size - exp[a])))) for a in range(3)]
    centre = [(point[a] - f32_value(org[a])) / 2.0 ** exp[a] for a in range(3)]

    def offset(axis, delta):
        return max(0, min(0xFFFF, int(round(centre[axis] + delta))))

    first = [rng.uniform(-1.0, 1.0) * reach[a] for a in range(3)]
    second = [rng.uniform(-1.0, 1.0) * reach[a] for a in range(3)]
    deltas = [first, second, [-first[a] - second[a] for a in range(3)]]
    deltas += [[rng.uniform(-1.0, 1.0) * reach[a] for a in range(3)] for _ in range(3)]
    order = list(range(rm.QTRI_VERTICES))
    rng.shuffle(order)
    vtx = [None] * rm.QTRI_VERTICES
    for k, d in zip(order, deltas):
        vtx[k] = [offset(a, d[a]) for a in range(3)]
    around = order[:3]
    idx = []
    for _ in range(rm.QTRI_PER_LINE):
        if rng.random() < 0.6:
            turn = rng.randrange(3)
            corners = around[turn:] + around[:turn]
            idx.append(corners if rng.random() < 0.5 else corners[::-1])
        else:
            idx.append(random_index(rng))
    return new_line(rng, org, exp, vtx, idx)


def line_of_vertices(rng, vertex_words):
    """A line over up to six vertices given as (offset x, y, z) around one origin."""
    vtx = [list(v) for v in vertex_words]
    while len(vtx) < rm.QTRI_VERTICES:
        vtx.append([rng.getrandbits(16) for _ in range(3)])
    return vtx


EXTREME_EXPS = (-128, -127, -126, -125, 126, 127)
EXTREME_OFFSETS = (0, 1, 2, 3, 4, 0x8000, 0xFFFF)
EXTREME_ORIGINS = (
    rm.POS_ZERO, rm.NEG_ZERO, 0x00000001, 0x80000001, 0x007FFFFF, 0x80800000, f32(5.0),
    f32(-1.0), f32(1.0), 0xFF000000, 0x7F000000, rm.FP_MAX, rm.FP_MAX | rm.SIGN_BIT, rm.POS_INF,
    rm.NEG_INF, rm.QNAN, 0x7FA00001, 0xFFC00000,
)


def extreme_line(rng):
    """Exponents at both ends, overflowing and denormal products, special origins."""
    org = []
    exp = []
    vtx = [[0, 0, 0] for _ in range(rm.QTRI_VERTICES)]
    for axis in range(3):
        choice = rng.random()
        if choice < 0.6:
            exp.append(rng.choice(EXTREME_EXPS))
        else:
            exp.append(rng.randint(-128, 127))
        org.append(rng.choice(EXTREME_ORIGINS) if rng.random() < 0.7 else
                   rand_exp_float(rng, -149, 127))
        for k in range(rm.QTRI_VERTICES):
            vtx[k][axis] = rng.choice(EXTREME_OFFSETS) if rng.random() < 0.7 else \
                rng.getrandbits(16)
    idx = [random_index(rng, 0.15) for _ in range(rm.QTRI_PER_LINE)]
    return new_line(rng, org, exp, vtx, idx)


def extreme_cases(rng, case, stream, count):
    """Lines at the exponent and origin extremes, and crafted hits that pass through them."""
    one = f32(1.0)
    axis_ray = {"org": [f32(0.25), f32(0.25), f32(-5.0)],
                "direction": [rm.POS_ZERO, rm.NEG_ZERO, one], "tmin": rm.POS_ZERO}

    # Put the depth on the largest grids, where any offset but zero overflows or lands far away
    crafted = []
    for exp_z in (127, 126, 125):
        vtx = [[0, 0, 0], [4, 0, 0], [2, 4, 0], [0, 4, 1], [4, 4, 2], [2, 0, 0xFFFF]]
        idx = [[0, 1, 2], [0, 2, 1], [3, 4, 5], [0, 1, 5]]
        crafted.append((new_line(rng, [f32(-1.0), f32(-1.0), f32(5.0)], [-1, -1, exp_z], vtx,
                                 idx), f32(0.25)))

    # Build huge triangles, whose edge products overflow
    half = f32(-(2.0 ** 127))
    for exp_xy, org_xy, steps in ((126, half, (1, 3, 2)), (127, half, (0, 1, 1))):
        low, high, mid = steps
        vtx = [[low, low, 0], [high, low, 0], [mid, high, 0], [low, high, 0], [4, 4, 0],
               [0xFFFF, 0, 0]]
        idx = [[0, 1, 2], [0, 2, 1], [0, 1, 3], [4, 5, 0]]
        crafted.append((new_line(rng, [org_xy, org_xy, f32(5.0)], [exp_xy, exp_xy, 0], vtx, idx),
                        f32(0.25)))

    # Put the depth on denormal and tiny grids, with sums that round or tie
    for exp_z in (-128, -127, -126, -24, -30, -23):
        for org_z in (f32(5.0), f32(1.0), rm.POS_ZERO, rm.NEG_ZERO, 0x80000003, 0x00000005):
            vtx = [[0, 0, 1], [4, 0, 3], [2, 4, 2], [0, 4, 0xFFFF], [4, 4, 5], [2, 0, 7]]
            idx = [[0, 1, 2], [0, 2, 1], [3, 4, 5], [0, 1, 7]]
            crafted.append((new_line(rng, [f32(-1.0), f32(-1.0), org_z], [-1, -1, exp_z], vtx,
                                     idx), f32(0.25)))

    # Place vertices at the top of the range, where the add overflows for larger offsets
    for org_x, ray_x in ((0x7F7FFFFC, 0x7F7FFFFD), (rm.FP_MAX | rm.SIGN_BIT, 0xFF7FFFFE)):
        vtx = [[0, 0, 0], [2, 0, 0], [1, 4, 0], [4, 0, 0], [3, 4, 0], [0xFFFF, 2, 0]]
        idx = [[0, 1, 2], [0, 2, 1], [0, 3, 4], [1, 5, 2]]
        crafted.append((new_line(rng, [org_x, f32(-1.0), f32(5.0)], [104, -1, 0], vtx, idx),
                        ray_x))

    # Start lines at infinite and NaN origins
    for org_x, exp_x in ((rm.POS_INF, 0), (rm.NEG_INF, 127), (rm.QNAN, -1), (0xFFA00001, 3)):
        vtx = [[0, 0, 0], [1, 0, 0], [2, 4, 0], [3, 4, 0], [0xFFFF, 2, 0], [2, 2, 0]]
        idx = [[0, 1, 2], [1, 3, 2], [4, 5, 2], [0, 2, 1]]
        crafted.append((new_line(rng, [org_x, f32(-1.0), f32(5.0)], [exp_x, -1, 0], vtx, idx),
                        f32(0.25)))

    for line, ray_x in crafted:
        for level in range(LEVELS):
            slot = stream.new_slot()
            ray_in = {"org": [ray_x, f32(0.25), f32(-5.0)],
                      "direction": [rm.POS_ZERO, rm.NEG_ZERO, one], "tmin": rm.POS_ZERO,
                      "ray_flags": rng.choice([0, 1 << rm.RAY_FLAG_CULL_BACK]),
                      "inst_id": rng.getrandbits(32) if level else 0xFFFFFFFF}
            if rng.random() < 0.5:
                ray_in["org"] = [ray_x, f32(0.5), f32(20.0)]
                ray_in["direction"] = [rm.NEG_ZERO, rm.POS_ZERO, f32(-1.0)]
            ray = stream.write(level, slot, ray_in)
            for index in range(rm.QTRI_PER_LINE):
                case.emit_quant(level, slot, ray, line, index, rm.POS_INF)

    for _ in range(count):
        level = rng.randrange(LEVELS)
        slot = stream.new_slot()
        ray_in = random_ray(rng, level) if rng.random() < 0.5 else dict(
            axis_ray, inst_id=rng.getrandbits(32) if level else 0xFFFFFFFF)
        ray = stream.write(level, slot, ray_in)
        line = extreme_line(rng)
        for index in rng.sample(range(rm.QTRI_PER_LINE), rng.randint(1, 4)):
            case.emit_quant(level, slot, ray, line, index, random_tc(rng))


def quant_flag_cases(rng, case, stream):
    """Per-triangle OPAQUE bits under every ray flag and every instance flag."""
    vtx = [[0, 0, 0], [4, 0, 0], [2, 4, 0], [1, 1, 0], [3, 1, 0], [2, 3, 0]]
    front = [[0, 1, 2], [3, 4, 5]]
    back = [[0, 2, 1], [3, 5, 4]]
    org = [f32(-1.0), f32(-1.0), f32(5.0)]
    for ray_flags in range(0, ALL_FLAGS + 1):
        for inst_flags in range(16):
            inst_flags |= rng.choice([0x00, 0xF0])
            level = 1
            slot = stream.new_slot()
            ray_in = {"org": [f32(0.1), f32(0.1), rm.POS_ZERO],
                      "direction": [rm.POS_ZERO, rm.NEG_ZERO, f32(1.0)], "tmin": rm.POS_ZERO,
                      "ray_flags": ray_flags, "inst_id": inst_flags, "inst_flags": inst_flags}
            ray = stream.write(level, slot, ray_in)
            idx = [rng.choice(front), rng.choice(back), rng.choice(front), rng.choice(back)]
            line = new_line(rng, org, [-1, -1, 0], vtx, idx, opaque=(ray_flags ^ inst_flags) & 0xF)
            for index in rng.sample(range(rm.QTRI_PER_LINE), 2):
                case.emit_quant(level, slot, ray, line, index, rm.POS_INF)
        slot = stream.new_slot()
        ray_in = {"org": [f32(0.1), f32(0.1), f32(10.0)],
                  "direction": [rm.POS_ZERO, f32(0.01), f32(-1.0)], "tmin": rm.POS_ZERO,
                  "ray_flags": ray_flags}
        ray = stream.write(0, slot, ray_in)
        line = new_line(rng, org, [-1, -1, 0], vtx, [front[0], back[0], front[1], back[1]],
                        opaque=ray_flags & 0xF)
        for index in range(rm.QTRI_PER_LINE):
            case.emit_quant(0, slot, ray, line, index, rm.POS_INF)


def grid_mesh(rng, base_verts):
    """Place the mesh, then snap every vertex to one grid per axis."""
    placed, offset, scale = place_mesh(rng, base_verts)
    for _ in range(20):
        exp = [math.floor(math.log2(scale)) - rng.randint(7, 12) for _ in range(3)]
        low = [min(f32_value(v[a]) for v in placed) for a in range(3)]
        base = [math.floor(low[a] / 2.0 ** exp[a]) - rng.randint(0, 40) for a in range(3)]
        steps = [[round((f32_value(v[a]) - base[a] * 2.0 ** exp[a]) / 2.0 ** exp[a])
                  for a in range(3)] for v in placed]
        values = [[(base[a] + n[a]) * 2.0 ** exp[a] for a in range(3)] for n in steps]
        if all(f32_value(f32(c)) == c for v in values for c in v) and \
                all(f32_value(f32(base[a] * 2.0 ** exp[a])) == base[a] * 2.0 ** exp[a]
                    for a in range(3)) and max(max(n) for n in steps) < 0x8000:
            return exp, base, steps, offset, scale
    raise RuntimeError("no FP32 grid fits the mesh")


def split_faces(rng, faces):
    """Lines of one to four faces over at most six vertices, neighbours often apart."""
    left = list(range(len(faces)))
    rng.shuffle(left)
    lines = []
    while left:
        members = [left.pop(0)]
        corners = set(faces[members[0]])
        limit = rng.randint(1, rm.QTRI_PER_LINE)
        for face in list(left):
            if len(members) >= limit:
                break
            if len(corners | set(faces[face])) <= rm.QTRI_VERTICES:
                members.append(face)
                corners |= set(faces[face])
                left.remove(face)
        lines.append(members)
    return lines


def quant_mesh_groups(rng, case, stream, count_meshes, rays_per_mesh, first_group):
    """Closed meshes on one grid per axis, spread over quantized lines and FP32 records."""
    group = first_group
    exact = 0
    for mesh_index in range(count_meshes):
        base_verts, faces = octahedron() if mesh_index % 2 == 0 else subdivided_cube(
            rng.choice([2, 3]))
        exp, base, steps, offset, scale = grid_mesh(rng, base_verts)
        verts = [[f32((base[a] + n[a]) * 2.0 ** exp[a]) for a in range(3)] for n in steps]

        # Pack the faces into lines, each line with its own origin on the grid
        placement = {}
        for members in split_faces(rng, faces):
            used = sorted(set(k for face in members for k in faces[face]))
            low = [min(steps[k][a] for k in used) - rng.randint(0, 30) for a in range(3)]
            org = [f32((base[a] + low[a]) * 2.0 ** exp[a]) for a in range(3)]
            vtx = line_of_vertices(rng, [[steps[k][a] - low[a] for a in range(3)]
                                               for k in used])
            slots = list(range(rm.QTRI_PER_LINE))
            rng.shuffle(slots)
            idx = [random_index(rng, 0.3) for _ in range(rm.QTRI_PER_LINE)]
            for face, slot_index in zip(members, slots):
                idx[slot_index] = [used.index(k) for k in faces[face]]
            line = new_line(rng, org, exp, vtx, idx)
            for face, slot_index in zip(members, slots):
                placement[face] = (line, slot_index)
                tri = rm.qtri_triangle(rm.qtri_decode(rm.qtri_encode(line)), slot_index)
                for k, vertex in zip(faces[face], tri["v"]):
                    if vertex != verts[k]:
                        raise RuntimeError("a quantized mesh vertex does not dequantize exactly")
                    exact += 1
                for k in faces[face]:
                    for a in range(3):
                        if not rm.deq_exact(org[a], steps[k][a] - low[a], exp[a]):
                            raise RuntimeError("a quantized mesh vertex rounds")
        as_record = {face for face in range(len(faces)) if rng.random() < 0.25}
        records = {face: make_tri(rng, [verts[k] for k in faces[face]]) for face in as_record}

        for org, direction in watertight_rays(rng, verts, faces, offset, scale, rays_per_mesh):
            level, slot, ray = mesh_ray(rng, stream, org, direction, 9)
            group += 1
            for face in range(len(faces)):
                if face in records:
                    case.emit(level, slot, ray, records[face], rm.POS_INF, group)
                else:
                    line, index = placement[face]
                    case.emit_quant(level, slot, ray, line, index, rm.POS_INF, group)
    return group, exact


def mixed_bursts(rng, case, stream, count, length, width):
    """FP32 and quantized records back to back, on rays written a burst ahead.

    A lead-in burst comes first, so that every counted burst finds its rays written before the
    burst ahead of it.
    """

    def prepare():
        rays = []
        for _ in range(width):
            level = rng.randrange(LEVELS)
            slot = stream.new_slot()
            ray_in = random_ray(rng, level)
            rays.append((level, slot, stream.write(level, slot, ray_in), ray_in, random_tc(rng)))
        return rays, stream.requests

    pending, written_at = prepare()
    gap = None
    for burst in range(count + 1):
        following, next_written_at = prepare()
        first_request = stream.requests
        if burst:
            gap = first_request - written_at if gap is None else min(gap,
                                                                    first_request - written_at)
        for position in range(length):
            level, slot, ray, ray_in, tc = pending[position % width]
            if rng.random() < 0.5:
                case.emit(level, slot, ray, aimed_triangle(rng, ray_in), tc)
            else:
                line = aimed_line(rng, ray_in) if rng.random() < 0.9 else extreme_line(rng)
                case.emit_quant(level, slot, ray, line, rng.randrange(rm.QTRI_PER_LINE), tc)
            wait_res = int(stream.lines[-1].split()[4], 16)
            if burst and wait_res > first_request - length:
                raise RuntimeError("a burst record waits for a result of its own burst")
        pending, written_at = following, next_written_at
    return gap


def check_dequantization(rng, used):
    """Compare the exact dequantization with softfloat on every input used and a sweep."""
    inputs = set(used)
    for exp in range(-128, 128):
        for q in (0, 1, 2, 3, 0xFFFF, rng.getrandbits(16)):
            for org in EXTREME_ORIGINS + (rand_exp_float(rng, -149, 127),
                                          rand_exp_float(rng, exp - 8, exp + 30)):
                inputs.add((org, q, exp))
    mismatches = 0
    rounded = 0
    for org, q, exp in sorted(inputs):
        model = rm.deq(org, q, exp)
        if model != rm.deq_softfloat(org, q, exp):
            mismatches += 1
            if mismatches <= 5:
                progress(f"dequantization mismatch: org {org:08x} q {q:04x} exp {exp}: "
                         f"{model:08x}, softfloat {rm.deq_softfloat(org, q, exp):08x}")
        elif rm.is_finite(org) and not rm.deq_exact(org, q, exp):
            rounded += 1
    progress(f"dequantization against softfloatpy f32_mul and f32_add: {len(inputs)} inputs, "
             f"{rounded} of them rounding or overflowing, {mismatches} mismatches")
    return mismatches


def quantized_stream(args, case, stream, stats, groups):
    quant_rng = random.Random(f"quantized {args.seed}")
    fp32_tests = stats["tests"]
    quant_flag_cases(quant_rng, case, stream)
    extreme_cases(quant_rng, case, stream, 600)
    progress(f"{stats['quant']} directed quantized tests, {stats['quant_hits']} hits")

    first_group = groups
    groups, exact = quant_mesh_groups(quant_rng, case, stream, args.quant_meshes,
                                      args.quant_mesh_rays, first_group)
    quant_missed = [g for g, hits in case.groups.items() if g > first_group and hits == 0]
    progress(f"{groups - first_group} rays through shared edges and vertices of "
             f"{args.quant_meshes} closed meshes on quantized lines and FP32 records, "
             f"{exact} vertices dequantized exactly, {len(quant_missed)} rays hit no triangle "
             f"in the reference")

    gap = mixed_bursts(quant_rng, case, stream, args.bursts, args.burst_length, 16)
    progress(f"{args.bursts} bursts of {args.burst_length} FP32 and quantized records, with "
             f"their rays written at least {gap} records ahead and no wait for a result of "
             f"the burst")
    progress(f"{stats['tests'] - fp32_tests} tests after the FP32 stream, {stats['quant']} of "
             f"them quantized with {stats['quant_hits']} hits, {stats['index_misses']} misses "
             f"on index 6 or 7, {stats['wraps']} primitive indices wrapped")
    deq_failures = check_dequantization(quant_rng, case.deqs)
    return quant_missed, deq_failures


# Decode edges


def axis_order(depth):
    """The axes of a ray along +depth, as the ray setup orders them (kx, ky, kz)."""
    return [(depth + 1) % 3, (depth + 2) % 3, depth]


def oriented(depth, values):
    """Place values given as (kx, ky, kz) on the axes x, y and z."""
    placed = [None, None, None]
    for axis, value in zip(axis_order(depth), values):
        placed[axis] = value
    return placed


def edge_line(rng, depth, org, exp, palette, idx):
    """A line with org, exp and vertex offsets given along (kx, ky, kz) of a ray along depth."""
    vtx = [oriented(depth, offsets) for offsets in palette]
    return new_line(rng, oriented(depth, org), oriented(depth, exp), vtx, idx)


def edge_ray(stream, level, depth, org, inst_id, tmin=rm.POS_ZERO):
    slot = stream.new_slot()
    direction = oriented(depth, [rm.POS_ZERO, rm.NEG_ZERO, f32(1.0)])
    ray_in = {"org": oriented(depth, org), "direction": direction, "tmin": tmin,
              "ray_flags": 0, "inst_id": inst_id if level else 0xFFFFFFFF}
    return slot, stream.write(level, slot, ray_in)


def denormal_depth_cases(rng, case, stream):
    """Depths on the denormal grids, so that t interpolates denormal vertex components."""
    palette_xy = [(0, 0), (4, 0), (2, 4), (0, 4), (4, 4), (1, 3)]
    idx = [[0, 1, 2], [2, 1, 0], [0, 1, 4], [5, 0, 1]]
    made = 0
    for depth in range(3):
        for exp_z in (-128, -127, -126):
            for org_z in (rm.POS_ZERO, rm.NEG_ZERO, 0x00000003, 0x80000002):
                depths = [1, 3, 2, rng.choice([0, 4, 5]), rng.choice([1, 2, 7]),
                          rng.choice([0x8000, 0xFFFF, 6])]
                palette = [(x, y, z) for (x, y), z in zip(palette_xy, depths)]
                line = edge_line(rng, depth, [f32(-1.0), f32(-1.0), org_z], [-1, -1, exp_z],
                                 palette, idx)
                level = made % LEVELS
                slot, ray = edge_ray(stream, level, depth, [f32(0.125), f32(-0.25), rm.POS_ZERO],
                                     rng.getrandbits(32))

                # Put tc at twice the depth step, so that the compare of t decides the hit
                tc = rm.POS_INF if made % 2 else rm.pow2(exp_z + 1)
                for index in range(rm.QTRI_PER_LINE):
                    case.emit_quant(level, slot, ray, line, index, tc)
                made += 1


def denormal_lateral_cases(rng, case, stream):
    """Lateral components on the denormal grids, the ray between them, so that u and v show them."""
    lateral = [1, 3, 2, 0, 5, 6]
    other = [2, 2, 6, 0, 8, 4]
    heights = [0, 8, 16, 4, 12, 2]
    idx = [[0, 1, 2], [0, 2, 1], [3, 4, 2], [5, 2, 0]]
    # Place the ray at these steps of the denormal grid, each with its other lateral component
    positions = ((1.75, 0.0), (2.25, 0.5), (3.5, 1.0))
    made = 0
    for depth in range(3):
        for side in (0, 1):
            for exp_d in (-128, -127, -126):
                for org_d in (rm.POS_ZERO, rm.NEG_ZERO, 0x00000001):
                    palette = []
                    for k in range(rm.QTRI_VERTICES):
                        pair = (lateral[k], other[k]) if side == 0 else (other[k], lateral[k])
                        palette.append((*pair, heights[k]))
                    orgs = [f32(-4.0), f32(-4.0), f32(5.0)]
                    exps = [0, 0, -3]
                    orgs[side] = org_d
                    exps[side] = exp_d
                    line = edge_line(rng, depth, orgs, exps, palette, idx)
                    for step, second in positions:
                        level = made % LEVELS
                        ray_org = [f32(second), f32(second), rm.POS_ZERO]
                        ray_org[side] = f32(step * 2.0 ** exp_d)
                        slot, ray = edge_ray(stream, level, depth, ray_org, rng.getrandbits(32))
                        for index in range(rm.QTRI_PER_LINE):
                            case.emit_quant(level, slot, ray, line, index, rm.POS_INF)
                        made += 1


# Reach a product of 2^128 or just above (exp, offset), beside a finite offset of the same exponent
OVERFLOW_STEPS = ((113, 0x8000, 0x7FFF), (127, 2, 1), (126, 4, 3), (114, 0x4000, 0x3FFF),
                  (120, 0x0100, 0x00FF), (113, 0x8001, 0x7FFF))
FINITE_STEPS = ((112, 0xFFFF, 0xFFFE), (127, 1, 0))


def overflow_cases(rng, case, stream):
    """Vertex components whose product reaches 2^128, where the decode must give +infinity.

    An infinite vertex always misses, because the shear or an edge function turns it into a NaN, so
    each line is built to hit when that vertex is finite instead.
    """
    made = 0

    # Put the product on the depth, from an origin of -2^127
    palette_xy = [(0, 0), (8, 0), (4, 8), (0, 8), (8, 8), (2, 6)]
    idx = [[0, 1, 2], [1, 0, 2], [4, 2, 5], [3, 1, 2]]
    for exp_z, top, below in OVERFLOW_STEPS + FINITE_STEPS:
        for depth in range(3):
            heights = [top, below, 0, top, below, below // 2]
            palette = [(x, y, z) for (x, y), z in zip(palette_xy, heights)]
            line = edge_line(rng, depth, [f32(-0.125), f32(-0.125), 0xFF000000],
                             [-5, -5, exp_z], palette, idx)
            for tmin, tc in ((rm.POS_ZERO, rm.POS_INF), (rm.NEG_INF, rm.FP_MAX)):
                level = made % LEVELS
                slot, ray = edge_ray(stream, level, depth,
                                     [f32(0.0), f32(-1.0 / 32), rm.POS_ZERO], rng.getrandbits(32),
                                     tmin)
                for index in range(rm.QTRI_PER_LINE):
                    case.emit_quant(level, slot, ray, line, index, tc)
                made += 1

    # Put it on a lateral axis, from -FP_MAX, where a finite vertex lands near zero, and from -1
    other = [1, 0, 2, 1, 2, 1]
    heights = [0, 4, 8, 2, 6, 1]
    idx = [[0, 1, 2], [0, 2, 1], [3, 4, 1], [5, 2, 4]]
    shapes = ((rm.FP_MAX | rm.SIGN_BIT, ("top", 0, 0, "top", "below", 0)),
              (f32(-1.0), ("top", 0, "below", "top", 0, "below")))
    for exp_x, top, below in OVERFLOW_STEPS + FINITE_STEPS:
        steps = {"top": top, "below": below, 0: 0}
        for org_x, shape in shapes:
            for depth in range(3):
                for side in (0, 1):
                    palette = []
                    for k in range(rm.QTRI_VERTICES):
                        offset = steps[shape[k]]
                        pair = (offset, other[k]) if side == 0 else (other[k], offset)
                        palette.append((*pair, heights[k]))
                    orgs = [f32(-(2.0 ** -20)), f32(-(2.0 ** -20)), f32(4.0)]
                    exps = [-20, -20, -2]
                    orgs[side] = org_x
                    exps[side] = exp_x
                    line = edge_line(rng, depth, orgs, exps, palette, idx)
                    level = made % LEVELS
                    slot, ray = edge_ray(stream, level, depth,
                                         [rm.POS_ZERO, rm.NEG_ZERO, f32(-1.0)], rng.getrandbits(32))
                    for index in range(rm.QTRI_PER_LINE):
                        case.emit_quant(level, slot, ray, line, index, rm.POS_INF)
                    made += 1


def decode_edge_stream(args, case, stream, stats):
    """Decode edges after every other stream, from their own generator."""
    edge_rng = random.Random(f"decode edges {args.seed}")
    earlier = set(case.deqs)
    groups = (("denormal depths", denormal_depth_cases),
              ("denormal lateral components", denormal_lateral_cases),
              ("products at 2^128", overflow_cases))
    for name, build in groups:
        first, first_hits = stats["quant"], stats["quant_hits"]
        build(edge_rng, case, stream)
        progress(f"{stats['quant'] - first} quantized tests on {name}, "
                 f"{stats['quant_hits'] - first_hits} hits")

    # Check the new dequantizations against softfloat
    inputs = sorted(case.deqs - earlier)
    mismatches = [item for item in inputs if rm.deq(*item) != rm.deq_softfloat(*item)]
    for org, q, exp in mismatches[:5]:
        progress(f"dequantization mismatch: org {org:08x} q {q:04x} exp {exp}: "
                 f"{rm.deq(org, q, exp):08x}, softfloat {rm.deq_softfloat(org, q, exp):08x}")
    progress(f"decode edges against softfloatpy f32_mul and f32_add: {len(inputs)} new inputs, "
             f"{len(mismatches)} mismatches")
    return len(mismatches)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--rays", type=int, default=1500)
    parser.add_argument("--meshes", type=int, default=8)
    parser.add_argument("--mesh-rays", type=int, default=40)
    parser.add_argument("--fp32-only", action="store_true",
                        help="write the FP32 stream alone, without quantized lines")
    parser.add_argument("--quant-meshes", type=int, default=8)
    parser.add_argument("--quant-mesh-rays", type=int, default=30)
    parser.add_argument("--bursts", type=int, default=80)
    parser.add_argument("--burst-length", type=int, default=64)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    stream = Stream()
    stats = {"tests": 0, "hits": 0, "quant": 0, "quant_hits": 0, "index_misses": 0, "wraps": 0}
    case = TriCase(stream, stats)

    progress(f"seed {args.seed}")
    flag_cases(rng, case, stream)
    special_cases(rng, case, stream)
    range_cases(rng, case, stream, 60)
    progress(f"{stats['tests']} directed tests, {stats['hits']} hits")

    groups = mesh_groups(rng, case, stream, args.meshes, args.mesh_rays, 0)
    missed = [g for g, hits in case.groups.items() if hits == 0]
    progress(f"{groups} rays through shared edges and vertices of {args.meshes} closed meshes, "
             f"{len(missed)} of them hit no triangle in the reference")

    for index in range(args.rays):
        level = rng.randrange(LEVELS)
        slot = stream.new_slot()
        ray_in = random_ray(rng, level)
        ray = stream.write(level, slot, ray_in)
        if rng.random() < 0.5:
            stream.write(1 - level, slot, random_ray(rng, 1 - level))
        for _ in range(rng.randint(1, 4)):
            if rng.random() < 0.85:
                tri = aimed_triangle(rng, ray_in)
            else:
                tri = make_tri(rng, [[rand_exp_float(rng, -30, 30) for _ in range(3)]
                                     for _ in range(3)])
            case.emit(level, slot, ray, tri, random_tc(rng))
        if (index + 1) % 500 == 0:
            progress(f"{index + 1} random rays")

    # Add quantized lines after the FP32 stream, and decode edges after them, each from its own
    # generator so that the streams ahead stay as they were
    deq_failures = 0
    if not args.fp32_only:
        quant_missed, deq_failures = quantized_stream(args, case, stream, stats, groups)
        missed += quant_missed
        deq_failures += decode_edge_stream(args, case, stream, stats)

    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    with open(args.out, "w") as out:
        out.write("\n".join(stream.lines) + "\n")
    progress(f"{stats['tests']} tests, {stats['hits']} hits, {stream.writes} ray writes")
    if missed:
        progress("FAIL: the reference misses every triangle of a closed mesh for some rays")
        return 1
    if deq_failures:
        progress("FAIL: the dequantization disagrees with softfloat")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
