#!/usr/bin/env python3
"""Random payload and the MLCC symbols it must give, for tb_mlcc_enc."""

import argparse
import pathlib
import re
import sys

import galois
import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]

CW_SYMS = 988
CW_POINTS = 494
INFO_POINTS = 417
PAYLOAD_BITS = 3150
MSG_BITS = 1668
CODE_BITS = 1976
L1_BITS = 4
L2_BITS = 3


def level1_coord(g1, g0):
    """Gray pair to -3, -1, 1 or 3."""
    index = 2 * g1 + (g1 ^ g0)
    return 2 * index - 3


def level2_coords(l0, l1, l2):
    """Three bits to a point of the checkerboard lattice."""
    ax = 2 * l0 + (l0 ^ l1)
    ay = 2 * l2 + (ax % 2)
    return 8 * ax - 12, 8 * ay - 12


def package_generator():
    text = (ROOT / "rtl" / "pkg" / "qph_pkg.sv").read_text()
    match = re.search(r"BCH_GEN\s*=\s*\d+'h([0-9a-fA-F_]+)", text)
    if not match:
        sys.exit("gen_vectors: BCH_GEN not found in qph_pkg.sv")
    return int(match.group(1).replace("_", ""), 16)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--codewords", type=int, default=240)
    parser.add_argument("--out", required=True, help="build folder of the testbench")
    opts = parser.parse_args()

    print("gen_vectors: building BCH(2047, 1739) in GF(2^11)", flush=True)
    field = galois.GF(2**11, irreducible_poly="x^11+x^2+1")
    bch = galois.BCH(2047, 1739, extension_field=field, alpha=field(2))
    if bch.t != 28 or int(bch.generator_poly) != package_generator():
        sys.exit("gen_vectors: galois generator differs from qph_pkg::BCH_GEN")

    rng = np.random.default_rng(opts.seed)
    count = opts.codewords
    payload = rng.integers(0, 2, size=(count, PAYLOAD_BITS), dtype=np.int64)

    # Split each codeword's payload into the two levels
    info_len = INFO_POINTS * (L1_BITS + L2_BITS)
    info = payload[:, :info_len].reshape(count, INFO_POINTS, L1_BITS + L2_BITS)
    tail = payload[:, info_len:].reshape(count, CW_POINTS - INFO_POINTS, L2_BITS)
    message = info[:, :, :L1_BITS].reshape(count, MSG_BITS)
    level2 = np.concatenate([info[:, :, L1_BITS:], tail], axis=1)

    print(f"gen_vectors: encoding {count} codewords", flush=True)
    code = np.array(bch.encode(galois.GF2(message)), dtype=np.int64)
    if code.shape != (count, CODE_BITS) or not np.array_equal(code[:, :MSG_BITS], message):
        sys.exit("gen_vectors: shortened code is not systematic as expected")
    level1 = code.reshape(count, CW_POINTS, L1_BITS)

    # Map every point and interleave its coordinates
    symbols = np.zeros((count, CW_SYMS), dtype=np.int64)
    for cw in range(count):
        for k in range(CW_POINTS):
            c0, c1, c2, c3 = (int(b) for b in level1[cw, k])
            w0, w1 = level2_coords(*(int(b) for b in level2[cw, k]))
            symbols[cw, 2 * k] = level1_coord(c0, c1) + w0
            symbols[cw, 2 * k + 1] = level1_coord(c2, c3) + w1
    if np.any(symbols % 2 == 0) or np.any(np.abs(symbols) > 15):
        sys.exit("gen_vectors: symbol outside the PAM16 alphabet")

    out = pathlib.Path(opts.out) / "vectors.txt"
    out.parent.mkdir(parents=True, exist_ok=True)
    with out.open("w") as handle:
        handle.write(f"{count}\n")
        for cw in range(count):
            handle.write("\n".join(str(int(b)) for b in payload[cw]) + "\n")
            handle.write("\n".join(str(int(s)) for s in symbols[cw]) + "\n")
    print(f"gen_vectors: wrote {count} codewords to {out}", flush=True)


if __name__ == "__main__":
    main()
