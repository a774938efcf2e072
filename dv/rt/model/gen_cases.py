#!/usr/bin/env python3
# ============================================================================
# gen_cases.py
# Scenes, rays and expected responses of the traversal tests
# ============================================================================
"""Write the case folders of the traversal unit's top-level tests."""

import argparse
import math
import random
import sys
import time
from collections import Counter
from concurrent.futures import ProcessPoolExecutor
from functools import lru_cache
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import rt_model as model  # noqa: E402
from bvh_build import (F32_NEG_INF, F32_POS_INF, NODE_BYTES, PAGE_BYTES,  # noqa: E402
                       TRIANGLE_BYTES, Builder, Image, bounds, f32, leaf_ref, node_ref,
                       ref_address, triangle_from_points, value)

GENERATOR = "dv/rt/model/gen_cases.py"

# The recursive cross-check repeats every test of the model, so the outcomes
# are cached within each process
model.rt_arith.box_hit = lru_cache(maxsize=1 << 20)(model.rt_arith.box_hit)
model.rt_arith.tri_hit = lru_cache(maxsize=1 << 20)(model.rt_arith.tri_hit)
sys.setrecursionlimit(10000)
BOTH = ("full", "small")

F32_ZERO = 0x00000000
F32_NEG_ZERO = 0x80000000
F32_ONE = 0x3F800000
F32_MAX = 0x7F7FFFFF
F32_MIN_SUB = 0x00000001
F32_QNAN = 0x7FC00000
F32_SNAN = 0x7F800001
F32_NEG_NAN = 0xFFC00001

# Boxes of hand-built nodes that every ray of their case meets
WIDE_LOWER = (f32(-1000.0),) * 3
WIDE_UPPER = (f32(1000.0),) * 3
# Boxes that no ray of their case meets
AWAY_LOWER = (f32(5000.0),) * 3
AWAY_UPPER = (f32(5001.0),) * 3


# ============================================================================
# Values and rays
# ============================================================================

def next_up(bits):
    """Next binary32 above a finite value."""
    if bits == F32_NEG_ZERO:
        return F32_MIN_SUB
    return bits + 1 if bits >> 31 == 0 else bits - 1


def next_down(bits):
    if bits == F32_ZERO:
        return 0x80000001
    return bits - 1 if bits >> 31 == 0 else bits + 1


def bits3(point):
    return tuple(f32(c) for c in point)


def point_in(triangle, rng, edge=False):
    """A point of the triangle in double: random inside, or on an edge."""
    p = [[value(triangle[3 * k + a]) for a in range(3)] for k in range(3)]
    if edge:
        i = rng.randrange(3)
        s = rng.random()
        j = (i + 1) % 3
        return [p[i][a] * (1 - s) + p[j][a] * s for a in range(3)]
    u, v = rng.random(), rng.random()
    if u + v > 1:
        u, v = 1 - u, 1 - v
    return [p[0][a] + u * (p[1][a] - p[0][a]) + v * (p[2][a] - p[0][a]) for a in range(3)]


def random_point(rng, extent):
    return [rng.uniform(-extent, extent) for _ in range(3)]


def random_direction(rng):
    while True:
        d = [rng.gauss(0, 1) for _ in range(3)]
        if max(abs(c) for c in d) > 1e-3:
            return d


class Rays:
    """Ray list of a case with tags unique within the case."""

    def __init__(self, rng):
        self.rng = rng
        self.rays = []
        self.tags = list(range(1 << 16))
        rng.shuffle(self.tags)

    def add(self, origin, direction, tmin=F32_ZERO, tmax=F32_POS_INF, root=0, tag=None):
        """Origin and direction are bit triples or float triples."""
        if not isinstance(origin[0], int):
            origin = bits3(origin)
        if not isinstance(direction[0], int):
            direction = bits3(direction)
        if tag is None:
            tag = self.tags[len(self.rays)]
        ray = model.Ray(tag, tuple(origin), tuple(direction), tmin, tmax, root)
        self.rays.append(ray)
        return ray

    def aimed(self, origin, target, root, tmin=F32_ZERO, tmax=F32_POS_INF):
        direction = [target[a] - origin[a] for a in range(3)]
        return self.add(origin, direction, tmin, tmax, root)

    def shuffle(self):
        self.rng.shuffle(self.rays)


# ============================================================================
# Scenes
# ============================================================================

def random_triangle(rng, extent, size_low, size_high):
    center = random_point(rng, extent)
    size = rng.uniform(size_low, size_high)
    return triangle_from_points(*[[center[a] + rng.uniform(-size, size) for a in range(3)]
                                  for _ in range(3)])


def thin_triangle(rng, extent):
    p0 = random_point(rng, extent)
    direction = random_direction(rng)
    length = rng.uniform(2.0, 8.0)
    norm = math.sqrt(sum(c * c for c in direction))
    p1 = [p0[a] + direction[a] / norm * length for a in range(3)]
    width = length * 10 ** rng.uniform(-6, -2)
    side = random_direction(rng)
    if rng.random() < 0.5:
        base = [(p0[a] + p1[a]) / 2 for a in range(3)]
    else:
        base = [p0[a] + (p1[a] - p0[a]) * 0.01 for a in range(3)]
    p2 = [base[a] + side[a] * width for a in range(3)]
    return triangle_from_points(p0, p1, p2)


def quad(axis, plane, u0, u1, v0, v1, flip=False):
    """Two triangles of an axis-aligned rectangle, sharing a diagonal."""
    def point(u, v):
        p = [0.0, 0.0, 0.0]
        p[axis] = plane
        p[(axis + 1) % 3] = u
        p[(axis + 2) % 3] = v
        return p
    a, b, c, d = point(u0, v0), point(u1, v0), point(u1, v1), point(u0, v1)
    if flip:
        return [triangle_from_points(a, b, d), triangle_from_points(b, c, d)]
    return [triangle_from_points(a, b, c), triangle_from_points(a, c, d)]


class Case:
    """A case folder in the making: one memory image, possibly many roots."""

    def __init__(self, name, seed, sizes=BOTH, step_limit=None, note=""):
        self.name = name
        self.seed = seed
        self.rng = random.Random(seed)
        self.image = Image(0x00010000, self.rng)
        self.faults = model.Faults()
        self.sizes = sizes
        self.step_limit = step_limit
        self.note = note
        self.scene = []
        self.rays = Rays(self.rng)
        self.checks = []
        # Roots whose boxes leave out triangles on purpose, so the brute force
        # cannot be compared
        self.unbounded = set()

    def build(self, triangles, max_leaf, shuffle=True):
        builder = Builder(self.image, max_leaf, self.rng, shuffle)
        root = builder.build(triangles)
        self.scene.append((root, list(triangles)))
        return root, builder

    def leaf(self, triangles):
        return self.image.place_leaf(triangles)

    def leaf_at(self, address, triangles):
        self.image.write_leaf(address, triangles)
        return leaf_ref(address, len(triangles))

    def node(self, children):
        """A node of four references, each with a box that every ray of the
        case meets, or of (lower, upper, ref) entries."""
        entries = [c if isinstance(c, tuple) else (WIDE_LOWER, WIDE_UPPER, c) for c in children]
        return self.image.place_node(entries)

    def fresh_page(self):
        self.image.next = -(-self.image.next // PAGE_BYTES) * PAGE_BYTES

    def expect(self, ray, sizes, occluded=None, error=None, triangle=None):
        """A property the model must give, checked after the run."""
        self.checks.append((ray, sizes, occluded, error, triangle))


def entry_of(triangles, ref):
    lower, upper = bounds(triangles)
    return lower, upper, ref


# ============================================================================
# Cases
# ============================================================================

def case_closed_mesh():
    case = Case("closed_mesh", 101, note="Perturbed cube surface; every ray starts inside")
    rng = case.rng
    grid = range(-2, 3)
    offsets = {}

    def vertex(p):
        key = tuple(p)
        if key not in offsets:
            offsets[key] = [rng.randint(-2, 2) / 8 for _ in range(3)]
        return [p[a] + offsets[key][a] for a in range(3)]

    triangles = []
    vertex_list = []
    edge_list = []
    for axis in range(3):
        for plane in (-2, 2):
            for i in range(4):
                for j in range(4):
                    corners = []
                    for du, dv in ((0, 0), (1, 0), (1, 1), (0, 1)):
                        p = [0, 0, 0]
                        p[axis] = plane
                        p[(axis + 1) % 3] = grid[i + du]
                        p[(axis + 2) % 3] = grid[j + dv]
                        corners.append(vertex(p))
                    a, b, c, d = corners
                    if rng.random() < 0.5:
                        pair = [(a, b, c), (a, c, d)]
                        edge_list.append((a, c))
                    else:
                        pair = [(a, b, d), (b, c, d)]
                        edge_list.append((b, d))
                    edge_list.append((a, b))
                    vertex_list.extend(corners)
                    for t in pair:
                        triangles.append(triangle_from_points(*t))
    rng.shuffle(triangles)
    root, _ = case.build(triangles, 4)

    def inside():
        return [rng.randint(-16, 16) / 16 for _ in range(3)]

    tmaxes = [F32_POS_INF, F32_POS_INF, f32(100.0), f32(8.0)]
    for _ in range(50):
        ray = case.rays.aimed(inside(), rng.choice(vertex_list), root, tmax=rng.choice(tmaxes))
        case.expect(ray, BOTH, occluded=1)
    for _ in range(50):
        a, b = rng.choice(edge_list)
        s = rng.choice((0.5, 0.25, 0.75, rng.random()))
        target = [a[k] * (1 - s) + b[k] * s for k in range(3)]
        ray = case.rays.aimed(inside(), target, root, tmax=rng.choice(tmaxes))
        case.expect(ray, BOTH, occluded=1)
    for _ in range(40):
        ray = case.rays.add(inside(), random_direction(rng), root=root,
                            tmin=rng.choice((F32_ZERO, F32_NEG_ZERO)))
        case.expect(ray, BOTH, occluded=1)
    for _ in range(20):
        direction = [rng.choice((F32_ZERO, F32_NEG_ZERO)) for _ in range(3)]
        direction[rng.randrange(3)] = f32(rng.choice((1.0, -1.0, 0.5, -3.0)))
        ray = case.rays.add(inside(), tuple(direction), root=root)
        case.expect(ray, BOTH, occluded=1)
    return case


def case_open_random():
    case = Case("open_random", 102, note="Random triangles, aimed and random rays")
    rng = case.rng
    triangles = [random_triangle(rng, 16, 0.1, 4.0) for _ in range(150)]
    root, _ = case.build(triangles, 4)
    tmaxes = [F32_POS_INF, F32_ONE, f32(0.999), f32(2.0), f32(0.5)]
    for _ in range(100):
        case.rays.aimed(random_point(rng, 20), point_in(rng.choice(triangles), rng), root,
                        tmax=rng.choice(tmaxes))
    for _ in range(60):
        case.rays.add(random_point(rng, 20), random_direction(rng), root=root,
                      tmax=rng.choice((F32_POS_INF, f32(10.0), f32(3.0))))
    for _ in range(40):
        case.rays.aimed(random_point(rng, 20), point_in(rng.choice(triangles), rng), root,
                        tmin=f32(rng.uniform(0.0, 1.2)), tmax=rng.choice(tmaxes))
    return case


def case_thin_triangles():
    case = Case("thin_triangles", 103, note="Slivers; rays at their interiors and long edges")
    rng = case.rng
    triangles = [thin_triangle(rng, 12) for _ in range(120)]
    root, _ = case.build(triangles, 4)
    for _ in range(200):
        target_triangle = rng.choice(triangles)
        target = point_in(target_triangle, rng, edge=rng.random() < 0.5)
        if rng.random() < 0.25:
            target = [c + rng.uniform(-1e-5, 1e-5) for c in target]
        case.rays.aimed(random_point(rng, 16), target, root,
                        tmax=rng.choice((F32_POS_INF, f32(1.5))))
    return case


def case_axis_rays():
    case = Case("axis_rays", 104, note="Axis-aligned rectangles; axis-parallel rays on box faces")
    rng = case.rng
    triangles = []
    coordinates = set()
    for _ in range(60):
        axis = rng.randrange(3)
        plane = rng.choice((-4, -2, 0, 2, 4))
        u0 = rng.randint(-5, 3)
        v0 = rng.randint(-5, 3)
        u1 = u0 + rng.randint(1, 3)
        v1 = v0 + rng.randint(1, 3)
        coordinates.update((u0, u1, v0, v1, plane))
        triangles.extend(quad(axis, plane, u0, u1, v0, v1, rng.random() < 0.5))
    root, _ = case.build(triangles, 4)
    coordinates = sorted(coordinates)
    for _ in range(200):
        axis = rng.randrange(3)
        origin = [f32(rng.choice(coordinates) + rng.choice((0, 0, 0, 0.5))) for _ in range(3)]
        origin[axis] = f32(rng.choice((-7.0, 7.0, 0.0, -3.0, rng.uniform(-7, 7))))
        direction = [rng.choice((F32_ZERO, F32_NEG_ZERO)) for _ in range(3)]
        toward = -1.0 if value(origin[axis]) > 0 else 1.0
        if rng.random() < 0.2:
            toward = -toward
        direction[axis] = f32(toward * rng.choice((1.0, 2.0, 0.125, 3.0)))
        kind = rng.random()
        if kind < 0.1:
            direction[(axis + 1) % 3] = rng.choice((F32_MIN_SUB, 0x80000001))
        elif kind < 0.2:
            direction[(axis + 2) % 3] = f32(rng.choice((1.0, -1.0)) * 2.0 ** -20)
        tmin = rng.choice((F32_ZERO, F32_NEG_ZERO, F32_NEG_INF))
        tmax = rng.choice((F32_POS_INF, f32(7.0), f32(14.0)))
        case.rays.add(tuple(origin), tuple(direction), tmin, tmax, root)
    return case


def case_tmin_tmax():
    case = Case("tmin_tmax", 105, note="Hits exactly at tmin and tmax, and one value outside")
    rng = case.rng
    planes = [8.0, 3.0, 0.75, 1.0 / 3.0, 1000.0]
    triangles = []
    for k, plane in enumerate(planes):
        triangles.extend(quad(2, value(f32(plane)), 4 * k - 1, 4 * k + 1, -1, 1))
    root, _ = case.build(triangles, 4)

    for k, plane in enumerate(planes):
        plane = value(f32(plane))
        for scale in (1.0, 2.0, 0.5, 3.0):
            for sign in (1, -1):
                origin = (f32(4 * k + rng.randint(-7, 7) / 8), f32(rng.randint(-7, 7) / 8),
                          f32(0.0 if sign > 0 else 2 * plane))
                direction = (rng.choice((F32_ZERO, F32_NEG_ZERO)),
                             rng.choice((F32_ZERO, F32_NEG_ZERO)), f32(sign * scale))
                t = plane / scale
                exact = f32(t)
                representable = value(exact) == t
                variants = [
                    (F32_ZERO, exact, True),
                    (F32_ZERO, next_down(exact), False),
                    (exact, F32_POS_INF, True),
                    (next_up(exact), F32_POS_INF, False),
                    (exact, exact, True),
                    (next_down(exact), next_up(exact), None),
                ]
                # Only short significands keep every product of the test exact
                exact_test = representable and scale != 3.0 and plane != value(f32(1.0 / 3.0))
                for tmin, tmax, hit in variants:
                    ray = case.rays.add(origin, direction, tmin, tmax, root)
                    if exact_test and hit is not None:
                        case.expect(ray, BOTH, occluded=int(hit), error=model.ERR_NONE)
    for _ in range(30):
        k = rng.randrange(len(planes))
        target = [4 * k + rng.randint(-7, 7) / 8, rng.randint(-7, 7) / 8, value(f32(planes[k]))]
        case.rays.aimed(random_point(rng, 2), target, root, tmin=rng.choice((F32_ZERO, F32_ONE)),
                        tmax=rng.choice((F32_ONE, next_down(F32_ONE), next_up(F32_ONE))))
    return case


def case_degenerate():
    case = Case("degenerate", 106, note="Degenerate, non-finite, huge and tiny triangles")
    rng = case.rng
    specials = (F32_POS_INF, F32_NEG_INF, F32_QNAN, F32_SNAN, F32_NEG_NAN)
    normal = [random_triangle(rng, 12, 0.5, 2.0) for _ in range(40)]
    targets = []
    degenerate = []
    for _ in range(12):
        p = random_point(rng, 12)
        degenerate.append(triangle_from_points(p, p, p))
        targets.append((degenerate[-1], p))
    for _ in range(12):
        a = [float(rng.randint(-12, 12)) for _ in range(3)]
        b = [float(rng.randint(-12, 12)) for _ in range(3)]
        m = [(a[k] + b[k]) / 2 for k in range(3)]
        degenerate.append(triangle_from_points(a, b, m))
        targets.append((degenerate[-1], [(a[k] * 3 + b[k]) / 4 for k in range(3)]))
    for _ in range(8):
        a = random_point(rng, 12)
        b = random_point(rng, 12)
        degenerate.append(triangle_from_points(a, a, b))
        targets.append((degenerate[-1], [(a[k] + b[k]) / 2 for k in range(3)]))
    nonfinite = []
    for position in range(9):
        for special in rng.sample(specials, 2):
            base = random_triangle(rng, 12, 0.5, 2.0)
            broken = list(base)
            broken[position] = special
            nonfinite.append(tuple(broken))
            targets.append((nonfinite[-1], point_in(base, rng)))
    scene = normal + degenerate + nonfinite
    rng.shuffle(scene)
    root, _ = case.build(scene, 4)

    huge = [
        (0xFF7FFFFF, 0xFF7FFFFF, f32(5.0), F32_MAX, 0xFF7FFFFF, f32(5.0), F32_ZERO, F32_MAX, f32(5.0)),
        (F32_MAX, F32_MAX, f32(-5.0), 0xFF7FFFFF, F32_MAX, f32(-5.0), F32_MAX, 0xFF7FFFFF, f32(-5.0)),
        (F32_MIN_SUB, F32_ZERO, f32(2.0), F32_ZERO, F32_MIN_SUB, f32(2.0), 0x80000001, 0x80000001,
         f32(2.0)),
        (0x00800000, 0x00000000, f32(-2.0), 0x00000000, 0x00800000, f32(-2.0), 0x80800000,
         0x80800000, f32(-2.0)),
    ]
    extreme_root, _ = case.build(huge, 4)

    for _, target in targets:
        for _ in range(3):
            case.rays.aimed(random_point(rng, 16), target, root)
    for triangle in normal[:20]:
        case.rays.aimed(random_point(rng, 16), point_in(triangle, rng), root)
    for _ in range(30):
        origin = [rng.uniform(-1e30, 1e30), rng.uniform(-1e30, 1e30), 0.0]
        direction = [rng.uniform(-1, 1), rng.uniform(-1, 1), rng.choice((1.0, -1.0))]
        case.rays.add(origin, direction, root=extreme_root)
    for _ in range(10):
        case.rays.add((F32_ZERO, F32_ZERO, F32_ZERO),
                      (rng.choice((F32_MIN_SUB, 0x80000001, F32_ZERO)), F32_ZERO,
                       rng.choice((F32_ONE, 0xBF800000))), root=extreme_root)
    case.rays.shuffle()
    return case


def case_root_kinds():
    case = Case("root_kinds", 107, note="Empty and leaf roots; nodes with mixed children")
    rng = case.rng

    def hit_triangle(offset):
        return triangle_from_points((offset - 1, -1, 4), (offset + 1, -1, 4), (offset, 1, 4))

    def miss_triangle(offset):
        return triangle_from_points((offset - 1, 50, 4), (offset + 1, 50, 4), (offset, 52, 4))

    def at(offset):
        return (f32(offset + rng.uniform(-0.2, 0.2)), f32(rng.uniform(-0.5, 0.0)), F32_ZERO)

    up = (F32_ZERO, F32_ZERO, F32_ONE)

    for ref in (0x00000000, 0xFFFFFFFC, 0x12345670, 0x00010080):
        for _ in range(3):
            ray = case.rays.add(at(0), up, root=ref)
            case.expect(ray, BOTH, occluded=0, error=model.ERR_NONE)

    # Leaf roots of every count, the hit last or nowhere
    for count in range(1, 9):
        last_hit = [miss_triangle(0)] * (count - 1) + [hit_triangle(0)]
        all_miss = [miss_triangle(0)] * count
        for triangles in (last_hit, all_miss):
            ref = case.leaf(triangles)
            for _ in range(2):
                case.rays.add(at(0), up, root=ref)

    # Leaf ending exactly at a page end
    case.fresh_page()
    address = case.image.next + PAGE_BYTES - 2 * TRIANGLE_BYTES
    page_end = case.leaf_at(address, [miss_triangle(0), hit_triangle(0)])
    case.image.next = address + 2 * TRIANGLE_BYTES
    for _ in range(3):
        ray = case.rays.add(at(0), up, root=page_end)
        case.expect(ray, BOTH, occluded=1, triangle=address + TRIANGLE_BYTES)

    # Node mixing leaves, a node and empty children, in every position
    for rotation in range(4):
        inner = case.node([0x5A5A5A58, case.leaf([miss_triangle(10), hit_triangle(10)]),
                           0xFFFFFFF0, case.node([case.leaf([hit_triangle(20)]), 0, 0, 0])])
        children = [case.leaf([miss_triangle(0), hit_triangle(0)]), inner,
                    rng.getrandbits(30) << 2, case.leaf([hit_triangle(30), miss_triangle(30)])]
        children = children[rotation:] + children[:rotation]
        inner_box = ((f32(5.0), f32(-2.0), f32(3.0)), (f32(25.0), f32(2.0), f32(5.0)))
        entries = [(*inner_box, c) if c == inner else (WIDE_LOWER, WIDE_UPPER, c)
                   for c in children]
        root = case.image.place_node(entries)
        for offset in (0, 10, 20, 30, 40):
            case.rays.add(at(offset), up, root=root)
        case.rays.add(at(0), (F32_ZERO, F32_ZERO, 0xBF800000), root=root)

    # Nodes with only empty children, and with every box missed
    empty_node = case.node([0, 0xABCDEF00, 0x7FFFFFFC, 0x00000100])
    missed = case.image.place_node([(AWAY_LOWER, AWAY_UPPER, case.leaf([hit_triangle(0)]))] * 4)
    nan_box = (F32_QNAN, F32_ZERO, F32_ZERO)
    nan_node = case.image.place_node([(nan_box, WIDE_UPPER, case.leaf([hit_triangle(0)])),
                                      (WIDE_LOWER, (F32_ZERO, F32_SNAN, F32_ONE),
                                       case.leaf([hit_triangle(0)])),
                                      ((F32_NEG_INF,) * 3, (F32_POS_INF,) * 3,
                                       case.leaf([miss_triangle(0)])),
                                      ((F32_NEG_INF, F32_NEG_INF, F32_POS_INF), (F32_POS_INF,) * 3,
                                       case.leaf([hit_triangle(0)]))])
    case.unbounded.update((missed, nan_node))
    for root in (empty_node, missed, nan_node):
        for _ in range(3):
            case.rays.add(at(0), up, root=root)
    case.rays.shuffle()
    return case


def chain(case, depth, final_hits, extra_pattern):
    """Chain of nodes, each pushing a record of 1 to 3 leaves whose
    triangles the ray misses. The deepest node leads to a final leaf."""
    miss = triangle_from_points((-1, 50, 4), (1, 50, 4), (0, 52, 4))
    hit = triangle_from_points((-1, -1, 4), (1, -1, 4), (0, 1, 4))
    refs = []
    below = case.leaf([miss, hit] if final_hits else [miss])
    for level in reversed(range(depth)):
        extra = extra_pattern[level % len(extra_pattern)]
        positions = sorted(case.rng.sample(range(4), 1 + extra))
        placed = [case.rng.getrandbits(30) << 2 for _ in range(4)]
        placed[positions[0]] = below
        for slot in positions[1:]:
            placed[slot] = case.leaf([miss])
        below = case.node(placed)
        refs.append(below)
    refs.reverse()
    return refs


def case_stack_limit():
    case = Case("stack_limit", 108, note="Chains of nodes at and past the stack limit of each size")
    up = (F32_ZERO, F32_ZERO, F32_ONE)
    for final_hits in (True, False):
        for pattern in ((3,), (1, 2, 3)):
            refs = chain(case, 17, final_hits, pattern)
            for depth in (3, 4, 5, 15, 16, 17):
                root = refs[17 - depth]
                ray = case.rays.add((f32(case.rng.uniform(-0.3, 0.3)), f32(-0.5), F32_ZERO), up,
                                    root=root)
                for size, limit in (("full", 16), ("small", 4)):
                    if depth > limit:
                        case.expect(ray, (size,), occluded=0, error=model.ERR_STACK)
                    else:
                        case.expect(ray, (size,), occluded=int(final_hits), error=model.ERR_NONE)
    return case


def cycle_scene(case):
    """Roots of a self loop, a two-node cycle, a cycle through a pushed
    record, and chains of 36 and 37 nodes before a hitting leaf."""
    hit = triangle_from_points((-1, -1, 4), (1, -1, 4), (0, 1, 4))
    miss = triangle_from_points((-1, 50, 4), (1, 50, 4), (0, 52, 4))

    self_loop = case.image.allocate(NODE_BYTES, NODE_BYTES)
    case.image.write_node(self_loop, [(WIDE_LOWER, WIDE_UPPER, node_ref(self_loop)),
                                      (WIDE_LOWER, WIDE_UPPER, 0x0BADF00C),
                                      (AWAY_LOWER, AWAY_UPPER, case.leaf([hit])),
                                      (WIDE_LOWER, WIDE_UPPER, 0)])

    first = case.image.allocate(NODE_BYTES, NODE_BYTES)
    second = case.image.allocate(NODE_BYTES, NODE_BYTES)
    case.image.write_node(first, [(WIDE_LOWER, WIDE_UPPER, 0),
                                  (WIDE_LOWER, WIDE_UPPER, node_ref(second)),
                                  (WIDE_LOWER, WIDE_UPPER, 0), (WIDE_LOWER, WIDE_UPPER, 0)])
    case.image.write_node(second, [(AWAY_LOWER, AWAY_UPPER, case.leaf([hit])),
                                   (WIDE_LOWER, WIDE_UPPER, 0), (WIDE_LOWER, WIDE_UPPER, 0),
                                   (WIDE_LOWER, WIDE_UPPER, node_ref(first))])

    through_stack = case.image.allocate(NODE_BYTES, NODE_BYTES)
    case.image.write_node(through_stack, [(WIDE_LOWER, WIDE_UPPER, case.leaf([miss, miss])),
                                          (WIDE_LOWER, WIDE_UPPER, node_ref(through_stack)),
                                          (WIDE_LOWER, WIDE_UPPER, 0),
                                          (WIDE_LOWER, WIDE_UPPER, 0)])

    chains = {}
    for length in (35, 36, 37):
        below = case.leaf([hit])
        for _ in range(length):
            below = case.node([0, below, 0, 0])
        chains[length] = below
    return {"self_loop": node_ref(self_loop), "two_cycle": node_ref(first),
            "through_stack": node_ref(through_stack), "chains": chains,
            "hit_leaf": case.leaf([hit]), "miss_node": case.node([0, 0, case.leaf([miss]), 0])}


def case_step_limit():
    case = Case("step_limit", 109, step_limit=37, note="Cycles ending at a step limit of 37")
    roots = cycle_scene(case)
    up = (F32_ZERO, F32_ZERO, F32_ONE)
    for name in ("self_loop", "two_cycle", "through_stack"):
        for _ in range(3):
            ray = case.rays.add((f32(case.rng.uniform(-0.3, 0.3)), f32(-0.5), F32_ZERO), up,
                                root=roots[name])
            case.expect(ray, BOTH, occluded=0, error=model.ERR_STEP_LIMIT)
    for length, error in ((35, model.ERR_NONE), (36, model.ERR_NONE), (37, model.ERR_STEP_LIMIT)):
        for _ in range(2):
            ray = case.rays.add((f32(case.rng.uniform(-0.3, 0.3)), f32(-0.5), F32_ZERO), up,
                                root=roots["chains"][length])
            case.expect(ray, BOTH, occluded=int(error == model.ERR_NONE), error=error)
    down = (F32_ZERO, F32_ZERO, 0xBF800000)
    case.rays.add((F32_ZERO, f32(-0.5), F32_ZERO), down, root=roots["hit_leaf"])
    case.rays.add((F32_ZERO, f32(-0.5), F32_ZERO), up, root=roots["miss_node"])
    case.rays.shuffle()
    return case


def case_step_limit_zero():
    case = Case("step_limit_zero", 110, step_limit=0,
                note="A step limit of 0, which acts as 1")
    roots = cycle_scene(case)
    up = (F32_ZERO, F32_ZERO, F32_ONE)
    for name in ("self_loop", "two_cycle", "through_stack", "miss_node"):
        for _ in range(2):
            ray = case.rays.add((f32(case.rng.uniform(-0.3, 0.3)), f32(-0.5), F32_ZERO), up,
                                root=roots[name])
            case.expect(ray, BOTH, occluded=0, error=model.ERR_STEP_LIMIT)
    for _ in range(3):
        ray = case.rays.add((f32(case.rng.uniform(-0.3, 0.3)), f32(-0.5), F32_ZERO), up,
                            root=roots["hit_leaf"])
        case.expect(ray, BOTH, occluded=1, error=model.ERR_NONE)
    miss_root = case.image.place_node([(AWAY_LOWER, AWAY_UPPER, roots["hit_leaf"])] * 4)
    case.unbounded.add(miss_root)
    ray = case.rays.add((F32_ZERO, F32_ZERO, F32_ZERO), up, root=miss_root)
    case.expect(ray, BOTH, occluded=0, error=model.ERR_NONE)
    case.rays.shuffle()
    return case


def case_error_order():
    case = Case("error_order", 126, step_limit=18,
                note="Steps that meet two or three of the stack, reference and step checks")
    miss = triangle_from_points((-1, 50, 4), (1, 50, 4), (0, 52, 4))
    bad = 0x00010003
    up = (F32_ZERO, F32_ZERO, F32_ONE)

    def chain_to(final_children, plain, pushing):
        below = case.node(final_children)
        for _ in range(pushing):
            below = case.node([below, case.leaf([miss]), 0, 0])
        for _ in range(plain):
            below = case.node([0, below, 0, 0])
        return below

    # (root, full outcome, small outcome)
    scenarios = [
        (chain_to([bad, case.leaf([miss]), 0, 0], 0, 16), model.ERR_STACK, model.ERR_STACK),
        (chain_to([bad, case.leaf([miss]), 0, 0], 0, 4), model.ERR_REFERENCE, model.ERR_STACK),
        (chain_to([0, 0, bad, 0], 17, 0), model.ERR_REFERENCE, model.ERR_REFERENCE),
        (chain_to([case.leaf([miss]), case.leaf([miss]), 0, 0], 1, 16), model.ERR_STACK,
         model.ERR_STACK),
        (chain_to([case.leaf([miss]), case.leaf([miss]), 0, 0], 13, 4), model.ERR_STEP_LIMIT,
         model.ERR_STACK),
        (chain_to([case.leaf([miss]), bad, 0, 0], 16, 0), model.ERR_REFERENCE,
         model.ERR_REFERENCE),
    ]
    for root, full, small in scenarios:
        for _ in range(2):
            ray = case.rays.add((f32(case.rng.uniform(-0.3, 0.3)), f32(-0.5), F32_ZERO), up,
                                root=root)
            case.expect(ray, ("full",), occluded=0, error=full)
            case.expect(ray, ("small",), occluded=0, error=small)
    return case


def fault_tree(case, rng):
    """A node over four leaves of small triangles near the origin, the root
    of one fault scenario. Returns the root, the leaves and their triangles."""
    leaves = []
    entries = []
    for _ in range(4):
        triangles = [random_triangle(rng, 3, 0.5, 1.5) for _ in range(4)]
        ref = case.leaf(triangles)
        leaves.append((ref, triangles))
        entries.append(entry_of(triangles, ref))
    root = case.image.place_node(entries)
    return root, leaves


def case_errors():
    case = Case("errors", 111, step_limit=200, note="Every error kind among ordinary traffic")
    rng = case.rng
    rays = case.rays
    scene = [random_triangle(rng, 10, 0.5, 3.0) for _ in range(80)]
    traffic_root, _ = case.build(scene, 4)

    def traffic(count):
        for _ in range(count):
            rays.aimed(random_point(rng, 14), point_in(rng.choice(scene), rng), traffic_root,
                       tmax=rng.choice((F32_POS_INF, F32_ONE, f32(0.9))))

    def base_ray(root):
        return rays.aimed(random_point(rng, 14), point_in(rng.choice(scene), rng), root)

    traffic(60)

    # Invalid rays
    for field in range(8):
        for special in (F32_QNAN, F32_SNAN, F32_NEG_NAN):
            ray = base_ray(traffic_root)
            words = list(ray.origin) + list(ray.dir) + [ray.tmin, ray.tmax]
            words[field] = special
            rays.rays[-1] = model.Ray(ray.tag, tuple(words[0:3]), tuple(words[3:6]),
                                      words[6], words[7], ray.root)
            case.expect(rays.rays[-1], BOTH, error=model.ERR_INVALID)
    for field in range(6):
        for special in (F32_POS_INF, F32_NEG_INF):
            ray = base_ray(traffic_root)
            words = list(ray.origin) + list(ray.dir)
            words[field] = special
            rays.rays[-1] = ray._replace(origin=tuple(words[0:3]), dir=tuple(words[3:6]))
            case.expect(rays.rays[-1], BOTH, error=model.ERR_INVALID)
    for signs in range(8):
        direction = tuple(F32_NEG_ZERO if signs >> a & 1 else F32_ZERO for a in range(3))
        ray = rays.add(random_point(rng, 4), direction, root=traffic_root)
        case.expect(ray, BOTH, error=model.ERR_INVALID)
    ray = rays.add(random_point(rng, 4), (F32_ZERO, F32_ZERO, F32_ZERO), f32(2.0), F32_ONE, 0x3)
    case.expect(ray, BOTH, error=model.ERR_INVALID)
    ray = rays.add(random_point(rng, 4), (F32_MIN_SUB, F32_ZERO, F32_NEG_ZERO), root=traffic_root)
    case.expect(ray, BOTH, error=model.ERR_NONE)

    # Empty intervals, and equal ends that are not empty
    for tmin, tmax, empty in ((F32_ONE, f32(0.5), True), (F32_POS_INF, F32_ONE, True),
                              (F32_ONE, F32_NEG_INF, True), (f32(-1.0), f32(-2.0), True),
                              (F32_ZERO, F32_NEG_ZERO, False), (F32_NEG_ZERO, F32_ZERO, False),
                              (F32_POS_INF, F32_POS_INF, False), (F32_NEG_INF, F32_NEG_INF, False),
                              (F32_NEG_INF, F32_POS_INF, False)):
        for root in (traffic_root, 0x3):
            ray = base_ray(root)
            rays.rays[-1] = ray._replace(tmin=tmin, tmax=tmax)
            if empty:
                case.expect(rays.rays[-1], BOTH, occluded=0, error=model.ERR_NONE)
            elif root == 0x3:
                case.expect(rays.rays[-1], BOTH, error=model.ERR_REFERENCE)

    # Reference errors at the root
    case.fresh_page()
    page = case.image.next
    crossing = case.leaf_at(page + PAGE_BYTES - TRIANGLE_BYTES, [scene[0]])
    case.image.write_leaf(page + PAGE_BYTES, [scene[1]])
    case.image.next = page + PAGE_BYTES + TRIANGLE_BYTES
    six = case.leaf(scene[2:8])
    bad_roots = [0x00010003, 0xFFFFFFFF, crossing & ~0x3C | (2 << 2),
                 ref_address(six) | 2, ref_address(six) | (9 << 2) | 2,
                 ref_address(six) | (15 << 2) | 2]
    bad_roots += [node_ref(traffic_root) | (1 << bit) for bit in range(2, 7)]
    for ref in bad_roots:
        for _ in range(2):
            ray = base_ray(ref)
            case.expect(ray, BOTH, occluded=0, error=model.ERR_REFERENCE)
    for _ in range(2):
        ray = base_ray(six)
        case.expect(ray, ("small",), occluded=0, error=model.ERR_REFERENCE)

    # Reference errors below the root, fetched next or popped later
    for bad in bad_roots:
        first = case.node([bad, case.leaf([scene[9]]), 0, 0])
        popped = case.node([(AWAY_LOWER, AWAY_UPPER, case.leaf([scene[9]])),
                            case.leaf([triangle_from_points((0, 90, 0), (1, 90, 0), (0, 91, 0))]),
                            0, bad])
        unvisited = case.node([(AWAY_LOWER, AWAY_UPPER, bad), 0, 0,
                               case.leaf([triangle_from_points((0, 90, 0), (1, 90, 0), (0, 91, 0))])])
        for root, error in ((first, model.ERR_REFERENCE), (popped, model.ERR_REFERENCE),
                            (unvisited, model.ERR_NONE)):
            ray = rays.add(random_point(rng, 4), random_direction(rng), root=root)
            case.expect(ray, BOTH, occluded=0, error=error)

    # Memory faults on nodes and leaves
    def scenario(kind, target, beat):
        """A fault tree with one fault on its root node or on its leaf 1."""
        root, leaves = fault_tree(case, rng)
        address = ref_address(root if target == "node" else leaves[1][0])
        if kind == "rlast_early":
            case.faults.rlast_early[address] = beat
        elif kind == "rlast_missing":
            case.faults.rlast_missing.add(address)
        else:
            case.faults.resp[address + 32 * beat] = kind
        for _ in range(3 if target == "node" else 4):
            ref, triangles = rng.choice(leaves)
            rays.aimed(random_point(rng, 8), point_in(rng.choice(triangles), rng), root)
        rays.add(random_point(rng, 8), random_direction(rng), root=root, tmax=f32(0.01))

    for child in range(4):
        scenario(("slverr", "decerr")[child % 2], "node", child)
    for beat in (0, 1, 4, 7):
        scenario(("decerr", "slverr")[beat % 2], "leaf", beat)
    for beats in (1, 2, 3):
        scenario("rlast_early", "node", beats)
    for beats in (1, 3, 6):
        scenario("rlast_early", "leaf", beats)
    scenario("rlast_missing", "node", None)
    scenario("rlast_missing", "leaf", None)

    # A faulty node below the root, met by some rays only
    inner_root, inner_leaves = fault_tree(case, rng)
    case.faults.resp[ref_address(inner_root) + 64] = "decerr"
    outer = case.node([entry_of([t for _, ts in inner_leaves for t in ts], inner_root),
                       entry_of(scene[10:12], case.leaf(scene[10:12])), 0, 0])
    for _ in range(6):
        rays.add(random_point(rng, 8), random_direction(rng), root=outer)

    # Stack and step limit errors
    refs = chain(case, 17, True, (2,))
    roots = cycle_scene(case)
    up = (F32_ZERO, F32_ZERO, F32_ONE)
    for _ in range(3):
        ray = rays.add((F32_ZERO, f32(-0.5), F32_ZERO), up, root=refs[0])
        case.expect(ray, BOTH, error=model.ERR_STACK)
        ray = rays.add((F32_ZERO, f32(-0.5), F32_ZERO), up, root=roots["self_loop"])
        case.expect(ray, BOTH, error=model.ERR_STEP_LIMIT)

    # Invalid rays with an empty root and with a leaf root
    for root in (0x00000000, 0xC0FFEE00, six, roots["hit_leaf"]):
        for _ in range(2):
            ray = rays.add((F32_ZERO, f32(-0.5), F32_QNAN), up, root=root)
            case.expect(ray, BOTH, error=model.ERR_INVALID)
            ray = rays.add((F32_ZERO, f32(-0.5), F32_ZERO), (F32_NEG_ZERO, F32_ZERO, F32_ZERO),
                           root=root)
            case.expect(ray, BOTH, error=model.ERR_INVALID)

    # Two error beats of one node burst, back to back
    for first in (1, 2):
        root, leaves = fault_tree(case, rng)
        case.faults.resp[ref_address(root) + 32 * first] = "slverr"
        case.faults.resp[ref_address(root) + 32 * (first + 1)] = "decerr"
        for _ in range(3):
            ref, triangles = rng.choice(leaves)
            ray = rays.aimed(random_point(rng, 8), point_in(rng.choice(triangles), rng), root)
            case.expect(ray, BOTH, error=model.ERR_MEMORY)

    # RLAST faults on later beats of a burst whose triangle 0 already hit
    for fault in ("rlast_missing", "rlast_early"):
        triangles = long_leaf_triangles(rng, 4, 0)
        ref = case.leaf(triangles)
        if fault == "rlast_missing":
            case.faults.rlast_missing.add(ref_address(ref))
        else:
            case.faults.rlast_early[ref_address(ref)] = 6
        for root in (ref, case.node([0, 0, ref, 0])):
            for _ in range(2):
                origin = (f32(rng.uniform(-0.5, 0.5)), f32(rng.uniform(-0.5, 0.5)), F32_ZERO)
                ray = rays.add(origin, up, root=root)
                case.expect(ray, BOTH, occluded=1, error=model.ERR_NONE,
                            triangle=ref_address(ref))

    traffic(40)
    rays.shuffle()
    return case


def case_rr01():
    case = Case("rr01", 112, note="One-triangle leaves, for second beats of several IDs back to back")
    rng = case.rng
    leaves = []
    for _ in range(48):
        triangle = random_triangle(rng, 4, 0.5, 2.0)
        leaves.append((case.leaf([triangle]), triangle))
    nodes = []
    for k in range(0, 48, 4):
        group = leaves[k:k + 4]
        nodes.append((case.image.place_node([entry_of([t], ref) for ref, t in group]), group))
    for _ in range(96):
        ref, triangle = rng.choice(leaves)
        if rng.random() < 0.6:
            case.rays.aimed(random_point(rng, 8), point_in(triangle, rng), ref)
        else:
            case.rays.add(random_point(rng, 8), random_direction(rng), root=ref)
    for _ in range(32):
        root, group = rng.choice(nodes)
        case.rays.aimed(random_point(rng, 8), point_in(rng.choice(group)[1], rng), root)
    return case


def long_leaf_triangles(rng, count, hit_index):
    """A leaf of count triangles across the +z ray at x, y in [-0.5, 0.5],
    of which only triangle hit_index meets it."""
    triangles = []
    for index in range(count):
        z = float(index + 2)
        if index == hit_index:
            triangles.append(triangle_from_points((-2, -2, z), (2, -2, z), (0, 2, z)))
        else:
            x = rng.choice((-1, 1)) * rng.uniform(4, 8)
            triangles.append(triangle_from_points((x - 1, -1, z), (x + 1, -1, z), (x, 1, z)))
    return triangles


def case_rr03(size, max_leaf):
    case = Case(f"rr03_{size}", 113 + max_leaf, sizes=(size,),
                note="Error beats before and after a hitting triangle of one burst")
    rng = case.rng
    last = 2 * max_leaf - 1
    up = (F32_ZERO, F32_ZERO, F32_ONE)
    # (hitting triangle, error beat, outcome): the earlier of the two in the burst wins
    scenarios = [
        (0, 2, "hit"), (0, last, "hit"), (0, 3, "hit"),
        (max_leaf - 1, last - 1, "error"), (max_leaf - 1, last - 2, "error"),
        (max_leaf - 1, 0, "error"), (max_leaf - 1, last, "error"),
        (1, 1, "error"), (1, 4, "hit"), (max_leaf // 2, max_leaf + 1, "error"),
        (max_leaf // 2, max_leaf + 2, "hit"), (None, last, "error"), (None, 0, "error"),
    ]
    for number, (hit_index, error_beat, outcome) in enumerate(scenarios):
        triangles = long_leaf_triangles(rng, max_leaf, hit_index)
        ref = case.leaf(triangles)
        address = ref_address(ref)
        case.faults.resp[address + 32 * error_beat] = ("slverr", "decerr")[number % 2]
        for root in (ref, case.node([0, ref, 0, 0])):
            for _ in range(2):
                origin = (f32(rng.uniform(-0.5, 0.5)), f32(rng.uniform(-0.5, 0.5)), F32_ZERO)
                ray = case.rays.add(origin, up, root=root)
                if outcome == "hit":
                    case.expect(ray, (size,), occluded=1, error=model.ERR_NONE,
                                triangle=address + TRIANGLE_BYTES * hit_index)
                else:
                    case.expect(ray, (size,), occluded=0, error=model.ERR_MEMORY)
    case.rays.shuffle()
    return case


def case_long_leaf(size, max_leaf):
    case = Case(f"long_leaf_{size}", 120 + max_leaf, sizes=(size,),
                note="Hits in the middle of the longest leaf, each followed by another ray")
    rng = case.rng
    up = (F32_ZERO, F32_ZERO, F32_ONE)
    middle = max_leaf // 2
    hit_refs = [case.leaf(long_leaf_triangles(rng, max_leaf, middle)) for _ in range(6)]
    miss_refs = [case.leaf(long_leaf_triangles(rng, max_leaf, None)) for _ in range(3)]
    for _ in range(40):
        ref = rng.choice(hit_refs)
        origin = (f32(rng.uniform(-0.5, 0.5)), f32(rng.uniform(-0.5, 0.5)), F32_ZERO)
        ray = case.rays.add(origin, up, root=ref)
        case.expect(ray, (size,), occluded=1, triangle=ref_address(ref) + TRIANGLE_BYTES * middle)
        follow = rng.choice(miss_refs + hit_refs)
        case.rays.add(origin, up, root=follow)
    return case


def case_repeated_tags():
    case = Case("repeated_tags", 125, note="Five tags shared by rays of different outcomes")
    rng = case.rng
    triangles = [random_triangle(rng, 10, 0.5, 3.0) for _ in range(60)]
    root, _ = case.build(triangles, 4)
    tags = [0x0000, 0xFFFF, 0x1234, 0x8001, 0x00FF]
    for index in range(150):
        tag = tags[index % len(tags)]
        kind = rng.random()
        if kind < 0.1:
            case.rays.add(random_point(rng, 12), (F32_ZERO, F32_ZERO, F32_ZERO), root=root, tag=tag)
        elif kind < 0.15:
            case.rays.add(random_point(rng, 12), random_direction(rng), root=0x7, tag=tag)
        elif kind < 0.6:
            target = point_in(rng.choice(triangles), rng)
            origin = random_point(rng, 14)
            case.rays.add(origin, [target[a] - origin[a] for a in range(3)], root=root, tag=tag)
        else:
            case.rays.add(random_point(rng, 14), random_direction(rng), root=root, tag=tag,
                          tmax=f32(rng.uniform(0.1, 5.0)))
    return case


def random_ray(case, root, triangles, extent):
    rng = case.rng
    kind = rng.random()
    tmin = rng.choice((F32_ZERO, F32_ZERO, F32_NEG_ZERO, F32_NEG_INF, f32(rng.uniform(0, 1))))
    tmax = rng.choice((F32_POS_INF, F32_ONE, f32(rng.uniform(0, 3)), f32(rng.uniform(0, 100))))
    origin = random_point(rng, extent)
    if kind < 0.03:
        return case.rays.add(origin, (F32_ZERO, F32_NEG_ZERO, F32_ZERO), tmin, tmax, root)
    if kind < 0.06:
        return case.rays.add(origin, random_direction(rng), tmax, tmin, root)
    if kind < 0.08:
        direction = list(bits3(random_direction(rng)))
        direction[rng.randrange(3)] = rng.choice((F32_QNAN, F32_POS_INF))
        return case.rays.add(origin, tuple(direction), tmin, tmax, root)
    if kind < 0.55:
        target = point_in(rng.choice(triangles), rng, edge=rng.random() < 0.2)
        return case.rays.aimed(origin, target, root, tmin, tmax)
    return case.rays.add(origin, random_direction(rng), tmin, tmax, root)


def case_random(seed):
    max_leaf = {1: 4, 2: 3, 3: 8}[seed]
    case = Case(f"random_seed{seed}", seed, note=f"Random scene and rays, leaves of up to {max_leaf}")
    rng = case.rng
    triangles = []
    for _ in range(150):
        if rng.random() < 0.15:
            triangles.append(thin_triangle(rng, 12))
        else:
            triangles.append(random_triangle(rng, 12, 0.2, rng.choice((1.0, 3.0, 6.0))))
    root, builder = case.build(triangles, max_leaf)
    if seed > 1:
        # Faults on leaves and on nodes at depth 2 or more, so most rays still end normally
        deep = [a for a in builder.nodes if builder.depth[node_ref(a)] >= 2]
        for _ in range(3):
            ref, group = rng.choice(builder.leaves)
            beat = rng.randrange(2 * len(group))
            case.faults.resp[ref_address(ref) + 32 * beat] = rng.choice(("slverr", "decerr"))
        if seed == 2:
            case.faults.resp[rng.choice(deep) + 32 * rng.randrange(4)] = "slverr"
        else:
            case.faults.rlast_missing.add(rng.choice(deep))
        ref, group = rng.choice([leaf for leaf in builder.leaves if len(leaf[1]) > 1])
        case.faults.rlast_early[ref_address(ref)] = rng.randrange(1, 2 * len(group))
        case.faults.rlast_missing.add(ref_address(rng.choice(builder.leaves)[0]))
    for _ in range(200):
        random_ray(case, root, triangles, 16)
    return case


def case_stream():
    case = Case("stream", 130, sizes=("full",),
                note="At least 10,000 triangles and a backlog of rays for the R channel")
    rng = case.rng
    triangles = [random_triangle(rng, 60, 0.5, 2.0) for _ in range(12000)]
    root, _ = case.build(triangles, 8)
    for _ in range(240):
        origin = random_point(rng, 70)
        if rng.random() < 0.3:
            case.rays.aimed(origin, point_in(rng.choice(triangles), rng), root)
        else:
            target = random_point(rng, 60)
            case.rays.aimed(origin, target, root, tmax=f32(rng.uniform(0.3, 1.0)))
    return case


# Cases written at build time only, because of their size
LARGE = ("stream",)

CASES = {
    "closed_mesh":     case_closed_mesh,
    "open_random":     case_open_random,
    "thin_triangles":  case_thin_triangles,
    "axis_rays":       case_axis_rays,
    "tmin_tmax":       case_tmin_tmax,
    "degenerate":      case_degenerate,
    "root_kinds":      case_root_kinds,
    "stack_limit":     case_stack_limit,
    "step_limit":      case_step_limit,
    "step_limit_zero": case_step_limit_zero,
    "errors":          case_errors,
    "error_order":     case_error_order,
    "rr01":            case_rr01,
    "rr03_full":       lambda: case_rr03("full", 8),
    "rr03_small":      lambda: case_rr03("small", 4),
    "long_leaf_full":  lambda: case_long_leaf("full", 8),
    "long_leaf_small": lambda: case_long_leaf("small", 4),
    "repeated_tags":   case_repeated_tags,
    "random_seed1":    lambda: case_random(1),
    "random_seed2":    lambda: case_random(2),
    "random_seed3":    lambda: case_random(3),
    "stream":          case_stream,
}


# ============================================================================
# Self-check
# ============================================================================

def triangle_box(vertices):
    """Bounds in double, or None when a coordinate is not finite."""
    coords = [value(w) for v in vertices for w in v]
    if not all(math.isfinite(c) for c in coords):
        return None
    return ([min(coords[a::3]) for a in range(3)], [max(coords[a::3]) for a in range(3)])


def near_segment(ray, box):
    """Double-precision slab test of the ray's segment against a triangle's
    box widened by 2^-10 of its distance from the origin, and the interval by
    the same share. The exact test can only pass a triangle within a few
    units in the last place of the segment, far inside this margin."""
    if box is None:
        return True
    origin = [value(w) for w in ray.origin]
    direction = [value(w) for w in ray.dir]
    tmin, tmax = value(ray.tmin), value(ray.tmax)
    lower, upper = box
    reach = max(max(abs(lower[a] - origin[a]), abs(upper[a] - origin[a])) for a in range(3))
    pad = reach * 2.0 ** -10 + 1e-300
    length = max(abs(c) for c in direction)
    slack = pad / length if length else math.inf
    first = tmin - abs(tmin) * 2.0 ** -10 - slack
    last = tmax + abs(tmax) * 2.0 ** -10 + slack
    for a in range(3):
        low = lower[a] - pad
        high = upper[a] + pad
        if direction[a] == 0:
            if not low <= origin[a] <= high:
                return False
            continue
        t0 = (low - origin[a]) / direction[a]
        t1 = (high - origin[a]) / direction[a]
        if t0 > t1:
            t0, t1 = t1, t0
        first = max(first, t0)
        last = min(last, t1)
        if first > last:
            return False
    return True


def counts_consistent(outcome, faults):
    """Beat and test counts of a ray that met no memory fault follow from its fetches."""
    beats = 0
    for ref in outcome.fetches:
        address = ref_address(ref)
        count = 4 if ref & 3 == 1 else 2 * ((ref >> 2) & 0xF)
        if address in faults.rlast_early or address in faults.rlast_missing:
            return True
        if any(address + 32 * beat in faults.resp for beat in range(count)):
            return True
        beats += count
    return (outcome.beats == beats
            and outcome.boxes_tested == 4 * outcome.node_fetches
            and outcome.boxes_hit <= outcome.boxes_tested
            and outcome.tris_hit == outcome.occluded
            and outcome.beats_dropped < beats + (outcome.beats == 0))


class Recursive:
    """Depth-first traversal written as recursion, with the stack depth
    derived from the path, to cross-check the model's explicit stack. A
    record is non-empty while a node on the path has hit children left
    after the branch being visited."""

    def __init__(self, ray, memory, faults, size, step_limit):
        self.ray = ray
        self.arith_ray = model.rt_arith.Ray(ray.origin, ray.dir, ray.tmin, ray.tmax)
        self.memory = memory
        self.faults = faults
        self.size = size
        self.step_limit = max(step_limit, 1)
        self.out = model.Outcome(ray.tag)

    def run(self):
        ray = self.ray
        try:
            if model.invalid_ray(ray):
                self.out.error = model.ERR_INVALID
            elif not model.f32_greater(ray.tmin, ray.tmax) and ray.root & 3:
                self.visit(ray.root, 0)
        except model.Ended:
            pass
        return self.out

    def stop(self, error, beats_left=0):
        self.out.error = error
        self.out.beats_dropped += beats_left
        raise model.Ended

    def visit(self, ref, records):
        if not model.reference_ok(ref, self.size):
            self.stop(model.ERR_REFERENCE)
        if self.out.node_fetches + self.out.leaf_fetches == self.step_limit:
            self.stop(model.ERR_STEP_LIMIT)
        address = ref_address(ref)
        is_node = ref & 3 == 1
        expected = 4 if is_node else 2 * ((ref >> 2) & 0xF)
        sent, markers = self.faults.burst(address, expected)
        self.out.beats += sent
        beats = [model.read_beat(self.memory, address + 32 * b) for b in range(sent)]

        if is_node:
            self.out.node_fetches += 1
            hits = []
            for child, words in enumerate(beats):
                if markers[child]:
                    self.stop(model.ERR_MEMORY, sent - 1 - child)
                self.out.boxes_tested += 1
                if model.rt_arith.box_hit(self.arith_ray, words[0:3], words[3:6]) and words[6] & 3:
                    self.out.boxes_hit += 1
                    hits.append(words[6])
            if len(hits) > 1 and records == self.size.stack_records:
                self.stop(model.ERR_STACK)
            for index, child in enumerate(hits):
                self.visit(child, records + (index < len(hits) - 1))
            return

        self.out.leaf_fetches += 1
        for beat, words in enumerate(beats):
            if markers[beat]:
                self.stop(model.ERR_MEMORY, sent - 1 - beat)
            if beat % 2:
                first = beats[beat - 1]
                self.out.tris_tested += 1
                if model.rt_arith.tri_hit(self.arith_ray, first[0:3], first[3:6],
                                          (first[6], first[7], words[0])):
                    self.out.tris_hit += 1
                    self.out.occluded = 1
                    self.out.triangle = address + 64 * (beat // 2)
                    self.stop(model.ERR_NONE, sent - 1 - beat)


def self_check(rays, outcomes, memory, size, exhaustive, unbounded, sample=None):
    """(rays compared, disagreements) of the brute-force any-hit."""
    triangles = {}
    compared = 0
    wrong = []
    pairs = [(r, o) for r, o in zip(rays, outcomes)
             if o.error == model.ERR_NONE and r.root not in unbounded]
    if sample is not None:
        pairs = pairs[::max(1, len(pairs) // sample)]
    for ray, outcome in pairs:
        if ray.root not in triangles:
            found = model.reachable_triangles(ray.root, memory, size)
            triangles[ray.root] = [(a, v, triangle_box(v)) for a, v in found]
        candidates = [(a, v) for a, v, box in triangles[ray.root]
                      if exhaustive or near_segment(ray, box)]
        compared += 1
        if model.brute_force(ray, candidates) != bool(outcome.occluded):
            wrong.append(ray.tag)
        if outcome.occluded:
            reported = [v for a, v in candidates if a == outcome.triangle]
            if not reported or not model.brute_force(ray, [(outcome.triangle, reported[0])]):
                wrong.append(ray.tag)
    return compared, wrong


# ============================================================================
# Writing
# ============================================================================

def header(case, what):
    return [f"# {what}",
            f"# Generated by {GENERATOR} (case {case.name}, seed {case.seed}); do not edit.",
            f"# {case.note}"]


def write_case(case, folder, results):
    folder.mkdir(parents=True, exist_ok=True)
    for old in folder.glob("expected*.txt"):
        old.unlink()

    lines = header(case, "Memory image: address, then words 0 to 7 of each beat")
    for address in sorted(case.image.beats):
        words = " ".join(f"{w:08x}" for w in case.image.beats[address])
        lines.append(f"{address:08x} {words}")
    (folder / "mem.hex").write_text("\n".join(lines) + "\n")

    lines = header(case, "Memory faults") + case.faults.lines()
    (folder / "faults.txt").write_text("\n".join(lines) + "\n")

    lines = header(case, "Configuration")
    if case.step_limit is not None:
        lines.append(f"step_limit {case.step_limit}")
    lines.append(f"size {case.sizes[0] if len(case.sizes) == 1 else 'any'}")
    (folder / "config.txt").write_text("\n".join(lines) + "\n")

    lines = header(case, "tag origin_x origin_y origin_z dir_x dir_y dir_z tmin tmax root")
    for r in case.rays.rays:
        words = list(r.origin) + list(r.dir) + [r.tmin, r.tmax, r.root]
        lines.append(f"{r.tag:04x} " + " ".join(f"{w:08x}" for w in words))
    (folder / "rays.txt").write_text("\n".join(lines) + "\n")

    if case.scene:
        lines = header(case, "Triangles given to the BVH builder, v0 v1 v2 as x y z words")
        for root, triangles in case.scene:
            lines.append(f"# root {root:08x}")
            for t in triangles:
                lines.append(" ".join(f"{w:08x}" for w in t))
        (folder / "scene.txt").write_text("\n".join(lines) + "\n")

    columns = ("tag occluded error triangle node_fetches leaf_fetches boxes_tested "
               "boxes_hit tris_tested tris_hit beats beats_dropped")
    if len(results) == 1 or results["full"] == results["small"]:
        names = {case.sizes[0]: "expected.txt"}
    else:
        names = {size: f"expected_{size}.txt" for size in results}
    for size, name in names.items():
        lines = header(case, f"Expected responses at the {size} size: {columns}")
        lines += results[size]
        (folder / name).write_text("\n".join(lines) + "\n")
    return sorted(names.values())


def generate(name, out, exhaustive):
    """Build, run and write one case; return its summary."""
    start = time.time()
    case = CASES[name]()
    step_default = (1 << model.SIZES["full"].step_bits) - 1
    results = {}
    stats = {}
    problems = []
    for size_name in case.sizes:
        size = model.SIZES[size_name]
        step_limit = case.step_limit if case.step_limit is not None else step_default
        outcomes = [model.trace(r, case.image.beats, case.faults, size, step_limit)
                    for r in case.rays.rays]
        results[size_name] = [o.line() for o in outcomes]
        kinds = Counter("occluded" if o.occluded else model.ERROR_NAMES[o.error]
                        for o in outcomes)
        sample = 20 if name == "stream" and not exhaustive else None
        compared, wrong = self_check(case.rays.rays, outcomes, case.image.beats, size,
                                     exhaustive, case.unbounded, sample)
        if wrong:
            problems.append(f"{size_name}: brute force disagrees on tags "
                            + " ".join(f"{t:04x}" for t in wrong[:8]))
        by_tag = {}
        for ray, outcome in zip(case.rays.rays, outcomes):
            by_tag[id(ray)] = outcome
        for ray, sizes, occluded, error, triangle in case.checks:
            if size_name not in sizes:
                continue
            outcome = by_tag[id(ray)]
            if ((occluded is not None and outcome.occluded != occluded)
                    or (error is not None and outcome.error != error)
                    or (triangle is not None and outcome.triangle != triangle)):
                problems.append(f"{size_name}: tag {ray.tag:04x} gave {outcome.line()}, "
                                f"wanted occluded {occluded} error {error} triangle {triangle}")
        for ray, outcome in zip(case.rays.rays, outcomes):
            again = Recursive(ray, case.image.beats, case.faults, size, step_limit).run()
            if again.line() != outcome.line():
                problems.append(f"{size_name}: the recursive traversal gives {again.line()} "
                                f"where the model gives {outcome.line()}")
            if not counts_consistent(outcome, case.faults):
                problems.append(f"{size_name}: counts of tag {ray.tag:04x} do not add up: "
                                f"{outcome.line()}")
        stats[size_name] = (kinds, compared, len(wrong))
    files = write_case(case, Path(out) / name, results)
    return {"name": name, "rays": len(case.rays.rays), "stats": stats, "files": files,
            "problems": problems, "seconds": time.time() - start,
            "beats": sum(int(line.split()[10]) for line in results[case.sizes[0]])}


def compare_folders(generated, committed, names):
    """Files of the committed cases among names that differ from the generated ones."""
    if not committed.is_dir():
        return [f"{committed} (no such folder)"]
    differ = []
    for name in names:
        if name in LARGE:
            continue
        if not (committed / name).is_dir():
            differ.append(f"{name} (not committed)")
            continue
        mine = sorted(p.name for p in (generated / name).iterdir())
        theirs = sorted(p.name for p in (committed / name).iterdir())
        for file in sorted(set(mine) | set(theirs)):
            ours = generated / name / file
            stored = committed / name / file
            if not ours.exists() or not stored.exists() or ours.read_bytes() != stored.read_bytes():
                differ.append(f"{name}/{file}")
    return differ


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="folder that receives the case folders")
    parser.add_argument("--cases", nargs="*", default=list(CASES), help="cases to write")
    parser.add_argument("--committed", action="store_true",
                        help="write only the cases that are committed")
    parser.add_argument("--check", metavar="FOLDER",
                        help="compare the committed cases in FOLDER with the written ones")
    parser.add_argument("--exhaustive", action="store_true",
                        help="brute force over every reachable triangle, without the distance filter")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    names = [n for n in args.cases if not (args.committed and n in LARGE)]
    unknown = [n for n in names if n not in CASES]
    if unknown:
        parser.error("unknown cases: " + " ".join(unknown))
    start = time.time()
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        summaries = list(pool.map(generate, names, [args.out] * len(names),
                                  [args.exhaustive] * len(names)))

    failed = False
    kinds_total = Counter()
    print(f"{'case':<16} {'size':<6} {'rays':>5} {'occl':>5} {'none':>5} {'inval':>5} "
          f"{'ref':>5} {'mem':>5} {'stack':>5} {'step':>5} {'brute':>6} {'wrong':>5}")
    for s in summaries:
        for size, (kinds, compared, wrong) in s["stats"].items():
            kinds_total.update(kinds)
            print(f"{s['name']:<16} {size:<6} {s['rays']:>5} {kinds['occluded']:>5} "
                  f"{kinds['none']:>5} {kinds['invalid']:>5} {kinds['reference']:>5} "
                  f"{kinds['memory']:>5} {kinds['stack']:>5} {kinds['step_limit']:>5} "
                  f"{compared:>6} {wrong:>5}")
        for problem in s["problems"]:
            print(f"FAIL {s['name']} {problem}")
            failed = True
    for s in summaries:
        print(f"{s['name']:<16} {s['seconds']:6.1f} s {s['beats']:>7} beats")
    print("totals: " + ", ".join(f"{k} {v}" for k, v in sorted(kinds_total.items())))
    print(f"{len(summaries)} cases in {time.time() - start:.1f} s")

    if args.check:
        differ = compare_folders(Path(args.out), Path(args.check), names)
        for item in differ:
            print(f"FAIL committed case differs from the generator: {item}")
        failed = failed or bool(differ)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
