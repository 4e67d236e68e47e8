#!/usr/bin/env python3
"""Generate the ring generator structure and the phase shifter tap tables, with their C twins."""

import argparse
import bisect
import filecmp
import os
import sys
import tempfile

RING_WIDTH = 64
GROUP_WIDTH = 16
HOLD_GROUPS = RING_WIDTH // GROUP_WIDTH
MASK = (1 << RING_WIDTH) - 1
ORDER = MASK
FACTORS = (3, 5, 17, 257, 641, 65537, 6700417)
RING_TERMS = (55, 36, 26, 20, 10, 0)
MAX_CHAIN_LENGTH = 4096
MIN_SEPARATION = MAX_CHAIN_LENGTH + GROUP_WIDTH - 1
BUILDS = (("large", 512, 8), ("small", 128, 4))
BABY_STEPS = 1 << 16

# Each feedback connection of the internal-XOR form runs from stage 63 to the
# XOR in front of stage t, for every term x^t. Both of its ends are moved
# forward by the same number of stages. Every source then stays below every
# destination, so each feedback cycle passes the ring closure exactly once and
# no two of them are disjoint, which keeps the characteristic polynomial.
RING_SHIFTS = {55: 8, 36: 14, 26: 12, 20: 6, 10: 4}

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
RING_SV_PATH = os.path.join("rtl", "clb_ring_table_pkg.sv")
RING_C_PATH = os.path.join("dv", "model", "clb_ring_table.h")
SV_PATH = os.path.join("rtl", "clb_phase_shifter_table_pkg.sv")
C_PATH = os.path.join("dv", "model", "clb_phase_shifter_table.h")


# ring generator structure

def feedback_pairs():
    pairs = []
    for term, shift in RING_SHIFTS.items():
        pairs.append(((RING_WIDTH - 1 + shift) % RING_WIDTH, (term + shift) % RING_WIDTH))
    return sorted(pairs, key=lambda pair: pair[1])


def injector_stages(channels):
    # two taps per channel, half a ring apart, every channel on its own quarter of the spacing
    spacing = RING_WIDTH // 2 // channels
    return [(spacing * k + 1, spacing * k + 1 + RING_WIDTH // 2) for k in range(channels)]


def span(pair):
    distance = (pair[1] - pair[0]) % RING_WIDTH
    return min(distance, RING_WIDTH - distance)


def structure_errors(pairs):
    errors = []
    sources = [source for source, _ in pairs]
    destinations = [destination for _, destination in pairs]
    if len(set(sources)) != len(pairs):
        errors.append("a stage drives more than one feedback connection")
    if len(set(destinations)) != len(pairs):
        errors.append("a stage takes more than one feedback connection")
    for source, destination in pairs:
        if destination == (source + 1) % RING_WIDTH or destination == source:
            errors.append("feedback %d to %d cancels or loops on itself" % (source, destination))
    for group in range(HOLD_GROUPS):
        inside = [d for d in destinations if d // GROUP_WIDTH == group and d % GROUP_WIDTH]
        if not inside:
            errors.append("hold group %d has no feedback XOR inside it" % group)
    for name, _, channels in BUILDS:
        stages = [stage for taps in injector_stages(channels) for stage in taps]
        if len(set(stages)) != len(stages):
            errors.append("%s: two injectors share a stage" % name)
        clash = sorted(set(stages) & set(destinations))
        if clash:
            errors.append("%s: injectors on feedback stages %s" % (name, clash))
    return errors


def step_state(state, pairs):
    following = ((state << 1) | (state >> (RING_WIDTH - 1))) & MASK
    for source, destination in pairs:
        following ^= (state >> source & 1) << destination
    return following


def characteristic_polynomial(pairs):
    """Minimal polynomial of stage 0's Krylov sequence, which is the characteristic one at full rank."""
    vectors = [1]
    for _ in range(RING_WIDTH):
        vectors.append(step_state(vectors[-1], pairs))
    pivots = {}
    for power_index in range(RING_WIDTH):
        vector, combination = vectors[power_index], 1 << power_index
        for bit in sorted(pivots, reverse=True):
            if vector >> bit & 1:
                vector ^= pivots[bit][0]
                combination ^= pivots[bit][1]
        if not vector:
            return None
        pivots[vector.bit_length() - 1] = (vector, combination)
    vector, combination = vectors[RING_WIDTH], 0
    for bit in sorted(pivots, reverse=True):
        if vector >> bit & 1:
            vector ^= pivots[bit][0]
            combination ^= pivots[bit][1]
    return combination | (1 << RING_WIDTH)


def polynomial_text(polynomial):
    terms = []
    for exponent in range(polynomial.bit_length() - 1, -1, -1):
        if polynomial >> exponent & 1:
            terms.append("1" if exponent == 0 else "x" if exponent == 1 else "x^%d" % exponent)
    return " + ".join(terms)


PAIRS = feedback_pairs()

# polynomial below the leading term
LOW_POLY = 0
for term in RING_TERMS:
    LOW_POLY |= 1 << term


# field arithmetic, polynomial basis modulo the ring polynomial

def _clmul_small(value, small):
    result = 0
    bit = 0
    while small:
        if small & 1:
            result ^= value << bit
        small >>= 1
        bit += 1
    return result


# x^(64 + 8j + i) reduced, for every byte of the upper half
def _reduce_tables():
    tables = []
    for byte_index in range(8):
        table = []
        for byte in range(256):
            value = byte << (RING_WIDTH + 8 * byte_index)
            for bit in range(2 * RING_WIDTH - 1, RING_WIDTH - 1, -1):
                if value >> bit & 1:
                    value ^= (1 << bit) ^ (LOW_POLY << (bit - RING_WIDTH))
            table.append(value)
        tables.append(table)
    return tables


REDUCE = _reduce_tables()
SPREAD = [_clmul_small(byte, byte) for byte in range(256)]


def reduce(value):
    high = value >> RING_WIDTH
    value &= MASK
    index = 0
    while high:
        value ^= REDUCE[index][high & 0xFF]
        high >>= 8
        index += 1
    return value


def mul(a, b):
    table = [0] * 16
    for n in range(1, 16):
        low = n & -n
        table[n] = table[n ^ low] ^ (a << (low.bit_length() - 1))
    result = 0
    shift = 0
    while b:
        result ^= table[b & 15] << shift
        b >>= 4
        shift += 4
    return reduce(result)


def square(a):
    result = 0
    shift = 0
    while a:
        result ^= SPREAD[a & 0xFF] << shift
        a >>= 8
        shift += 16
    return reduce(result)


def power(base, exponent):
    if exponent == 0:
        return 1
    powers = [1, base]
    for _ in range(14):
        powers.append(mul(powers[-1], base))
    digits = []
    while exponent:
        digits.append(exponent & 15)
        exponent >>= 4
    result = powers[digits[-1]]
    for digit in reversed(digits[:-1]):
        for _ in range(4):
            result = square(result)
        if digit:
            result = mul(result, powers[digit])
    return result


# discrete logarithm to base x, Pohlig-Hellman with baby-step giant-step

class Logarithm:
    def __init__(self):
        self.subgroups = []
        for factor in FACTORS:
            cofactor = ORDER // factor
            generator = power(2, cofactor)
            steps = min(factor, BABY_STEPS)
            table = {}
            element = 1
            for j in range(steps):
                table.setdefault(element, j)
                element = mul(element, generator)
            giant = power(generator, factor - steps)
            self.subgroups.append((factor, cofactor, steps, table, giant))

    def __call__(self, value):
        residue = 0
        modulus = 1
        for factor, cofactor, steps, table, giant in self.subgroups:
            target = power(value, cofactor)
            digit = None
            for i in range(factor // steps + 1):
                if target in table:
                    digit = (i * steps + table[target]) % factor
                    break
                target = mul(target, giant)
            if digit is None:
                raise ValueError("no logarithm, the polynomial is not primitive")
            # combine by the chinese remainder theorem
            adjust = (digit - residue) * pow(modulus, -1, factor) % factor
            residue += modulus * adjust
            modulus *= factor
        return residue


def is_prime(n):
    if n < 2:
        return False
    d = 2
    while d * d <= n:
        if n % d == 0:
            return False
        d += 1
    return True


def is_primitive():
    product = 1
    for factor in FACTORS:
        product *= factor
        if not is_prime(factor):
            return False
    if product != ORDER or power(2, ORDER) != 1:
        return False
    return all(power(2, ORDER // factor) != 1 for factor in FACTORS)


# ring generator as row-vector functionals

def step_functional(row):
    # stage j feeds its successor and the destination of its own feedback connection
    following = ((row >> 1) | (row << (RING_WIDTH - 1))) & MASK
    for source, destination in PAIRS:
        following ^= (row >> destination & 1) << source
    return following


def stage_polynomials():
    """Polynomial q_s with e_s = e_0 q_s(A), for every stage s."""
    basis = []
    row = 1
    for _ in range(RING_WIDTH):
        basis.append(row)
        row = step_functional(row)

    # e0 p(A) must vanish, so the step has the ring polynomial
    check = row
    for term in RING_TERMS:
        check ^= basis[term]
    if check:
        raise ValueError("step matrix does not have the ring polynomial")

    # invert the basis by elimination, tracking the combination of each row
    rows = [(basis[j], 1 << j) for j in range(RING_WIDTH)]
    solved = {}
    for bit in range(RING_WIDTH):
        pivot = next((k for k, (vector, _) in enumerate(rows) if vector >> bit & 1), None)
        if pivot is None:
            raise ValueError("stage 0 does not generate the ring")
        vector, combination = rows.pop(pivot)
        rows = [(v ^ vector, c ^ combination) if v >> bit & 1 else (v, c) for v, c in rows]
        solved[bit] = (vector, combination)

    # back substitution to unit vectors
    result = [0] * RING_WIDTH
    for bit in reversed(range(RING_WIDTH)):
        vector, combination = solved[bit]
        for other in range(bit + 1, RING_WIDTH):
            if vector >> other & 1:
                combination ^= result[other]
        result[bit] = combination
    return result


def circular_distance(a, b):
    d = (a - b) % ORDER
    return min(d, ORDER - d)


# table selection

def candidates(group, stage_poly, logarithm):
    base = group * GROUP_WIDTH
    found = []
    for a in range(GROUP_WIDTH):
        for b in range(a + 1, GROUP_WIDTH):
            for c in range(b + 1, GROUP_WIDTH):
                taps = (base + a, base + b, base + c)
                q = stage_poly[taps[0]] ^ stage_poly[taps[1]] ^ stage_poly[taps[2]]
                found.append((taps, logarithm(q)))
    return found


def fits(phases, phase):
    if not phases:
        return True
    index = bisect.bisect_left(phases, phase)
    neighbours = (phases[index % len(phases)], phases[index - 1])
    return all(circular_distance(phase, other) >= MIN_SEPARATION for other in neighbours)


def select(per_group_candidates, num_chains):
    """Greedy pick per group, least-used bits first, ties in candidate order."""
    per_group = num_chains // HOLD_GROUPS
    phases = []
    table = []
    for group_candidates in per_group_candidates:
        use = {}
        remaining = list(group_candidates)
        picked = 0
        while picked < per_group:
            order = sorted(
                range(len(remaining)),
                key=lambda k: (sorted((use.get(t, 0) for t in remaining[k][0]), reverse=True), k),
            )
            choice = None
            rejected = set()
            for k in order:
                if fits(phases, remaining[k][1]):
                    choice = remaining[k]
                    break
                rejected.add(k)
            if choice is None:
                raise ValueError("only %d outputs fit in a group" % picked)
            remaining = [entry for k, entry in enumerate(remaining)
                         if k not in rejected and entry is not choice]
            taps, phase = choice
            for tap in taps:
                use[tap] = use.get(tap, 0) + 1
            bisect.insort(phases, phase)
            table.append((taps, phase))
            picked += 1
    return table


def minimum_separation(table):
    phases = sorted(phase for _, phase in table)
    gaps = [phases[k + 1] - phases[k] for k in range(len(phases) - 1)]
    gaps.append(phases[0] + ORDER - phases[-1])
    return min(gaps)


# output files

def sv_rows(rows, indent="      "):
    lines = []
    for index, row in enumerate(rows):
        end = "," if index < len(rows) - 1 else ""
        lines.append("%s'{%s}%s" % (indent, ", ".join(str(value) for value in row), end))
    return lines


def c_rows(rows, indent="    "):
    lines = []
    for index, row in enumerate(rows):
        end = "," if index < len(rows) - 1 else ""
        lines.append("%s{%s}%s" % (indent, ", ".join(str(value) for value in row), end))
    return lines


def write_ring_sv(path):
    lines = [
        "// generated by scripts/phase_shifter_table.py, do not edit",
        "package clb_ring_table_pkg;",
        "",
        "  // feedback connections as source and destination stage,",
        "  // characteristic polynomial %s" % polynomial_text(LOW_POLY | 1 << RING_WIDTH),
        "  localparam int unsigned RING_FEEDBACK_COUNT = %d;" % len(PAIRS),
        "  localparam int unsigned RING_FEEDBACK[RING_FEEDBACK_COUNT][2] = '{",
    ]
    lines += sv_rows(PAIRS)
    lines.append("  };")
    for name, _, channels in BUILDS:
        upper = name.upper()
        lines.append("")
        lines.append("  // %s build, two injector stages per channel" % name)
        lines.append("  localparam int unsigned %s_CHANNELS = %d;" % (upper, channels))
        lines.append("  localparam int unsigned %s_INJECTORS[%s_CHANNELS][2] = '{"
                     % (upper, upper))
        lines += sv_rows(injector_stages(channels))
        lines.append("  };")
    lines.append("")
    lines.append("endpackage")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def write_ring_c(path):
    lines = [
        "/* generated by scripts/phase_shifter_table.py, do not edit */",
        "#ifndef CLB_RING_TABLE_H",
        "#define CLB_RING_TABLE_H",
        "",
        "/* feedback connections as source and destination stage,",
        "   characteristic polynomial %s */" % polynomial_text(LOW_POLY | 1 << RING_WIDTH),
        "#define CLB_RING_FEEDBACK_COUNT %d" % len(PAIRS),
        "",
        "static const unsigned char clb_ring_feedback[CLB_RING_FEEDBACK_COUNT][2] = {",
    ]
    lines += c_rows(PAIRS)
    lines.append("};")
    for name, _, channels in BUILDS:
        upper = name.upper()
        lines.append("")
        lines.append("/* %s build, two injector stages per channel */" % name)
        lines.append("#define CLB_RING_%s_CHANNELS %d" % (upper, channels))
        lines.append("")
        lines.append("static const unsigned char clb_ring_%s_injectors"
                     "[CLB_RING_%s_CHANNELS][2] = {" % (name, upper))
        lines += c_rows(injector_stages(channels))
        lines.append("};")
    lines.append("")
    lines.append("#endif")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def write_sv(path, tables):
    lines = [
        "// generated by scripts/phase_shifter_table.py, do not edit",
        "package clb_phase_shifter_table_pkg;",
        "",
    ]
    for name, table in tables:
        upper = name.upper()
        lines.append("  // %s build, minimum phase separation %d cycles"
                     % (name, minimum_separation(table)))
        lines.append("  localparam int unsigned %s_CHAINS = %d;" % (upper, len(table)))
        lines.append("  localparam int unsigned %s_TAPS[%s_CHAINS][3] = '{" % (upper, upper))
        lines += sv_rows([taps for taps, _ in table])
        lines.append("  };")
        lines.append("")
    lines.append("endpackage")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def write_c(path, tables):
    lines = [
        "/* generated by scripts/phase_shifter_table.py, do not edit */",
        "#ifndef CLB_PHASE_SHIFTER_TABLE_H",
        "#define CLB_PHASE_SHIFTER_TABLE_H",
        "",
    ]
    for name, table in tables:
        upper = name.upper()
        lines.append("#define CLB_PHASE_SHIFTER_%s_CHAINS %d" % (upper, len(table)))
        lines.append("")
        lines.append("static const unsigned char clb_phase_shifter_%s_taps"
                     "[CLB_PHASE_SHIFTER_%s_CHAINS][3] = {" % (name, upper))
        lines += c_rows([taps for taps, _ in table])
        lines.append("};")
        lines.append("")
    lines.append("#endif")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


WRITERS = (
    (RING_SV_PATH, lambda path, tables: write_ring_sv(path)),
    (RING_C_PATH, lambda path, tables: write_ring_c(path)),
    (SV_PATH, write_sv),
    (C_PATH, write_c),
)


def build_tables():
    logarithm = Logarithm()
    stage_poly = stage_polynomials()
    per_group = [candidates(g, stage_poly, logarithm) for g in range(HOLD_GROUPS)]
    tables = [(name, select(per_group, chains)) for name, chains, _ in BUILDS]
    return tables, stage_poly


def verify(tables, stage_poly):
    errors = []
    for name, table in tables:
        chains = len(table)
        per_group = chains // HOLD_GROUPS
        seen = set()
        for chain, (taps, phase) in enumerate(table):
            group = chain // per_group
            if len(set(taps)) != 3 or any(t // GROUP_WIDTH != group for t in taps):
                errors.append("%s chain %d: taps %s not three bits of group %d"
                              % (name, chain, taps, group))
            if taps in seen:
                errors.append("%s chain %d: taps %s repeated" % (name, chain, taps))
            seen.add(taps)
            q = stage_poly[taps[0]] ^ stage_poly[taps[1]] ^ stage_poly[taps[2]]
            if power(2, phase) != q:
                errors.append("%s chain %d: phase %d is wrong" % (name, chain, phase))
        separation = minimum_separation(table)
        if separation < MIN_SEPARATION:
            errors.append("%s: separation %d below %d" % (name, separation, MIN_SEPARATION))
    return errors


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--check", action="store_true",
                        help="regenerate into a temporary folder and compare")
    args = parser.parse_args()

    errors = structure_errors(PAIRS)
    polynomial = characteristic_polynomial(PAIRS)
    if polynomial != LOW_POLY | 1 << RING_WIDTH:
        errors.append("ring generator polynomial is %s"
                      % (polynomial_text(polynomial) if polynomial else "of lower degree"))
    if not is_primitive():
        errors.append("ring polynomial is not primitive")
    if errors:
        for error in errors:
            print(error)
        print("FAIL")
        return 1
    print("ring generator: %s, primitive" % polynomial_text(polynomial))
    print("feedback: %s" % ", ".join("%d to %d (%d stages)" % (pair + (span(pair),)) for pair in PAIRS))

    tables, stage_poly = build_tables()
    errors = verify(tables, stage_poly)
    for name, table in tables:
        print("%s: %d chains, minimum separation %d cycles"
              % (name, len(table), minimum_separation(table)))

    if args.check:
        with tempfile.TemporaryDirectory() as folder:
            for committed, writer in WRITERS:
                fresh = os.path.join(folder, os.path.basename(committed))
                writer(fresh, tables)
                path = os.path.join(ROOT, committed)
                if not os.path.exists(path) or not filecmp.cmp(fresh, path, shallow=False):
                    errors.append("%s differs from a fresh run" % committed)
    else:
        for committed, writer in WRITERS:
            writer(os.path.join(ROOT, committed), tables)

    for error in errors:
        print(error)
    print("FAIL" if errors else "PASS")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
