#!/usr/bin/env python3
"""Recompute kl_sig signatures from a testbench trace with galois."""

import argparse
import random
import re
import sys

import galois

NUM_CHAINS = 400
SIG_WIDTH = 64
SYM_WIDTH = 16
NUM_SYMBOLS = 4
MATRIX_TRIALS = 200


def log(msg):
    print(f"check_sig: {msg}", flush=True)


# Read the generated constants
def load_tables(path):
    with open(path, encoding="ascii") as handle:
        text = handle.read()

    def block(name):
        start = text.index(name)
        return text[start:text.index("};", start)]

    # Tables are written highest index first, each triple as {t2, t1, t0}
    taps = [tuple(int(v) for v in reversed(row))
            for row in re.findall(r"6'd(\d+), 6'd(\d+), 6'd(\d+)", block("CompactorTapBits"))][::-1]
    matrix = [int(v, 16) for v in re.findall(r"64'h([0-9a-f]+)", block("GlfsrBits"))][::-1]
    field_poly = int(re.search(r"FieldPoly = 17'h([0-9a-f]+)", text).group(1), 16)
    phi = [int(re.search(rf"PhiG{i} = 16'h([0-9a-f]+)", text).group(1), 16)
           for i in range(NUM_SYMBOLS)]
    if len(taps) != NUM_CHAINS or len(matrix) != SIG_WIDTH:
        sys.exit("check_sig: could not parse the table package")
    return taps, matrix, field_poly, phi


def compact(chains, taps):
    vector = 0
    for c, triple in enumerate(taps):
        if (chains >> c) & 1:
            for o in triple:
                vector ^= 1 << o
    return vector


def symbols(vector):
    return [(vector >> (SYM_WIDTH * j)) & 0xFFFF for j in range(NUM_SYMBOLS)]


def pack(poly, field):
    coeffs = [int(c) for c in poly.coeffs[::-1]]
    coeffs += [0] * (NUM_SYMBOLS - len(coeffs))
    return sum(c << (SYM_WIDTH * j) for j, c in enumerate(coeffs))


# Compare one matrix update with field arithmetic
def check_matrix(matrix, gf, phi_poly, rng):
    x4 = galois.Poly([1, 0, 0, 0, 0], field=gf)
    for _ in range(MATRIX_TRIALS):
        state = rng.getrandbits(SIG_WIDTH)
        vector = rng.getrandbits(SIG_WIDTH)
        by_matrix = 0
        for i, row in enumerate(matrix):
            by_matrix |= (bin(state & row).count("1") & 1) << i
        for j, u in enumerate(symbols(vector)):
            by_matrix ^= u << (SYM_WIDTH * (NUM_SYMBOLS - 1 - j))
        r_poly = galois.Poly(symbols(state)[::-1], field=gf)
        u_poly = galois.Poly(symbols(vector), field=gf)
        by_field = pack((x4 * r_poly + u_poly) % phi_poly, gf)
        if by_matrix != by_field:
            log(f"matrix update differs for R={state:016x} v={vector:016x}")
            return False
    log(f"{MATRIX_TRIALS} random single updates agree with GF(2^16) arithmetic")
    return True


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--tables", default="rtl/kl_tables_pkg.sv")
    parser.add_argument("trace")
    args = parser.parse_args()

    taps, matrix, field_poly, phi = load_tables(args.tables)
    gf = galois.GF(2**SYM_WIDTH, irreducible_poly=galois.Poly.Int(field_poly))
    phi_poly = galois.Poly([1, phi[3], phi[2], phi[1], phi[0]], field=gf)
    log(f"field p(z) = {galois.Poly.Int(field_poly)}, Phi(x) = {phi_poly}")
    passed = 0
    failed = 0

    if check_matrix(matrix, gf, phi_poly, random.Random(11)):
        passed += 1
    else:
        failed += 1

    # Divide each interval's symbol stream by Phi
    streams = {}
    checked = 0
    run_last_seen = []
    with open(args.trace, encoding="ascii") as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "R":
                streams = {}
            elif fields[0] == "B":
                vector = compact(int(fields[2], 16), taps)
                streams.setdefault(fields[1], []).extend(symbols(vector))
            elif fields[0] == "S":
                stream = streams.pop(fields[1], [])
                expected = pack(galois.Poly(stream, field=gf) % phi_poly, gf) if stream else 0
                observed = int(fields[3], 16)
                run_last_seen.append(fields[2] == "1")
                checked += 1
                if observed == expected:
                    passed += 1
                else:
                    failed += 1
                    log(f"interval {fields[1]}: signature {observed:016x}, expected {expected:016x}")
    log(f"{checked} interval signatures compared with the stream remainder modulo Phi")
    if checked == 0:
        failed += 1
    # Only the last signature of the run carries run_last
    if run_last_seen and run_last_seen == [False] * (checked - 1) + [True]:
        passed += 1
        log("run_last marks only the final signature")
    else:
        failed += 1
        log("run_last flags are wrong")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
