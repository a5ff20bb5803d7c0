#!/usr/bin/env python3
"""Constant table generator for Konya-LBIST.

Writes rtl/kl_tables_pkg.sv: the PRPG polynomial, the phase shifter taps,
the compactor columns, the GF(2^16) field polynomial, the GLFSR feedback
polynomial and the GLFSR state matrix. Every choice is checked here with
galois before it is written.
"""

import argparse
import random
import sys

import galois
import numpy as np

NUM_CHAINS = 400
PRPG_WIDTH = 64
SIG_WIDTH = 64
SYM_WIDTH = 16
NUM_SYMBOLS = 4
TAPS_PER_CHAIN = 3
COLUMN_WEIGHT = 3
MAX_RUN_STEPS = (1 << 20) * 516
GROUP_ORDER = (1 << 64) - 1
GROUP_PRIMES = [3, 5, 17, 257, 641, 65537, 6700417]

# Fixed draws, so the output never changes between runs
PRPG_DEGREES = [64, 4, 3, 1, 0]
PHASE_SEED = 20261
COLUMN_SEED = 20262


def log(msg):
    print(f"gen_tables: {msg}", flush=True)


# GF(2)[x]/f arithmetic on Python integers
def clmul_mod(a, b, poly, degree):
    result = 0
    top = 1 << degree
    while b:
        if b & 1:
            result ^= a
        b >>= 1
        a <<= 1
        if a & top:
            a ^= poly
    return result


def pow_mod(base, exponent, poly, degree):
    result = 1
    while exponent:
        if exponent & 1:
            result = clmul_mod(result, base, poly, degree)
        base = clmul_mod(base, base, poly, degree)
        exponent >>= 1
    return result


def inverse_mod(a, poly, degree):
    return pow_mod(a, GROUP_ORDER - 1, poly, degree)


_LOG_TABLES = {}


def _log_tables(prime, poly, degree):
    key = (prime, poly)
    if key not in _LOG_TABLES:
        gen = pow_mod(2, GROUP_ORDER // prime, poly, degree)
        steps = int(prime**0.5) + 1
        baby = {}
        cur = 1
        for j in range(steps):
            baby.setdefault(cur, j)
            cur = clmul_mod(cur, gen, poly, degree)
        giant = inverse_mod(pow_mod(gen, steps, poly, degree), poly, degree)
        _LOG_TABLES[key] = (steps, baby, giant)
    return _LOG_TABLES[key]


def discrete_log(target, poly, degree):
    """Pohlig-Hellman with baby-step giant-step, base x (the integer 2)."""
    result = 0
    for prime in GROUP_PRIMES:
        cofactor = GROUP_ORDER // prime
        steps, baby, giant = _log_tables(prime, poly, degree)
        cur = pow_mod(target, cofactor, poly, degree)
        found = None
        for i in range(steps + 1):
            if cur in baby:
                found = (i * steps + baby[cur]) % prime
                break
            cur = clmul_mod(cur, giant, poly, degree)
        if found is None:
            raise RuntimeError("discrete log failed")
        # Chinese remainder
        result += found * cofactor * pow(cofactor, -1, prime)
    return result % GROUP_ORDER


def make_prpg():
    poly = galois.Poly.Degrees(PRPG_DEGREES)
    if not poly.is_primitive():
        sys.exit("gen_tables: PRPG polynomial is not primitive")
    log(f"PRPG polynomial {poly} is primitive")
    low_mask = sum(1 << d for d in PRPG_DEGREES if d < PRPG_WIDTH)
    full = low_mask | (1 << PRPG_WIDTH)
    return poly, low_mask, full


def make_phase_shifter(full_poly):
    rng = random.Random(PHASE_SEED)
    used_sets = set()
    taps = []
    phases = []
    while len(taps) < NUM_CHAINS:
        triple = tuple(sorted(rng.sample(range(PRPG_WIDTH), TAPS_PER_CHAIN)))
        if triple in used_sets:
            continue
        element = sum(1 << t for t in triple)
        phase = discrete_log(element, full_poly, PRPG_WIDTH)
        if pow_mod(2, phase, full_poly, PRPG_WIDTH) != element:
            sys.exit("gen_tables: discrete log check failed")
        used_sets.add(triple)
        # Reject a triple whose sequence overlaps a chain already placed
        if any(min((phase - other) % GROUP_ORDER, (other - phase) % GROUP_ORDER) <= MAX_RUN_STEPS
               for other in phases):
            continue
        taps.append(triple)
        phases.append(phase)
    ordered = sorted(phases)
    gaps = [(ordered[(i + 1) % NUM_CHAINS] - ordered[i]) % GROUP_ORDER for i in range(NUM_CHAINS)]
    min_gap = min(gaps)
    if min_gap <= MAX_RUN_STEPS:
        sys.exit(f"gen_tables: chain separation {min_gap} is not above {MAX_RUN_STEPS}")
    log(f"phase shifter: smallest separation between chains {min_gap} steps "
        f"(needs more than {MAX_RUN_STEPS})")
    return taps, min_gap


def make_compactor():
    rng = random.Random(COLUMN_SEED)
    load = [0] * SIG_WIDTH
    used = set()
    columns = []
    while len(columns) < NUM_CHAINS:
        low = min(load)
        light = [o for o in range(SIG_WIDTH) if load[o] == low]
        rest = [o for o in range(SIG_WIDTH) if load[o] == low + 1]
        pool = light if len(light) >= COLUMN_WEIGHT else light + rest
        if len(pool) < COLUMN_WEIGHT:
            pool = list(range(SIG_WIDTH))
        triple = tuple(sorted(rng.sample(pool, COLUMN_WEIGHT)))
        if triple in used:
            continue
        used.add(triple)
        columns.append(triple)
        for o in triple:
            load[o] += 1
    if len(set(columns)) != NUM_CHAINS:
        sys.exit("gen_tables: compactor columns are not distinct")
    if max(load) - min(load) > 1:
        sys.exit("gen_tables: compactor outputs are not balanced")
    log(f"compactor: {NUM_CHAINS} distinct weight-3 columns, "
        f"{min(load)} to {max(load)} chains per output")
    return columns, load


def glfsr_matrix(field_poly, coeffs):
    """Matrix of R -> x^4 R mod Phi on the 64 signature bits."""
    rows = np.zeros((SIG_WIDTH, SIG_WIDTH), dtype=np.uint8)

    def gmul(a, b):
        return clmul_mod(a, b, field_poly, SYM_WIDTH)

    for j in range(NUM_SYMBOLS):
        for k in range(SYM_WIDTH):
            # R with one bit set: symbol r_j = z^k
            state = [0] * NUM_SYMBOLS
            state[j] = 1 << k
            for _ in range(NUM_SYMBOLS):
                top = state[3]
                state = [gmul(top, coeffs[0]),
                         state[0] ^ gmul(top, coeffs[1]),
                         state[1] ^ gmul(top, coeffs[2]),
                         state[2] ^ gmul(top, coeffs[3])]
            for i in range(NUM_SYMBOLS):
                for b in range(SYM_WIDTH):
                    if (state[i] >> b) & 1:
                        rows[SYM_WIDTH * i + b, SYM_WIDTH * j + k] = 1
    return rows


def is_primitive_quartic(field_poly, coeffs):
    """Phi is primitive when x has order q^4 - 1 modulo Phi."""

    def gmul(a, b):
        return clmul_mod(a, b, field_poly, SYM_WIDTH)

    def polymul(a, b):
        # a, b: four coefficients, lowest degree first, reduced modulo Phi
        prod = [0] * 7
        for i in range(4):
            if a[i]:
                for j in range(4):
                    if b[j]:
                        prod[i + j] ^= gmul(a[i], b[j])
        for deg in range(6, 3, -1):
            top = prod[deg]
            if top:
                prod[deg] = 0
                for i in range(4):
                    if coeffs[i]:
                        prod[deg - 4 + i] ^= gmul(top, coeffs[i])
        return prod[:4]

    def polypow(exponent):
        result = [1, 0, 0, 0]
        base = [0, 1, 0, 0]
        while exponent:
            if exponent & 1:
                result = polymul(result, base)
            base = polymul(base, base)
            exponent >>= 1
        return result

    one = [1, 0, 0, 0]
    if polypow(GROUP_ORDER) != one:
        return False
    return all(polypow(GROUP_ORDER // prime) != one for prime in GROUP_PRIMES)


def make_glfsr():
    gf = galois.GF(2**SYM_WIDTH)
    field_poly = gf.irreducible_poly
    if not field_poly.is_primitive():
        sys.exit("gen_tables: field polynomial is not primitive")
    log(f"GF(2^16) field polynomial p(z) = {field_poly}")
    # Every Phi with two zero coefficients is a square (g1 = g3 = 0) or an
    # affine polynomial or its reciprocal, and none of those tried was
    # primitive, so search the family with one zero coefficient and
    # low-weight constants.
    small = [1, 2, 3, 4, 5, 8, 16, 32]
    candidates = []
    for zero in (1, 2, 3):
        kept = [i for i in (1, 2, 3) if i != zero]
        for g_a in small:
            for g_b in small:
                for g_zero in small:
                    coeffs = [g_zero, 0, 0, 0]
                    coeffs[kept[0]] = g_a
                    coeffs[kept[1]] = g_b
                    candidates.append(tuple(coeffs))
    scored = []
    for coeffs in candidates:
        rows = glfsr_matrix(int(field_poly), coeffs)
        state_xors = int(sum(max(int(r.sum()) - 1, 0) for r in rows))
        scored.append((state_xors + SIG_WIDTH, int(rows.sum(axis=1).max()), coeffs))
    scored.sort()
    tried = 0
    field_order = (1 << SYM_WIDTH) - 1
    field_primes = [3, 5, 17, 257]
    for xor_count, fan_in, coeffs in scored:
        # The constant term of a primitive Phi is a primitive field element
        if any(pow_mod(coeffs[0], field_order // q, int(field_poly), SYM_WIDTH) == 1
               for q in field_primes):
            continue
        tried += 1
        if tried % 20 == 0:
            log(f"  {tried} candidates tested, now at {xor_count} XORs")
        if is_primitive_quartic(int(field_poly), coeffs):
            log(f"GLFSR feedback Phi(x) = x^4 + 0x{coeffs[3]:04x} x^3 + 0x{coeffs[2]:04x} x^2 "
                f"+ 0x{coeffs[1]:04x} x + 0x{coeffs[0]:04x} is primitive "
                f"({tried} candidates tried)")
            log(f"GLFSR update: {xor_count} two-input XORs, "
                f"largest fan-in {fan_in} state bits plus one input bit")
            return int(field_poly), coeffs, glfsr_matrix(int(field_poly), coeffs), xor_count
    sys.exit("gen_tables: no primitive feedback polynomial found")


def sv_hex(value, width):
    return f"{width}'h{value:0{(width + 3) // 4}x}"


def triples_body(triples):
    body = []
    for c in reversed(range(len(triples))):
        t = triples[c]
        sep = "," if c > 0 else ""
        body.append(f"    {{6'd{t[2]}, 6'd{t[1]}, 6'd{t[0]}}}{sep}  // {c}")
    body.append("  };")
    return body


def write_package(path, prpg_mask, taps, columns, field_poly, phi, matrix, min_gap, xor_count):
    lines = [
        "// Konya-LBIST constant tables",
        "// Generated by scripts/gen_tables.py; do not edit by hand. Rerun the",
        "// generator (make tables) to change any value.",
        "",
        "package kl_tables_pkg;",
        "",
        "  // PRPG feedback, bit j is the coefficient of x^j of the primitive polynomial",
        f"  localparam logic [63:0] PrpgFeedback = {sv_hex(prpg_mask, 64)};",
        "",
        f"  // Smallest chain separation found: {min_gap} steps",
        "  // Flat vectors, highest index first, because Icarus reads no array",
        "  // parameters; the functions below index them",
        "  localparam logic [400*3*6-1:0] PhaseTapBits = {",
    ]
    lines += triples_body(taps)
    lines.append("")
    lines.append("  // Compactor outputs driven by each chain")
    lines.append("  localparam logic [400*3*6-1:0] CompactorTapBits = {")
    lines += triples_body(columns)
    lines.append("")
    lines.append("  // Field polynomial p(z) of GF(2^16), bit k is the coefficient of z^k")
    lines.append(f"  localparam logic [16:0] FieldPoly = {sv_hex(field_poly, 17)};")
    lines.append("")
    lines.append("  // Feedback polynomial x^4 + g3 x^3 + g2 x^2 + g1 x + g0 over GF(2^16)")
    for i in range(4):
        lines.append(f"  localparam logic [15:0] PhiG{i} = {sv_hex(phi[i], 16)};")
    lines.append("")
    lines.append(f"  // Row i: state bits XORed into next state bit i ({xor_count} XORs with the input)")
    lines.append("  localparam logic [64*64-1:0] GlfsrBits = {")
    for i in reversed(range(SIG_WIDTH)):
        value = sum(int(matrix[i, j]) << j for j in range(SIG_WIDTH))
        sep = "," if i > 0 else ""
        lines.append(f"    {sv_hex(value, 64)}{sep}  // row {i}")
    lines.append("  };")
    lines.append("")
    lines.append("  // State bit of tap k (0 to 2) of chain c")
    lines.append("  function automatic logic [5:0] phase_tap(input int unsigned c, input int unsigned k);")
    lines.append("    return PhaseTapBits[(3*c+k)*6+:6];")
    lines.append("  endfunction")
    lines.append("")
    lines.append("  // Compactor output k (0 to 2) of chain c")
    lines.append("  function automatic logic [5:0] compactor_tap(input int unsigned c, input int unsigned k);")
    lines.append("    return CompactorTapBits[(3*c+k)*6+:6];")
    lines.append("  endfunction")
    lines.append("")
    lines.append("  // State bits feeding next state bit i")
    lines.append("  function automatic logic [63:0] glfsr_row(input int unsigned i);")
    lines.append("    return GlfsrBits[64*i+:64];")
    lines.append("  endfunction")
    lines.append("")
    lines.append("endpackage")
    lines.append("")
    with open(path, "w", encoding="ascii") as handle:
        handle.write("\n".join(lines))
    log(f"wrote {path}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="rtl/kl_tables_pkg.sv")
    args = parser.parse_args()
    log("checking the PRPG polynomial")
    _, prpg_mask, full_poly = make_prpg()
    log("placing phase shifter taps")
    taps, min_gap = make_phase_shifter(full_poly)
    log("drawing compactor columns")
    columns, _ = make_compactor()
    log("searching sparse GLFSR feedback polynomials")
    field_poly, phi, matrix, xor_count = make_glfsr()
    write_package(args.out, prpg_mask, taps, columns, field_poly, phi, matrix, min_gap, xor_count)


if __name__ == "__main__":
    main()
