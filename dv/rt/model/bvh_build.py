# ============================================================================
# bvh_build.py
# Four-wide BVH builder and memory image
# ============================================================================
"""Build 4-wide BVHs of binary32 triangles and place them in a memory image.

A triangle is a tuple of nine binary32 bit patterns (v0 x, y, z, v1 x, y, z,
v2 x, y, z). Boxes are the exact bounds of the finite vertex coordinates, so
a box contains every finite triangle below it.
"""

import math
import struct

# ============================================================================
# Formats
# ============================================================================

BEAT_BYTES = 32
NODE_BYTES = 128
TRIANGLE_BYTES = 64
PAGE_BYTES = 4096
NODE_CHILDREN = 4
MAX_LEAF_COUNT = 15

KIND_EMPTY = 0
KIND_NODE = 1
KIND_LEAF = 2

F32_POS_INF = 0x7F800000
F32_NEG_INF = 0xFF800000
MASK32 = 0xFFFFFFFF


def f32(value):
    """Binary32 pattern of a Python float, rounded to nearest even."""
    try:
        return struct.unpack("<I", struct.pack("<f", value))[0]
    except OverflowError:
        return F32_NEG_INF if value < 0 else F32_POS_INF


def value(bits):
    """Python float of a binary32 pattern (exact)."""
    return struct.unpack("<f", struct.pack("<I", bits & MASK32))[0]


def finite(bits):
    return (bits & 0x7F800000) != 0x7F800000


def node_ref(address):
    return (address & ~(NODE_BYTES - 1) & MASK32) | KIND_NODE


def leaf_ref(address, count):
    return (address & ~(TRIANGLE_BYTES - 1) & MASK32) | ((count & 0xF) << 2) | KIND_LEAF


def ref_kind(ref):
    return ref & 3


def ref_address(ref):
    if ref_kind(ref) == KIND_NODE:
        return ref & ~(NODE_BYTES - 1) & MASK32
    return ref & ~(TRIANGLE_BYTES - 1) & MASK32


def leaf_count(ref):
    return (ref >> 2) & 0xF


def triangle_from_points(p0, p1, p2):
    return tuple(f32(c) for point in (p0, p1, p2) for c in point)


# ============================================================================
# Bounds
# ============================================================================

def bounds(triangles):
    """(lower, upper) bit patterns over the finite vertex coordinates.

    A group with no finite vertex gets the whole space, so its triangles are
    still fetched and tested.
    """
    lower = []
    upper = []
    for axis in range(3):
        values = [value(t[3 * k + axis]) for t in triangles for k in range(3)
                  if finite(t[3 * k + axis])]
        if not values:
            lower.append(F32_NEG_INF)
            upper.append(F32_POS_INF)
            continue
        lower.append(f32(min(values)))
        upper.append(f32(max(values)))
    return tuple(lower), tuple(upper)


def centroid(triangle):
    point = []
    for axis in range(3):
        coords = [value(triangle[3 * k + axis]) for k in range(3)]
        coords = [c for c in coords if math.isfinite(c)]
        point.append(sum(coords) / len(coords) if coords else 0.0)
    return point


# ============================================================================
# Memory image
# ============================================================================

class Image:
    """Sparse memory of 32-byte beats with a bump allocator."""

    def __init__(self, base=0x00010000, rng=None):
        self.beats = {}
        self.next = base
        self.rng = rng

    def garbage(self):
        return self.rng.getrandbits(32) if self.rng else 0

    def write_beat(self, address, words):
        assert address % BEAT_BYTES == 0 and len(words) == 8
        self.beats[address] = tuple(w & MASK32 for w in words)

    def read_beat(self, address):
        return self.beats.get(address, (0,) * 8)

    def skip(self, size):
        self.next += size

    def allocate(self, size, align):
        """Next free address of the given alignment that keeps size within one page."""
        address = -(-self.next // align) * align
        if size <= PAGE_BYTES and address // PAGE_BYTES != (address + size - 1) // PAGE_BYTES:
            address = -(-address // PAGE_BYTES) * PAGE_BYTES
        self.next = address + size
        return address

    def write_node(self, address, entries):
        """entries: four (lower, upper, ref) tuples."""
        assert address % NODE_BYTES == 0 and len(entries) == NODE_CHILDREN
        for child, (lower, upper, ref) in enumerate(entries):
            words = list(lower) + list(upper) + [ref, self.garbage()]
            self.write_beat(address + BEAT_BYTES * child, words)

    def write_leaf(self, address, triangles):
        assert address % TRIANGLE_BYTES == 0
        for index, triangle in enumerate(triangles):
            base = address + TRIANGLE_BYTES * index
            self.write_beat(base, list(triangle[0:8]))
            self.write_beat(base + BEAT_BYTES,
                            [triangle[8]] + [self.garbage() for _ in range(7)])

    def place_node(self, entries):
        address = self.allocate(NODE_BYTES, NODE_BYTES)
        self.write_node(address, entries)
        return node_ref(address)

    def place_leaf(self, triangles):
        address = self.allocate(TRIANGLE_BYTES * len(triangles), TRIANGLE_BYTES)
        self.write_leaf(address, triangles)
        return leaf_ref(address, len(triangles))


# ============================================================================
# Builder
# ============================================================================

class Builder:
    """Top-down builder: every node splits its largest group at the median
    centroid of the group's longest axis until it has four groups or every
    group fits a leaf. Nodes take the free slots of the image in pre-order,
    so leaves and nodes interleave in memory.
    """

    def __init__(self, image, max_leaf, rng, shuffle=True):
        assert 1 <= max_leaf <= MAX_LEAF_COUNT
        self.image = image
        self.max_leaf = max_leaf
        self.rng = rng
        self.shuffle = shuffle
        self.leaves = []
        self.nodes = []
        self.depth = {}

    def split(self, triangles):
        centers = [centroid(t) for t in triangles]
        spans = [max(c[a] for c in centers) - min(c[a] for c in centers) for a in range(3)]
        axis = spans.index(max(spans))
        order = sorted(range(len(triangles)), key=lambda i: (centers[i][axis], i))
        half = len(order) // 2
        return [triangles[i] for i in order[:half]], [triangles[i] for i in order[half:]]

    def groups(self, triangles):
        groups = [list(triangles)]
        while len(groups) < NODE_CHILDREN:
            largest = max(range(len(groups)), key=lambda i: len(groups[i]))
            if len(groups[largest]) <= self.max_leaf:
                break
            groups[largest:largest + 1] = list(self.split(groups[largest]))
        return groups

    def empty_entry(self):
        """An empty child with a random box and random bits above its kind."""
        rng = self.rng
        lower = tuple(f32(rng.uniform(-4.0, 0.0)) for _ in range(3))
        upper = tuple(f32(rng.uniform(0.0, 4.0)) for _ in range(3))
        return lower, upper, rng.getrandbits(30) << 2 | KIND_EMPTY

    def build(self, triangles, depth=0):
        """Reference of the BVH over the triangles (a leaf when they fit one)."""
        assert triangles
        if len(triangles) <= self.max_leaf:
            ref = self.image.place_leaf(triangles)
            self.leaves.append((ref, list(triangles)))
            self.depth[ref] = depth
            return ref
        return self.build_node(triangles, depth)

    def build_node(self, triangles, depth):
        address = self.image.allocate(NODE_BYTES, NODE_BYTES)
        self.nodes.append(address)
        self.depth[node_ref(address)] = depth
        entries = []
        for group in self.groups(triangles):
            lower, upper = bounds(group)
            entries.append((lower, upper, self.build(group, depth + 1)))
        while len(entries) < NODE_CHILDREN:
            entries.append(self.empty_entry())
        if self.shuffle:
            self.rng.shuffle(entries)
        self.image.write_node(address, entries)
        return node_ref(address)


def build(triangles, max_leaf, rng, base=0x00010000, shuffle=True):
    """(image, root reference, builder) of a BVH over the triangles."""
    image = Image(base, rng)
    builder = Builder(image, max_leaf, rng, shuffle)
    root = builder.build(triangles)
    return image, root, builder
