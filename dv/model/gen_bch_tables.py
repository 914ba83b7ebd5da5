#!/usr/bin/env python3
"""Generate the BCH generator polynomials of qph_pkg.

The level-1 code is the narrow-sense binary BCH code of length 2047 over
GF(2^11) with field polynomial x^11 + x^2 + 1, correcting 28 errors. The
header code is the one of length 127 over GF(2^7) with x^7 + x^3 + 1,
correcting two. Each generator is the product of (x + alpha^r) over the
cyclotomic cosets of 1, 3, ..., 2t-1, with alpha = x. The coefficient of x^i
is bit i of the printed constant.
"""

import argparse
import pathlib
import re
import sys

CODES = [
    # name, m, field polynomial, t
    ("BCH_GEN", 11, 0x805, 28),
    ("HDR_BCH_GEN", 7, 0x89, 2),
]


def field_tables(m, poly):
    order = (1 << m) - 1
    exp, log = [0] * (2 * order), [0] * (order + 1)
    x = 1
    for i in range(order):
        exp[i] = exp[i + order] = x
        log[x] = i
        x <<= 1
        if x >> m:
            x ^= poly
    return exp, log, order


def generator(m, poly, t):
    exp, log, order = field_tables(m, poly)

    def mul(a, b):
        return 0 if a == 0 or b == 0 else exp[log[a] + log[b]]

    roots = set()
    for j in range(1, 2 * t, 2):
        r = j
        while r not in roots:
            roots.add(r)
            r = 2 * r % order

    coeffs = [1]
    for r in sorted(roots):
        a = exp[r]
        shifted = [0] + coeffs
        coeffs = [s ^ mul(a, c) for s, c in zip(shifted, coeffs + [0])]
    if any(c > 1 for c in coeffs):
        raise ValueError("generator has coefficients outside GF(2)")
    return sum(c << i for i, c in enumerate(coeffs)), len(coeffs) - 1


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--check", metavar="PKG", help="compare with the constants in this package file")
    opts = parser.parse_args()

    status = 0
    text = pathlib.Path(opts.check).read_text() if opts.check else ""
    for name, m, poly, t in CODES:
        value, degree = generator(m, poly, t)
        width = degree + 1
        print(f"  localparam logic [{degree}:0] {name} = {width}'h{value:x};")
        if opts.check:
            match = re.search(rf"\b{name}\s*=\s*{width}'h([0-9a-fA-F_]+)", text)
            if not match or int(match.group(1).replace("_", ""), 16) != value:
                print(f"{name} in {opts.check} differs", file=sys.stderr)
                status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
