#!/usr/bin/env python3
"""Reciprocal coefficient table generator."""

import argparse
import sys
from fractions import Fraction
from pathlib import Path

FRAC_BITS = 16
SEG_BITS = 4
DELTA_BITS = FRAC_BITS - SEG_BITS
SEGMENTS = 1 << SEG_BITS
POINTS = 1 << DELTA_BITS

C0_BITS = 17
C1_BITS = 13
C2_BITS = 7
SHIFT_A = 10
SHIFT_B = 22

SEARCH_RADIUS = 4
REMEZ_ITERATIONS = 12


def target(seg, d):
    """Exact 2^32 / (2^16 + f) as a fraction."""
    f = (seg << DELTA_BITS) | d
    return Fraction(1 << 32, (1 << FRAC_BITS) + f)


def solve(matrix, rhs):
    """Solve a small dense system exactly by Gauss-Jordan elimination."""
    size = len(rhs)
    rows = [list(matrix[i]) + [rhs[i]] for i in range(size)]
    for col in range(size):
        pivot = next(r for r in range(col, size) if rows[r][col] != 0)
        rows[col], rows[pivot] = rows[pivot], rows[col]
        lead = rows[col][col]
        rows[col] = [value / lead for value in rows[col]]
        for r in range(size):
            if r != col and rows[r][col] != 0:
                scale = rows[r][col]
                rows[r] = [a - scale * b for a, b in zip(rows[r], rows[col])]
    return [rows[i][size] for i in range(size)]


def pick_reference(errors):
    """Take one extremum per sign run and keep four alternating ones
    around the largest."""
    runs = []
    for d, value in enumerate(errors):
        sign = value >= 0
        if runs and runs[-1][0] == sign:
            if abs(value) > abs(errors[runs[-1][1]]):
                runs[-1][1] = d
        else:
            runs.append([sign, d])
    points = [run[1] for run in runs]
    if len(points) < 4:
        return None
    largest = max(range(len(points)), key=lambda i: abs(errors[points[i]]))
    best = None
    for first in range(max(0, largest - 3), min(largest, len(points) - 4) + 1):
        window = points[first:first + 4]
        low = min(abs(errors[p]) for p in window)
        if best is None or low > best[0]:
            best = (low, window)
    return best[1]


def remez(seg):
    """Minimax a0 + a1*d + a2*d^2 for the segment over integer d."""
    last = POINTS - 1
    reference = [0, last // 4, (3 * last) // 4, last]
    values = [target(seg, d) for d in range(POINTS)]
    coeffs = None
    level = None
    for _ in range(REMEZ_ITERATIONS):
        matrix = [[1, d, d * d, (-1) ** i] for i, d in enumerate(reference)]
        rhs = [values[d] for d in reference]
        *coeffs, level = solve(matrix, rhs)
        errors = [coeffs[0] + coeffs[1] * d + coeffs[2] * d * d - values[d]
                  for d in range(POINTS)]
        peak = max(abs(e) for e in errors)
        if peak - abs(level) <= abs(level) / 1000:
            break
        update = pick_reference(errors)
        if update is None or update == reference:
            break
        reference = update
    return coeffs, abs(level)


def evaluate(c0, c1, c2, d):
    """Integer form of tmq_recip, with c0 at half the LSB of R."""
    return (c0 - ((((c1 << SHIFT_A) - c2 * d) * d) >> SHIFT_B)) >> 1


def place_c0(seg, c1, c2, targets):
    """Return the c0 that minimizes the worst error of (c1, c2), with that
    error, using floats for the ranking only.

    With c0 = 2m + p, R = m + ((p - q) >> 1) where q is the shifted product,
    so each parity p leaves only the integer m to centre."""
    best = None
    products = [(((c1 << SHIFT_A) - c2 * d) * d) >> SHIFT_B for d in range(POINTS)]
    for parity in (0, 1):
        reach = [t - ((parity - q) >> 1) for t, q in zip(targets, products)]
        low = min(reach)
        high = max(reach)
        half = round((low + high) / 2)
        error = max(half - low, high - half)
        if best is None or error < best[1]:
            best = (2 * half + parity, error)
    return best

def exact_worst(seg, c0, c1, c2):
    """Worst |R - 2^32/(2^16+f)| over the segment as an exact fraction."""
    worst = Fraction(0)
    for d in range(POINTS):
        f = (seg << DELTA_BITS) | d
        denominator = (1 << FRAC_BITS) + f
        error = Fraction(abs(evaluate(c0, c1, c2, d) * denominator - (1 << 32)),
                         denominator)
        worst = max(worst, error)
    return worst


def fits(value, bits):
    return 0 <= value < (1 << bits)


def fit_segment(seg):
    """Fit, quantize and search one segment, then check it exhaustively."""
    coeffs, level = remez(seg)
    a0, a1, a2 = coeffs

    # Round to the integer form, products in half LSB
    c1_round = round(-a1 * (1 << (SHIFT_B + 1 - SHIFT_A)))
    c2_round = round(a2 * (1 << (SHIFT_B + 1)))

    # Search the neighbourhood
    targets = [(1 << 32) / ((1 << FRAC_BITS) + ((seg << DELTA_BITS) | d))
               for d in range(POINTS)]
    best = None
    for c1 in range(c1_round - SEARCH_RADIUS, c1_round + SEARCH_RADIUS + 1):
        if not fits(c1, C1_BITS):
            continue
        for c2 in range(c2_round - SEARCH_RADIUS, c2_round + SEARCH_RADIUS + 1):
            if not fits(c2, C2_BITS):
                continue
            c0, error = place_c0(seg, c1, c2, targets)
            if not fits(c0, C0_BITS):
                continue
            key = (error, abs(c1 - c1_round) + abs(c2 - c2_round))
            if best is None or key < best[0]:
                best = (key, c0, c1, c2)
    if best is None:
        sys.exit(f"segment {seg}: no coefficients fit the field widths")
    _, c0, c1, c2 = best
    worst = exact_worst(seg, c0, c1, c2)
    return {
        "c0": c0,
        "c1": c1,
        "c2": c2,
        "minimax": level,
        "rounded": (c1_round, c2_round),
        "worst": worst,
    }


def render(entries, worst):
    lines = [
        "// Reciprocal coefficients, generated by scripts/gen_recip_coeff.py",
        "",
        "package tmq_recip_coeff_pkg;",
        "",
        f"  localparam int unsigned SEG_W = {SEG_BITS};",
        f"  localparam int unsigned DELTA_W = {DELTA_BITS};",
        f"  localparam int unsigned C0_W = {C0_BITS};",
        f"  localparam int unsigned C1_W = {C1_BITS};",
        f"  localparam int unsigned C2_W = {C2_BITS};",
        f"  localparam int unsigned SHIFT_A = {SHIFT_A};",
        f"  localparam int unsigned SHIFT_B = {SHIFT_B};",
        f"  localparam int unsigned SEGMENTS = {SEGMENTS};",
        "",
        "  typedef struct packed {",
        "    logic [C0_W-1:0] c0;",
        "    logic [C1_W-1:0] c1;",
        "    logic [C2_W-1:0] c2;",
        "  } coeff_t;",
        "",
        f"  // Worst error over all operands {float(worst):.6f} LSB",
        "  localparam coeff_t COEFF[SEGMENTS] = '{",
    ]
    for seg, entry in enumerate(entries):
        tail = "," if seg < SEGMENTS - 1 else ""
        lines.append(
            f"      '{{c0: {C0_BITS}'d{entry['c0']}, c1: {C1_BITS}'d{entry['c1']}, "
            f"c2: {C2_BITS}'d{entry['c2']}}}{tail}")
    lines += ["  };", "", "endpackage", ""]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    default_out = Path(__file__).resolve().parent.parent / "rtl" / "tmq_recip_coeff_pkg.sv"
    parser.add_argument("-o", "--output", type=Path, default=default_out)
    args = parser.parse_args()

    print(f"fitting {SEGMENTS} segments, A = {SHIFT_A}, B = {SHIFT_B}")
    entries = []
    for seg in range(SEGMENTS):
        entry = fit_segment(seg)
        entries.append(entry)
        print(f"segment {seg:2d}: c0 {entry['c0']:6d}  c1 {entry['c1']:5d}  "
              f"c2 {entry['c2']:3d}  minimax {float(entry['minimax']):.4f}  "
              f"worst {float(entry['worst']):.6f} LSB", flush=True)

    worst = max(entry["worst"] for entry in entries)
    failing = [seg for seg, entry in enumerate(entries) if entry["worst"] > 1]
    args.output.write_text(render(entries, worst))
    print(f"wrote {args.output}")
    print(f"worst error {float(worst):.6f} LSB ({worst})")
    if failing:
        print(f"segments over 1 LSB: {failing}")
        return 1
    print("all 65536 operands within 1 LSB")
    return 0


if __name__ == "__main__":
    sys.exit(main())
