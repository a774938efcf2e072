#!/usr/bin/env python3
# ============================================================================
# gen_vectors.py
# Traversal arithmetic test vectors from the exact model
# ============================================================================

import argparse
import math
import random
import sys
import time
from fractions import Fraction
from multiprocessing import Pool

import rt_arith as ra
from rt_arith import Ray

SIGN = 0x80000000
ONE = 0x3F800000
TWO = 0x40000000

# ============================================================================
# Binary32 values
# ============================================================================

SPECIALS = [
    0x00000000, 0x80000000,  # zeros
    0x00000001, 0x80000001,  # smallest subnormals
    0x00000002, 0x00000003,
    0x007FFFFF, 0x807FFFFF,  # largest subnormals
    0x00400000, 0x80400000,
    0x00800000, 0x80800000,  # smallest normals
    0x00800001, 0x00FFFFFF,
    0x7F7FFFFF, 0xFF7FFFFF,  # largest finite
    0x7F7FFFFE, 0x7F000000, 0xFF000000, 0x7E800000,
    0x3F800000, 0xBF800000, 0x3F800001, 0x3F7FFFFF, 0x3FFFFFFF, 0x40000000,
    0x7F800000, 0xFF800000,  # infinities
    0x7FC00000, 0xFFC00000, 0x7F800001, 0xFF800001, 0x7FFFFFFF, 0xFFFFFFFF, 0x7FA00000,
]
FINITE_SPECIALS = [w for w in SPECIALS if (w & 0x7F800000) != 0x7F800000]

SIGNIFICAND_WIDTHS = (0, 1, 2, 3, 5, 8, 12, 16, 23, 23, 23)


def value(rng, exp_low, exp_high, sign=None, width=None):
    """Normal binary32 with an exponent in [exp_low, exp_high] and a random short significand."""
    exponent = rng.randint(max(exp_low, -126), min(exp_high, 127))
    if width is None:
        width = rng.choice(SIGNIFICAND_WIDTHS)
    fraction = (rng.getrandbits(width) << (23 - width)) if width else 0
    if sign is None:
        sign = rng.getrandbits(1)
    return (sign << 31) | ((exponent + 127) << 23) | fraction


def subnormal(rng, sign=None):
    width = rng.choice((1, 2, 4, 8, 12, 23, 23))
    fraction = rng.getrandbits(23) >> (23 - width) if rng.random() < 0.5 else rng.getrandbits(23)
    fraction = fraction or 1
    if sign is None:
        sign = rng.getrandbits(1)
    return (sign << 31) | fraction


def magnitude(rng, scale, sign=None, width=None):
    """A binary32 of one of the magnitude classes."""
    if scale == "sub":
        return subnormal(rng, sign)
    if scale == "tiny":
        return value(rng, -126, -100, sign, width)
    if scale == "large":
        if rng.random() < 0.15:
            if sign is None:
                sign = rng.getrandbits(1)
            return 0x7F7FFFFF | (sign << 31)
        return value(rng, 118, 127, sign, width)
    if scale == "wide":
        return value(rng, -126, 127, sign, width)
    return value(rng, -8, 8, sign, width)


def f32(x):
    return ra.round_f32(x)


def real(bits):
    v = ra.to_ext(bits)
    return Fraction(0) if ra.is_zero(v) else v


def valid_ray(ray):
    return not ra.ray_invalid(ray)


def tmin_tmax(rng):
    choice = rng.random()
    if choice < 0.4:
        return rng.choice((0, SIGN)), ra.F32_POS_INF
    if choice < 0.6:
        return 0, value(rng, -4, 12, 0)
    if choice < 0.7:
        return ra.F32_NEG_INF, ra.F32_POS_INF
    if choice < 0.8:
        low = value(rng, -8, 8, 0)
        return low, value(rng, -8, 12, 0)
    if choice < 0.9:
        return rng.choice(FINITE_SPECIALS + [ra.F32_NEG_INF, ra.F32_POS_INF]), \
            rng.choice(FINITE_SPECIALS + [ra.F32_NEG_INF, ra.F32_POS_INF])
    return rng.getrandbits(32), rng.getrandbits(32)


def random_ray(rng, scale="mid"):
    while True:
        origin = tuple(magnitude(rng, scale) if rng.random() < 0.9 else rng.choice(FINITE_SPECIALS)
                       for _ in range(3))
        direction = [magnitude(rng, scale) for _ in range(3)]
        for axis in range(3):
            if rng.random() < 0.1:
                direction[axis] = rng.choice((0, SIGN))
        tmin, tmax = tmin_tmax(rng)
        ray = Ray(origin, tuple(direction), tmin, tmax)
        if valid_ray(ray):
            return ray


def bits_ray(rng):
    while True:
        words = [rng.getrandbits(32) for _ in range(8)]
        if rng.random() < 0.5:
            words[6] = rng.choice((0, SIGN))
            words[7] = ra.F32_POS_INF
        ray = Ray(tuple(words[0:3]), tuple(words[3:6]), words[6], words[7])
        if valid_ray(ray):
            return ray


def point_on_ray(ray, t):
    return [real(ray.origin[i]) + t * real(ray.dir[i]) for i in range(3)]


# ============================================================================
# Reciprocal
# ============================================================================

def hard_reciprocals(rng, count):
    """Significands whose reciprocal lies closest to a rounding midpoint."""
    scored = []
    for _ in range(count * 60):
        m = rng.randrange((1 << 23) + 1, 1 << 24)
        remainder = (1 << 47) % m
        scored.append((abs(2 * remainder - m) / m, m))
    scored.sort()
    return [m & 0x7FFFFF for _, m in scored[:count]]


def gen_rcp(args):
    rng = random.Random(args.seed)
    cases = list(SPECIALS)
    for exponent in range(1, 255):
        cases += [exponent << 23, SIGN | (exponent << 23), (exponent << 23) | 0x7FFFFF]
    for shift in range(23):
        cases += [1 << shift, SIGN | (1 << shift), (1 << (shift + 1)) - 1]
    cases += [subnormal(rng) for _ in range(3000)]
    cases += [(rng.getrandbits(1) << 31) | 0xFF << 23 | rng.getrandbits(23) for _ in range(200)]
    for fraction in hard_reciprocals(rng, 4000):
        cases.append((rng.getrandbits(1) << 31) | (rng.randint(1, 254) << 23) | fraction)
    for _ in range(10000):
        cases.append(value(rng, -126, 127))
    while len(cases) < args.count:
        cases.append(rng.getrandbits(32))
    cases = cases[:args.count]

    with open(args.out, "w") as out:
        out.write(f"# rcp vectors: seed {args.seed}\n")
        out.write(f"# cases {len(cases)}\n")
        for bits in cases:
            out.write(f"{bits:08x} {ra.rcp_bits(bits):010x}\n")
    print(f"rcp: {len(cases)} cases written to {args.out}")
    return 0


def sweep_share(job):
    """Reciprocal lines of every significand in [low, high), computed on integers."""
    low, high = job
    lines = []
    for fraction in range(low, high):
        m = fraction | (1 << 23)
        q, r = divmod(1 << 47, m)
        if 2 * r > m or (2 * r == m and (q & 1)):
            q += 1
        if q >= 1 << 24:
            ext = 0
        else:
            ext = (0xFFF << 23) | (q & 0x7FFFFF)
        lines.append(f"{(127 << 23) | fraction:08x} {ext:010x}")
    return lines


def gen_rcp_sweep(args):
    """Every significand of [1, 2), so that every entry of a reciprocal table is reached.

    The expected values come from an integer division of 2^47, and a sample is
    compared with the exact model before the file is written.
    """
    total = 1 << 23
    shares = [(total * i // 8, total * (i + 1) // 8) for i in range(8)]
    parts = run_chunks(sweep_share, shares, args.jobs)
    rng = random.Random(args.seed)
    for part in parts:
        for line in rng.sample(part, 500):
            bits, ext = (int(word, 16) for word in line.split())
            if ra.rcp_bits(bits) != ext:
                print(f"rcp-sweep: the integer division and the model differ on {bits:08x}")
                return 1
    with open(args.out, "w") as out:
        out.write(f"# rcp sweep of every significand in [1, 2)\n# cases {total}\n")
        for part in parts:
            out.write("\n".join(part) + "\n")
    print(f"rcp-sweep: {total} cases written to {args.out}")
    return 0


# ============================================================================
# Box cases
# ============================================================================

FEATURES = ("face_end", "face_plane", "edge", "corner", "through")


def box_axis(rng, scale, flat):
    low = magnitude(rng, scale)
    high = low if flat else magnitude(rng, scale)
    if real(low) > real(high):
        low, high = high, low
    return low, high


def inside(rng, low, high):
    """A binary32 within [low, high]."""
    choice = rng.random()
    if choice < 0.15:
        return low
    if choice < 0.3:
        return high
    lo = real(low)
    hi = real(high)
    return f32(lo + (hi - lo) * Fraction(rng.randrange(1, 64), 64))


def touch_case_exact(rng, feature, box_scale="mid", dir_scale="mid", flat_axes=0, nudge=False,
                     t_bound=False):
    """A ray built from a touch point on the box and a direction, or None to draw again.

    The origin is the touch point minus 2^k times the direction. It is rounded to
    binary32 where it is not exact (and moved by one unit in the last place when
    nudge is set), and whether the segment touches the box is decided exactly
    afterwards.
    """
    lower = [0, 0, 0]
    upper = [0, 0, 0]
    flat = set(rng.sample(range(3), flat_axes))
    for axis in range(3):
        lower[axis], upper[axis] = box_axis(rng, box_scale, axis in flat)

    fixed_count = {"face_end": 1, "face_plane": 1, "edge": 2, "corner": 3}.get(feature)
    if fixed_count is None:
        fixed_count = rng.randint(1, 3)
    fixed = rng.sample(range(3), fixed_count)

    point = [None, None, None]
    at_upper = {}
    for axis in range(3):
        if axis in fixed:
            at_upper[axis] = rng.getrandbits(1)
            point[axis] = upper[axis] if at_upper[axis] else lower[axis]
        else:
            point[axis] = inside(rng, lower[axis], upper[axis])

    # Entering axes start their slab at the touch point, leaving axes end it there
    if feature in ("edge", "corner"):
        entering = {axis: bool(rng.getrandbits(1)) for axis in fixed}
        if all(entering.values()) or not any(entering.values()):
            entering[fixed[0]] = not entering[fixed[0]]
    elif feature == "through":
        entering = {axis: True for axis in fixed}
    else:
        entering = {fixed[0]: bool(rng.getrandbits(1))}

    direction = [0, 0, 0]
    for axis in range(3):
        if axis in fixed:
            if feature == "face_plane":
                direction[axis] = rng.choice((0, SIGN))
                continue
            # Entering at the lower bound means a positive component
            positive = entering[axis] != bool(at_upper[axis])
            direction[axis] = magnitude(rng, dir_scale, 0 if positive else 1)
        elif rng.random() < 0.15:
            direction[axis] = rng.choice((0, SIGN))
        else:
            direction[axis] = magnitude(rng, dir_scale)
    if all((w & 0x7FFFFFFF) == 0 for w in direction):
        return None

    p_exp = max((abs(real(w)).numerator.bit_length() - abs(real(w)).denominator.bit_length()
                 for w in point if real(w) != 0), default=0)
    d_exp = max(abs(real(w)).numerator.bit_length() - abs(real(w)).denominator.bit_length()
                for w in direction if real(w) != 0)
    k = p_exp - d_exp + rng.randint(-3, 2)
    if t_bound or feature == "face_end":
        k = max(-149, min(127, k))
    t_touch = Fraction(2) ** k

    origin = []
    for axis in range(3):
        exact = real(point[axis]) - t_touch * real(direction[axis])
        bits = f32(exact)
        if nudge and axis == fixed[0] and (bits & 0x7FFFFFFF) not in (0, 0x7F7FFFFF):
            bits += rng.choice((-1, 1))
        if (bits & 0x7F800000) == 0x7F800000:
            return None
        origin.append(bits)

    t_bits = ra.f32_exact(t_touch)
    tmin = rng.choice((0, 0, SIGN, ra.F32_NEG_INF))
    tmax = ra.F32_POS_INF
    if t_bits is not None and rng.random() < 0.3:
        tmax = rng.choice((t_bits, f32(2 * t_touch), ra.F32_MAX))
    if feature == "face_end" or t_bound:
        if t_bits is None:
            return None
        # A face entered at the touch point is touched only at the end of the segment
        if entering.get(fixed[0], True):
            tmax = t_bits
        else:
            tmin = t_bits
            tmax = rng.choice((ra.F32_POS_INF, f32(4 * t_touch)))
    ray = Ray(tuple(origin), tuple(direction), tmin, tmax)
    if not valid_ray(ray):
        return None
    return ray, tuple(lower), tuple(upper)


def exponent_of(x):
    """e with 2^e <= |x| < 2^(e+1), for a nonzero exact value."""
    x = abs(x)
    e = x.numerator.bit_length() - x.denominator.bit_length()
    return e - 1 if x < Fraction(2) ** e else e


def f32_directed(x, up):
    """The nearest binary32 at or above x (up) or at or below it."""
    bits = f32(x)
    if (bits & 0x7F800000) == 0x7F800000:
        return bits
    v = real(bits)
    if (up and v >= x) or (not up and v <= x):
        return bits
    if v == 0:
        return 0x00000001 if up else 0x80000001
    return f32_step(bits, up)


def f32_step(bits, up):
    """The next binary32 above (up) or below a finite one."""
    v = real(bits)
    if v == 0:
        return 0x00000001 if up else 0x80000001
    toward_larger = (v > 0) == up
    return bits + 1 if toward_larger else bits - 1


def touch_case_rounded(rng, feature, box_scale="mid", dir_scale="mid", flat_axes=0, nudge=False,
                       t_bound=False):
    """A touch built from a full-width origin and direction, or None to draw again.

    The touch point o + 2^k d is exact but rarely a binary32, so every bound that
    must hold it is rounded outward. The segment then overlaps the box by a few
    units in the last place, well inside the rounding error of the computed
    distances. With nudge set, one such bound is rounded inward instead.
    """
    origin_scale = "mid" if box_scale in ("large",) else box_scale
    origin = [magnitude(rng, origin_scale, width=23) for _ in range(3)]
    fixed_count = {"face_end": 1, "face_plane": 1, "edge": 2, "corner": 3}.get(feature)
    if fixed_count is None:
        fixed_count = rng.randint(1, 3)
    fixed = rng.sample(range(3), fixed_count)
    if feature in ("edge", "corner"):
        entering = {axis: bool(rng.getrandbits(1)) for axis in fixed}
        if all(entering.values()) or not any(entering.values()):
            entering[fixed[0]] = not entering[fixed[0]]
    elif feature == "through":
        entering = {axis: True for axis in fixed}
    else:
        entering = {fixed[0]: bool(rng.getrandbits(1))}

    direction = []
    for axis in range(3):
        if feature == "face_plane" and axis == fixed[0]:
            direction.append(rng.choice((0, SIGN)))
        elif axis not in fixed and rng.random() < 0.15:
            direction.append(rng.choice((0, SIGN)))
        else:
            direction.append(magnitude(rng, dir_scale, width=23))
    if all((w & 0x7FFFFFFF) == 0 for w in direction):
        return None

    if box_scale == "large":
        # Large boxes far from a mid-range origin: the touch point sets k
        target = Fraction(2) ** rng.randint(118, 126)
        d_exp = max(exponent_of(real(w)) for w in direction if real(w) != 0)
        k = exponent_of(target) - d_exp + rng.randint(-1, 0)
    else:
        o_exp = max((exponent_of(real(w)) for w in origin if real(w) != 0), default=0)
        d_exp = max(exponent_of(real(w)) for w in direction if real(w) != 0)
        k = o_exp - d_exp + rng.randint(-3, 6)
    if t_bound or feature == "face_end":
        k = max(-149, min(127, k))
    t_touch = Fraction(2) ** k
    if rng.getrandbits(1):
        # A zero origin component puts the touch point on a binary32 bound
        for axis in fixed:
            origin[axis] = rng.choice((0, SIGN))
    point = [real(origin[i]) + t_touch * real(direction[i]) for i in range(3)]

    flat = set(rng.sample(range(3), flat_axes))
    lower = [0, 0, 0]
    upper = [0, 0, 0]
    inward = fixed[0] if nudge else None
    for axis in range(3):
        p = point[axis]
        spread = abs(p) * Fraction(rng.randrange(1, 64), 64) + Fraction(1, 1 << 149)
        if axis in fixed and not (feature == "face_plane"):
            d = real(direction[axis])
            # Entering with a positive component puts the point on the lower bound
            on_lower = entering[axis] == (d > 0)
            out = axis != inward
            if not out and ra.f32_exact(p) is not None:
                p_inside = real(f32_step(ra.f32_exact(p), up=on_lower))
            else:
                p_inside = p
            if on_lower:
                lower[axis] = f32_directed(p_inside, up=not out)
                upper[axis] = lower[axis] if axis in flat else f32_directed(p + spread, up=True)
            else:
                upper[axis] = f32_directed(p_inside, up=out)
                lower[axis] = upper[axis] if axis in flat else f32_directed(p - spread, up=False)
        elif feature == "face_plane" and axis == fixed[0]:
            bound = origin[axis]
            if rng.getrandbits(1):
                lower[axis] = bound
                upper[axis] = bound if axis in flat else f32_directed(real(bound) + spread, up=True)
            else:
                upper[axis] = bound
                lower[axis] = bound if axis in flat else f32_directed(real(bound) - spread, up=False)
        else:
            lower[axis] = f32_directed(p - spread, up=False)
            upper[axis] = f32_directed(p + spread, up=True)
    if any((w & 0x7F800000) == 0x7F800000 for w in lower + upper):
        return None
    if box_scale == "sub" and any((w & 0x7F800000) != 0 for w in lower + upper):
        return None

    t_bits = ra.f32_exact(t_touch)
    tmin = rng.choice((0, 0, SIGN, ra.F32_NEG_INF))
    tmax = ra.F32_POS_INF
    if feature == "face_end" or t_bound:
        if t_bits is None:
            return None
        if entering.get(fixed[0], True):
            tmax = t_bits
        else:
            tmin = t_bits
    ray = Ray(tuple(origin), tuple(direction), tmin, tmax)
    if not valid_ray(ray):
        return None
    return ray, tuple(lower), tuple(upper)


TOUCH_KINDS = [
    "face_end", "face_plane", "edge", "corner", "through", "subnormal_dir", "tiny_dir",
    "largest_box", "largest_origin", "largest_dir", "subnormal_box", "flat_box", "t_bound",
    "near_miss",
]


def touch_kind_case(rng, kind):
    feature = rng.choice(FEATURES)
    touch_case = touch_case_exact if rng.getrandbits(1) else touch_case_rounded
    if kind in FEATURES:
        return touch_case(rng, kind)
    if kind == "subnormal_dir":
        return touch_case(rng, feature, box_scale=rng.choice(("mid", "tiny", "sub")), dir_scale="sub")
    if kind == "tiny_dir":
        return touch_case(rng, feature, box_scale=rng.choice(("mid", "tiny")), dir_scale="tiny")
    if kind == "largest_box":
        return touch_case(rng, feature, box_scale="large", dir_scale=rng.choice(("mid", "large")))
    if kind == "largest_origin":
        found = touch_case(rng, feature, box_scale="large", dir_scale="mid")
        if found is None:
            return None
        # Keep only origins that are themselves of the largest magnitudes
        if max(abs(real(w)) for w in found[0].origin) < Fraction(2) ** 118:
            return None
        return found
    if kind == "largest_dir":
        return touch_case(rng, feature, box_scale=rng.choice(("mid", "large")), dir_scale="large")
    if kind == "subnormal_box":
        return touch_case(rng, feature, box_scale="sub", dir_scale=rng.choice(("mid", "sub", "tiny")))
    if kind == "flat_box":
        return touch_case(rng, feature, flat_axes=rng.randint(1, 3))
    if kind == "t_bound":
        return touch_case(rng, rng.choice(("edge", "corner", "through")), t_bound=True)
    if kind == "near_miss":
        return touch_case(rng, rng.choice(("edge", "corner", "face_end")), nudge=True)
    raise ValueError(kind)


BOX_KINDS = [
    "random_bits", "geometric", "special_values", "equal_coordinates", "axis_parallel",
    "grazing", "largest", "subnormal", "interval",
]


def box_around(rng, ray, scale_factor):
    """A box about a point of the ray, hit or missed by a small margin."""
    t = Fraction(rng.choice((1, 2, 3, 8))) / rng.choice((1, 4))
    centre = point_on_ray(ray, t)
    lower = []
    upper = []
    for axis in range(3):
        size = abs(centre[axis]) * scale_factor + Fraction(1, 1 << 20)
        shift = size * Fraction(rng.randrange(-60, 60), 32)
        lower.append(f32(centre[axis] + shift - size))
        upper.append(f32(centre[axis] + shift + size))
    return tuple(lower), tuple(upper)


def box_kind_case(rng, kind):
    if kind == "random_bits":
        ray = bits_ray(rng)
        return ray, tuple(rng.getrandbits(32) for _ in range(3)), tuple(rng.getrandbits(32) for _ in range(3))
    if kind == "geometric":
        ray = random_ray(rng, rng.choice(("mid", "mid", "wide")))
        return (ray,) + box_around(rng, ray, Fraction(1, rng.choice((2, 16, 1024))))
    if kind == "special_values":
        ray = random_ray(rng)
        words = [rng.choice(SPECIALS) if rng.random() < 0.5 else magnitude(rng, "mid")
                 for _ in range(6)]
        origin = list(ray.origin)
        direction = list(ray.dir)
        for axis in range(3):
            if rng.random() < 0.3:
                origin[axis] = rng.choice(FINITE_SPECIALS)
            if rng.random() < 0.3:
                direction[axis] = rng.choice(FINITE_SPECIALS)
        ray = ray._replace(origin=tuple(origin), dir=tuple(direction))
        if not valid_ray(ray):
            return None
        return ray, tuple(words[0:3]), tuple(words[3:6])
    if kind == "equal_coordinates":
        ray = random_ray(rng)
        lower, upper = box_around(rng, ray, Fraction(1, 4))
        lower = list(lower)
        upper = list(upper)
        for axis in rng.sample(range(3), rng.randint(1, 3)):
            choice = rng.random()
            if choice < 0.4:
                upper[axis] = lower[axis]
            elif choice < 0.7:
                lower[axis] = ray.origin[axis]
            else:
                upper[axis] = ray.origin[axis]
        return ray, tuple(lower), tuple(upper)
    if kind == "axis_parallel":
        ray = random_ray(rng)
        direction = [rng.choice((0, SIGN)) for _ in range(3)]
        axis = rng.randrange(3)
        direction[axis] = magnitude(rng, "mid")
        if rng.random() < 0.3:
            direction[(axis + 1) % 3] = magnitude(rng, "mid")
        ray = ray._replace(dir=tuple(direction))
        lower, upper = box_around(rng, ray, Fraction(1, 2))
        lower = list(lower)
        upper = list(upper)
        # Origin on a slab plane of a zero direction component
        for other in range(3):
            if (direction[other] & 0x7FFFFFFF) == 0 and rng.random() < 0.5:
                if rng.getrandbits(1):
                    lower[other] = ray.origin[other]
                else:
                    upper[other] = ray.origin[other]
        return ray, tuple(lower), tuple(upper)
    if kind == "grazing":
        return touch_kind_case(rng, rng.choice(TOUCH_KINDS))
    if kind == "largest":
        return touch_kind_case(rng, rng.choice(("largest_box", "largest_origin", "largest_dir")))
    if kind == "subnormal":
        return touch_kind_case(rng, rng.choice(("subnormal_dir", "subnormal_box", "tiny_dir")))
    if kind == "interval":
        ray = random_ray(rng)
        lower, upper = box_around(rng, ray, Fraction(1, 8))
        # tmin or tmax at an exact slab distance, or a special interval
        axis = rng.randrange(3)
        o = real(ray.origin[axis])
        d = real(ray.dir[axis])
        if d != 0:
            distance = (real(rng.choice((lower, upper))[axis]) - o) / d
            bits = f32(distance)
            if rng.getrandbits(1):
                ray = ray._replace(tmin=bits, tmax=rng.choice((bits, ra.F32_POS_INF)))
            else:
                ray = ray._replace(tmin=rng.choice((0, ra.F32_NEG_INF)), tmax=bits)
        else:
            tmin, tmax = tmin_tmax(rng)
            ray = ray._replace(tmin=tmin, tmax=tmax)
        if not valid_ray(ray):
            return None
        return ray, lower, upper
    raise ValueError(kind)


def box_line(kind_index, ray, lower, upper):
    origin, rcps, tmin, tmax = ra.box_ray(ray)
    interval = ra.box_interval(origin, rcps, tmin, tmax, lower, upper)
    hit = interval is not None and ra.box_decide(*interval)
    margin = hit and not interval[0] <= interval[1]
    touched = ra.box_touched(ray, lower, upper)
    fields = [f"{kind_index:x}", f"{int(touched)}"]
    fields += [f"{w:08x}" for w in origin]
    fields += [f"{ra.ext_encode(r):010x}" for r in rcps]
    fields += [f"{tmin:08x}", f"{tmax:08x}"]
    fields += [f"{w:08x}" for w in lower]
    fields += [f"{w:08x}" for w in upper]
    fields.append(f"{int(hit)}")
    return " ".join(fields), touched, hit, margin


def box_chunk(job):
    """Lines of one share of the box cases, drawn from the share's own seed."""
    mode, seed, count = job
    rng = random.Random(seed)
    kinds = TOUCH_KINDS if mode == "touch" else BOX_KINDS
    draw = touch_kind_case if mode == "touch" else box_kind_case
    lines = []
    stats = {kind: [0, 0, 0, 0, 0] for kind in kinds}  # cases, touched, hit, rejected, by margin
    index = 0
    while len(lines) < count:
        kind_index = index % len(kinds)
        index += 1
        kind = kinds[kind_index]
        found = None
        while found is None:
            found = draw(rng, kind)
        line, touched, hit, margin = box_line(kind_index, *found)
        if mode == "touch" and kind != "near_miss" and not touched:
            index -= 1
            continue
        lines.append(line)
        stats[kind][0] += 1
        stats[kind][1] += touched
        stats[kind][2] += hit
        stats[kind][3] += touched and not hit
        stats[kind][4] += touched and margin
    return lines, stats, list(ra.exponent_seen)


def run_chunks(worker, jobs, processes):
    if processes > 1:
        with Pool(processes) as pool:
            return pool.map(worker, jobs)
    return [worker(job) for job in jobs]


def share_jobs(mode, seed, count, shares):
    base = count // shares
    return [(mode, seed * 1000 + share, base + (count - base * shares if share == 0 else 0))
            for share in range(shares)]


def gen_box(args):
    mode = args.command
    kinds = TOUCH_KINDS if mode == "box-touch" else BOX_KINDS
    results = run_chunks(box_chunk, share_jobs("touch" if mode == "box-touch" else "box", args.seed,
                                                args.count, args.shares), args.jobs)
    stats = {kind: [0, 0, 0, 0, 0] for kind in kinds}
    exponents = [0, 0]
    with open(args.out, "w") as out:
        out.write(f"# {mode} vectors: seed {args.seed}\n")
        for index, kind in enumerate(kinds):
            out.write(f"# kind {index} {kind}\n")
        out.write(f"# cases {args.count}\n")
        for lines, chunk_stats, seen in results:
            for line in lines:
                out.write(line + "\n")
            for kind in kinds:
                stats[kind] = [a + b for a, b in zip(stats[kind], chunk_stats[kind])]
            exponents = [min(exponents[0], seen[0]), max(exponents[1], seen[1])]
    rejected = 0
    for kind in kinds:
        cases, touched, hit, missed, margin = stats[kind]
        rejected += missed
        print(f"{mode}: {kind:18s} {cases:6d} cases {touched:6d} touched {hit:6d} hit "
              f"{margin:6d} touched and hit by the margin {missed} touched and rejected by the model")
    print(f"{mode}: exponents of rounded results {exponents[0]} .. {exponents[1]}")
    print(f"{mode}: {args.count} cases written to {args.out}, {rejected} touched boxes rejected "
          "by the model")
    return 0


# ============================================================================
# Triangle cases
# ============================================================================

TRI_KINDS = [
    "random_bits", "geometric", "special_values", "degenerate", "edge_hit", "vertex_hit",
    "t_bound", "axis_parallel", "largest", "tiny", "shared_edge", "near_edge", "mixed_scale",
    "extreme_range",
]


def exact_ray(rng, scale="mid"):
    """A ray with short significands, so that points along it are often exact."""
    while True:
        exp_low, exp_high = {"mid": (-6, 6), "large": (100, 124), "tiny": (-126, -100)}[scale]
        origin = tuple(value(rng, exp_low, exp_high, width=rng.choice((0, 2, 4, 8)))
                       if rng.random() < 0.8 else 0 for _ in range(3))
        direction = [value(rng, -4, 4, width=rng.choice((0, 2, 4, 8))) for _ in range(3)]
        for axis in range(3):
            if rng.random() < 0.15:
                direction[axis] = rng.choice((0, SIGN))
        ray = Ray(origin, tuple(direction), rng.choice((0, SIGN)), ra.F32_POS_INF)
        if valid_ray(ray):
            return ray


def triangle_about(rng, centre, size):
    vertices = []
    for _ in range(3):
        vertices.append(tuple(f32(centre[i] + size * Fraction(rng.randrange(-256, 256), 256))
                              for i in range(3)))
    return vertices


def offset_vector(rng, size):
    return [size * Fraction(rng.randrange(-16, 17), 16) for _ in range(3)]


def tri_kind_case(rng, kind):
    if kind == "random_bits":
        ray = bits_ray(rng)
        return ray, [tuple(rng.getrandbits(32) for _ in range(3)) for _ in range(3)]
    if kind == "geometric":
        ray = random_ray(rng, rng.choice(("mid", "mid", "wide")))
        t = Fraction(rng.choice((1, 2, 3, 8)), rng.choice((1, 4)))
        centre = point_on_ray(ray, t)
        size = max(abs(c) for c in centre) * Fraction(1, rng.choice((1, 4, 64))) + Fraction(1, 1 << 30)
        return ray, triangle_about(rng, centre, size)
    if kind == "special_values":
        ray = random_ray(rng)
        centre = point_on_ray(ray, Fraction(2))
        vertices = [list(v) for v in triangle_about(rng, centre, max(abs(c) for c in centre) + 1)]
        for _ in range(rng.randint(1, 4)):
            vertices[rng.randrange(3)][rng.randrange(3)] = rng.choice(SPECIALS)
        return ray, [tuple(v) for v in vertices]
    if kind == "degenerate":
        ray = exact_ray(rng)
        centre = point_on_ray(ray, Fraction(rng.choice((1, 2, 4))))
        a = [f32(c) for c in centre]
        step = offset_vector(rng, Fraction(1, rng.choice((1, 8))))
        b = [f32(real(a[i]) + step[i]) for i in range(3)]
        c = [f32(real(a[i]) - step[i] * rng.choice((1, 2, 3))) for i in range(3)]
        choice = rng.randrange(4)
        if choice == 0:
            vertices = [a, a, a]
        elif choice == 1:
            vertices = [a, b, b]
        elif choice == 2:
            vertices = [a, b, c]  # collinear through the ray's point
        else:
            vertices = [b, a, c]
        rng.shuffle(vertices)
        return ray, [tuple(v) for v in vertices]
    if kind in ("edge_hit", "vertex_hit", "t_bound", "shared_edge"):
        ray = exact_ray(rng)
        t = Fraction(2) ** rng.randint(-2, 3)
        hit_point = point_on_ray(ray, t)
        size = Fraction(1, rng.choice((1, 2, 8, 64)))
        if kind == "vertex_hit":
            anchor = hit_point
            vertices = [anchor,
                        [anchor[i] + e for i, e in enumerate(offset_vector(rng, size))],
                        [anchor[i] + e for i, e in enumerate(offset_vector(rng, size))]]
        else:
            half = offset_vector(rng, size)
            other = offset_vector(rng, size)
            vertices = [[hit_point[i] + half[i] for i in range(3)],
                        [hit_point[i] - half[i] for i in range(3)],
                        [hit_point[i] + other[i] for i in range(3)]]
            if kind == "t_bound":
                # Move the third vertex so that the hit lies inside the triangle
                vertices[2] = [hit_point[i] + other[i] for i in range(3)]
                vertices[0] = [hit_point[i] - other[i] + half[i] for i in range(3)]
                vertices[1] = [hit_point[i] - other[i] - half[i] for i in range(3)]
        vertices = [tuple(f32(c) for c in v) for v in vertices]
        if kind == "shared_edge":
            # The second triangle takes the edge v0-v1 the other way round
            opposite = tuple(f32(real(vertices[0][i]) + real(vertices[1][i]) - real(vertices[2][i]))
                             for i in range(3))
            return ray, vertices, [vertices[1], vertices[0], opposite]
        rng.shuffle(vertices)
        if kind == "t_bound":
            t_bits = ra.f32_exact(t)
            step = rng.choice((0, 0, -1, 1))
            if rng.getrandbits(1):
                ray = ray._replace(tmin=t_bits + step, tmax=ra.F32_POS_INF)
            else:
                ray = ray._replace(tmin=0, tmax=t_bits + step)
        return ray, vertices
    if kind == "axis_parallel":
        ray = exact_ray(rng)
        direction = [rng.choice((0, SIGN)) for _ in range(3)]
        choice = rng.random()
        if choice < 0.4:
            direction[rng.randrange(3)] = rng.choice((ONE, ONE | SIGN, TWO, value(rng, -4, 4)))
        else:
            # Ties between magnitudes decide kz by the lower axis
            magnitude_word = value(rng, -4, 4, 0)
            for axis in rng.sample(range(3), rng.randint(2, 3)):
                direction[axis] = magnitude_word | (rng.getrandbits(1) << 31)
        ray = ray._replace(dir=tuple(direction))
        centre = point_on_ray(ray, Fraction(rng.choice((1, 2, 4))))
        return ray, triangle_about(rng, centre, Fraction(1, rng.choice((1, 4, 1 << 20))))
    if kind == "largest":
        ray = exact_ray(rng, rng.choice(("mid", "large")))
        scale = Fraction(2) ** rng.randint(118, 126)
        centre = point_on_ray(ray, scale * rng.choice((1, -1)))
        if max(abs(c) for c in centre) >= Fraction(2) ** 127:
            return None
        vertices = triangle_about(rng, centre, Fraction(2) ** 126)
        if rng.random() < 0.3:
            vertices = [tuple(rng.choice((0x7F7FFFFF, 0xFF7FFFFF, w)) for w in v) for v in vertices]
        return ray, vertices
    if kind == "tiny":
        ray = exact_ray(rng, rng.choice(("mid", "tiny")))
        direction = tuple(w if rng.random() < 0.5 else
                          (subnormal(rng) if rng.random() < 0.5 else magnitude(rng, "tiny"))
                          for w in ray.dir)
        ray = ray._replace(dir=direction)
        if not valid_ray(ray):
            return None
        t = Fraction(2) ** rng.randint(-2, 2)
        centre = point_on_ray(ray, t)
        size = max(abs(c) for c in centre) / rng.choice((1, 4)) + Fraction(1, 1 << 149)
        return ray, triangle_about(rng, centre, size)
    if kind == "near_edge":
        # An edge through the ray's point, then one coordinate moved by a unit in
        # the last place, so that an edge function cancels to a few bits
        found = None
        while found is None:
            found = tri_kind_case(rng, rng.choice(("edge_hit", "vertex_hit")))
        ray, vertices = found
        vertices = [list(v) for v in vertices]
        vertex = rng.randrange(3)
        axis = rng.randrange(3)
        word = vertices[vertex][axis]
        if (word & 0x7FFFFFFF) not in (0, 0x7F7FFFFF):
            vertices[vertex][axis] = f32_step(word, bool(rng.getrandbits(1)))
        return ray, [tuple(v) for v in vertices]
    if kind == "mixed_scale":
        # Vertices and origin of far apart magnitudes, so that the translation
        # aligns operands across a wide exponent gap
        ray = random_ray(rng, "wide")
        t = Fraction(2) ** rng.randint(-40, 40)
        centre = point_on_ray(ray, t)
        size = max(abs(c) for c in centre) * Fraction(1, rng.choice((1, 1 << 10, 1 << 20)))
        size += Fraction(1, 1 << 140)
        return ray, triangle_about(rng, centre, size)
    if kind == "extreme_range":
        # Ends of the exponent range: subnormal directions with vertices of the
        # largest magnitudes far from the origin, or one direction component of
        # the largest magnitude with subnormal vertices about the origin
        if rng.getrandbits(1):
            direction = tuple(rng.choice((0x00000001, 0x80000001, subnormal(rng))) for _ in range(3))
            sign = rng.getrandbits(1)
            origin = tuple(magnitude(rng, "large", sign) for _ in range(3))
            vertices = [tuple(magnitude(rng, "large", 1 - sign) for _ in range(3)) for _ in range(3)]
        else:
            direction = [subnormal(rng) for _ in range(3)]
            direction[rng.randrange(3)] = magnitude(rng, "large")
            origin = tuple(rng.choice((0, SIGN, subnormal(rng))) for _ in range(3))
            vertices = [tuple(subnormal(rng) for _ in range(3)) for _ in range(3)]
        tmin, tmax = rng.choice(((0, ra.F32_POS_INF), (ra.F32_NEG_INF, ra.F32_POS_INF),
                                 (subnormal(rng, 0), ra.F32_MAX)))
        ray = Ray(origin, tuple(direction), tmin, tmax)
        if not valid_ray(ray):
            return None
        return ray, vertices
    raise ValueError(kind)


def tri_line(kind_index, group, ray, vertices, hit):
    origin, kx, ky, kz, sx, sy, sz, tmin, tmax = ra.tri_ray(ray)
    fields = [f"{kind_index:x}", f"{group:x}"]
    fields += [f"{w:08x}" for w in origin]
    fields += [f"{kx:x}", f"{ky:x}", f"{kz:x}"]
    fields += [f"{ra.ext_encode(s):010x}" for s in (sx, sy, sz)]
    fields += [f"{tmin:08x}", f"{tmax:08x}"]
    fields += [f"{w:08x}" for v in vertices for w in v]
    fields.append(f"{int(hit)}")
    return " ".join(fields)


def tri_chunk(job):
    _, seed, count = job
    rng = random.Random(seed)
    lines = []
    stats = {kind: [0, 0] for kind in TRI_KINDS}
    index = 0
    while len(lines) < count:
        kind_index = index % len(TRI_KINDS)
        index += 1
        kind = TRI_KINDS[kind_index]
        found = None
        while found is None:
            found = tri_kind_case(rng, kind)
        ray = found[0]
        for vertices in found[1:]:
            if len(lines) == count:
                break
            hit = ra.tri_hit(ray, *vertices)
            lines.append(tri_line(kind_index, 0, ray, vertices, hit))
            stats[kind][0] += 1
            stats[kind][1] += hit
    return lines, stats, list(ra.exponent_seen)


def gen_tri(args):
    results = run_chunks(tri_chunk, share_jobs("tri", args.seed, args.count, args.shares), args.jobs)
    stats = {kind: [0, 0] for kind in TRI_KINDS}
    exponents = [0, 0]
    with open(args.out, "w") as out:
        out.write(f"# tri vectors: seed {args.seed}\n")
        for index, kind in enumerate(TRI_KINDS):
            out.write(f"# kind {index} {kind}\n")
        out.write(f"# cases {args.count}\n")
        for lines, chunk_stats, seen in results:
            for line in lines:
                out.write(line + "\n")
            for kind in TRI_KINDS:
                stats[kind] = [a + b for a, b in zip(stats[kind], chunk_stats[kind])]
            exponents = [min(exponents[0], seen[0]), max(exponents[1], seen[1])]
    for kind in TRI_KINDS:
        print(f"tri: {kind:16s} {stats[kind][0]:6d} cases {stats[kind][1]:6d} hit")
    print(f"tri: exponents of rounded results {exponents[0]} .. {exponents[1]}")
    print(f"tri: {args.count} cases written to {args.out}")
    return 0


# ============================================================================
# Watertightness on closed meshes
# ============================================================================

def read_mesh(path):
    vertices = []
    faces = []
    inside_points = []
    with open(path) as mesh:
        for line in mesh:
            words = line.split()
            if not words or words[0].startswith("#"):
                continue
            if words[0] == "v":
                vertices.append(tuple(int(w, 16) for w in words[1:4]))
            elif words[0] == "f":
                faces.append(tuple(int(w) for w in words[1:4]))
            elif words[0] == "inside":
                inside_points.append(tuple(int(w, 16) for w in words[1:4]))
            else:
                raise ValueError(f"{path}: cannot parse '{line.strip()}'")
    return vertices, faces, inside_points


def check_closed(vertices, faces):
    """Every directed edge appears once and its reverse once."""
    directed = {}
    for face in faces:
        for i in range(3):
            edge = (face[i], face[(i + 1) % 3])
            directed[edge] = directed.get(edge, 0) + 1
    return all(count == 1 and directed.get((b, a)) == 1 for (a, b), count in directed.items())


def edge_point(a, b):
    """An exact binary32 point strictly inside the segment a-b, else its rounded midpoint."""
    for denominator in (2, 4, 8, 16):
        for numerator in range(1, denominator, 2):
            fraction = Fraction(numerator, denominator)
            point = [real(a[i]) + (real(b[i]) - real(a[i])) * fraction for i in range(3)]
            words = [ra.f32_exact(c) for c in point]
            if all(w is not None for w in words):
                return tuple(words), True
    return tuple(f32((real(a[i]) + real(b[i])) / 2) for i in range(3)), False


def direction_to(origin, target):
    """Direction from origin to target, and whether binary32 holds it exactly."""
    exact = [real(target[i]) - real(origin[i]) for i in range(3)]
    words = [f32(c) for c in exact]
    return tuple(words), all(real(words[i]) == exact[i] for i in range(3))


def candidates(ray, triangles, tmax):
    """Triangles that the segment may meet, found in double precision.

    Every point of a triangle lies within its radius of its centroid, so a
    segment farther than that from the centroid cannot meet it. The margin
    covers the double rounding, and a triangle left out can only make the
    occlusion check stricter.
    """
    o = [float(real(w)) for w in ray.origin]
    d = [float(real(w)) for w in ray.dir]
    dd = sum(c * c for c in d)
    chosen = []
    for index, (centre, radius) in enumerate(triangles):
        rel = [centre[i] - o[i] for i in range(3)]
        t = sum(rel[i] * d[i] for i in range(3)) / dd
        t = max(0.0, min(tmax, t))
        gap = math.sqrt(sum((o[i] + t * d[i] - centre[i]) ** 2 for i in range(3)))
        if gap <= radius * 1.05:
            chosen.append(index)
    return chosen


def mesh_rays(rng, vertices, faces, inside_points, random_rays):
    """(kind, ray) pairs from each inside point through vertices, edge points and at random."""
    edges = sorted({tuple(sorted((face[i], face[(i + 1) % 3]))) for face in faces for i in range(3)})
    extent = max(abs(float(real(w))) for v in vertices for w in v)
    rays = []
    exact = {"vertex": 0, "edge_point": 0}
    for origin in inside_points:
        targets = [("vertex", v) for v in vertices]
        for a, b in edges:
            midpoint = tuple(f32((real(vertices[a][i]) + real(vertices[b][i])) / 2) for i in range(3))
            targets.append(("edge_midpoint", midpoint))
            point, is_exact = edge_point(vertices[a], vertices[b])
            if is_exact:
                targets.append(("edge_point", point))
        for kind, target in targets:
            direction, is_exact = direction_to(origin, target)
            if kind in exact and is_exact:
                exact[kind] += 1
            # The segment runs to twice the target, which lies outside a star-shaped mesh
            rays.append((kind, Ray(origin, direction, 0, TWO)))
        for _ in range(random_rays):
            direction = tuple(f32(Fraction(rng.gauss(0.0, 1.0))) for _ in range(3))
            length = math.sqrt(sum(float(real(w)) ** 2 for w in direction))
            scale = Fraction(4.0 * extent / length)
            rays.append(("random", Ray(origin, direction, 0, f32(scale))))
    return rays, exact


def watertight_chunk(job):
    """Lines for the rays of one mesh share: the candidate triangles of each ray."""
    path, seed, share, shares, random_rays, group_base = job
    rng = random.Random(seed)
    vertices, faces, inside_points = read_mesh(path)
    rays, exact = mesh_rays(rng, vertices, faces, inside_points, random_rays)
    triangles = []
    for face in faces:
        points = [[float(real(w)) for w in vertices[i]] for i in face]
        centre = [sum(p[i] for p in points) / 3 for i in range(3)]
        radius = max(math.dist(centre, p) for p in points)
        triangles.append((centre, radius))
    lines = []
    open_rays = []
    counts = {}
    for number, (kind, ray) in enumerate(rays):
        if number % shares != share:
            continue
        counts[kind] = counts.get(kind, 0) + 1
        chosen = candidates(ray, triangles, float(real(ray.tmax)))
        occluded = False
        for index in chosen:
            face = faces[index]
            triangle = [vertices[i] for i in face]
            hit = ra.tri_hit(ray, *triangle)
            occluded |= hit
            lines.append((group_base + number, ray, triangle, hit))
        if not occluded:
            open_rays.append((kind, ray))
    return lines, open_rays, counts, exact, len(rays)


def gen_watertight(args):
    jobs = []
    group_base = 0
    meshes = []
    for mesh_index, path in enumerate(args.meshes):
        vertices, faces, inside_points = read_mesh(path)
        if not check_closed(vertices, faces):
            print(f"watertight: {path} is not a closed, consistently oriented mesh")
            return 1
        rays, _ = mesh_rays(random.Random(args.seed + mesh_index), vertices, faces, inside_points,
                            args.random_rays)
        meshes.append((path, len(faces), len(rays)))
        for share in range(args.shares):
            jobs.append((path, args.seed + mesh_index, share, args.shares, args.random_rays, group_base))
        group_base += len(rays)
    results = run_chunks(watertight_chunk, jobs, args.jobs)

    by_group = []
    open_total = 0
    with open(args.out, "w") as out:
        out.write(f"# watertight vectors: seed {args.seed}\n")
        for index, (path, faces, rays) in enumerate(meshes):
            out.write(f"# kind {index} {path.rsplit('/', 1)[-1]}\n")
        for job, (lines, open_rays, counts, exact, _) in zip(jobs, results):
            mesh_index = args.meshes.index(job[0])
            by_group += [(group, mesh_index, ray, triangle, hit) for group, ray, triangle, hit in lines]
            open_total += len(open_rays)
            for kind, ray in open_rays[:5]:
                print(f"watertight: {job[0]}: {kind} ray not occluded in the model: {ray}")
        by_group.sort(key=lambda entry: entry[0])
        out.write(f"# cases {len(by_group)}\n")
        out.write(f"# groups {group_base}\n")
        for group, mesh_index, ray, triangle, hit in by_group:
            out.write(tri_line(mesh_index, group, ray, triangle, hit) + "\n")

    for index, (path, faces, rays) in enumerate(meshes):
        counts = {}
        exact = {}
        for job, result in zip(jobs, results):
            if job[0] != path:
                continue
            for kind, number in result[2].items():
                counts[kind] = counts.get(kind, 0) + number
            exact = result[3]
        summary = ", ".join(f"{number} {kind}" for kind, number in sorted(counts.items()))
        print(f"watertight: {path.rsplit('/', 1)[-1]}: {faces} triangles, {rays} rays ({summary}); "
              f"exact directions: {exact.get('vertex', 0)} through vertices, "
              f"{exact.get('edge_point', 0)} through edge points")
    print(f"watertight: {len(by_group)} ray and triangle pairs in {group_base} rays written to {args.out}")
    print(f"watertight: {open_total} rays not occluded in the model")
    return 0


# ============================================================================
# Pipeline rate streams
# ============================================================================

def slot_rays(rng, slots):
    rays = []
    for _ in range(slots):
        rays.append(random_ray(rng, rng.choice(("mid", "mid", "wide")))._replace(tmin=0, tmax=ra.F32_POS_INF))
    return rays


def gen_box_rate(args):
    rng = random.Random(args.seed)
    rays = slot_rays(rng, args.slots)
    lines = []
    for slot, ray in enumerate(rays):
        origin, rcps, tmin, tmax = ra.box_ray(ray)
        lines.append("ray " + " ".join([f"{slot:x}"] + [f"{w:08x}" for w in origin]
                                       + [f"{ra.ext_encode(r):010x}" for r in rcps]
                                       + [f"{tmin:08x}", f"{tmax:08x}"]))
    hits = 0
    position = [0] * args.slots
    active = rng.sample(range(args.slots), min(8, args.slots))
    for _ in range(args.count):
        slot = rng.choice(active)
        child = position[slot]
        position[slot] = (child + 1) % 4
        if child == 3:
            active.remove(slot)
            active.append(rng.choice([s for s in range(args.slots) if s not in active] or [slot]))
        ray = rays[slot]
        if rng.random() < 0.1:
            lower = tuple(rng.getrandbits(32) for _ in range(3))
            upper = tuple(rng.getrandbits(32) for _ in range(3))
        else:
            lower, upper = box_around(rng, ray, Fraction(1, rng.choice((2, 16, 256))))
        error = int(rng.random() < 0.03)
        reference = rng.getrandbits(32)
        hit = ra.box_hit(ray, lower, upper)
        hits += hit
        words = list(lower) + list(upper) + [reference, rng.getrandbits(32)]
        lines.append("beat " + " ".join([f"{slot:x}", f"{child:x}", f"{int(child == 3)}", f"{error}"]
                                        + [f"{w:08x}" for w in words] + [f"{int(hit)}"]))
    with open(args.out, "w") as out:
        out.write(f"# box-rate stream: seed {args.seed}\n")
        out.write(f"# slots {args.slots}\n# beats {args.count}\n")
        out.write("\n".join(lines) + "\n")
    print(f"box-rate: {args.count} beats of {args.slots} slots, {hits} hit, written to {args.out}")
    return 0


def gen_tri_rate(args):
    rng = random.Random(args.seed)
    rays = slot_rays(rng, args.slots)
    lines = []
    for slot, ray in enumerate(rays):
        origin, kx, ky, kz, sx, sy, sz, tmin, tmax = ra.tri_ray(ray)
        lines.append("ray " + " ".join([f"{slot:x}"] + [f"{w:08x}" for w in origin]
                                       + [f"{kx:x}", f"{ky:x}", f"{kz:x}"]
                                       + [f"{ra.ext_encode(s):010x}" for s in (sx, sy, sz)]
                                       + [f"{tmin:08x}", f"{tmax:08x}"]))

    def triangle(slot):
        ray = rays[slot]
        t = Fraction(rng.choice((1, 2, 3, 8)), rng.choice((1, 4)))
        centre = point_on_ray(ray, t)
        size = max(abs(c) for c in centre) * Fraction(1, rng.choice((1, 4, 64))) + Fraction(1, 1 << 30)
        vertices = triangle_about(rng, centre, size)
        return vertices, ra.tri_hit(ray, *vertices)

    def beat_lines(slot, index, vertices, hit, last, error_first, error_second):
        v0, v1, v2 = vertices
        first = list(v0) + list(v1) + [v2[0], v2[1]]
        second = [v2[2]] + [rng.getrandbits(32) for _ in range(7)]
        out = []
        for second_beat, words, error in ((0, first, error_first), (1, second, error_second)):
            out.append((slot, "beat " + " ".join(
                [f"{slot:x}", f"{index:x}", f"{second_beat}", f"{int(last and second_beat)}", f"{error}"]
                + [f"{w:08x}" for w in words] + [f"{int(hit)}"])))
        return out

    # Leaves of 1 to max-leaf triangles per slot; beats of different slots interleave
    beats = []
    hits = 0
    while len(beats) < args.count:
        group = rng.sample(range(args.slots), rng.randint(1, min(8, args.slots)))
        streams = {}
        for slot in group:
            count = rng.randint(1, args.max_leaf)
            streams[slot] = []
            for index in range(count):
                vertices, hit = triangle(slot)
                hits += hit
                error = int(rng.random() < 0.02)
                streams[slot] += beat_lines(slot, index, vertices, hit, index == count - 1, error, 0)
        if rng.random() < 0.5:
            # Every first beat of the group, then every second beat back to back
            while any(streams.values()):
                for slot in group:
                    if streams[slot]:
                        beats.append(streams[slot].pop(0)[1])
        else:
            while any(streams.values()):
                slot = rng.choice([s for s in group if streams[s]])
                beats.append(streams[slot].pop(0)[1])
    beats = beats[:args.count]
    with open(args.out, "w") as out:
        out.write(f"# tri-rate stream: seed {args.seed}\n")
        out.write(f"# slots {args.slots}\n# beats {len(beats)}\n")
        out.write("\n".join(lines + beats) + "\n")
    print(f"tri-rate: {len(beats)} beats of {args.slots} slots, written to {args.out}")
    return 0


# ============================================================================
# Command line
# ============================================================================

def main():
    parser = argparse.ArgumentParser(description="Traversal arithmetic test vectors")
    parser.add_argument("command", choices=("rcp", "rcp-sweep", "box", "box-touch", "tri",
                                            "watertight", "box-rate", "tri-rate"))
    parser.add_argument("--count", type=int, default=100000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2, choices=(1, 2))
    parser.add_argument("--shares", type=int, default=2)
    parser.add_argument("--slots", type=int, default=32)
    parser.add_argument("--max-leaf", type=int, default=8, help="triangles per leaf, at most")
    parser.add_argument("--random-rays", type=int, default=100)
    parser.add_argument("--meshes", nargs="*", default=[])
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    start = time.time()
    command = {"rcp": gen_rcp, "rcp-sweep": gen_rcp_sweep, "box": gen_box, "box-touch": gen_box, "tri": gen_tri,
               "watertight": gen_watertight, "box-rate": gen_box_rate, "tri-rate": gen_tri_rate}
    status = command[args.command](args)
    print(f"{args.command}: generated in {time.time() - start:.1f} s")
    return status


if __name__ == "__main__":
    sys.exit(main())
