#!/usr/bin/env python3
"""Scenes, BVH memory images, rays and float64 brute-force hits for the Bharal-RTU tests."""

import argparse
import math
import os
import struct
import sys

import numpy as np

BASE_ADDRESS = 0x40_0000_0000
LINE = 64
KIND_EMPTY, KIND_BOX, KIND_TRI, KIND_INST, KIND_PROC, KIND_MOTION_INST, KIND_QTRI = range(7)
INST_NONE = 0xFFFFFFFF
RAY_CULL_BACK, RAY_CULL_FRONT, RAY_FORCE_OPAQUE, RAY_FORCE_NON_OPAQUE, RAY_SKIP_PROCEDURAL = 2, 4, 8, 16, 32
INST_CULL_DISABLE, INST_FLIP_FACING, INST_FORCE_OPAQUE, INST_FORCE_NON_OPAQUE = 1, 2, 4, 8
PROC_T_LOW, PROC_T_HIGH = 0.0, 100.0
LEAF_MAX = 4
QUANT_LEAF_MAX = 8
QTRI_PER_LINE = 4
QTRI_VERTICES = 6
QTRI_OFFSET_MAX = 0xFFFF
QUANT_GRID_CELLS_LOG2 = 15
SAH_BINS = 12
RAY_KIND = {"primary": 0, "secondary": 1, "edge": 2, "vertex": 3, "random": 4, "inside": 5}


# FP32 helpers
def f32(value):
    return np.float32(value)


def f32_bits(value):
    return struct.unpack("<I", struct.pack("<f", float(np.float32(value))))[0]


def is_f32(value):
    return float(np.float32(value)) == float(value)


def f32_down(value):
    """Largest FP32 value not above value."""
    rounded = np.float32(value)
    if float(rounded) > value:
        rounded = np.nextafter(rounded, np.float32(-np.inf))
    return float(rounded)


def f32_up(value):
    rounded = np.float32(value)
    if float(rounded) < value:
        rounded = np.nextafter(rounded, np.float32(np.inf))
    return float(rounded)


# Meshes, closed ones wound counter-clockwise seen from outside
def icosphere(subdivisions):
    t = (1 + math.sqrt(5)) / 2
    verts = [(-1, t, 0), (1, t, 0), (-1, -t, 0), (1, -t, 0), (0, -1, t), (0, 1, t), (0, -1, -t), (0, 1, -t),
             (t, 0, -1), (t, 0, 1), (-t, 0, -1), (-t, 0, 1)]
    verts = [np.array(v, dtype=np.float64) / np.linalg.norm(v) for v in verts]
    faces = [(0, 11, 5), (0, 5, 1), (0, 1, 7), (0, 7, 10), (0, 10, 11), (1, 5, 9), (5, 11, 4), (11, 10, 2),
             (10, 7, 6), (7, 1, 8), (3, 9, 4), (3, 4, 2), (3, 2, 6), (3, 6, 8), (3, 8, 9), (4, 9, 5),
             (2, 4, 11), (6, 2, 10), (8, 6, 7), (9, 8, 1)]
    for _ in range(subdivisions):
        midpoints = {}

        def midpoint(a, b):
            key = (min(a, b), max(a, b))
            if key not in midpoints:
                m = verts[a] + verts[b]
                verts.append(m / np.linalg.norm(m))
                midpoints[key] = len(verts) - 1
            return midpoints[key]

        refined = []
        for a, b, c in faces:
            ab, bc, ca = midpoint(a, b), midpoint(b, c), midpoint(c, a)
            refined += [(a, ab, ca), (b, bc, ab), (c, ca, bc), (ab, bc, ca)]
        faces = refined
    return np.array(verts), np.array(faces, dtype=np.int64)


def cube_grid(cells):
    """Closed cube over [-1, 1] with every face split into cells x cells quads."""
    verts = {}
    faces = []

    def vertex(point):
        key = tuple(int(round(c * cells)) for c in point)
        if key not in verts:
            verts[key] = len(verts)
        return verts[key]

    steps = np.linspace(-1, 1, cells + 1)
    for axis in range(3):
        for side in (-1, 1):
            u_axis, v_axis = (axis + 1) % 3, (axis + 2) % 3
            for i in range(cells):
                for j in range(cells):
                    corners = []
                    for du, dv in ((0, 0), (1, 0), (1, 1), (0, 1)):
                        point = [0.0, 0.0, 0.0]
                        point[axis] = side
                        point[u_axis] = steps[i + du]
                        point[v_axis] = steps[j + dv]
                        corners.append(vertex(point))
                    a, b, c, d = corners
                    quad = [(a, b, c), (a, c, d)] if side > 0 else [(a, c, b), (a, d, c)]
                    faces += quad
    points = np.zeros((len(verts), 3))
    for key, index in verts.items():
        points[index] = np.array(key, dtype=np.float64) / cells
    return points, np.array(faces, dtype=np.int64)


def room(cells, half_width, height):
    """Closed box facing inwards, floor at y = 0."""
    points, faces = cube_grid(cells)
    points = (points + np.array([0.0, 1.0, 0.0])) * np.array([half_width, height / 2, half_width])
    return points, faces[:, ::-1].copy()


def mesh_edges(faces):
    edges = {}
    for f, face in enumerate(faces):
        for k in range(3):
            a, b = face[k], face[(k + 1) % 3]
            edges.setdefault((min(a, b), max(a, b)), []).append(f)
    return edges


# Memory image
class Image:
    def __init__(self, base):
        self.lines = {}
        self.next = base
        self.planes = {}

    def alloc(self, count):
        address = self.next
        self.next += LINE * count
        return address

    def write(self, address, data):
        assert len(data) == LINE and address % LINE == 0
        self.lines[address] = bytes(data)

    def save(self, path, header):
        with open(path, "w") as out:
            out.write(f"# {header}\n")
            for address in sorted(self.lines):
                value = int.from_bytes(self.lines[address], "little")
                out.write(f"{address:010x} {value:0128x}\n")


def child_field(pointer, kind, count):
    return (pointer & ((1 << 34) - 1)) | (kind << 34) | ((count - 1) << 37)


# Quantized box nodes
def quantize_axis(parent_lo, parent_hi):
    """Origin and exponent such that every plane origin + q x 2^e, q in 0..255, is an exact FP32 value."""
    extent = parent_hi - parent_lo
    exponent = math.ceil(math.log2(extent / 255)) if extent > 0 else -126
    exponent = max(exponent, -126)
    while True:
        scale = 2.0 ** exponent
        origin = math.floor(parent_lo / scale) * scale
        fits = (parent_hi - origin) / scale <= 255
        exact = max(abs(origin), abs(origin + 255 * scale)) < 2.0 ** (exponent + 24)
        if fits and exact and is_f32(origin):
            return origin, exponent
        exponent += 1


def node_bytes(children, planes=None):
    """children: list of (lo[3], hi[3], child field); planes, if given, takes each field's dequantized box."""
    data = bytearray(LINE)
    if not children:
        return data
    lo = np.min([c[0] for c in children], axis=0)
    hi = np.max([c[1] for c in children], axis=0)
    origins = []
    exponents = []
    for a in range(3):
        origin, exponent = quantize_axis(lo[a], hi[a])
        origins.append(origin)
        exponents.append(exponent)
        data[4 * a:4 * a + 4] = struct.pack("<f", origin)
        data[12 + a] = exponent & 0xFF
    for c, (child_lo, child_hi, field) in enumerate(children):
        for a in range(3):
            scale = 2.0 ** exponents[a]
            q_lo = math.floor((child_lo[a] - origins[a]) / scale)
            q_hi = math.ceil((child_hi[a] - origins[a]) / scale)
            assert 0 <= q_lo <= q_hi <= 255
            plane_lo = origins[a] + q_lo * scale
            plane_hi = origins[a] + q_hi * scale
            assert is_f32(plane_lo) and is_f32(plane_hi)
            assert plane_lo <= child_lo[a] and plane_hi >= child_hi[a]
            data[16 + 6 * c + 2 * a] = q_lo
            data[17 + 6 * c + 2 * a] = q_hi
            if planes is not None:
                planes.setdefault(field, (np.zeros(3), np.zeros(3)))
                planes[field][0][a] = plane_lo
                planes[field][1][a] = plane_hi
        data[40 + 5 * c:45 + 5 * c] = field.to_bytes(5, "little")
    return data


# SAH build over item boxes
def surface(lo, hi):
    e = np.maximum(hi - lo, 0)
    return 2 * (e[..., 0] * e[..., 1] + e[..., 1] * e[..., 2] + e[..., 2] * e[..., 0])


def best_split(items, lo, hi):
    """Cheapest binned SAH split of items as (cost, mask of the left side), or None."""
    centers = (lo[items] + hi[items]) / 2
    c_lo, c_hi = centers.min(axis=0), centers.max(axis=0)
    best = None
    for axis in range(3):
        if c_hi[axis] <= c_lo[axis]:
            continue
        bins = np.minimum(((centers[:, axis] - c_lo[axis]) / (c_hi[axis] - c_lo[axis]) * SAH_BINS).astype(int),
                          SAH_BINS - 1)
        counts = np.bincount(bins, minlength=SAH_BINS)
        bin_lo = np.full((SAH_BINS, 3), np.inf)
        bin_hi = np.full((SAH_BINS, 3), -np.inf)
        np.minimum.at(bin_lo, bins, lo[items])
        np.maximum.at(bin_hi, bins, hi[items])

        # sweep from both ends; split k puts bins below k on the left
        left_area = surface(np.minimum.accumulate(bin_lo)[:-1], np.maximum.accumulate(bin_hi)[:-1])
        right_area = surface(np.minimum.accumulate(bin_lo[::-1])[::-1][1:],
                             np.maximum.accumulate(bin_hi[::-1])[::-1][1:])
        left_count = np.cumsum(counts)[:-1]
        right_count = len(items) - left_count
        cost = np.where((left_count > 0) & (right_count > 0), left_area * left_count + right_area * right_count,
                        np.inf)
        k = int(np.argmin(cost))
        if np.isfinite(cost[k]) and (best is None or cost[k] < best[0]):
            best = (cost[k], bins <= k)
    return best


def build_binary(items, lo, hi, leaf_max):
    """Binned SAH; returns a nested tuple ('leaf', items) or ('node', left, right)."""
    if len(items) <= 1:
        return ("leaf", items)
    best = best_split(items, lo, hi)
    area = surface(lo[items].min(axis=0), hi[items].max(axis=0))
    if best is None:
        if len(items) <= leaf_max:
            return ("leaf", items)
        half = len(items) // 2
        return ("node", build_binary(items[:half], lo, hi, leaf_max), build_binary(items[half:], lo, hi, leaf_max))
    if len(items) <= leaf_max and area * len(items) <= best[0] + area:
        return ("leaf", items)
    left = best[1]
    return ("node", build_binary(items[left], lo, hi, leaf_max), build_binary(items[~left], lo, hi, leaf_max))


def tree_bounds(tree, lo, hi):
    items = tree_items(tree)
    return lo[items].min(axis=0), hi[items].max(axis=0)


def tree_items(tree):
    if tree[0] == "leaf":
        return tree[1]
    return np.concatenate([tree_items(tree[1]), tree_items(tree[2])])


def collapse(tree, lo, hi):
    """Children of a 4-wide node: open the binary child of largest surface until there are four."""
    children = [tree[1], tree[2]]
    while len(children) < 4:
        inner = [k for k, c in enumerate(children) if c[0] == "node"]
        if not inner:
            break
        widest = max(inner, key=lambda k: surface(*tree_bounds(children[k], lo, hi)))
        opened = children.pop(widest)
        children += [opened[1], opened[2]]
    return children


def emit_bvh(image, tree, lo, hi, write_leaf):
    """Write the 4-wide nodes breadth first; write_leaf(items) returns the child field of a leaf."""
    if tree[0] == "leaf":
        tree = ("node", tree, ("leaf", np.array([], dtype=np.int64)))
    root = image.alloc(1)
    queue = [(root, tree)]
    while queue:
        address, node = queue.pop(0)
        children = []
        for child in collapse(node, lo, hi):
            if child[0] == "leaf" and len(child[1]) == 0:
                continue
            child_lo, child_hi = tree_bounds(child, lo, hi)
            if child[0] == "leaf":
                field = write_leaf(child[1])
            else:
                child_address = image.alloc(1)
                queue.append((child_address, child))
                field = child_field(child_address >> 6, KIND_BOX, 1)
            children.append((child_lo, child_hi, field))
        image.write(address, node_bytes(children, image.planes))
    return root


class Blas:
    def __init__(self, image, verts, faces, prim_base, opaque, quant=None):
        if quant is not None and quant.mode != "none":
            self.build_quantized(image, verts, faces, prim_base, opaque, quant)
            return
        self.verts = verts.astype(np.float32).astype(np.float64)
        self.faces = faces
        self.prim_ids = prim_base + np.arange(len(faces), dtype=np.int64)
        self.opaque = opaque
        tri = self.verts[faces]
        self.tri = tri
        self.lo = tri.min(axis=1)
        self.hi = tri.max(axis=1)
        tree = build_binary(np.arange(len(faces)), self.lo, self.hi, LEAF_MAX)
        self.root = emit_bvh(image, tree, self.lo, self.hi, lambda items: self.write_leaf(image, items))
        self.bounds = (self.lo.min(axis=0), self.hi.max(axis=0))

    def build_quantized(self, image, verts, faces, prim_base, opaque, quant):
        """Vertices on one grid per axis, leaves of 1 to 8 triangles, quantized or, when mixed, FP32 at random."""
        rng = quant.rng
        self.quant = quant
        extent = verts.max(axis=0) - verts.min(axis=0)
        self.grid_exp = [math.ceil(math.log2(e)) - QUANT_GRID_CELLS_LOG2 if e > 0 else -20 for e in extent]
        scale = np.array([2.0 ** e for e in self.grid_exp])
        self.cells = np.round(verts / scale).astype(np.int64)
        self.verts = self.cells * scale
        for value in self.verts.ravel():
            if not is_f32(value):
                sys.exit(f"gen_scene: FAIL, grid vertex {value!r} is not an FP32 value")
        self.faces = np.asarray(faces)
        self.opaque = (rng.random(len(faces)) < 0.5) if quant.random_opaque else np.asarray(opaque, bool)
        self.prim_ids = np.zeros(len(faces), dtype=np.int64)
        self.next_prim = max(prim_base, QTRI_PER_LINE) if quant.mode == "mixed" else prim_base
        self.wrap_pending = quant.mode == "mixed"
        self.plans = {}
        self.deq = {}
        self.leaf_of = {}
        self.line_of = {}
        tri = self.verts[self.faces]
        self.lo = tri.min(axis=1)
        self.hi = tri.max(axis=1)

        # build, then split quantized leaves into children of whole lines. A mixed BLAS draws its leaf
        # sizes so that every count occurs, and an all-quantized one keeps the tree of the FP32 BLAS
        if quant.mode == "mixed":
            tree = build_sized(np.arange(len(faces)), self.lo, self.hi, rng, QUANT_LEAF_MAX)
        else:
            tree = build_binary(np.arange(len(faces)), self.lo, self.hi, LEAF_MAX)
        tree = self.plan_leaves(tree)
        self.root = emit_bvh(image, tree, self.lo, self.hi, lambda items: self.write_planned(image, items))
        self.bounds = (self.lo.min(axis=0), self.hi.max(axis=0))

        # the brute force reads the dequantized vertices; faces go in primitive order
        missing = [f for f in range(len(faces)) if f not in self.deq]
        if missing:
            sys.exit(f"gen_scene: FAIL, {len(missing)} triangles were written to no leaf")
        order = np.argsort(self.prim_ids, kind="stable")
        self.faces = self.faces[order]
        self.opaque = self.opaque[order]
        self.prim_ids = self.prim_ids[order]
        self.tri = np.array([self.deq[int(f)] for f in order])
        if not np.array_equal(self.tri, self.verts[self.faces]):
            sys.exit("gen_scene: FAIL, dequantized vertices differ from the grid vertices")
        if len(np.unique(self.prim_ids)) != len(self.prim_ids):
            sys.exit("gen_scene: FAIL, primitive indices repeat within a BLAS")

        # count the edges of two triangles that lie in different leaves or lines
        for pair in mesh_edges(faces).values():
            if len(pair) != 2:
                continue
            quant.shared_edges += 1
            if self.leaf_of[pair[0]] != self.leaf_of[pair[1]]:
                quant.cross_leaf_edges += 1
            if self.line_of.get(pair[0], -1 - pair[0]) != self.line_of.get(pair[1], -1 - pair[1]):
                quant.cross_line_edges += 1

    def plan_leaves(self, tree):
        if tree[0] == "node":
            return ("node", self.plan_leaves(tree[1]), self.plan_leaves(tree[2]))
        items = [int(f) for f in tree[1]]
        if self.quant.mode == "mixed" and self.quant.rng.random() < 0.5:
            self.plans[tuple(items)] = ("fp32", None)
            self.quant.fp32_leaves += 1
            return ("leaf", np.array(items, dtype=np.int64))

        # pack lines of at most four triangles over six vertices, then pair a full line with the next
        lines = pack_lines(items, self.faces)
        groups = []
        k = 0
        while k < len(lines):
            if len(lines[k]) == QTRI_PER_LINE and k + 1 < len(lines):
                groups.append([lines[k], lines[k + 1]])
                k += 2
            else:
                groups.append([lines[k]])
                k += 1
        leaves = []
        for group in groups:
            group_items = [f for line in group for f in line]
            self.plans[tuple(group_items)] = ("quantized", group)
            leaves.append(("leaf", np.array(group_items, dtype=np.int64)))
        return balanced(leaves)

    def take_prim(self, count):
        """prim_base of a line of count triangles; the first line of two or more in a mixed BLAS wraps past 2^32."""
        if self.wrap_pending and count >= 2:
            self.wrap_pending = False
            below = int(self.quant.rng.integers(1, count))
            self.quant.wrapped_lines += 1
            return (1 << 32) - below
        base = self.next_prim
        self.next_prim += count
        return base

    def write_planned(self, image, items):
        kind, group = self.plans[tuple(int(f) for f in items)]
        if kind == "fp32":
            address = image.alloc(len(items))
            for k, f in enumerate(items):
                self.prim_ids[f] = self.take_prim(1)
                data = bytearray(LINE)
                for v in range(3):
                    data[12 * v:12 * v + 12] = struct.pack("<3f", *self.verts[self.faces[f][v]])
                data[36:40] = struct.pack("<I", int(self.prim_ids[f]))
                data[40] = 1 if self.opaque[f] else 0
                image.write(address + LINE * k, data)
                self.deq[int(f)] = self.verts[self.faces[f]]
                self.leaf_of[int(f)] = address
            return child_field(address >> 6, KIND_TRI, len(items))

        # decoys with a vertex index of 6 or 7 fill some short lines of a mixed BLAS
        rng = self.quant.rng
        slots = []
        for line in group:
            line = list(line)
            if self.quant.mode == "mixed" and len(line) < QTRI_PER_LINE and rng.random() < 0.4:
                line.insert(int(rng.integers(0, len(line) + 1)), -1)
                self.quant.decoys += 1
            slots.append(line)
        address = image.alloc(len(slots))
        for k, line in enumerate(slots):
            image.write(address + LINE * k, self.line_bytes(line))
            for f in line:
                if f >= 0:
                    self.leaf_of[f] = address
                    self.line_of[f] = address + LINE * k
        count = sum(len(line) for line in slots)
        self.quant.leaves[count] = self.quant.leaves.get(count, 0) + 1
        self.quant.lines += len(slots)
        return child_field(address >> 6, KIND_QTRI, count)

    def line_bytes(self, line):
        """One quantized line; -1 in line is a decoy triangle that names vertex 6 or 7."""
        rng = self.quant.rng
        mixed = self.quant.mode == "mixed"
        palette = []
        for f in line:
            if f >= 0:
                for v in self.faces[f]:
                    if int(v) not in palette:
                        palette.append(int(v))
        assert 3 <= len(palette) <= QTRI_VERTICES
        cells = self.cells[palette]
        low = cells.min(axis=0)

        # a mixed line may take a finer exponent of the same grid, with offsets scaled to match
        exponents = []
        shifts = []
        for a in range(3):
            span = int(cells[:, a].max() - low[a])
            if span > QTRI_OFFSET_MAX:
                sys.exit(f"gen_scene: FAIL, a line spans {span} grid cells on axis {a}")
            shift = 0
            if mixed:
                room = 0
                while room < 8 and (span << (room + 1)) <= QTRI_OFFSET_MAX and self.grid_exp[a] - room - 1 >= -128:
                    room += 1
                shift = int(rng.integers(0, room + 1))
            shifts.append(shift)
            exponents.append(self.grid_exp[a] - shift)
        origin = [float(low[a]) * 2.0 ** self.grid_exp[a] for a in range(3)]
        offsets = [[int(cells[k][a] - low[a]) << shifts[a] for a in range(3)] for k in range(len(palette))]

        # check in float64 that no product or sum rounds, and take the vertices the block will see
        dequantized = []
        for k in range(len(palette)):
            point = []
            for a in range(3):
                product = offsets[k][a] * 2.0 ** exponents[a]
                total = origin[a] + product
                if not (is_f32(origin[a]) and is_f32(product) and is_f32(total)):
                    sys.exit(f"gen_scene: FAIL, dequantization of offset {offsets[k][a]} at 2^{exponents[a]} "
                             f"from {origin[a]!r} is not exact")
                rounded = np.float32(origin[a]) + np.float32(offsets[k][a]) * np.float32(2.0 ** exponents[a])
                if float(rounded) != total:
                    sys.exit(f"gen_scene: FAIL, FP32 dequantization of {total!r} gives {float(rounded)!r}")
                point.append(total)
            dequantized.append(point)

        # fields
        data = bytearray(LINE)
        data[0:12] = struct.pack("<3f", *origin)
        for a in range(3):
            data[12 + a] = exponents[a] & 0xFF
        named = [f for f in line]
        opaque = 0
        prim_base = self.take_prim(len(named))
        indices = []
        for j, f in enumerate(named):
            if f < 0:
                triple = [int(rng.integers(0, len(palette))) for _ in range(3)]
                triple[int(rng.integers(0, 3))] = int(rng.integers(QTRI_VERTICES, 8))
                indices.append(triple)
                continue
            triple = [palette.index(int(v)) for v in self.faces[f]]
            indices.append(triple)
            self.prim_ids[f] = (prim_base + j) & 0xFFFFFFFF
            self.deq[int(f)] = np.array([dequantized[palette.index(int(v))] for v in self.faces[f]])
            if self.opaque[f]:
                opaque |= 1 << j

        # a mixed line repeats its first triangle in the slots that the child does not name
        while len(indices) < QTRI_PER_LINE:
            indices.append(list(indices[0]) if mixed else [0, 0, 0])
        data[15] = opaque | ((int(rng.integers(0, 16)) << 4) if mixed else 0)
        data[16:20] = struct.pack("<I", prim_base)
        for k in range(len(palette)):
            data[20 + 6 * k:26 + 6 * k] = struct.pack("<3H", *offsets[k])
        field = 0
        for j, (v0, v1, v2) in enumerate(indices):
            field |= (v0 | (v1 << 3) | (v2 << 6)) << (9 * j)
        if mixed:
            field |= int(rng.integers(0, 1 << 28)) << 36
        data[56:64] = field.to_bytes(8, "little")
        return data

    def write_leaf(self, image, items):
        address = image.alloc(len(items))
        for k, f in enumerate(items):
            data = bytearray(LINE)
            for v in range(3):
                data[12 * v:12 * v + 12] = struct.pack("<3f", *self.verts[self.faces[f][v]])
            data[36:40] = struct.pack("<I", int(self.prim_ids[f]))
            data[40] = 1 if self.opaque[f] else 0
            image.write(address + LINE * k, data)
        return child_field(address >> 6, KIND_TRI, len(items))


def build_sized(items, lo, hi, rng, leaf_max):
    """Binned SAH whose leaves take a random limit of 1 to leaf_max items, so that every count occurs."""
    if len(items) <= 1:
        return ("leaf", items)
    if len(items) <= int(rng.integers(1, leaf_max + 1)):
        return ("leaf", items)
    best = best_split(items, lo, hi)
    if best is None:
        half = len(items) // 2
        left, right = items[:half], items[half:]
    else:
        left, right = items[best[1]], items[~best[1]]
    return ("node", build_sized(left, lo, hi, rng, leaf_max), build_sized(right, lo, hi, rng, leaf_max))


def balanced(leaves):
    if len(leaves) == 1:
        return leaves[0]
    half = len(leaves) // 2
    return ("node", balanced(leaves[:half]), balanced(leaves[half:]))


def grow_line(seed, remaining, faces):
    """Greedy line from seed: add the triangle that adds fewest vertices while six suffice."""
    line = [seed]
    verts = set(int(v) for v in faces[seed])
    left = [f for f in remaining if f != seed]
    while len(line) < QTRI_PER_LINE:
        best = None
        for f in left:
            joined = verts | set(int(v) for v in faces[f])
            if len(joined) <= QTRI_VERTICES and (best is None or len(joined) < best[0]):
                best = (len(joined), f)
        if best is None:
            break
        line.append(best[1])
        left.remove(best[1])
        verts |= set(int(v) for v in faces[best[1]])
    return line


def pack_lines(items, faces):
    """Lines of at most four triangles that name at most six vertices, the fullest line from any seed first."""
    remaining = list(items)
    lines = []
    while remaining:
        line = max((grow_line(seed, remaining, faces) for seed in remaining), key=len)
        for f in line:
            remaining.remove(f)
        lines.append(line)
    return lines


class Quantizer:
    """Settings and counts of the quantized leaves, with a random stream of their own."""

    def __init__(self, mode, seed, random_opaque=False):
        self.mode = mode
        self.rng = np.random.default_rng(np.random.SeedSequence(seed).spawn(1)[0])
        self.random_opaque = random_opaque and mode == "mixed"
        self.leaves = {}
        self.lines = 0
        self.fp32_leaves = 0
        self.decoys = 0
        self.wrapped_lines = 0
        self.shared_edges = 0
        self.cross_leaf_edges = 0
        self.cross_line_edges = 0

    def summary(self):
        counts = ", ".join(f"{n}: {self.leaves[n]}" for n in sorted(self.leaves))
        return (f"gen_scene: quantized {self.mode}, {sum(self.leaves.values())} quantized leaves over {self.lines} lines "
                f"(leaves by triangle count {counts}), {self.fp32_leaves} FP32 leaves in quantized BLASes, "
                f"{self.decoys} triangles naming vertex 6 or 7, {self.wrapped_lines} lines whose prim_base wraps; "
                f"of {self.shared_edges} edges shared by two triangles, {self.cross_leaf_edges} join different leaves "
                f"and {self.cross_line_edges} different lines")


def rotation(axis, angle):
    axis = np.asarray(axis, dtype=np.float64)
    axis = axis / np.linalg.norm(axis)
    x, y, z = axis
    c, s = math.cos(angle), math.sin(angle)
    return np.array([[c + x * x * (1 - c), x * y * (1 - c) - z * s, x * z * (1 - c) + y * s],
                     [y * x * (1 - c) + z * s, c + y * y * (1 - c), y * z * (1 - c) - x * s],
                     [z * x * (1 - c) - y * s, z * y * (1 - c) + x * s, c + z * z * (1 - c)]])


class Instance:
    def __init__(self, blas, linear, translation, inst_id, mask=0xFF, flags=0):
        """Object-to-world placement; the record stores its inverse rounded to FP32."""
        placement = np.eye(4)
        placement[:3, :3] = linear
        placement[:3, 3] = translation
        inverse = np.linalg.inv(placement)[:3]
        self.xform = inverse.astype(np.float32).astype(np.float64)
        self.blas = blas
        self.inst_id = inst_id
        self.mask = mask
        self.flags = flags

        # world box of the stored transform's inverse, padded and rounded outward
        full = np.eye(4)
        full[:3] = self.xform
        to_world = np.linalg.inv(full)
        lo, hi = blas.bounds
        corners = np.array([[x, y, z, 1.0] for x in (lo[0], hi[0]) for y in (lo[1], hi[1]) for z in (lo[2], hi[2])])
        world = corners @ to_world.T
        w_lo, w_hi = world[:, :3].min(axis=0), world[:, :3].max(axis=0)
        pad = 1e-5 * (np.abs(w_hi - w_lo).max() + np.abs(world[:, :3]).max())
        self.lo = np.array([f32_down(v - pad) for v in w_lo])
        self.hi = np.array([f32_up(v + pad) for v in w_hi])

    def record(self):
        data = bytearray(LINE)
        for r in range(3):
            data[16 * r:16 * r + 16] = struct.pack("<4f", *self.xform[r])
        data[48:53] = (self.blas.root >> 6).to_bytes(5, "little")
        data[56:60] = struct.pack("<I", self.inst_id)
        data[60] = self.mask
        data[61] = self.flags
        return data


def clamp_time(time):
    """Time as the specification uses it: NaN stays NaN, -0 counts as 0."""
    if math.isnan(time):
        return time
    return min(max(float(time), 0.0), 1.0)


class MotionInstance(Instance):
    def __init__(self, blas, poses, inst_id, mask=0xFF, flags=0, samples=256):
        """Two object-to-world poses (linear, translation) for times 0 and 1."""
        super().__init__(blas, *poses[0], inst_id, mask, flags)
        self.xform_end = Instance(blas, *poses[1], inst_id).xform

        # world box over the whole interval: corners at evenly spaced times, widened by the largest
        # step between neighbours, because a corner moves along a curve between two samples
        lo, hi = blas.bounds
        corners = np.array([[x, y, z, 1.0] for x in (lo[0], hi[0]) for y in (lo[1], hi[1]) for z in (lo[2], hi[2])])
        path = []
        for time in np.linspace(0.0, 1.0, samples + 1):
            full = np.eye(4)
            full[:3] = self.xform_at(time)
            path.append((corners @ np.linalg.inv(full).T)[:, :3])
        path = np.array(path)
        step = np.abs(np.diff(path, axis=0)).max()
        w_lo, w_hi = path.min(axis=(0, 1)), path.max(axis=(0, 1))
        pad = step + 1e-5 * (np.abs(w_hi - w_lo).max() + np.abs(path).max())
        self.lo = np.array([f32_down(v - pad) for v in w_lo])
        self.hi = np.array([f32_up(v + pad) for v in w_hi])

    def xform_at(self, time):
        """World-to-object matrix at a ray's time, interpolated in float64."""
        time = clamp_time(time)
        if time <= 0.0:
            return self.xform
        if time >= 1.0:
            return self.xform_end
        return (1.0 - time) * self.xform + time * self.xform_end

    def second_line(self):
        data = bytearray(LINE)
        for r in range(3):
            data[16 * r:16 * r + 16] = struct.pack("<4f", *self.xform_end[r])
        return data


def split_mixed(tree, moving):
    """Split every leaf that holds static and motion instances into one leaf of each."""
    if tree[0] == "node":
        return ("node", split_mixed(tree[1], moving), split_mixed(tree[2], moving))
    items = tree[1]
    motion = np.array([moving[i] for i in items], dtype=bool)
    if motion.all() or not motion.any():
        return tree
    return ("node", ("leaf", items[~motion]), ("leaf", items[motion]))


class Scene:
    """TLAS with a subtree of instances and, optionally, subtrees of world-space triangles and procedural boxes."""

    def __init__(self, image, instances, world_blas=None, procedural=None):
        self.image = image
        self.instances = instances
        self.world = world_blas
        self.procedural = []
        lo = np.array([i.lo for i in instances])
        hi = np.array([i.hi for i in instances])
        subtrees = []
        if instances:
            tree = build_binary(np.arange(len(instances)), lo, hi, LEAF_MAX)
            moving = [isinstance(i, MotionInstance) for i in instances]
            if any(moving):
                tree = split_mixed(tree, moving)
            root = emit_bvh(image, tree, lo, hi, lambda items: self.write_instances(items))
            subtrees.append((lo.min(axis=0), hi.max(axis=0), child_field(root >> 6, KIND_BOX, 1)))
        if world_blas is not None:
            subtrees.append((world_blas.bounds[0], world_blas.bounds[1], child_field(world_blas.root >> 6, KIND_BOX, 1)))
        if procedural:
            p_lo = np.array([box[1] for box in procedural])
            p_hi = np.array([box[2] for box in procedural])
            tree = build_binary(np.arange(len(procedural)), p_lo, p_hi, 1)
            fields = [child_field(prim, KIND_PROC, 1) for prim, _, _ in procedural]
            root = emit_bvh(image, tree, p_lo, p_hi, lambda items: fields[items[0]])
            subtrees.append((p_lo.min(axis=0), p_hi.max(axis=0), child_field(root >> 6, KIND_BOX, 1)))
            self.procedural = [(prim, *image.planes[field]) for (prim, _, _), field in zip(procedural, fields)]
        self.root = image.alloc(1)
        image.write(self.root, node_bytes(subtrees))
        self.bounds = (np.min([s[0] for s in subtrees], axis=0), np.max([s[1] for s in subtrees], axis=0))

    def write_instances(self, items):
        if isinstance(self.instances[items[0]], MotionInstance):
            address = self.image.alloc(2 * len(items))
            for k, i in enumerate(items):
                self.image.write(address + 2 * LINE * k, self.instances[i].record())
                self.image.write(address + 2 * LINE * k + LINE, self.instances[i].second_line())
            return child_field(address >> 6, KIND_MOTION_INST, len(items))
        address = self.image.alloc(len(items))
        for k, i in enumerate(items):
            self.image.write(address + LINE * k, self.instances[i].record())
        return child_field(address >> 6, KIND_INST, len(items))


# Float64 brute force
def mix32_array(x):
    x = x.astype(np.uint64) & 0xFFFFFFFF
    x ^= x >> 16
    x = (x * 0x85EBCA6B) & 0xFFFFFFFF
    x ^= x >> 13
    x = (x * 0xC2B2AE35) & 0xFFFFFFFF
    x ^= x >> 16
    return x


def accepted_array(seed, accept_percent, tags, prim_ids, inst_id):
    """Verdicts of the model's policy for every (ray tag, primitive) pair."""
    inner = mix32_array(prim_ids.astype(np.uint64) ^ int(mix32_array(np.array([inst_id]))[0]))
    draw = mix32_array(np.uint64(seed) ^ mix32_array(tags[:, None].astype(np.uint64) ^ inner[None, :])) % 100
    return draw < accept_percent


def intersect(org, dir, tri, tmin, tmax):
    """Moeller-Trumbore of rays (R x 3) against triangles (T x 3 x 3); t is inf on a miss."""
    v0 = tri[None, :, 0]
    e1 = (tri[:, 1] - tri[:, 0])[None]
    e2 = (tri[:, 2] - tri[:, 0])[None]
    d = dir[:, None]
    p = np.cross(d, e2)
    det = np.sum(e1 * p, axis=2)
    with np.errstate(divide="ignore", invalid="ignore"):
        inv = 1.0 / det
        s = org[:, None] - v0
        u = np.sum(s * p, axis=2) * inv
        q = np.cross(s, e1)
        v = np.sum(d * q, axis=2) * inv
        t = np.sum(e2 * q, axis=2) * inv
    eps = 1e-9
    hit = (det != 0) & (u >= -eps) & (v >= -eps) & (u + v <= 1 + eps)
    hit &= (t >= tmin[:, None]) & (t <= tmax[:, None])
    normal = np.cross(tri[:, 1] - tri[:, 0], tri[:, 2] - tri[:, 0])
    front = dir @ normal.T < 0
    return np.where(hit, t, np.inf), front


def slab_hit(org, dir, lo, hi, tmin, tmax):
    """Float64 slab test of rays against an instance's padded world box, to skip what they cannot reach."""
    with np.errstate(divide="ignore", invalid="ignore"):
        t1 = (lo - org) / dir
        t2 = (hi - org) / dir
    undefined = np.isnan(t1) | np.isnan(t2)
    near = np.where(undefined, -np.inf, np.minimum(t1, t2))
    far = np.where(undefined, np.inf, np.maximum(t1, t2))
    return np.maximum(near.max(axis=1), tmin) <= np.minimum(far.min(axis=1), tmax)


def procedural_t(seed, tag, prim_id, inst_id):
    inner = mix32_array(np.array([prim_id ^ int(mix32_array(np.array([inst_id]))[0])]))
    hashed = mix32_array(np.uint64(seed) ^ mix32_array(np.uint64(tag) ^ inner))
    fraction = float(mix32_array(hashed)[0] >> 8) / 16777216.0
    return float(np.float32(PROC_T_LOW + (PROC_T_HIGH - PROC_T_LOW) * fraction))


class BruteForce:
    """Closest hit of every ray over every triangle of every instance, in float64.

    Facing is geometric: a triangle is front-facing when its normal (v1 - v0) x (v2 - v0) points
    towards the ray origin in object space.
    """

    def __init__(self, scene, policy):
        self.scene = scene
        self.policy = policy

    def solve(self, rays, first=0, chunk=64):
        rows = rays.rows[first:]
        count = len(rows)
        org = np.array([r["org"] for r in rows], dtype=np.float64).reshape(count, 3)
        dir = np.array([r["dir"] for r in rows], dtype=np.float64).reshape(count, 3)
        tmin = np.array([r["tmin"] for r in rows], dtype=np.float64)
        tmax = np.array([r["tmax"] for r in rows], dtype=np.float64)
        mask = np.array([r["mask"] for r in rows], dtype=np.int64)
        flags = np.array([r["flags"] for r in rows], dtype=np.int64)
        times = np.array([np.nan if r["time"] is None else clamp_time(r["time"]) for r in rows])
        tags = (np.arange(first, first + count) & 0xFFFF).astype(np.uint64)
        best_t = np.full(count, np.inf)
        best_prim = np.zeros(count, dtype=np.int64)
        best_inst = np.zeros(count, dtype=np.int64)
        best_front = np.zeros(count, dtype=bool)

        def merge(index, t_new, prim_new, inst_id, front_new):
            closer = (t_new < best_t[index]) | ((t_new == best_t[index]) & np.isfinite(t_new) & (
                (prim_new < best_prim[index]) | ((prim_new == best_prim[index]) & (inst_id < best_inst[index]))))
            update = index[closer]
            best_t[update] = t_new[closer]
            best_prim[update] = prim_new[closer]
            best_inst[update] = inst_id
            best_front[update] = front_new[closer]

        # triangles, in world space and in every instance
        spaces = []
        if self.scene.world is not None:
            spaces.append((self.scene.world, INST_NONE, 0, np.eye(3), np.zeros(3), np.ones(count, bool)))
        for inst in self.scene.instances:
            if isinstance(inst, MotionInstance):
                # every ray meets a moving instance, so that the brute force does not lean on the TLAS box
                xform = np.array([inst.xform_at(time) for time in times])
                reach = ((mask & inst.mask) != 0) & ~np.isnan(times)
                spaces.append((inst.blas, inst.inst_id, inst.flags, xform[:, :, :3], xform[:, :, 3], reach))
                continue
            reach = ((mask & inst.mask) != 0) & slab_hit(org, dir, inst.lo, inst.hi, tmin, tmax)
            spaces.append((inst.blas, inst.inst_id, inst.flags, inst.xform[:, :3], inst.xform[:, 3], reach))
        for blas, inst_id, inst_flags, linear, offset, reach in spaces:
            tri = blas.tri
            for start in range(0, count, chunk):
                index = np.nonzero(reach[start:start + chunk])[0] + start
                if len(index) == 0:
                    continue
                if linear.ndim == 3:
                    o = np.einsum("rij,rj->ri", linear[index], org[index]) + offset[index]
                    d = np.einsum("rij,rj->ri", linear[index], dir[index])
                else:
                    o = org[index] @ linear.T + offset
                    d = dir[index] @ linear.T
                t, front = intersect(o, d, tri, tmin[index], tmax[index])
                ray_flags = flags[index][:, None]

                # facing and culling
                if inst_flags & INST_FLIP_FACING:
                    front = ~front
                if not inst_flags & INST_CULL_DISABLE:
                    culled = ((ray_flags & RAY_CULL_BACK) != 0) & ~front
                    culled |= ((ray_flags & RAY_CULL_FRONT) != 0) & front
                    t = np.where(culled, np.inf, t)

                # opacity, then the policy's verdicts for the rest
                if inst_flags & INST_FORCE_OPAQUE:
                    default = np.ones(len(blas.faces), bool)
                elif inst_flags & INST_FORCE_NON_OPAQUE:
                    default = np.zeros(len(blas.faces), bool)
                else:
                    default = blas.opaque
                opaque = np.where((ray_flags & RAY_FORCE_OPAQUE) != 0, True,
                                  np.where((ray_flags & RAY_FORCE_NON_OPAQUE) != 0, False, default[None, :]))
                if not opaque.all():
                    verdict = accepted_array(self.policy[0], self.policy[1], tags[index], blas.prim_ids, inst_id)
                    t = np.where(opaque | verdict, t, np.inf)

                # prim_ids rise with the triangle index, so argmin keeps the lowest prim_id of equal t
                f = np.argmin(t, axis=1)
                rows_index = np.arange(len(index))
                merge(index, t[rows_index, f], blas.prim_ids[f], inst_id, front[rows_index, f])

        # procedural leaves reached through their dequantized boxes
        for prim, lo, hi in self.scene.procedural:
            reach = slab_hit(org, dir, lo, hi, tmin, tmax) & ((flags & RAY_SKIP_PROCEDURAL) == 0)
            reach &= accepted_array(self.policy[0], self.policy[1], tags, np.array([prim]), INST_NONE)[:, 0]
            index = np.nonzero(reach)[0]
            t = np.array([procedural_t(self.policy[0], int(tags[i]), prim, INST_NONE) for i in index])
            inside = (t >= tmin[index]) & (t <= tmax[index]) if len(index) else np.zeros(0, bool)
            index, t = index[inside], t[inside]
            merge(index, t, np.full(len(index), prim), INST_NONE, np.zeros(len(index), bool))

        return [None if not np.isfinite(best_t[i]) else (float(best_t[i]), int(best_prim[i]), int(best_inst[i]),
                                                          bool(best_front[i])) for i in range(count)]


# Rays
class Rays:
    def __init__(self):
        self.rows = []

    def add(self, org, dir, tmin, tmax, kind, mask=0xFF, flags=0, ctx=0, user=0, time=None):
        """Without a time, bits 321:290 take user bits as in the scenes made before rays had times."""
        org = [f32(v) for v in org]
        dir = [f32(v) for v in dir]
        self.rows.append({"org": org, "dir": dir, "tmin": f32(tmin), "tmax": f32(tmax), "mask": mask,
                          "flags": flags, "ctx": ctx, "user": user, "kind": kind,
                          "time": None if time is None else f32(time)})

    def word(self, i):
        r = self.rows[i]
        value = 0
        for k, v in enumerate(r["org"] + [r["tmin"]] + r["dir"] + [r["tmax"]]):
            value |= f32_bits(v) << (32 * k)
        value |= (i & 0xFFFF) << 256
        value |= r["mask"] << 272
        value |= r["flags"] << 280
        value |= r["ctx"] << 288
        if r["time"] is None:
            value |= ((r["user"] or i * 0x9E3779B97F4A7C15) & ((1 << 94) - 1)) << 290
        else:
            value |= f32_bits(r["time"]) << 290
            value |= ((r["user"] or i * 0x9E3779B97F4A7C15) & ((1 << 62) - 1)) << 322
        return value

    def save(self, path, header):
        with open(path, "w") as out:
            out.write(f"# {header}\n")
            for i in range(len(self.rows)):
                out.write(f"{self.word(i):096x}\n")


def solve_hits(rays, brute, first=0):
    print(f"gen_scene: float64 brute force of {len(rays.rows) - first} rays")
    return brute.solve(rays, first)


def save_hits(path, rays, hits, header):
    with open(path, "w") as out:
        out.write(f"# {header}\n")
        out.write("# ray hit prim_id inst_id t front_facing kind\n")
        for i, hit in enumerate(hits):
            kind = RAY_KIND[rays.rows[i]["kind"]]
            if hit is None:
                out.write(f"{i} 0 0 {INST_NONE} 0 0 {kind}\n")
            else:
                t, prim, inst, front = hit
                out.write(f"{i} 1 {prim} {inst} {t!r} {int(front)} {kind}\n")


def cosine_direction(rng, normal):
    u1, u2 = rng.random(), rng.random()
    radius, angle = math.sqrt(u1), 2 * math.pi * u2
    local = np.array([radius * math.cos(angle), radius * math.sin(angle), math.sqrt(max(0.0, 1 - u1))])
    helper = np.array([1.0, 0, 0]) if abs(normal[0]) < 0.9 else np.array([0, 1.0, 0])
    tangent = np.cross(normal, helper)
    tangent /= np.linalg.norm(tangent)
    bitangent = np.cross(normal, tangent)
    return local[0] * tangent + local[1] * bitangent + local[2] * normal


def world_normal(scene, hit, time=None):
    _, prim, inst_id, _ = hit
    if inst_id == INST_NONE:
        blas, m = scene.world, np.eye(3)
    else:
        inst = next(i for i in scene.instances if i.inst_id == inst_id)
        blas, m = inst.blas, inst.xform[:, :3]
        if isinstance(inst, MotionInstance):
            m = inst.xform_at(time)[:, :3]
    f = int(np.nonzero(blas.prim_ids == prim)[0][0])
    v0, v1, v2 = blas.verts[blas.faces[f]]
    normal = m.T @ np.cross(v1 - v0, v2 - v0)
    return normal / np.linalg.norm(normal)


# Scenes
def team_scene(args, rng, motion=False):
    """A room in world space with instanced spheres and cubes, one-bounce diffuse rays.

    With motion set, every second instance moves between two poses, and every ray has a time.
    """
    image = Image(BASE_ADDRESS)
    sphere = icosphere(args.sphere_subdiv)
    small = icosphere(max(args.sphere_subdiv - 1, 0))
    cube = cube_grid(args.cube_cells)
    walls = room(args.room_cells, 40.0, 30.0)
    blases = []
    prim_base = 0
    for verts, faces in (sphere, small, cube):
        blases.append(Blas(image, verts, faces, prim_base, np.ones(len(faces), bool), args.quant))
        prim_base += len(faces)
    world = Blas(image, *walls, prim_base, np.ones(len(walls[1]), bool), args.quant)
    instances = []
    side = math.isqrt(args.instances)
    for k in range(args.instances):
        gx, gz = k % side, k // side
        scale = rng.uniform(1.2, 3.0)
        linear = rotation(rng.normal(size=3), rng.uniform(0, 2 * math.pi)) * scale
        spacing = 60.0 / side
        position = [-30 + spacing * (gx + 0.5) + rng.uniform(-2, 2), scale * rng.uniform(1.0, 1.6),
                    -30 + spacing * (gz + 0.5) + rng.uniform(-2, 2)]
        instances.append(Instance(blases[k % 3], linear, position, 100 + k))
        if motion and k % 2 == 1:
            instances[-1] = moving_instance(rng, blases[k % 3], linear, position, 100 + k, k // 2)
    if motion:
        instances += moving_cluster(rng, blases[1], 100 + args.instances)
    scene = Scene(image, instances, world)
    brute = BruteForce(scene, (args.policy_seed, args.accept_percent) if args.quantized == "mixed" else (0, 100))
    time_of = (lambda: ray_time(rng)) if motion else (lambda: None)
    mask_of = (lambda: int(rng.choice(MOTION_RAY_MASKS))) if motion else (lambda: 0xFF)

    # primary rays from a pinhole camera, in 8 x 4 pixel tiles
    rays = Rays()
    eye = np.array([0.0, 20.0, -36.0])
    target = np.array([0.0, 2.0, 0.0])
    forward = (target - eye) / np.linalg.norm(target - eye)
    right = np.cross(np.array([0.0, 1.0, 0.0]), forward)
    right /= np.linalg.norm(right)
    up = np.cross(forward, right)
    width, height = args.frame if args.frame else (args.image, args.image)
    region = args.region or 0
    left, top = ((width - region) // 2, (height - region) // 2) if region else (0, 0)
    if region and args.region_at:
        left, top = args.region_at
    end_x, end_y = (left + region, top + region) if region else (width, height)
    if left < 0 or top < 0 or end_x > width or end_y > height or left % 8 or top % 4:
        sys.exit(f"gen_scene: a region of {region} pixels does not fit the {width} x {height} frame on 8 x 4 tiles")
    print(f"gen_scene: {width} x {height} frame, pixels {left} to {end_x - 1} by {top} to {end_y - 1} traced")

    # keep the vertical field of view and square pixels, so a wider frame sees more on each side
    aspect = width / height
    pixels = [(x, y) for ty in range(top, end_y, 4) for tx in range(left, end_x, 8)
              for y in range(ty, min(ty + 4, end_y)) for x in range(tx, min(tx + 8, end_x))]
    for x, y in pixels:
        sx = ((x + 0.5) / width * 2 - 1) * 0.6 * aspect
        sy = (1 - (y + 0.5) / height * 2) * 0.6
        direction = forward + sx * right + sy * up
        rays.add(eye, direction / np.linalg.norm(direction), 0.0, 1e4, "primary", mask=mask_of(), time=time_of())
    print(f"gen_scene: {len(rays.rows)} primary rays")
    if motion:
        aim_at_moving(rays, rng, scene, args.rays // 4)
        print(f"gen_scene: {args.rays // 4} rays aimed at moving instances")
    primary_hits = solve_hits(rays, brute)

    # diffuse bounces from every primary hit, warp by warp: a warp's 32 pixels trace one sample each,
    # then the next sample
    for warp in range(0, len(primary_hits), 32):
        for _ in range(args.bounces):
            for i in range(warp, min(warp + 32, len(primary_hits))):
                hit = primary_hits[i]
                if hit is None:
                    continue
                r = rays.rows[i]
                org = np.array(r["org"], dtype=np.float64)
                dir = np.array(r["dir"], dtype=np.float64)
                normal = world_normal(scene, hit, r["time"])
                if normal @ dir > 0:
                    normal = -normal
                point = org + hit[0] * dir + 1e-3 * normal
                rays.add(point, cosine_direction(rng, normal), 0.0, 1e4, "secondary", mask=r["mask"],
                         time=r["time"])
    print(f"gen_scene: {len(rays.rows) - len(primary_hits)} secondary rays")
    hits = primary_hits + solve_hits(rays, brute, len(primary_hits))
    return image, scene, rays, hits


# Masks of the moving instances in turn, of the rays of the motion scene and of a cluster of moving
# spheres. A ray of mask 0x7E fails mask 0x01, and no ray passes mask 0x80, so the second lines of
# those records must never be read.
MOTION_INST_MASKS = [0xFF, 0x01, 0x80, 0xFF]
MOTION_RAY_MASKS = [0x7F, 0x7E]
CLUSTER_MASKS = [0xFF, 0x80, 0x01]


def f32_from_bits(bits):
    return float(np.array([bits], dtype=np.uint32).view(np.float32)[0])


# Ray times: the ends, their neighbours inside, negative zero and a denormal, then values outside [0, 1]
TIME_EDGES = [0x00000000, 0x80000000, 0x3F800000, 0x00000001, 0x00800000, 0x3F7FFFFF, 0x3F000000]
TIME_OUTSIDE = [0xBE800000, 0x80000001, 0xFF800000, 0x3F800001, 0x40000000, 0x7F800000, 0x7149F2CA]


def ray_time(rng):
    """60% uniform in [0, 1), 25% at or next to the ends, 15% outside [0, 1]."""
    draw = rng.random()
    if draw < 0.60:
        return f32(rng.random())
    if draw < 0.85:
        return f32_from_bits(int(rng.choice(TIME_EDGES)))
    return f32_from_bits(int(rng.choice(TIME_OUTSIDE)))


def moving_instance(rng, blas, linear, position, inst_id, order):
    """Second pose: moved by up to 3 units, turned by up to 0.8 rad and scaled by up to 20%, or only moved."""
    shift = rng.uniform(-3.0, 3.0, size=3)
    shift[1] = abs(shift[1]) * 0.5
    if order % 2 == 0:
        end_linear = rotation(rng.normal(size=3), rng.uniform(0.2, 0.8)) @ linear * rng.uniform(0.8, 1.2)
    else:
        end_linear = linear
    poses = [(linear, position), (end_linear, np.asarray(position) + shift)]
    return MotionInstance(blas, poses, inst_id, MOTION_INST_MASKS[order % len(MOTION_INST_MASKS)])


def moving_cluster(rng, blas, first_id):
    """Three overlapping spheres that move together, so that one leaf holds their three records."""
    center = np.array([rng.uniform(-5.0, 5.0), 6.0, -8.0])
    shift = rng.uniform(-3.0, 3.0, size=3)
    cluster = []
    for k, mask in enumerate(CLUSTER_MASKS):
        offset = 0.4 * np.array([math.cos(2 * math.pi * k / 3), 0.0, math.sin(2 * math.pi * k / 3)])
        linear = rotation(rng.normal(size=3), rng.uniform(0, 2 * math.pi)) * 0.8
        poses = [(linear, center + offset), (linear, center + offset + shift)]
        cluster.append(MotionInstance(blas, poses, first_id + k, mask))
    return cluster


def aim_at_moving(rays, rng, scene, count):
    """Rays from the camera side at the centre of a moving instance where it is at the ray's time."""
    moving = [i for i in scene.instances if isinstance(i, MotionInstance)]
    for k in range(count):
        inst = moving[k % len(moving)]
        time = ray_time(rng)
        full = np.eye(4)
        full[:3] = inst.xform_at(time)
        center = np.linalg.inv(full)[:3, 3] + rng.normal(size=3) * 0.5
        org = center + np.array([rng.uniform(-15, 15), rng.uniform(5, 20), rng.uniform(-30, -20)])
        rays.add(org, center - org, 0.0, 1e4, "random", mask=int(rng.choice(MOTION_RAY_MASKS)), time=time)


def aimed_rays(rays, rng, verts, faces, to_world, per_target, grid=None):
    """Rays through every vertex and edge midpoint of a closed mesh that is convex around its center.

    With grid set, origins are rounded to multiples of grid, so that a target with short binary
    fractions lies exactly on the FP32 ray.
    """
    targets = [("vertex", verts[v]) for v in range(len(verts))]
    targets += [("edge", (verts[a] + verts[b]) / 2) for a, b in mesh_edges(faces)]
    center = to_world[:3, 3]
    for kind, point in targets:
        world = to_world[:3, :3] @ point + center
        outward = world - center
        outward /= np.linalg.norm(outward)
        for _ in range(per_target):
            tilt = rng.normal(size=3)
            approach = outward + 0.3 * tilt / np.linalg.norm(tilt)
            org = world + 4 * approach / np.linalg.norm(approach)
            if grid is not None:
                org = np.round(org / grid) * grid
            rays.add(org, world - org, 0.0, 10.0, kind)


def edge_scene(args, rng):
    """Closed meshes in world space and under transforms, with rays through every edge and vertex."""
    image = Image(BASE_ADDRESS)
    sphere = icosphere(args.sphere_subdiv)
    cube = cube_grid(args.cube_cells)
    blases = [Blas(image, *sphere, 0, np.ones(len(sphere[1]), bool), args.quant),
              Blas(image, *cube, len(sphere[1]), np.ones(len(cube[1]), bool), args.quant)]
    instances = [Instance(blases[0], rotation((1, 2, 3), 0.7) * 2.5, (-4.0, 0.5, 1.0), 7),
                 Instance(blases[1], rotation((3, -1, 2), 1.1) * 1.7, (4.0, -0.5, -1.0), 9)]

    # a world-space cube whose vertices and edge midpoints have short binary fractions
    world_verts = cube[0] * 2.0 + np.array([0.0, 0.0, 8.0])
    world = Blas(image, world_verts, cube[1], 10000, np.ones(len(cube[1]), bool), args.quant)
    scene = Scene(image, instances, world)

    rays = Rays()
    for inst in instances:
        full = np.eye(4)
        full[:3] = inst.xform
        aimed_rays(rays, rng, inst.blas.verts, inst.blas.faces, np.linalg.inv(full), 1)
    shift = np.eye(4)
    shift[:3, 3] = (0.0, 0.0, 8.0)
    aimed_rays(rays, rng, cube[0] * 2.0, cube[1], shift, args.edge_rays, grid=1 / 64)

    # rays from the inside meet back faces
    for inst in instances:
        full = np.eye(4)
        full[:3] = inst.xform
        center = np.linalg.inv(full)[:3, 3]
        for _ in range(args.rays // 10):
            rays.add(center, rng.normal(size=3), 0.0, 100.0, "inside")
    brute = BruteForce(scene, (0, 100))
    hits = solve_hits(rays, brute)
    return image, scene, rays, hits


def world_cube(image, args):
    """With quantized leaves, a world-space cube behind the instances, so that the TLAS holds triangle leaves."""
    if args.quantized == "none":
        return None
    verts, faces = cube_grid(args.cube_cells)
    opaque = args.quant.rng.random(len(faces)) < 0.5
    return Blas(image, verts * 3.0 + np.array([0.0, 1.5, 16.0]), faces, 50000, opaque, args.quant)


def nonopaque_scene(args, rng):
    """Half the triangles non-opaque; the brute force applies the policy's verdicts."""
    image = Image(BASE_ADDRESS)
    sphere = icosphere(args.sphere_subdiv)
    cube = cube_grid(args.cube_cells)
    blases = [Blas(image, *sphere, 0, rng.random(len(sphere[1])) < 0.5, args.quant),
              Blas(image, *cube, len(sphere[1]), rng.random(len(cube[1])) < 0.5, args.quant)]
    instances = [Instance(blases[k % 2], rotation(rng.normal(size=3), rng.uniform(0, 6)) * 2.0,
                          (6.0 * (k % 3) - 6.0, 0.0, 6.0 * (k // 3)), 20 + k) for k in range(6)]
    scene = Scene(image, instances, world_cube(image, args))
    rays = Rays()
    for _ in range(args.rays):
        org = rng.uniform(-14, 14, size=3) + np.array([0, 0, -20.0])
        target = np.array([rng.uniform(-9, 9), rng.uniform(-3, 3), rng.uniform(-2, 8)])
        rays.add(org, target - org, 0.0, 1e3, "random")
    brute = BruteForce(scene, (args.policy_seed, args.accept_percent))
    hits = solve_hits(rays, brute)
    return image, scene, rays, hits


def mixed_scene(args, rng):
    """Instance flags and masks, non-opaque triangles, procedural leaves and ray flags."""
    image = Image(BASE_ADDRESS)
    sphere = icosphere(args.sphere_subdiv)
    cube = cube_grid(args.cube_cells)
    blases = [Blas(image, *sphere, 0, rng.random(len(sphere[1])) < 0.5, args.quant),
              Blas(image, *cube, len(sphere[1]), rng.random(len(cube[1])) < 0.5, args.quant)]
    inst_flags = [0, INST_FLIP_FACING, INST_CULL_DISABLE, INST_FORCE_NON_OPAQUE, INST_FORCE_OPAQUE,
                  INST_FLIP_FACING | INST_CULL_DISABLE]
    masks = [0xFF, 0x01, 0x02, 0xFF, 0x04, 0x01]
    instances = [Instance(blases[k % 2], rotation(rng.normal(size=3), rng.uniform(0, 6)) * 2.0,
                          (6.0 * (k % 3) - 6.0, 0.0, 6.0 * (k // 3)), 40 + k, masks[k], inst_flags[k])
                 for k in range(len(inst_flags))]
    procedural = []
    for k in range(8):
        center = np.array([rng.uniform(-8, 8), rng.uniform(3, 6), rng.uniform(0, 8)])
        size = rng.uniform(0.5, 1.0)
        procedural.append((60000 + k, center - size, center + size))
    scene = Scene(image, instances, world_cube(image, args), procedural)

    rays = Rays()
    ray_flags = [0, RAY_CULL_BACK, RAY_CULL_FRONT, RAY_FORCE_OPAQUE, RAY_FORCE_NON_OPAQUE, RAY_SKIP_PROCEDURAL]
    for _ in range(args.rays):
        org = rng.uniform(-14, 14, size=3) + np.array([0, 0, -20.0])
        target = np.array([rng.uniform(-9, 9), rng.uniform(-3, 6), rng.uniform(-2, 8)])
        flags = int(rng.choice(ray_flags))
        mask = int(rng.choice([0xFF, 0x01, 0x02, 0x06]))
        rays.add(org, target - org, 0.0, 1e3, "random", mask=mask, flags=flags)
    brute = BruteForce(scene, (args.policy_seed, args.accept_percent))
    hits = solve_hits(rays, brute)
    return image, scene, rays, hits


def frame_size(text):
    width, height = (int(v) for v in text.lower().split("x"))
    return width, height


def motion_scene(args, rng):
    return team_scene(args, rng, motion=True)


SCENES = {"team": team_scene, "edges": edge_scene, "nonopaque": nonopaque_scene, "mixed": mixed_scene,
          "motion": motion_scene}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--scene", choices=sorted(SCENES), required=True)
    parser.add_argument("--out", required=True, help="folder for scene.txt, mem.hex, rays.hex and hits.txt")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sphere-subdiv", type=int, default=3)
    parser.add_argument("--cube-cells", type=int, default=8)
    parser.add_argument("--room-cells", type=int, default=16)
    parser.add_argument("--instances", type=int, default=25)
    parser.add_argument("--image", type=int, default=32, help="primary rays per image side")
    parser.add_argument("--frame", type=frame_size, help="frame WIDTHxHEIGHT of the team scene, in place of --image")
    parser.add_argument("--region", type=int, help="trace only a square of this many pixels a side, centred unless --region-at")
    parser.add_argument("--region-at", type=frame_size,
                        help="LEFTxTOP, the first pixel of the region in place of the centred one")
    parser.add_argument("--bounces", type=int, default=1, help="diffuse rays per primary hit of the team scene")
    parser.add_argument("--rays", type=int, default=500,
                        help="rays of the non-opaque and mixed scenes, four times the rays aimed at moving instances")
    parser.add_argument("--edge-rays", type=int, default=4, help="rays through each edge of the world-space cube")
    parser.add_argument("--policy-seed", type=int, default=5)
    parser.add_argument("--accept-percent", type=int, default=50)
    parser.add_argument("--quantized", choices=["none", "all", "mixed"], default="none",
                        help="triangle leaves as FP32 records (none), quantized lines in every BLAS and the TLAS "
                             "(all), or both at random with OPAQUE bits, prim_base wrap and vertex 6 or 7 (mixed)")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    args.quant = Quantizer(args.quantized, args.seed, random_opaque=args.scene in ("team", "motion"))
    os.makedirs(args.out, exist_ok=True)
    command = "generated by dv/scenes/gen_scene.py " + " ".join(sys.argv[1:])
    print(f"gen_scene: building scene {args.scene}")
    image, scene, rays, hits = SCENES[args.scene](args, rng)

    # write the scene
    lo, hi = scene.bounds
    extent = np.maximum(hi - lo, 1e-6)
    with open(os.path.join(args.out, "scene.txt"), "w") as out:
        out.write(f"# {command}\n")
        out.write(f"tlas_root {scene.root:010x}\n")
        out.write("scene_min " + " ".join(f"{f32_bits(v):08x}" for v in lo) + "\n")
        out.write("rcp_extent " + " ".join(f"{f32_bits(1.0 / e):08x}" for e in extent) + "\n")
        out.write(f"lines {len(image.lines):x}\n")
        out.write(f"rays {len(rays.rows):x}\n")
        out.write(f"policy {args.policy_seed:x} {args.accept_percent:x}\n")
        if any(r["time"] is not None for r in rays.rows):
            out.write("ray_times 1\n")
    image.save(os.path.join(args.out, "mem.hex"), command)
    rays.save(os.path.join(args.out, "rays.hex"), command)
    save_hits(os.path.join(args.out, "hits.txt"), rays, hits, command)
    if args.quantized != "none":
        print(args.quant.summary())
    found = sum(h is not None for h in hits)
    print(f"gen_scene: {len(image.lines)} lines ({len(image.lines) * LINE // 1024} KB), "
          f"{len(scene.instances)} instances, {len(rays.rows)} rays, {found} hit in float64")
    return 0


if __name__ == "__main__":
    sys.exit(main())
