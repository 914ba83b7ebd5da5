#!/usr/bin/env python3
"""Test vectors for the level-1 BCH decoder, decoded by galois.

Each set is written to OUT/<set>.txt: a line with the number of codewords,
then one line per codeword with the received word, the expected decoder
output (both as 494 hex digits, point 493 first, so bit p of the number is
stream bit p), the expected failure flag and the expected corrected count.
"""

import os

# Keep numpy and numba on one core, the test cases run in parallel
for _name in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS", "NUMBA_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import argparse
import pathlib
import re
import sys
import time

import galois
import numpy as np

N_FULL = 2047
N = 1976
K = 1668
T = 28
SHORT = N_FULL - N
POINTS = N // 4

ROOT = pathlib.Path(__file__).resolve().parents[3]
SETS = ("mixed", "t28", "t29", "shortened")


def log(text):
    print(text, flush=True)


def package_generator():
    text = (ROOT / "rtl" / "pkg" / "qph_pkg.sv").read_text()
    match = re.search(r"BCH_GEN\s*=\s*\d+'h([0-9a-fA-F_]+)", text)
    if not match:
        sys.exit("gen_vectors: BCH_GEN not found in qph_pkg")
    return int(match.group(1).replace("_", ""), 16)


def build_code():
    field = galois.GF(2**11, irreducible_poly="x^11+x^2+1")
    code = galois.BCH(N_FULL, d=2 * T + 1, extension_field=field)
    if code.k != K + SHORT or code.t != T or int(code.alpha) != 2:
        sys.exit(f"gen_vectors: unexpected code, t={code.t} alpha={int(code.alpha)}")
    gen = 0
    for degree, coeff in enumerate(code.generator_poly.coeffs[::-1]):
        gen |= int(coeff) << degree
    if gen != package_generator():
        sys.exit("gen_vectors: galois generator differs from qph_pkg::BCH_GEN")
    return code


def to_hex(bits):
    # Bit p of the number is stream bit p, so point 0 is the last digit
    value = 0
    for p in np.flatnonzero(bits):
        value |= 1 << int(p)
    return f"{value:0{POINTS}x}"


def flip(word, rng, weight, positions=N):
    out = word.copy()
    if weight:
        out[rng.choice(positions, weight, replace=False)] ^= 1
    return out


def expectation(code, received):
    """Bounded-distance decoding by galois, cross-checked by re-encoding."""
    messages, counts = code.decode(galois.GF2(received), errors=True)
    results = []
    for row, message, count in zip(received, np.atleast_2d(messages), np.atleast_1d(counts)):
        count = int(count)
        if count >= 0:
            decoded = np.array(code.encode(message), dtype=np.uint8)
            distance = int(np.count_nonzero(decoded != row))
            # A correction in a shortened position shows up as a distance
            # that differs from the count galois reports
            if distance == count <= T:
                results.append((decoded, 0, count))
                continue
        results.append((row.copy(), 1, 0))
    return results


def make_set(code, name, rng, count):
    messages = rng.integers(0, 2, (count, K), dtype=np.uint8)
    codewords = np.array(code.encode(galois.GF2(messages)), dtype=np.uint8)
    received = np.empty_like(codewords)
    weights = []
    for i in range(count):
        if name == "mixed":
            weight = int(rng.integers(0, T + 1)) if i % 8 else 0
            received[i] = flip(codewords[i], rng, weight)
        elif name == "t28":
            weight = T
            received[i] = flip(codewords[i], rng, weight)
        elif name == "t29":
            weight = T + 1
            received[i] = flip(codewords[i], rng, weight)
        else:
            # A full-length codeword with a few ones in the shortened part,
            # truncated, lies within t of no codeword of the shortened code
            full_message = np.zeros(1739, dtype=np.uint8)
            full_message[SHORT:] = rng.integers(0, 2, K, dtype=np.uint8)
            in_short = int(rng.integers(1, 6))
            full_message[rng.choice(SHORT, in_short, replace=False)] = 1
            full = np.array(code.encode(galois.GF2(full_message)), dtype=np.uint8)
            weight = T - in_short if i % 2 else int(rng.integers(0, T - in_short + 1))
            received[i] = flip(full[SHORT:], rng, weight)
            decoded, found = code.decode(galois.GF2(np.concatenate(
                [np.zeros(SHORT, dtype=np.uint8), received[i]])), errors=True)
            if int(found) != weight + in_short:
                sys.exit("gen_vectors: full-length decoding missed the shortened errors")
            weight += in_short
        weights.append(weight)

    expected = expectation(code, received)
    lines = [str(count)]
    fails = 0
    miscorrected = 0
    for i, (decoded, fail, corrected) in enumerate(expected):
        weight = weights[i]
        if name in ("mixed", "t28"):
            if fail or not np.array_equal(decoded, codewords[i]) or corrected != weight:
                sys.exit(f"gen_vectors: {name} word {i} not corrected by galois")
        elif name == "shortened" and not fail:
            sys.exit(f"gen_vectors: shortened word {i} decoded by galois")
        elif name == "t29" and not fail:
            miscorrected += 1
        fails += fail
        lines.append(f"{to_hex(received[i])} {to_hex(decoded)} {fail} {corrected}")
    return lines, fails, miscorrected


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=100)
    parser.add_argument("--out", required=True)
    parser.add_argument("--sets", default=",".join(SETS))
    opts = parser.parse_args()
    out = pathlib.Path(opts.out)
    out.mkdir(parents=True, exist_ok=True)

    start = time.time()
    log("gen_vectors: building BCH(2047, 1739) with galois")
    code = build_code()
    for name in opts.sets.split(","):
        if name not in SETS:
            sys.exit(f"gen_vectors: unknown set {name}")
        rng = np.random.default_rng([opts.seed, SETS.index(name)])
        lines, fails, miscorrected = make_set(code, name, rng, opts.count)
        (out / f"{name}.txt").write_text("\n".join(lines) + "\n")
        log(f"gen_vectors: {name}: {opts.count} words, {fails} failures, "
            f"{miscorrected} decoded to another codeword ({time.time() - start:.1f} s)")
    log("gen_vectors: done")


if __name__ == "__main__":
    main()
