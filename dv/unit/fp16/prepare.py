"""Write binary16 test vectors for the fp16 unit test.

ml_dtypes has no binary16 type of its own, so NumPy float16 is the reference.
Sums and products are formed in float64, where every sum and product of two
binary16 values is exact, and rounded once to binary16. The same results are
also formed with float16 arithmetic and the two must agree. The limits of the
format come from ml_dtypes.finfo. Conversions to fixed point are modelled with
exact rationals. Each vector file must reach every class of result it is meant
to cover (zero, underflow to zero, subnormal, overflow to infinity, rounding tie), or the script
fails.
"""

import subprocess
import sys
from fractions import Fraction

try:
    import ml_dtypes
    import numpy as np
except ImportError:
    subprocess.run([sys.executable, "-m", "pip", "install", "-q", "numpy", "ml-dtypes"], check=True)
    import ml_dtypes
    import numpy as np

RNG = np.random.default_rng(20261220)
TIE_RNG = np.random.default_rng(20261221)
QUIET_NAN = 0x7E00
TIES_WANTED = 4000
CLASS_MINIMUM = 10

FROM_FIXED_WIDTHS = [12, 16, 36, 37]
TO_FIXED_FORMATS = [(16, 14), (36, 24), (12, -2), (32, 30), (18, 0)]


def as_half(bits):
    return np.array(bits, dtype=np.uint16).view(np.float16)


def half_bits(values):
    return np.asarray(values, dtype=np.float16).view(np.uint16)


def canonical(bits, values):
    """NaN results carry the one quiet NaN the design produces."""
    out = bits.copy()
    out[np.isnan(values)] = QUIET_NAN
    return out


def require(name, counts, wanted, minimum=CLASS_MINIMUM):
    """Fail unless every wanted class of result occurs often enough."""
    short = [f"{key} {counts[key]}" for key in wanted if counts[key] < minimum]
    if short:
        sys.exit(f"{name}: too few vectors of class {', '.join(short)}")
    print(f"{name}: " + ", ".join(f"{key} {value}" for key, value in counts.items()))


def format_limits():
    info = ml_dtypes.finfo(np.float16)
    limits = [info.max, info.smallest_normal, info.smallest_subnormal, info.eps + 1]
    return [int(half_bits(np.float16(value))) for value in limits]


def operand_pairs():
    specials = format_limits() + [0x0000, 0x8000, 0x0001, 0x8001, 0x03FF, 0x83FF, 0x0400, 0x8400, 0x3C00, 0xBC00,
                0x3BFF, 0x3C01, 0x7BFF, 0xFBFF, 0x7C00, 0xFC00, 0x7E00, 0xFE00, 0x7C01, 0x7FFF,
                0x0200, 0x3800, 0x4000, 0x5BFF, 0x1400, 0x0401]
    pairs = [(a, b) for a in specials for b in specials]
    # every exponent pair, with random signs and fractions
    for ea in range(32):
        for eb in range(32):
            for _ in range(12):
                fa, fb = RNG.integers(0, 1024, 2)
                if RNG.integers(0, 4) == 0:
                    fa = RNG.choice([0, 1, 1023, 512])
                    fb = RNG.choice([0, 1, 1023, 512])
                sa, sb = RNG.integers(0, 2, 2)
                pairs.append((int(sa) << 15 | ea << 10 | int(fa), int(sb) << 15 | eb << 10 | int(fb)))
    # near cancellation and near ties
    for _ in range(20000):
        a = int(RNG.integers(0, 0x7C00))
        b = a + int(RNG.integers(-3, 4))
        b = min(max(b, 0), 0x7BFF)
        pairs.append((a, 0x8000 | b))
    random = RNG.integers(0, 65536, (200000, 2))
    pairs += [(int(a), int(b)) for a, b in random]
    return np.array(pairs, dtype=np.uint16)


def is_tie(wide):
    """True where a float64 value lies exactly halfway between two binary16 values."""
    with np.errstate(all="ignore"):
        near = wide.astype(np.float16)
        other = np.nextafter(near, np.where(wide > near, np.float16(np.inf), np.float16(-np.inf)))
        middle = (near.astype(np.float64) + other.astype(np.float64)) / 2
    return np.isfinite(middle) & (middle == wide) & (near.astype(np.float64) != wide)


def tie_pairs(exact):
    """Random operand pairs whose exact result is a rounding tie, found by search."""
    found = []
    while len(found) < TIES_WANTED:
        a_bits = TIE_RNG.integers(0, 0x7C00, 200000, dtype=np.uint32)
        b_bits = (a_bits.astype(np.int64) + TIE_RNG.integers(-0x1800, 0x1800, 200000)).clip(0, 0x7BFF)
        signs = TIE_RNG.integers(0, 4, 200000)
        a_bits = (a_bits | ((signs & 1) << 15)).astype(np.uint16)
        b_bits = (b_bits.astype(np.uint32) | ((signs >> 1) << 15)).astype(np.uint16)
        wide = exact(as_half(a_bits).astype(np.float64), as_half(b_bits).astype(np.float64))
        ties = is_tie(wide)
        found += list(zip(a_bits[ties].tolist(), b_bits[ties].tolist()))
    return np.array(found[:TIES_WANTED], dtype=np.uint16)


def result_classes(wide, result, finite_inputs):
    magnitude = np.abs(result.astype(np.float64))
    tiny = float(ml_dtypes.finfo(np.float16).smallest_normal)
    return {
        "zero": int(np.sum(finite_inputs & (result == 0))),
        "underflow": int(np.sum(finite_inputs & (wide != 0) & (result == 0))),
        "subnormal": int(np.sum((magnitude > 0) & (magnitude < tiny))),
        "overflow": int(np.sum(finite_inputs & np.isinf(result))),
        "tie": int(np.sum(is_tie(wide))),
    }


def binary_vectors(name, exact):
    pairs = np.concatenate([operand_pairs(), tie_pairs(exact)])
    a = as_half(pairs[:, 0])
    b = as_half(pairs[:, 1])
    with np.errstate(all="ignore"):
        wide = exact(a.astype(np.float64), b.astype(np.float64))
        once = wide.astype(np.float16)
        direct = exact(a, b)
    expected = canonical(half_bits(once), once)
    if not np.array_equal(expected, canonical(half_bits(direct), direct)):
        sys.exit(f"{name}: float64 model and float16 arithmetic disagree")
    counts = result_classes(wide, once, np.isfinite(a) & np.isfinite(b))
    # a sum that is not exactly zero is never below the smallest subnormal
    wanted = ["zero", "subnormal", "overflow", "tie"] + (["underflow"] if name == "mul" else [])
    require(name, counts, wanted)
    with open(f"{name}.hex", "w") as handle:
        for (x, y), z in zip(pairs, expected):
            handle.write(f"{x:04x} {y:04x} {z:04x}\n")
    return len(pairs)


def compare_vectors():
    pairs = operand_pairs()
    a = as_half(pairs[:, 0])
    b = as_half(pairs[:, 1])
    with np.errstate(all="ignore"):
        flags = ((a < b).astype(int) << 3) | ((a == b).astype(int) << 2) | ((a > b).astype(int) << 1)
        flags |= (np.isnan(a) | np.isnan(b)).astype(int)
    counts = {"less": int(np.sum(flags == 8)), "equal": int(np.sum(flags == 4)),
              "greater": int(np.sum(flags == 2)), "unordered": int(np.sum(flags == 1))}
    require("compare", counts, list(counts))
    with open("compare.hex", "w") as handle:
        for (x, y), z in zip(pairs, flags):
            handle.write(f"{x:04x} {y:04x} {z:x}\n")
    return len(pairs)


def round_even(value):
    """Nearest integer to a Fraction, ties to even."""
    floor = value.numerator // value.denominator
    rest = value - floor
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and floor % 2 == 1):
        floor += 1
    return floor


def half_value(bits):
    exponent = (bits >> 10) & 31
    fraction = bits & 1023
    sign = -1 if bits >> 15 else 1
    if exponent == 0:
        return sign * Fraction(fraction, 1 << 24)
    return sign * Fraction(1024 + fraction, 1 << 10) * Fraction(2) ** (exponent - 15)


def to_fixed_vectors(width, frac):
    top = (1 << (width - 1)) - 1
    counts = {"zero": 0, "saturated": 0, "tie": 0}
    with open(f"to_fixed_{width}_{frac}.hex", "w") as handle:
        for bits in range(65536):
            exponent = (bits >> 10) & 31
            fraction = bits & 1023
            negative = bits >> 15
            if exponent == 31 and fraction != 0:
                result = 0
            elif exponent == 31:
                result = -top - 1 if negative else top
                counts["saturated"] += 1
            else:
                scaled = half_value(bits) * Fraction(2) ** frac
                result = round_even(scaled)
                counts["tie"] += (scaled - (scaled.numerator // scaled.denominator)) == Fraction(1, 2)
                counts["zero"] += scaled != 0 and result == 0
                counts["saturated"] += not -top - 1 <= result <= top
                result = max(-top - 1, min(top, result))
            handle.write(f"{bits:04x} {result & ((1 << width) - 1):x}\n")
    # with 2^-24 x 2^FRAC >= 1 no input falls between two integers, and the two infinities are
    # the only inputs that saturate in some formats
    require(f"to_fixed {width} {frac}", counts, ["saturated"] + (["zero", "tie"] if frac < 24 else []),
            minimum=2)


def from_fixed_vectors(width):
    rows = []
    top = 1 << (width - 1)
    values = [0, 1, -1, top - 1, -top, 2047, 2048, 2049, -2049, 4095, 4097, 3, 5, -6]
    values += [int(v) for v in RNG.integers(-top, top, 3000, dtype=np.int64)]
    # values with few significant bits land on ties
    values += [int(RNG.integers(1, 1 << 12)) << int(RNG.integers(0, width - 11)) for _ in range(500)]
    values = [v if -top <= v < top else v % top for v in values]
    for exponent in range(-128, 128):
        for value in RNG.choice(values, 60):
            rows.append((int(value), exponent))
    for value in values:
        rows.append((value, int(RNG.integers(-40, 10))))
    # value x 2^exponent is exact in float64 for these widths
    wide = np.array([np.float64(value) * np.float64(2.0) ** exponent for value, exponent in rows])
    with np.errstate(all="ignore"):
        once = wide.astype(np.float16)
    counts = result_classes(wide, once, np.ones(len(rows), dtype=bool))
    require(f"from_fixed {width}", counts, ["zero", "underflow", "subnormal", "overflow", "tie"])
    with open(f"from_fixed_{width}.hex", "w") as handle:
        for (value, exponent), result in zip(rows, half_bits(once)):
            handle.write(f"{value & ((1 << width) - 1):x} {exponent & 255:02x} {int(result):04x}\n")
    return len(rows)


def main():
    binary_vectors("add", lambda x, y: x + y)
    binary_vectors("mul", lambda x, y: x * y)
    compare_vectors()
    for width in FROM_FIXED_WIDTHS:
        from_fixed_vectors(width)
    for width, frac in TO_FIXED_FORMATS:
        to_fixed_vectors(width, frac)


if __name__ == "__main__":
    main()
