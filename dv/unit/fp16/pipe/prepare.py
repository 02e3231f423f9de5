"""Write binary16 test vectors for the pipelined operators.

The operand sets of the combinational operators' test are reused, with added pairs whose exact
sum or product lies halfway between two binary16 values, and the compare results. NumPy float16
is the reference throughout.
"""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

import prepare as base  # noqa: E402

np = base.np
RNG = np.random.default_rng(20261221)
TIES_WANTED = 4000


def tie_pairs(exact):
    """Random operand pairs whose exact result is a rounding tie, found by search."""
    found = []
    while len(found) < TIES_WANTED:
        a_bits = RNG.integers(0, 0x7C00, 200000, dtype=np.uint32)
        b_bits = (a_bits.astype(np.int64) + RNG.integers(-0x1800, 0x1800, 200000)).clip(0, 0x7BFF)
        signs = RNG.integers(0, 4, 200000)
        a_bits = (a_bits | ((signs & 1) << 15)).astype(np.uint16)
        b_bits = (b_bits.astype(np.uint32) | ((signs >> 1) << 15)).astype(np.uint16)
        wide = exact(base.as_half(a_bits).astype(np.float64), base.as_half(b_bits).astype(np.float64))
        with np.errstate(all="ignore"):
            near = wide.astype(np.float16)
            other = np.nextafter(near, np.where(wide > near, np.float16(np.inf), np.float16(-np.inf)))
            middle = (near.astype(np.float64) + other.astype(np.float64)) / 2
        ties = np.isfinite(middle) & (middle == wide) & (near.astype(np.float64) != wide)
        found += list(zip(a_bits[ties].tolist(), b_bits[ties].tolist()))
    return np.array(found[:TIES_WANTED], dtype=np.uint16)


def binary_vectors(name, exact):
    pairs = np.concatenate([base.operand_pairs(), tie_pairs(exact)])
    a = base.as_half(pairs[:, 0])
    b = base.as_half(pairs[:, 1])
    with np.errstate(all="ignore"):
        once = exact(a.astype(np.float64), b.astype(np.float64)).astype(np.float16)
        direct = exact(a, b)
    expected = base.canonical(base.half_bits(once), once)
    if not np.array_equal(expected, base.canonical(base.half_bits(direct), direct)):
        sys.exit(f"{name}: float64 model and float16 arithmetic disagree")
    with open(f"{name}.hex", "w") as handle:
        for (x, y), z in zip(pairs, expected):
            handle.write(f"{x:04x} {y:04x} {z:04x}\n")
    return len(pairs)


def compare_vectors():
    pairs = base.operand_pairs()
    a = base.as_half(pairs[:, 0])
    b = base.as_half(pairs[:, 1])
    with np.errstate(all="ignore"):
        flags = ((a < b).astype(int) << 3) | ((a == b).astype(int) << 2) | ((a > b).astype(int) << 1)
        flags |= (np.isnan(a) | np.isnan(b)).astype(int)
    with open("compare.hex", "w") as handle:
        for (x, y), z in zip(pairs, flags):
            handle.write(f"{x:04x} {y:04x} {z:x}\n")
    return len(pairs)


def main():
    count = binary_vectors("add", lambda x, y: x + y)
    binary_vectors("mul", lambda x, y: x * y)
    compares = compare_vectors()
    print(f"{count} pairs each for add and mul, {TIES_WANTED} of them ties, {compares} compares")
    for width in base.FROM_FIXED_WIDTHS + [37]:
        base.from_fixed_vectors(width)
    for width, frac in base.TO_FIXED_FORMATS:
        base.to_fixed_vectors(width, frac)


if __name__ == "__main__":
    main()
