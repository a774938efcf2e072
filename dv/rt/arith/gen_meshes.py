#!/usr/bin/env python3
# ============================================================================
# gen_meshes.py
# Closed meshes for the watertightness test
# ============================================================================

import argparse
import math
import pathlib
import struct
import sys

MESH_DIR = pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases" / "rt" / "meshes"

HEADER = """\
# {name}: {description}
# Written by dv/rt/arith/gen_meshes.py, do not edit.
# Records: 'inside X Y Z' is a point inside the mesh from which every point of
# the surface is seen, 'v X Y Z' a vertex (binary32, hexadecimal), and
# 'f A B C' a triangle by vertex index from 0, counter-clockwise seen from
# outside.
"""


def f32(x):
    return struct.unpack("<I", struct.pack("<f", x))[0]


def f32_value(x):
    return struct.unpack("<f", struct.pack("<f", x))[0]


# ============================================================================
# Shapes
# ============================================================================

def box_grid(low, high, steps):
    """A box with every face split into steps x steps quads of two triangles."""
    index = {}
    vertices = []
    faces = []

    def vertex(point):
        key = tuple(point)
        if key not in index:
            index[key] = len(vertices)
            vertices.append(key)
        return index[key]

    def coordinate(axis, i):
        return low[axis] + (high[axis] - low[axis]) * i / steps

    for axis in range(3):
        u_axis = (axis + 1) % 3
        v_axis = (axis + 2) % 3
        for side in (0, 1):
            for i in range(steps):
                for j in range(steps):
                    corners = []
                    for di, dj in ((0, 0), (1, 0), (1, 1), (0, 1)):
                        point = [0.0, 0.0, 0.0]
                        point[axis] = high[axis] if side else low[axis]
                        point[u_axis] = coordinate(u_axis, i + di)
                        point[v_axis] = coordinate(v_axis, j + dj)
                        corners.append(vertex(point))
                    a, b, c, d = corners
                    # The upper face of an axis winds counter-clockwise seen from outside
                    if side:
                        faces += [(a, b, c), (a, c, d)]
                    else:
                        faces += [(a, c, b), (a, d, c)]
    return vertices, faces


def icosphere(levels):
    t = (1.0 + math.sqrt(5.0)) / 2.0
    points = [(-1, t, 0), (1, t, 0), (-1, -t, 0), (1, -t, 0), (0, -1, t), (0, 1, t),
              (0, -1, -t), (0, 1, -t), (t, 0, -1), (t, 0, 1), (-t, 0, -1), (-t, 0, 1)]
    vertices = [normalize(p) for p in points]
    faces = [(0, 11, 5), (0, 5, 1), (0, 1, 7), (0, 7, 10), (0, 10, 11), (1, 5, 9), (5, 11, 4),
             (11, 10, 2), (10, 7, 6), (7, 1, 8), (3, 9, 4), (3, 4, 2), (3, 2, 6), (3, 6, 8),
             (3, 8, 9), (4, 9, 5), (2, 4, 11), (6, 2, 10), (8, 6, 7), (9, 8, 1)]
    for _ in range(levels):
        middle = {}

        def midpoint(a, b):
            key = (min(a, b), max(a, b))
            if key not in middle:
                middle[key] = len(vertices)
                vertices.append(normalize([(vertices[a][i] + vertices[b][i]) / 2 for i in range(3)]))
            return middle[key]

        split = []
        for a, b, c in faces:
            ab, bc, ca = midpoint(a, b), midpoint(b, c), midpoint(c, a)
            split += [(a, ab, ca), (b, bc, ab), (c, ca, bc), (ab, bc, ca)]
        faces = split
    return vertices, faces


def normalize(point):
    length = math.sqrt(sum(c * c for c in point))
    return tuple(c / length for c in point)


def tube(sides, radius, length):
    """A prism along x with long thin side triangles and fan caps."""
    vertices = []
    for end in (0, 1):
        for k in range(sides):
            angle = 2 * math.pi * k / sides
            vertices.append((length * end, radius * math.cos(angle), radius * math.sin(angle)))
    vertices.append((0.0, 0.0, 0.0))
    vertices.append((length, 0.0, 0.0))
    near_centre = 2 * sides
    far_centre = 2 * sides + 1
    faces = []
    for k in range(sides):
        a = k
        b = (k + 1) % sides
        faces += [(a, b, sides + b), (a, sides + b, sides + a)]
        faces += [(near_centre, b, a), (far_centre, sides + a, sides + b)]
    return vertices, faces


def scaled(vertices, factor):
    return [tuple(c * factor for c in v) for v in vertices]


def jittered(vertices, amount):
    """Radial moves of each vertex by a fixed pattern, so the mesh stays star-shaped."""
    moved = []
    for index, v in enumerate(vertices):
        factor = 1.0 + amount * math.sin(12.9898 * index + 78.233)
        moved.append(tuple(c * factor for c in v))
    return moved


# ============================================================================
# Output
# ============================================================================

MESHES = [
    ("cube_grid", "box split into 4 x 4 quads per face, dyadic coordinates",
     lambda: box_grid((-1.5, -0.75, -2.0), (2.25, 1.25, 1.0), 4),
     [(0.375, 0.25, -0.5), (1.0, -0.5, 0.5), (-1.375, 1.125, -1.875)]),
    ("icosphere", "unit sphere, icosahedron split twice",
     lambda: icosphere(2),
     [(0.0, 0.0, 0.0), (0.25, -0.125, 0.375)]),
    ("thin_tube", "24-sided prism of radius 1/16 and length 1024, long thin sides",
     lambda: tube(24, 1.0 / 16, 1024.0),
     [(512.0, 0.0, 0.0), (3.0, 0.01, -0.01)]),
    ("jittered_sphere", "icosahedron split once, vertices moved radially by up to 20%",
     lambda: (lambda v, f: (jittered(v, 0.2), f))(*icosphere(1)),
     [(0.0, 0.0, 0.0)]),
    ("large_sphere", "icosahedron split once, radius 2^126",
     lambda: (lambda v, f: (scaled(v, 2.0 ** 126), f))(*icosphere(1)),
     [(0.0, 0.0, 0.0), (2.0 ** 120, -(2.0 ** 121), 2.0 ** 119)]),
    ("tiny_sphere", "icosahedron split once, radius 2^-130 (subnormal coordinates)",
     lambda: (lambda v, f: (scaled(v, 2.0 ** -130), f))(*icosphere(1)),
     [(0.0, 0.0, 0.0)]),
]


def mesh_text(name, description, build, inside):
    vertices, faces = build()
    lines = [HEADER.format(name=name, description=description).rstrip("\n")]
    for point in inside:
        lines.append("inside " + " ".join(f"{f32(c):08x}" for c in point))
    for v in vertices:
        lines.append("v " + " ".join(f"{f32(c):08x}" for c in v))
    for face in faces:
        lines.append("f " + " ".join(str(i) for i in face))
    return "\n".join(lines) + "\n", len(vertices), len(faces)


def main():
    parser = argparse.ArgumentParser(description="Closed meshes for the watertightness test")
    parser.add_argument("--check", action="store_true", help="compare with the committed files")
    parser.add_argument("--out", type=pathlib.Path, default=MESH_DIR)
    args = parser.parse_args()

    status = 0
    for name, description, build, inside in MESHES:
        text, vertex_count, face_count = mesh_text(name, description, build, inside)
        path = args.out / f"{name}.mesh"
        if args.check:
            if not path.exists() or path.read_text() != text:
                print(f"{path}: differs from the generator's output")
                status = 1
            continue
        args.out.mkdir(parents=True, exist_ok=True)
        path.write_text(text)
        print(f"{path}: {vertex_count} vertices, {face_count} triangles")
    return status


if __name__ == "__main__":
    sys.exit(main())
