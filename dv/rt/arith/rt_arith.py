#!/usr/bin/env python3
# ============================================================================
# rt_arith.py
# Exact model of the traversal unit arithmetic
# ============================================================================

"""Exact model of the ray setup, box test and triangle test.

Finite nonzero values are Fractions. Zeros, infinities and the NaN are the
Python floats 0.0, -0.0, inf, -inf and nan, so that a signed zero keeps its
sign. Every operation forms its exact result and rounds it once to 24
significant bits, nearest even, with an unbounded exponent that is asserted
to fit the 12-bit field of the extended format. A zero sum is +0, and a
product keeps the sign rule of binary32. Rays, boxes and vertices are
given as binary32 bit patterns.
"""

import argparse
import math
import random
import struct
import sys
from collections import namedtuple
from fractions import Fraction
from functools import lru_cache

# ============================================================================
# Format
# ============================================================================

SIG_BITS = 24
FRAC_BITS = 23
EXT_EXP_BITS = 12
EXT_EXP_MIN = -(1 << (EXT_EXP_BITS - 1))
EXT_EXP_MAX = (1 << (EXT_EXP_BITS - 1)) - 1
EXT_WIDTH = 4 + EXT_EXP_BITS + FRAC_BITS

EXT_NAN_BIT = EXT_WIDTH - 1
EXT_INF_BIT = EXT_WIDTH - 2
EXT_ZERO_BIT = EXT_WIDTH - 3
EXT_SIGN_BIT = EXT_WIDTH - 4

POS_ZERO = 0.0
NEG_ZERO = -0.0
POS_INF = math.inf
NEG_INF = -math.inf
NAN = math.nan
ONE = Fraction(1)

# Relative margin of the box test
BOX_MARGIN = Fraction(1, 1 << 21)

# Binary32 encodings
F32_POS_INF = 0x7F800000
F32_NEG_INF = 0xFF800000
F32_QNAN = 0x7FC00000
F32_MAX = 0x7F7FFFFF
F32_MIN_SUB = 0x00000001

# Extremes of the exponents that rnd produced, for the range check
exponent_seen = [0, 0]


# ============================================================================
# Classification
# ============================================================================

def is_nan(x):
    return type(x) is float and x != x


def is_inf(x):
    return type(x) is float and (x == POS_INF or x == NEG_INF)


def is_zero(x):
    return type(x) is float and x == 0.0


def is_finite(x):
    return type(x) is Fraction or (x == 0.0)


def sign_bit(x):
    if type(x) is Fraction:
        return 1 if x._numerator < 0 else 0
    if x != x:
        return 0
    return 1 if math.copysign(1.0, x) < 0 else 0


def signed_zero(sign):
    return NEG_ZERO if sign else POS_ZERO


def signed_inf(sign):
    return NEG_INF if sign else POS_INF


# ============================================================================
# Rounding
# ============================================================================

def _split(p, q):
    """Exponent e with 2^e <= p/q < 2^(e+1), for positive integers p and q."""
    e = p.bit_length() - q.bit_length()
    if e >= 0:
        if p < (q << e):
            e -= 1
    elif (p << -e) < q:
        e -= 1
    return e


def _coprime(numerator, denominator):
    # Builds the Fraction without the gcd of its constructor, because the
    # callers pass an odd numerator over a power of two.
    value = object.__new__(Fraction)
    value._numerator = numerator
    value._denominator = denominator
    return value


assert _coprime(3, 4) == Fraction(3, 4) and _coprime(-5, 1) == Fraction(-5)


def _from_parts(sign, m, e):
    """The value (-1)^sign x m x 2^e as a Fraction."""
    if m == 0:
        return signed_zero(sign)
    shift = (m & -m).bit_length() - 1
    m >>= shift
    e += shift
    if sign:
        m = -m
    if e >= 0:
        return _coprime(m << e, 1)
    return _coprime(m, 1 << -e)


def _round(n, d):
    """rnd(n / d) for integers n and d > 0."""
    if n == 0:
        return POS_ZERO
    p = -n if n < 0 else n
    e = _split(p, d)
    shift = FRAC_BITS - e
    if shift >= 0:
        m, r = divmod(p << shift, d)
        half = d
    else:
        half = d << -shift
        m, r = divmod(p, half)
    twice = 2 * r
    if twice > half or (twice == half and (m & 1)):
        m += 1
        if m == 1 << SIG_BITS:
            m >>= 1
            e += 1
    assert EXT_EXP_MIN <= e <= EXT_EXP_MAX, f"exponent {e} outside the extended range"
    if e < exponent_seen[0]:
        exponent_seen[0] = e
    if e > exponent_seen[1]:
        exponent_seen[1] = e
    return _from_parts(n < 0, m, e - FRAC_BITS)


def rnd(x):
    """Round an exact Fraction to 24 significant bits, nearest even (exact zero gives +0)."""
    return _round(x.numerator, x.denominator)


# ============================================================================
# Binary32 and extended encodings
# ============================================================================

@lru_cache(maxsize=1 << 18)
def to_ext(bits):
    """Exact value of a binary32 pattern (NaNs become the canonical NaN)."""
    sign = (bits >> 31) & 1
    exponent = (bits >> FRAC_BITS) & 0xFF
    fraction = bits & ((1 << FRAC_BITS) - 1)
    if exponent == 0xFF:
        return NAN if fraction else signed_inf(sign)
    if exponent == 0:
        if fraction == 0:
            return signed_zero(sign)
        return _from_parts(sign, fraction, -149)
    return _from_parts(sign, fraction | (1 << FRAC_BITS), exponent - 150)


from_bits = to_ext


def round_f32(x):
    """Binary32 pattern of an exact value rounded as binary32 (subnormals, overflow to inf)."""
    if isinstance(x, float):
        if x != x:
            return F32_QNAN
        if x == POS_INF:
            return F32_POS_INF
        if x == NEG_INF:
            return F32_NEG_INF
        return 0x80000000 if sign_bit(x) else 0
    if x == 0:
        return 0
    sign = 1 if x < 0 else 0
    p = abs(x.numerator)
    q = x.denominator
    e = _split(p, q)
    if e < -126:
        e = -126
    shift = FRAC_BITS - e
    if shift >= 0:
        m, r = divmod(p << shift, q)
        half = q
    else:
        m, r = divmod(p, q << -shift)
        half = q << -shift
    twice = 2 * r
    if twice > half or (twice == half and (m & 1)):
        m += 1
    if m >= 1 << SIG_BITS:
        m >>= 1
        e += 1
    if m < 1 << FRAC_BITS:
        biased = 0
    else:
        biased = e + 127
    if biased >= 0xFF:
        return F32_NEG_INF if sign else F32_POS_INF
    return (sign << 31) | (biased << FRAC_BITS) | (m & ((1 << FRAC_BITS) - 1))


def f32_exact(x):
    """Binary32 pattern of a value that binary32 holds exactly, else None."""
    bits = round_f32(x)
    if is_nan(x):
        return bits
    back = to_ext(bits)
    if isinstance(x, float):
        return bits if back == x and sign_bit(back) == sign_bit(x) else None
    return bits if back == x else None


def ext_encode(x):
    """Bits of fp_ext_t: {nan, infinity, zero, sign, exponent[11:0], fraction[22:0]}."""
    if is_nan(x):
        return 1 << EXT_NAN_BIT
    if is_inf(x):
        return (1 << EXT_INF_BIT) | (sign_bit(x) << EXT_SIGN_BIT)
    if is_zero(x):
        return (1 << EXT_ZERO_BIT) | (sign_bit(x) << EXT_SIGN_BIT)
    p = abs(x.numerator)
    q = x.denominator
    e = _split(p, q)
    shift = FRAC_BITS - e
    scaled = Fraction(p << shift, q) if shift >= 0 else Fraction(p, q << -shift)
    assert scaled.denominator == 1, "value is not a rounded one"
    m = scaled.numerator
    assert EXT_EXP_MIN <= e <= EXT_EXP_MAX
    return ((sign_bit(x) << EXT_SIGN_BIT) | ((e & ((1 << EXT_EXP_BITS) - 1)) << FRAC_BITS)
            | (m & ((1 << FRAC_BITS) - 1)))


def ext_decode(bits):
    """Value of fp_ext_t bits."""
    if (bits >> EXT_NAN_BIT) & 1:
        return NAN
    sign = (bits >> EXT_SIGN_BIT) & 1
    if (bits >> EXT_INF_BIT) & 1:
        return signed_inf(sign)
    if (bits >> EXT_ZERO_BIT) & 1:
        return signed_zero(sign)
    exponent = (bits >> FRAC_BITS) & ((1 << EXT_EXP_BITS) - 1)
    if exponent >> (EXT_EXP_BITS - 1):
        exponent -= 1 << EXT_EXP_BITS
    fraction = bits & ((1 << FRAC_BITS) - 1)
    return _from_parts(sign, fraction | (1 << FRAC_BITS), exponent - FRAC_BITS)


def ext_valid(bits):
    """True when the bits follow the encoding rules of fp_ext_t."""
    flags = (bits >> EXT_ZERO_BIT) & 7
    if flags not in (0, 1, 2, 4):
        return False
    if flags:
        if bits & ((1 << (EXT_EXP_BITS + FRAC_BITS)) - 1):
            return False
        if flags == 4 and (bits >> EXT_SIGN_BIT) & 1:
            return False
    return True


# ============================================================================
# Comparisons
# ============================================================================

def less(a, b):
    """a < b for model values (False when either is the NaN)."""
    if type(a) is Fraction and type(b) is Fraction:
        return a.numerator * b.denominator < b.numerator * a.denominator
    return a < b


def less_equal(a, b):
    """a <= b for model values (False when either is the NaN), with -0 == +0."""
    if type(a) is Fraction and type(b) is Fraction:
        return a.numerator * b.denominator <= b.numerator * a.denominator
    return a <= b


def sign_of(x):
    """-1, 0 or 1 (0 for zeros and the NaN)."""
    if type(x) is Fraction:
        return -1 if x.numerator < 0 else 1
    if x != x or x == 0.0:
        return 0
    return -1 if x < 0 else 1


# ============================================================================
# Operations
# ============================================================================

def neg(x):
    if type(x) is Fraction:
        return _coprime(-x.numerator, x.denominator)
    if x != x:
        return NAN
    return -x


def _exact_product(a, b):
    """Exact a x b: a Fraction, a signed zero, a signed infinity or the NaN."""
    if type(a) is Fraction and type(b) is Fraction:
        return a * b
    if is_nan(a) or is_nan(b):
        return NAN
    sign = sign_bit(a) ^ sign_bit(b)
    if is_inf(a) or is_inf(b):
        if is_zero(a) or is_zero(b):
            return NAN
        return signed_inf(sign)
    return signed_zero(sign)


def _round_sum(a, b):
    """rnd(a + b) of two exact terms in the same representation."""
    a_number = type(a) is Fraction
    b_number = type(b) is Fraction
    if a_number and b_number:
        a_den = a.denominator
        b_den = b.denominator
        return _round(a.numerator * b_den + b.numerator * a_den, a_den * b_den)
    if is_nan(a) or is_nan(b):
        return NAN
    a_inf = is_inf(a)
    b_inf = is_inf(b)
    if a_inf or b_inf:
        if a_inf and b_inf and a != b:
            return NAN
        return a if a_inf else b
    if a_number:
        return rnd(a)
    if b_number:
        return rnd(b)
    return POS_ZERO


def add(a, b):
    return _round_sum(a, b)


def sub(a, b):
    return _round_sum(a, neg(b))


def mul(a, b):
    if type(a) is Fraction and type(b) is Fraction:
        return _round(a.numerator * b.numerator, a.denominator * b.denominator)
    return _exact_product(a, b)


def dot2(a, b, c, d):
    """rnd(a x b + c x d), rounded once."""
    if type(a) is Fraction and type(b) is Fraction and type(c) is Fraction and type(d) is Fraction:
        left_den = a.denominator * b.denominator
        right_den = c.denominator * d.denominator
        return _round(a.numerator * b.numerator * right_den + c.numerator * d.numerator * left_den,
                      left_den * right_den)
    return _round_sum(_exact_product(a, b), _exact_product(c, d))


def rcp(bits):
    """Reciprocal of a binary32 pattern, correctly rounded into the extended format."""
    x = to_ext(bits)
    if is_nan(x):
        return NAN
    if is_inf(x):
        return signed_zero(sign_bit(x))
    if is_zero(x):
        return signed_inf(sign_bit(x))
    return _round(x.denominator * (-1 if x < 0 else 1), abs(x.numerator))


def rcp_bits(bits):
    return ext_encode(rcp(bits))


# ============================================================================
# Ray checks and setup
# ============================================================================

Ray = namedtuple("Ray", "origin dir tmin tmax")


def f32_is_nan(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x007FFFFF) != 0


def f32_is_inf(bits):
    return (bits & 0x7FFFFFFF) == 0x7F800000


def ray_invalid(ray):
    """Invalid ray: a NaN anywhere, an infinite origin or direction, an all-zero direction."""
    words = list(ray.origin) + list(ray.dir) + [ray.tmin, ray.tmax]
    if any(f32_is_nan(w) for w in words):
        return True
    if any(f32_is_inf(w) for w in list(ray.origin) + list(ray.dir)):
        return True
    return all((w & 0x7FFFFFFF) == 0 for w in ray.dir)


def ray_empty(ray):
    """tmin > tmax, binary32 compare with -0 == +0 (for a valid ray)."""
    return to_ext(ray.tmin) > to_ext(ray.tmax)


@lru_cache(maxsize=1 << 16)
def setup(direction):
    """(kx, ky, kz, Sx, Sy, Sz) of a direction given as three binary32 patterns."""
    magnitude = [w & 0x7FFFFFFF for w in direction]
    kz = 0
    if magnitude[1] > magnitude[kz]:
        kz = 1
    if magnitude[2] > magnitude[kz]:
        kz = 2
    kx = (kz + 1) % 3
    ky = (kx + 1) % 3
    if (direction[kz] >> 31) & 1:
        kx, ky = ky, kx
    sz = rcp(direction[kz])
    sx = mul(to_ext(direction[kx]), sz)
    sy = mul(to_ext(direction[ky]), sz)
    return kx, ky, kz, sx, sy, sz


@lru_cache(maxsize=1 << 16)
def reciprocals(direction):
    return tuple(rcp(w) for w in direction)


def box_ray(ray):
    """Box pipeline ray data: origin bits, reciprocals, tmin and tmax bits."""
    return tuple(ray.origin), reciprocals(tuple(ray.dir)), ray.tmin, ray.tmax


def tri_ray(ray):
    """Triangle pipeline ray data: origin bits, kx, ky, kz, Sx, Sy, Sz, tmin and tmax bits."""
    kx, ky, kz, sx, sy, sz = setup(tuple(ray.dir))
    return tuple(ray.origin), kx, ky, kz, sx, sy, sz, ray.tmin, ray.tmax


# ============================================================================
# Box test
# ============================================================================

def box_interval(origin, rcps, tmin, tmax, lower, upper):
    """Computed (entry, exit) of the slab test, or None for a box with a NaN coordinate."""
    low = [to_ext(w) for w in lower]
    high = [to_ext(w) for w in upper]
    if any(is_nan(v) for v in low + high):
        return None

    entry = to_ext(tmin)
    leave = to_ext(tmax)
    for axis in range(3):
        o = to_ext(origin[axis])
        t0 = mul(sub(low[axis], o), rcps[axis])
        t1 = mul(sub(high[axis], o), rcps[axis])
        if is_nan(t0) or is_nan(t1):
            continue
        near, far = (t0, t1) if less_equal(t0, t1) else (t1, t0)
        if less(entry, near):
            entry = near
        if less(far, leave):
            leave = far
    return entry, leave


def box_decide(entry, leave):
    """Hit from the computed entry and exit, with the relative margin."""
    if entry == POS_INF or leave == NEG_INF:
        return False
    if less_equal(entry, leave):
        return True
    difference = sub(entry, leave)
    bound = max(abs(Fraction(entry)), abs(Fraction(leave))) * BOX_MARGIN
    return less_equal(difference, bound)


def box_test(origin, rcps, tmin, tmax, lower, upper):
    """Slab test on box ray data (origin, tmin, tmax, bounds as bits; rcps as values)."""
    interval = box_interval(origin, rcps, tmin, tmax, lower, upper)
    return interval is not None and box_decide(*interval)


def box_hit(ray, lower, upper):
    """Box outcome for a ray given as binary32 patterns (setup included)."""
    origin, rcps, tmin, tmax = box_ray(ray)
    return box_test(origin, rcps, tmin, tmax, lower, upper)


def _real(x):
    """Exact value with signed zeros folded to 0 (infinities stay floats)."""
    if is_zero(x):
        return Fraction(0)
    return x


def box_touched(ray, lower, upper):
    """True when some real t in [tmin, tmax] puts origin + t dir in the closed box."""
    low = [to_ext(w) for w in lower]
    high = [to_ext(w) for w in upper]
    if any(is_nan(v) for v in low + high):
        return False
    first = _real(to_ext(ray.tmin))
    last = _real(to_ext(ray.tmax))
    for axis in range(3):
        lo = _real(low[axis])
        hi = _real(high[axis])
        if lo > hi or lo == POS_INF or hi == NEG_INF:
            return False
        o = _real(to_ext(ray.origin[axis]))
        d = _real(to_ext(ray.dir[axis]))
        if d == 0:
            if not lo <= o <= hi:
                return False
            continue
        bounds = []
        for b in (lo, hi):
            if is_inf(b):
                bounds.append(b if d > 0 else -b)
            else:
                bounds.append((b - o) / d)
        near, far = min(bounds), max(bounds)
        if near > first:
            first = near
        if far < last:
            last = far
    return first <= last and first != POS_INF and last != NEG_INF


# ============================================================================
# Triangle test
# ============================================================================

def _shear(point, kx, ky, kz, sx, sy, sz):
    x = dot2(neg(sx), point[kz], point[kx], ONE)
    y = dot2(neg(sy), point[kz], point[ky], ONE)
    z = mul(sz, point[kz])
    return x, y, z


def tri_test(origin, kx, ky, kz, sx, sy, sz, tmin, tmax, v0, v1, v2):
    """Watertight test on triangle ray data (bits, axes and shear values)."""
    vertices = [to_ext(w) for w in list(v0) + list(v1) + list(v2)]
    if any(not is_finite(v) for v in vertices):
        return False

    o = [to_ext(w) for w in origin]
    a = [sub(vertices[i], o[i]) for i in range(3)]
    b = [sub(vertices[3 + i], o[i]) for i in range(3)]
    c = [sub(vertices[6 + i], o[i]) for i in range(3)]

    ax, ay, az = _shear(a, kx, ky, kz, sx, sy, sz)
    bx, by, bz = _shear(b, kx, ky, kz, sx, sy, sz)
    cx, cy, cz = _shear(c, kx, ky, kz, sx, sy, sz)

    u = dot2(cx, by, neg(cy), bx)
    v = dot2(ax, cy, neg(ay), cx)
    w = dot2(bx, ay, neg(by), ax)
    signs = (sign_of(u), sign_of(v), sign_of(w))
    if -1 in signs and 1 in signs:
        return False

    det = add(add(u, v), w)
    if sign_of(det) == 0:
        return False
    t = dot2(dot2(u, az, v, bz), ONE, w, cz)
    if sign_of(det) < 0:
        t = neg(t)
        det = neg(det)

    lo = mul(to_ext(tmin), det)
    hi = mul(to_ext(tmax), det)
    return less_equal(lo, t) and less_equal(t, hi)


def tri_hit(ray, v0, v1, v2):
    """Triangle outcome for a ray given as binary32 patterns (setup included)."""
    return tri_test(*tri_ray(ray), v0, v1, v2)


# ============================================================================
# Self-check against binary32 hardware arithmetic
# ============================================================================

def _f32_value(bits):
    return struct.unpack("<f", struct.pack("<I", bits))[0]


def _f32_from_float(value):
    """Binary32 pattern of a double rounded to binary32, None on overflow."""
    try:
        return struct.unpack("<I", struct.pack("<f", value))[0]
    except OverflowError:
        return None


def _normal_f32(bits):
    exponent = (bits >> FRAC_BITS) & 0xFF
    return 0 < exponent < 0xFF


def _random_f32(rng):
    choice = rng.random()
    if choice < 0.5:
        return rng.getrandbits(32)
    exponent = rng.randint(100, 154)
    return (rng.getrandbits(1) << 31) | (exponent << FRAC_BITS) | rng.getrandbits(FRAC_BITS)


def self_check(count, seed):
    """Compare the exact operations with binary32 results of the host where both apply.

    A product, a sum and a reciprocal of binary32 operands computed in double and
    rounded to binary32 are correctly rounded, so they must equal rnd wherever the
    result is a normal binary32 number. A sum of two products is checked where the
    double sum of the exact products is itself exact.
    """
    rng = random.Random(seed)
    checked = {"add": 0, "mul": 0, "rcp": 0, "dot2": 0, "encode": 0, "round_f32": 0}
    failures = 0

    def compare(name, model, host_bits, operands):
        nonlocal failures
        if host_bits is None or not _normal_f32(host_bits):
            return
        checked[name] += 1
        if model != to_ext(host_bits):
            failures += 1
            if failures <= 10:
                print(f"self-check {name} {operands}: model {model} host {to_ext(host_bits)}")

    for _ in range(count):
        a_bits = _random_f32(rng)
        b_bits = _random_f32(rng)
        c_bits = _random_f32(rng)
        d_bits = _random_f32(rng)
        a, b, c, d = (to_ext(w) for w in (a_bits, b_bits, c_bits, d_bits))
        fa, fb, fc, fd = (_f32_value(w) for w in (a_bits, b_bits, c_bits, d_bits))
        if not all(math.isfinite(f) for f in (fa, fb, fc, fd)):
            continue

        compare("add", add(a, b), _f32_from_float(fa + fb), (a_bits, b_bits))
        compare("mul", mul(a, b), _f32_from_float(fa * fb), (a_bits, b_bits))
        if fa != 0.0:
            compare("rcp", rcp(a_bits), _f32_from_float(1.0 / fa), (a_bits,))
        if all(is_finite(v) for v in (a, b, c, d)):
            exact = Fraction(fa) * Fraction(fb) + Fraction(fc) * Fraction(fd)
            host = fa * fb + fc * fd
            if math.isfinite(host) and Fraction(host) == exact:
                compare("dot2", dot2(a, b, c, d), _f32_from_float(host), (a_bits, b_bits, c_bits, d_bits))

        value = ext_decode(ext_encode(mul(a, b)))
        product = mul(a, b)
        checked["encode"] += 1
        if not ext_valid(ext_encode(product)):
            failures += 1
            print(f"self-check encode rules {a_bits:08x} {b_bits:08x}")
        if not (value == product or (is_nan(value) and is_nan(product))):
            failures += 1
            print(f"self-check encode {a_bits:08x} {b_bits:08x}")
        if sign_bit(value) != sign_bit(product):
            failures += 1
            print(f"self-check encode sign {a_bits:08x} {b_bits:08x}")

        host = _f32_from_float(fa * fb)
        if host is not None and is_finite(a) and is_finite(b):
            checked["round_f32"] += 1
            exact = _real(a) * _real(b)
            model = round_f32(exact)
            if (model & 0x7FFFFFFF) != (host & 0x7FFFFFFF) or (exact != 0 and model != host):
                failures += 1
                print(f"self-check round_f32 {a_bits:08x} {b_bits:08x}: {model:08x} {host:08x}")

    # Sums of two products of short significands, whose double sum is exact
    for _ in range(count):
        words = [_short_f32(rng, 124, 130) for _ in range(4)]
        a, b, c, d = (to_ext(w) for w in words)
        fa, fb, fc, fd = (_f32_value(w) for w in words)
        host = fa * fb + fc * fd
        exact = Fraction(fa) * Fraction(fb) + Fraction(fc) * Fraction(fd)
        if Fraction(host) == exact and host != 0.0:
            compare("dot2", dot2(a, b, c, d), _f32_from_float(host), tuple(words))

    for name, number in checked.items():
        print(f"self-check {name}: {number} compared")
    return failures


class _OutOfRange(Exception):
    """An intermediate value left the normal binary32 range."""


def _f32_op(value):
    """Round a double result to binary32, refusing overflow, underflow and midpoints."""
    if value != value or value in (POS_INF, NEG_INF) or value == 0.0:
        return value
    bits = _f32_from_float(value)
    if bits is None or not _normal_f32(bits):
        raise _OutOfRange
    return _f32_value(bits)


def _f32_dot2(a, b, c, d):
    """Binary32 a x b + c x d from exact double products and a correctly rounded double sum.

    A double sum that lies on a binary32 midpoint may have been rounded there, so
    it is refused rather than rounded a second time.
    """
    left = a * b
    right = c * d
    if any(math.isinf(v) or v != v for v in (left, right)):
        return _f32_op(left + right)
    total = math.fsum([left, right])
    if total != 0.0 and (struct.unpack("<Q", struct.pack("<d", total))[0] & ((1 << 29) - 1)) == 1 << 28:
        raise _OutOfRange
    return _f32_op(total)


def _box_float(ray, lower, upper):
    """Box sequence in binary32 host arithmetic."""
    low = [_f32_value(w) for w in lower]
    high = [_f32_value(w) for w in upper]
    if any(v != v for v in low + high):
        return False
    rcps = []
    for w in ray.dir:
        d = _f32_value(w)
        rcps.append(math.copysign(POS_INF, d) if d == 0.0 else _f32_op(1.0 / d))
    entry = _f32_value(ray.tmin)
    leave = _f32_value(ray.tmax)
    for axis in range(3):
        o = _f32_value(ray.origin[axis])
        t0 = _f32_op(_f32_op(low[axis] - o) * rcps[axis])
        t1 = _f32_op(_f32_op(high[axis] - o) * rcps[axis])
        if t0 != t0 or t1 != t1:
            continue
        entry = max(entry, min(t0, t1))
        leave = min(leave, max(t0, t1))
    if entry == POS_INF or leave == NEG_INF:
        return False
    if entry <= leave:
        return True
    return _f32_op(entry - leave) <= max(abs(entry), abs(leave)) * 2.0 ** -21


def _tri_float(ray, v0, v1, v2):
    """Triangle sequence in binary32 host arithmetic."""
    vertices = [[_f32_value(w) for w in v] for v in (v0, v1, v2)]
    if any(not math.isfinite(c) for v in vertices for c in v):
        return False
    direction = [_f32_value(w) for w in ray.dir]
    kz = max(range(3), key=lambda i: (abs(direction[i]), -i))
    kx = (kz + 1) % 3
    ky = (kx + 1) % 3
    if math.copysign(1.0, direction[kz]) < 0:
        kx, ky = ky, kx
    sz = _f32_op(1.0 / direction[kz])
    sx = _f32_op(direction[kx] * sz)
    sy = _f32_op(direction[ky] * sz)
    origin = [_f32_value(w) for w in ray.origin]
    sheared = []
    for vertex in vertices:
        p = [_f32_op(vertex[i] - origin[i]) for i in range(3)]
        sheared.append((_f32_dot2(-sx, p[kz], p[kx], 1.0), _f32_dot2(-sy, p[kz], p[ky], 1.0),
                        _f32_op(sz * p[kz])))
    (ax, ay, az), (bx, by, bz), (cx, cy, cz) = sheared
    u = _f32_dot2(cx, by, -cy, bx)
    v = _f32_dot2(ax, cy, -ay, cx)
    w = _f32_dot2(bx, ay, -by, ax)
    if (u < 0 or v < 0 or w < 0) and (u > 0 or v > 0 or w > 0):
        return False
    det = _f32_op(_f32_op(u + v) + w)
    if det == 0:
        return False
    t = _f32_dot2(_f32_dot2(u, az, v, bz), 1.0, w, cz)
    if det < 0:
        t, det = -t, -det
    lo = _f32_op(_f32_value(ray.tmin) * det)
    hi = _f32_op(_f32_value(ray.tmax) * det)
    return lo <= t <= hi


def _short_f32(rng, low, high):
    """Binary32 pattern with a random short significand and an exponent in [low, high]."""
    width = rng.choice((1, 3, 8, 12, 23, 23))
    fraction = rng.getrandbits(width) << (FRAC_BITS - width) if width else 0
    return (rng.getrandbits(1) << 31) | (rng.randint(low, high) << FRAC_BITS) | fraction


def sequence_check(count, seed):
    """Compare box_hit and tri_hit with the host binary32 sequences where these apply."""
    rng = random.Random(seed)
    compared = {"box": 0, "tri": 0}
    outcomes = {"box": [0, 0], "tri": [0, 0]}
    failures = 0
    for _ in range(count):
        origin = tuple(_short_f32(rng, 120, 132) for _ in range(3))
        direction = [_short_f32(rng, 118, 130) for _ in range(3)]
        if rng.random() < 0.2:
            direction[rng.randrange(3)] = rng.choice((0, 0x80000000))
        if all((w & 0x7FFFFFFF) == 0 for w in direction):
            continue
        ray = Ray(origin, tuple(direction), rng.choice((0, 0x80000000, 0x3F800000)),
                  rng.choice((F32_POS_INF, 0x4B000000, 0x41200000)))
        t = rng.choice((1, 2, 4, 0.5))
        centre = [_f32_value(origin[i]) + t * _f32_value(direction[i]) for i in range(3)]
        if rng.random() < 0.5:
            lower = tuple(_short_f32(rng, 120, 132) for _ in range(3))
            upper = tuple(_short_f32(rng, 120, 132) for _ in range(3))
        else:
            size = [abs(c) * rng.choice((0.001, 0.1, 1.0)) for c in centre]
            lower = tuple(_f32_from_float(centre[i] - rng.uniform(-0.5, 1.0) * size[i]) for i in range(3))
            upper = tuple(_f32_from_float(centre[i] + rng.uniform(-0.5, 1.0) * size[i]) for i in range(3))
        try:
            expected = _box_float(ray, lower, upper)
        except _OutOfRange:
            expected = None
        if expected is not None:
            compared["box"] += 1
            model = box_hit(ray, lower, upper)
            outcomes["box"][model] += 1
            if model != expected:
                failures += 1
                print(f"sequence-check box {ray} {lower} {upper}: model {model} host {expected}")

        # A triangle around a point of the ray, so that about half are hit
        scale = max(abs(c) for c in centre) * rng.choice((0.01, 0.1, 1.0)) + 1.0
        vertices = []
        for _ in range(3):
            vertex = tuple(_f32_from_float(centre[i] + rng.uniform(-scale, scale)) for i in range(3))
            vertices.append(vertex)
        try:
            expected = _tri_float(ray, *vertices)
        except _OutOfRange:
            expected = None
        if expected is not None:
            compared["tri"] += 1
            model = tri_hit(ray, *vertices)
            outcomes["tri"][model] += 1
            if model != expected:
                failures += 1
                print(f"sequence-check tri {ray} {vertices}: model {model} host {expected}")
    for name, number in compared.items():
        print(f"sequence-check {name}: {number} compared, {outcomes[name][1]} hit, "
              f"{outcomes[name][0]} missed")
    return failures


def directed_check():
    """Special values and the review cases of the box test."""
    failures = 0

    def expect(name, seen, wanted):
        nonlocal failures
        if seen != wanted:
            failures += 1
            print(f"directed {name}: seen {seen!r} wanted {wanted!r}")

    inf_bits = 1 << EXT_INF_BIT
    zero_bits = 1 << EXT_ZERO_BIT
    sign = 1 << EXT_SIGN_BIT
    expect("rcp +0", rcp_bits(0x00000000), inf_bits)
    expect("rcp -0", rcp_bits(0x80000000), inf_bits | sign)
    expect("rcp +inf", rcp_bits(F32_POS_INF), zero_bits)
    expect("rcp -inf", rcp_bits(F32_NEG_INF), zero_bits | sign)
    expect("rcp nan", rcp_bits(0xFFC00001), 1 << EXT_NAN_BIT)
    expect("rcp 1", rcp_bits(0x3F800000), 0)
    expect("rcp -2", rcp_bits(0xC0000000), sign | ((-1 & 0xFFF) << FRAC_BITS))
    expect("rcp smallest subnormal", rcp_bits(F32_MIN_SUB), 149 << FRAC_BITS)
    expect("rcp 3", ext_decode(rcp_bits(0x40400000)), rnd(Fraction(1, 3)))
    expect("rcp largest", rcp_bits(F32_MAX) >> FRAC_BITS, (-128) & 0xFFF)
    expect("to_ext -0 sign", ext_encode(to_ext(0x80000000)), zero_bits | sign)
    expect("round 1+2^-24", rnd(1 + Fraction(1, 1 << 24)), ONE)
    expect("round 1+3x2^-24", rnd(1 + Fraction(3, 1 << 24)), 1 + Fraction(2, 1 << 23))
    expect("inf x 0", is_nan(mul(POS_INF, NEG_ZERO)), True)
    expect("inf - inf", is_nan(sub(POS_INF, POS_INF)), True)
    expect("dot2 cancel", dot2(Fraction(3), Fraction(5), Fraction(-5), Fraction(3)), POS_ZERO)

    # Subnormal direction: its reciprocal is 2^140, beyond binary32
    ray = Ray((0, 0, 0), (0x00000800, 0, 0), 0, F32_POS_INF)
    box = ((0x38800000, 0xBF800000, 0xBF800000), (0x3F800000, 0x3F800000, 0x3F800000))
    expect("subnormal direction hit", box_hit(ray, *box), True)
    expect("subnormal direction touched", box_touched(ray, *box), True)

    # Bound 2^127 with the origin at -2^127: the difference is 2^128
    ray = Ray((0xFF000000, 0, 0), (0x3F800000, 0, 0), 0, F32_POS_INF)
    box = ((0x7F000000, 0xBF800000, 0xBF800000), (0x7F7FFFFF, 0x3F800000, 0x3F800000))
    expect("large difference hit", box_hit(ray, *box), True)

    # Ray in the plane of a face with a zero direction component
    ray = Ray((0x3F800000, 0, 0), (0, 0x3F800000, 0), 0, F32_POS_INF)
    box = ((0x3F800000, 0x40000000, 0xBF800000), (0x40000000, 0x40400000, 0x3F800000))
    expect("face plane hit", box_hit(ray, *box), True)

    # A ray that touches an edge only
    ray = Ray((0, 0, 0), (0x3F800000, 0x3F800000, 0), 0, F32_POS_INF)
    box = ((0xBF800000, 0x3F800000, 0xBF800000), (0x3F800000, 0x40000000, 0x3F800000))
    expect("edge touched", box_touched(ray, *box), True)
    expect("edge hit", box_hit(ray, *box), True)
    far = ray._replace(dir=(0x3F800000, 0x3F7FFFFF, 0))
    expect("edge missed", box_touched(far, *box), False)
    expect("edge missed within the margin", box_hit(far, *box), True)

    # Triangle hit at its vertex, with tmax exactly at the hit
    ray = Ray((0, 0, 0), (0, 0, 0x3F800000), 0, 0x40000000)
    v0 = (0, 0, 0x40000000)
    v1 = (0x3F800000, 0, 0x40000000)
    v2 = (0, 0x3F800000, 0x40000000)
    expect("vertex hit", tri_hit(ray, v0, v1, v2), True)
    expect("vertex hit past tmax", tri_hit(ray._replace(tmax=0x3FFFFFFF), v0, v1, v2), False)
    expect("degenerate", tri_hit(ray, v0, v0, v2), False)
    expect("non-finite vertex", tri_hit(ray, v0, v1, (0, 0x7F800000, 0x40000000)), False)
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--self-check", type=int, default=20000, metavar="COUNT")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    failures = directed_check()
    failures += self_check(args.self_check, args.seed)
    failures += sequence_check(args.self_check, args.seed)
    print(f"self-check exponents seen {exponent_seen[0]} .. {exponent_seen[1]}")
    if failures:
        print(f"self-check: {failures} failures")
        return 1
    print("self-check: 0 failures")
    return 0


if __name__ == "__main__":
    sys.exit(main())
