#!/usr/bin/env python3
"""Check the model's BCH encoders and decoders against galois."""

import argparse
import ctypes
import os
import pathlib
import re
import sys

import galois
import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
N, K, T, PARITY, N_FULL = 1976, 1668, 28, 308, 2047
HDR_N, HDR_K = 127, 113


class Result(ctypes.Structure):
    _fields_ = [("fail", ctypes.c_int), ("count", ctypes.c_int), ("degree", ctypes.c_int)]


class Model:
    def __init__(self, path):
        self.lib = ctypes.CDLL(str(path))
        for name in ("qph_bch_encode", "qph_bch_decode", "qph_hdr_cw_encode", "qph_hdr_cw_decode",
                     "qph_bch_generator"):
            getattr(self.lib, name).restype = None
        self.lib.qph_hdr_bch_generator.restype = ctypes.c_int

    @staticmethod
    def _buffer(bits):
        return np.ascontiguousarray(bits, dtype=np.uint8)

    def generator(self):
        gen = np.zeros(PARITY + 1, dtype=np.uint8)
        self.lib.qph_bch_generator(gen.ctypes.data_as(ctypes.c_void_p))
        return sum(int(bit) << i for i, bit in enumerate(gen))

    def hdr_generator(self):
        return self.lib.qph_hdr_bch_generator()

    def encode(self, msg):
        msg = self._buffer(msg)
        cw = np.zeros(N, dtype=np.uint8)
        self.lib.qph_bch_encode(msg.ctypes.data_as(ctypes.c_void_p), cw.ctypes.data_as(ctypes.c_void_p))
        return cw

    def decode(self, rx):
        rx = self._buffer(rx)
        out = np.zeros(N, dtype=np.uint8)
        res = Result()
        self.lib.qph_bch_decode(rx.ctypes.data_as(ctypes.c_void_p), out.ctypes.data_as(ctypes.c_void_p),
                                ctypes.byref(res))
        return out, res.fail, res.count

    def hdr_encode(self, msg):
        msg = self._buffer(msg)
        cw = np.zeros(HDR_N + 1, dtype=np.uint8)
        self.lib.qph_hdr_cw_encode(msg.ctypes.data_as(ctypes.c_void_p), cw.ctypes.data_as(ctypes.c_void_p))
        return cw

    def hdr_decode(self, rx):
        rx = self._buffer(rx)
        out = np.zeros(HDR_N + 1, dtype=np.uint8)
        res = Result()
        self.lib.qph_hdr_cw_decode(rx.ctypes.data_as(ctypes.c_void_p), out.ctypes.data_as(ctypes.c_void_p),
                                   ctypes.byref(res))
        return out, res.fail, res.count


class Checker:
    def __init__(self):
        self.checks = 0
        self.errors = 0

    def __call__(self, condition, message):
        self.checks += 1
        if not condition:
            self.errors += 1
            if self.errors <= 20:
                print(f"ERROR: {message}", flush=True)


def poly_int(poly):
    """Coefficients of a galois polynomial as an integer, x^i in bit i."""
    return sum(int(c) << i for i, c in enumerate(poly.coeffs[::-1]))


def package_constant(name):
    text = (ROOT / "rtl" / "pkg" / "qph_pkg.sv").read_text()
    match = re.search(rf"{name}\s*=\s*\d+'h([0-9a-fA-F_]+)", text)
    return int(match.group(1).replace("_", ""), 16) if match else None


def fold(degree, gen):
    """x^degree modulo the generator."""
    value = 1 << degree
    for d in range(degree, PARITY - 1, -1):
        if value >> d & 1:
            value ^= gen << (d - PARITY)
    return value


def random_errors(rng, rx, count, low=0, high=N):
    positions = rng.choice(np.arange(low, high), size=count, replace=False)
    rx[positions] ^= 1
    return positions


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lib", default=None, help="model shared library")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--trials", type=int, default=12, help="patterns for every error count")
    opts = parser.parse_args()

    lib = pathlib.Path(opts.lib) if opts.lib else ROOT / os.environ.get("BUILD", "build") / "model" / "libqph_model.so"
    if not lib.exists():
        print(f"model library {lib} not found, run make model first")
        print("TEST FAILED")
        return 1
    model = Model(lib)
    check = Checker()
    rng = np.random.default_rng(opts.seed)

    print("galois: building BCH(2047, 1739) over GF(2^11) with x^11+x^2+1", flush=True)
    gf11 = galois.GF(2**11, irreducible_poly="x^11+x^2+1")
    bch = galois.BCH(N_FULL, N_FULL - PARITY, extension_field=gf11, alpha=gf11(2))
    gen = poly_int(bch.generator_poly)
    check(bch.t == T, f"galois code corrects {bch.t} errors")
    check(model.generator() == gen, "model generator differs from galois")
    check(package_constant("BCH_GEN") == gen, "qph_pkg::BCH_GEN differs from galois")

    print(f"galois: encoder on {20 * opts.trials} random messages", flush=True)
    messages = galois.GF2.Random((20 * opts.trials, K), seed=opts.seed)
    expected = bch.encode(messages)
    for msg, cw in zip(messages, expected):
        check(np.array_equal(model.encode(np.array(msg)), np.array(cw)), "codeword differs from galois")

    print("galois: decoder on 0 to 28 errors, exactly 29 errors and more", flush=True)
    received, sent, counts = [], [], []
    for errors in list(range(0, T + 2)) + [30, 33, 40, 60]:
        trials = opts.trials if errors <= T + 1 else 2
        for i in range(trials):
            cw = np.array(expected[(errors * trials + i) % len(expected)], dtype=np.uint8)
            rx = cw.copy()
            random_errors(rng, rx, errors)
            received.append(rx)
            sent.append(cw)
            counts.append(errors)
    decoded, n_errors = bch.decode(galois.GF2(np.array(received)), output="codeword", errors=True)
    for rx, cw, errors, ref, ref_count in zip(received, sent, counts, decoded, n_errors):
        out, fail, count = model.decode(rx)
        check(bool(fail) == (ref_count < 0), f"{errors} errors: model fail {fail}, galois {ref_count}")
        if errors <= T:
            check(not fail and count == errors and np.array_equal(out, cw), f"{errors} errors not corrected")
        if ref_count >= 0 and not fail:
            check(np.array_equal(out, np.array(ref)) and count == ref_count, f"{errors} errors: result differs")
        if fail:
            check(np.array_equal(out, rx), f"{errors} errors: failed word changed")
        if errors == T + 1:
            check(fail, "29 errors not flagged")

    print("galois: error locations in shortened positions", flush=True)
    full_words = []
    for i in range(4 * opts.trials):
        cw = np.array(expected[i], dtype=np.uint8)
        outside = int(rng.integers(1, 7))
        inside = int(rng.integers(0, T - outside + 1))
        degrees = rng.choice(np.arange(N, N_FULL), size=outside, replace=False)
        folded = 0
        for degree in degrees:
            folded ^= fold(int(degree), gen)
        rx = cw.copy()
        for degree in range(PARITY):
            if folded >> degree & 1:
                rx[N - 1 - degree] ^= 1
        taken = {N - 1 - d for d in range(PARITY) if folded >> d & 1}
        free = np.array([p for p in range(N) if p not in taken])
        rx[rng.choice(free, size=inside, replace=False)] ^= 1
        out, fail, count = model.decode(rx)
        check(fail and np.array_equal(out, rx), f"shortened errors ({outside} outside, {inside} inside) not flagged")
        full_words.append((rx, outside + inside))
        _, ref_count = bch.decode(galois.GF2(rx), output="codeword", errors=True)
        check(ref_count < 0, "galois corrects a pattern with shortened positions")

    # The same words at full length have a correctable pattern that reaches the shortened part
    padded = np.zeros((len(full_words), N_FULL), dtype=np.uint8)
    for row, (rx, _) in enumerate(full_words):
        padded[row, N_FULL - N:] = rx
    full_decoded, full_counts = bch.decode(galois.GF2(padded), output="codeword", errors=True)
    for row, (_, weight) in enumerate(full_words):
        check(full_counts[row] == weight and np.any(np.array(full_decoded[row])[: N_FULL - N]),
              "test pattern does not reach the shortened positions")

    print("galois: header code BCH(127, 113) over GF(2^7) with x^7+x^3+1", flush=True)
    gf7 = galois.GF(2**7, irreducible_poly="x^7+x^3+1")
    hdr = galois.BCH(HDR_N, HDR_K, extension_field=gf7, alpha=gf7(2))
    hdr_gen = poly_int(hdr.generator_poly)
    check(model.hdr_generator() == hdr_gen, "model header generator differs from galois")
    check(package_constant("HDR_BCH_GEN") == hdr_gen, "qph_pkg::HDR_BCH_GEN differs from galois")
    hdr_msgs = galois.GF2.Random((400, HDR_K), seed=opts.seed + 1)
    hdr_cws = hdr.encode(hdr_msgs)
    hdr_rx, hdr_sent, hdr_errors, hdr_parity = [], [], [], []
    for msg, ref in zip(hdr_msgs, hdr_cws):
        cw = model.hdr_encode(np.array(msg))
        check(np.array_equal(cw[:HDR_N], np.array(ref)), "header codeword differs from galois")
        check(int(cw.sum()) % 2 == 0, "header overall parity")
        errors = int(rng.integers(0, 4))
        flip_parity = errors < 2 and bool(rng.integers(0, 2))
        rx = cw.copy()
        random_errors(rng, rx, errors, 0, HDR_N)
        if flip_parity:
            rx[HDR_N] ^= 1
        hdr_rx.append(rx)
        hdr_sent.append(cw)
        hdr_errors.append(errors + flip_parity)
        hdr_parity.append(flip_parity)
    ref_words, ref_counts = hdr.decode(galois.GF2(np.array(hdr_rx)[:, :HDR_N]), output="codeword", errors=True)
    for rx, cw, errors, parity, ref, ref_count in zip(hdr_rx, hdr_sent, hdr_errors, hdr_parity, ref_words,
                                                      ref_counts):
        out, fail, count = model.hdr_decode(rx)
        if errors <= 2:
            check(not fail and count == errors and np.array_equal(out, cw), f"header: {errors} errors not corrected")
            check(np.array_equal(out[:HDR_N], np.array(ref)) and ref_count == errors - parity,
                  "header: correction differs from galois")
        else:
            check(fail and np.array_equal(out, rx), "header: three errors not detected")

    print(f"galois: {check.checks} checks, {check.errors} errors")
    print("TEST PASSED" if check.errors == 0 and check.checks > 0 else "TEST FAILED")
    return 0 if check.errors == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
