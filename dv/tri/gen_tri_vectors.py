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


def mesh_groups(rng, case, stream, count_meshes, rays_per_mesh, first_group):
    group = first_group
    for mesh_index in range(count_meshes):
        base_verts, faces = octahedron() if mesh_index % 2 == 0 else subdivided_cube(
            rng.choice([2, 3]))
        verts, centre, scale = place_mesh(rng, base_verts)
        tris = [make_tri(rng, [verts[i] for i in face]) for face in faces]
        for org, direction in watertight_rays(rng, verts, faces, centre, scale, rays_per_mesh):
            level = rng.randrange(LEVELS)
            slot = stream.new_slot()
            ray_flags = rng.choice([0, 1 << rm.RAY_FLAG_FORCE_OPAQUE, 1 << 0])
            inst_flags = rng.choice([0, 1 << rm.INST_FLAG_FLIP_FACING]) if level else 0
            ray_in = {"org": org, "direction": direction, "tmin": rm.POS_ZERO,
                      "ray_flags": ray_flags, "inst_id": 7 if level else 0xFFFFFFFF,
                      "inst_flags": inst_flags}
            ray = stream.write(level, slot, ray_in)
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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--rays", type=int, default=1500)
    parser.add_argument("--meshes", type=int, default=8)
    parser.add_argument("--mesh-rays", type=int, default=40)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    stream = Stream()
    stats = {"tests": 0, "hits": 0}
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

    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    with open(args.out, "w") as out:
        out.write("\n".join(stream.lines) + "\n")
    progress(f"{stats['tests']} tests, {stats['hits']} hits, {stream.writes} ray writes")
    if missed:
        progress("FAIL: the reference misses every triangle of a closed mesh for some rays")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
