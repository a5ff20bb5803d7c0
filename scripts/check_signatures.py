#!/usr/bin/env python3
"""Konya-LBIST interval signature check with galois."""

import argparse
import pathlib
import re
import sys

import galois

REPO = pathlib.Path(__file__).resolve().parent.parent
SYM_WIDTH = 16
NUM_SYMBOLS = 4
SYM_MASK = (1 << SYM_WIDTH) - 1


def log(message):
    print(f"check_signatures: {message}", flush=True)


class Stream:
    def __init__(self, interval, shifts, signature, line_number):
        self.interval = interval
        self.shifts = shifts
        self.signature = signature
        self.line_number = line_number
        self.symbols = []


def read_tables(path):
    text = path.read_text(encoding="ascii")
    field = re.search(r"FieldPoly\s*=\s*17'h([0-9a-fA-F_]+)", text)
    if field is None:
        raise ValueError(f"FieldPoly not found in {path}")
    phi = []
    for index in range(NUM_SYMBOLS):
        match = re.search(rf"PhiG{index}\s*=\s*16'h([0-9a-fA-F_]+)", text)
        if match is None:
            raise ValueError(f"PhiG{index} not found in {path}")
        phi.append(int(match.group(1).replace("_", ""), 16))
    return int(field.group(1).replace("_", ""), 16), phi


def read_streams(path, errors):
    streams = []
    current = None
    header = re.compile(r"interval\s+(\d+)\s+shifts\s+(\d+)\s+signature\s+([0-9a-fA-F]{16})")
    symbols = re.compile(r"symbols((?:\s+[0-9a-fA-F]{4}){4})")
    with open(path, encoding="ascii") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            match = header.fullmatch(line)
            if match:
                current = Stream(int(match.group(1)), int(match.group(2)),
                                 int(match.group(3), 16), number)
                streams.append(current)
                continue
            match = symbols.fullmatch(line)
            if match and current is not None:
                current.symbols.extend(int(word, 16) for word in match.group(1).split())
                continue
            errors.append(f"{path}:{number}: unparsed line: {line[:60]}")
    return streams


def read_observed(path, errors):
    observed = {}
    with open(path, encoding="ascii") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            match = re.fullmatch(r"(\d+)\s+(?:0x)?([0-9a-fA-F]{1,16})", line)
            if match is None:
                errors.append(f"{path}:{number}: unparsed line: {line[:60]}")
                continue
            interval = int(match.group(1))
            if interval in observed:
                errors.append(f"{path}:{number}: interval {interval} given twice")
            observed[interval] = int(match.group(2), 16)
    return observed


def remainder(field, phi_poly, symbols):
    if not symbols:
        return 0
    stream = galois.Poly(field(symbols))
    coeffs = (stream % phi_poly).coefficients(NUM_SYMBOLS, order="asc")
    return sum(int(coeffs[j]) << (SYM_WIDTH * j) for j in range(NUM_SYMBOLS))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("streams", help="file written by the scoreboard's write_streams")
    parser.add_argument("--observed", help="signatures read from the design, 'interval hex' per line")
    parser.add_argument("--tables", default=str(REPO / "rtl" / "kl_tables_pkg.sv"))
    args = parser.parse_args()

    passed = 0
    failed = 0
    errors = []

    # Build the field and Phi
    field_poly, phi = read_tables(pathlib.Path(args.tables))
    log(f"FieldPoly 0x{field_poly:05x}, Phi = x^4 + 0x{phi[3]:04x} x^3 + 0x{phi[2]:04x} x^2 "
        f"+ 0x{phi[1]:04x} x + 0x{phi[0]:04x}")
    field = galois.GF(2**SYM_WIDTH, irreducible_poly=field_poly)
    phi_poly = galois.Poly(field([1, phi[3], phi[2], phi[1], phi[0]]))

    # Read the inputs
    streams = read_streams(args.streams, errors)
    observed = read_observed(args.observed, errors) if args.observed else None
    for message in errors:
        log(f"FAILED: {message}")
        failed += 1
    if not streams:
        log(f"FAILED: no interval in {args.streams}")
        failed += 1
    log(f"{len(streams)} intervals read")

    # Recompute every interval
    seen = set()
    for stream in streams:
        name = f"interval {stream.interval}"
        if stream.interval in seen:
            log(f"FAILED: {name} given twice")
            failed += 1
            continue
        seen.add(stream.interval)
        if len(stream.symbols) != NUM_SYMBOLS * stream.shifts:
            log(f"FAILED: {name} declares {stream.shifts} shifts, holds "
                f"{len(stream.symbols) // NUM_SYMBOLS}")
            failed += 1
            continue
        value = remainder(field, phi_poly, stream.symbols)
        if value == stream.signature:
            passed += 1
            log(f"{name}: {stream.shifts} shifts, signature {value:016x} matches the prediction")
        else:
            failed += 1
            log(f"FAILED: {name}: galois {value:016x}, predicted {stream.signature:016x}")
        if observed is None:
            continue
        if stream.interval not in observed:
            failed += 1
            log(f"FAILED: {name}: no observed signature")
        elif observed[stream.interval] == value:
            passed += 1
            log(f"{name}: observed signature matches")
        else:
            failed += 1
            log(f"FAILED: {name}: galois {value:016x}, observed {observed[stream.interval]:016x}")

    # Report observed intervals with no stream
    if observed is not None:
        for interval in sorted(set(observed) - seen):
            failed += 1
            log(f"FAILED: interval {interval}: observed but no stream")

    log(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
