#!/usr/bin/env python3
# ============================================================================
# rt_model.py
# Transaction-level model of the traversal unit
# ============================================================================
"""Predict every response of the traversal unit, and its per-ray counts.

The box and triangle outcomes come from the exact arithmetic model in
dv/rt/arith. Run on a case folder, the model prints its expected lines, or
compares them with the folder's expected files (--check).
"""

import argparse
import sys
from collections import namedtuple
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "arith"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import rt_arith  # noqa: E402
from bvh_build import (BEAT_BYTES, KIND_EMPTY, KIND_LEAF, KIND_NODE,  # noqa: E402
                       MASK32, NODE_CHILDREN, PAGE_BYTES, TRIANGLE_BYTES, leaf_count,
                       ref_address, ref_kind)

# ============================================================================
# Sizes and encodings
# ============================================================================

Size = namedtuple("Size", "name slots stack_records max_leaf tag_bits addr_width step_bits")

SIZES = {
    "full":  Size("full",  32, 16, 8, 16, 32, 16),
    "small": Size("small", 4,  4,  4, 16, 32, 16),
    "proof": Size("proof", 2,  2,  2, 2,  12, 4),
}

ERR_NONE = 0
ERR_INVALID = 1
ERR_REFERENCE = 2
ERR_MEMORY = 3
ERR_STACK = 4
ERR_STEP_LIMIT = 5

ERROR_NAMES = {
    ERR_NONE:       "none",
    ERR_INVALID:    "invalid",
    ERR_REFERENCE:  "reference",
    ERR_MEMORY:     "memory",
    ERR_STACK:      "stack",
    ERR_STEP_LIMIT: "step_limit",
}

COUNT_FIELDS = ("node_fetches", "leaf_fetches", "boxes_tested", "boxes_hit",
                "tris_tested", "tris_hit", "beats", "beats_dropped")

Ray = namedtuple("Ray", "tag origin dir tmin tmax root")


class Outcome:
    """Response of one ray and its counts."""

    def __init__(self, tag):
        self.tag = tag
        self.occluded = 0
        self.error = ERR_NONE
        self.triangle = 0
        for field in COUNT_FIELDS:
            setattr(self, field, 0)
        self.fetches = []

    def line(self):
        counts = " ".join(str(getattr(self, f)) for f in COUNT_FIELDS)
        return f"{self.tag:04x} {self.occluded} {self.error} {self.triangle:08x} {counts}"


# ============================================================================
# Memory and faults
# ============================================================================

class Faults:
    """Error responses and RLAST faults of the testbench memory."""

    def __init__(self):
        self.resp = {}
        self.rlast_early = {}
        self.rlast_missing = set()

    def empty(self):
        return not (self.resp or self.rlast_early or self.rlast_missing)

    def lines(self):
        out = []
        for address in sorted(self.resp):
            out.append(f"{self.resp[address]} {address:08x}")
        for address in sorted(self.rlast_early):
            out.append(f"rlast_early {address:08x} {self.rlast_early[address]}")
        for address in sorted(self.rlast_missing):
            out.append(f"rlast_missing {address:08x}")
        return out

    def burst(self, address, expected):
        """(beats sent, error marker of each beat) of a burst at the address."""
        sent = expected
        rlast_error = None
        early = self.rlast_early.get(address)
        if early is not None and early < expected:
            sent = early
            rlast_error = early - 1
        elif address in self.rlast_missing:
            rlast_error = expected - 1
        markers = []
        for beat in range(sent):
            marked = (address + BEAT_BYTES * beat) & MASK32 in self.resp
            markers.append(marked or beat == rlast_error)
        return sent, markers


def read_beat(memory, address):
    return memory.get(address & MASK32, (0,) * 8)


# ============================================================================
# Checks
# ============================================================================

def f32_nan(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x007FFFFF) != 0


def f32_inf(bits):
    return (bits & 0x7FFFFFFF) == 0x7F800000


def f32_greater(a, b):
    """a > b as binary32 values, neither a NaN, -0 equal to +0."""
    def key(bits):
        magnitude = bits & 0x7FFFFFFF
        return -magnitude if bits >> 31 else magnitude
    return key(a) > key(b)


def invalid_ray(ray):
    words = list(ray.origin) + list(ray.dir) + [ray.tmin, ray.tmax]
    if any(f32_nan(w) for w in words):
        return True
    if any(f32_inf(w) for w in list(ray.origin) + list(ray.dir)):
        return True
    return all((w & 0x7FFFFFFF) == 0 for w in ray.dir)


def reference_ok(ref, size):
    """True when a non-empty reference follows every rule of its kind."""
    kind = ref_kind(ref)
    if size.addr_width < 32 and ref >> size.addr_width:
        return False
    if kind == KIND_NODE:
        return (ref & 0x7C) == 0
    if kind == KIND_LEAF:
        count = leaf_count(ref)
        if count == 0 or count > size.max_leaf:
            return False
        return (ref_address(ref) % PAGE_BYTES) + TRIANGLE_BYTES * count <= PAGE_BYTES
    return False


# ============================================================================
# Traversal
# ============================================================================

class Ended(Exception):
    pass


class Traversal:
    """Depth-first any-hit traversal of one ray."""

    def __init__(self, ray, memory, faults, size, step_limit):
        self.ray = ray
        self.arith_ray = rt_arith.Ray(tuple(ray.origin), tuple(ray.dir), ray.tmin, ray.tmax)
        self.memory = memory
        self.faults = faults
        self.size = size
        self.step_limit = max(step_limit, 1)
        self.out = Outcome(ray.tag)
        self.stack = []
        self.fetch_count = 0

    def end(self, error=ERR_NONE, triangle=None):
        self.out.error = error
        if triangle is not None:
            self.out.occluded = 1
            self.out.triangle = triangle & ((1 << self.size.addr_width) - 1)
        raise Ended

    def run(self):
        try:
            self.intake()
        except Ended:
            pass
        return self.out

    def intake(self):
        ray = self.ray
        if invalid_ray(ray):
            self.end(ERR_INVALID)
        if f32_greater(ray.tmin, ray.tmax):
            self.end()
        if ref_kind(ray.root) == KIND_EMPTY:
            self.end()
        self.fetch(ray.root)
        while True:
            if ref_kind(self.current) == KIND_NODE:
                self.node()
            else:
                self.leaf()

    def fetch(self, ref):
        if not reference_ok(ref, self.size):
            self.end(ERR_REFERENCE)
        if self.fetch_count >= self.step_limit:
            self.end(ERR_STEP_LIMIT)
        self.fetch_count += 1
        self.out.fetches.append(ref)
        if ref_kind(ref) == KIND_NODE:
            self.out.node_fetches += 1
        else:
            self.out.leaf_fetches += 1
        self.current = ref

    def pop(self):
        if not self.stack:
            self.end()
        record = self.stack[-1]
        ref = record.pop(0)
        if not record:
            self.stack.pop()
        self.fetch(ref)

    def burst(self, expected):
        address = ref_address(self.current)
        sent, markers = self.faults.burst(address, expected)
        self.out.beats += sent
        return address, sent, markers

    def node(self):
        address, sent, markers = self.burst(NODE_CHILDREN)
        hits = []
        for child in range(sent):
            if markers[child]:
                self.out.beats_dropped += sent - 1 - child
                self.end(ERR_MEMORY)
            words = read_beat(self.memory, address + BEAT_BYTES * child)
            self.out.boxes_tested += 1
            hit = rt_arith.box_hit(self.arith_ray, words[0:3], words[3:6])
            if hit and ref_kind(words[6]) != KIND_EMPTY:
                self.out.boxes_hit += 1
                hits.append(words[6])
        assert sent == NODE_CHILDREN

        if not hits:
            self.pop()
            return
        if len(hits) > 1:
            if len(self.stack) >= self.size.stack_records:
                self.end(ERR_STACK)
            self.stack.append(hits[1:])
        self.fetch(hits[0])

    def leaf(self):
        count = leaf_count(self.current)
        address, sent, markers = self.burst(2 * count)
        first = None
        for beat in range(sent):
            if markers[beat]:
                self.out.beats_dropped += sent - 1 - beat
                self.end(ERR_MEMORY)
            words = read_beat(self.memory, address + BEAT_BYTES * beat)
            if beat % 2 == 0:
                first = words
                continue
            self.out.tris_tested += 1
            hit = rt_arith.tri_hit(self.arith_ray, first[0:3], first[3:6],
                                   (first[6], first[7], words[0]))
            if hit:
                self.out.tris_hit += 1
                self.out.beats_dropped += sent - 1 - beat
                self.end(triangle=address + TRIANGLE_BYTES * (beat // 2))
        assert sent == 2 * count
        self.pop()


def trace(ray, memory, faults, size, step_limit):
    """Outcome of one ray."""
    return Traversal(ray, memory, faults, size, step_limit).run()


# ============================================================================
# Brute force
# ============================================================================

def reachable_triangles(root, memory, size):
    """(address, vertices) of every triangle under valid references from the root."""
    found = []
    seen = set()
    todo = [root]
    while todo:
        ref = todo.pop()
        if ref_kind(ref) == KIND_EMPTY or not reference_ok(ref, size) or ref in seen:
            continue
        seen.add(ref)
        address = ref_address(ref)
        if ref_kind(ref) == KIND_NODE:
            for child in range(NODE_CHILDREN):
                todo.append(read_beat(memory, address + BEAT_BYTES * child)[6])
            continue
        for index in range(leaf_count(ref)):
            base = address + TRIANGLE_BYTES * index
            first = read_beat(memory, base)
            second = read_beat(memory, base + BEAT_BYTES)
            found.append((base, (first[0:3], first[3:6], (first[6], first[7], second[0]))))
    return found


def brute_force(ray, triangles):
    """True when any of the triangles is hit."""
    arith_ray = rt_arith.Ray(tuple(ray.origin), tuple(ray.dir), ray.tmin, ray.tmax)
    return any(rt_arith.tri_hit(arith_ray, *v) for _, v in triangles)


# ============================================================================
# Case files
# ============================================================================

def data_lines(path):
    for line in Path(path).read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            yield line.split()


def read_memory(path):
    memory = {}
    for fields in data_lines(path):
        if len(fields) != 9:
            raise ValueError(f"{path}: bad beat line {' '.join(fields)}")
        address = int(fields[0], 16)
        if address % BEAT_BYTES:
            raise ValueError(f"{path}: unaligned beat {fields[0]}")
        memory[address] = tuple(int(w, 16) for w in fields[1:])
    return memory


def read_faults(path):
    faults = Faults()
    for fields in data_lines(path):
        kind = fields[0]
        if kind in ("slverr", "decerr") and len(fields) == 2:
            faults.resp[int(fields[1], 16)] = kind
        elif kind == "rlast_early" and len(fields) == 3:
            faults.rlast_early[int(fields[1], 16)] = int(fields[2])
        elif kind == "rlast_missing" and len(fields) == 2:
            faults.rlast_missing.add(int(fields[1], 16))
        else:
            raise ValueError(f"{path}: bad fault line {' '.join(fields)}")
    return faults


def read_config(path):
    config = {"size": "any", "step_limit": None}
    for fields in data_lines(path):
        if fields[0] == "step_limit" and len(fields) == 2:
            config["step_limit"] = int(fields[1])
        elif fields[0] == "size" and len(fields) == 2 and fields[1] in ("full", "small", "any"):
            config["size"] = fields[1]
        else:
            raise ValueError(f"{path}: bad config line {' '.join(fields)}")
    return config


def read_rays(path):
    rays = []
    for fields in data_lines(path):
        if len(fields) != 10:
            raise ValueError(f"{path}: bad ray line {' '.join(fields)}")
        words = [int(f, 16) for f in fields]
        rays.append(Ray(words[0], tuple(words[1:4]), tuple(words[4:7]),
                        words[7], words[8], words[9]))
    return rays


def run_case(folder, size_name):
    """Expected lines of a case folder at one size."""
    folder = Path(folder)
    memory = read_memory(folder / "mem.hex")
    faults = read_faults(folder / "faults.txt")
    config = read_config(folder / "config.txt")
    size = SIZES[size_name]
    step_limit = config["step_limit"]
    if step_limit is None:
        step_limit = (1 << size.step_bits) - 1
    rays = read_rays(folder / "rays.txt")
    return [trace(r, memory, faults, size, step_limit).line() for r in rays]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("case", help="case folder")
    parser.add_argument("--size", choices=("full", "small"), default="full")
    parser.add_argument("--check", action="store_true",
                        help="compare with the folder's expected file")
    args = parser.parse_args()

    lines = run_case(args.case, args.size)
    if not args.check:
        print("\n".join(lines))
        return 0
    folder = Path(args.case)
    expected = folder / f"expected_{args.size}.txt"
    if not expected.exists():
        expected = folder / "expected.txt"
    stored = [" ".join(f) for f in data_lines(expected)]
    bad = [i for i, (a, b) in enumerate(zip(lines, stored)) if a != b]
    if len(lines) != len(stored) or bad:
        for i in bad[:10]:
            print(f"ray {i}: model {lines[i]} file {stored[i]}")
        print(f"FAIL {folder.name} {args.size}: {len(bad)} lines differ, "
              f"{len(lines)} rays, {len(stored)} expected lines")
        return 1
    print(f"PASS {folder.name} {args.size}: {len(lines)} rays")
    return 0


if __name__ == "__main__":
    sys.exit(main())
