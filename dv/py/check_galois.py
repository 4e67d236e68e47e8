#!/usr/bin/env python3
import argparse
import ctypes
import math
import os
import re
import sys

import galois
import numpy as np

REPOSITORY = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

WIDTH = 64
ORDER = 2**WIDTH - 1
ORDER_FACTORS = [3, 5, 17, 257, 641, 65537, 6700417]
RING_POLYNOMIAL = "x^64 + x^55 + x^36 + x^26 + x^20 + x^10 + 1"
MISR_POLYNOMIAL = "x^64 + x^51 + x^35 + x^19 + x^14 + x^11 + 1"
MISR_TAPS = [11, 14, 19, 35, 51]
MIN_SEPARATION = 4096 + 15
HOLD_GROUPS = 4
HOLD_GROUP_WIDTH = 16
BUILDS = {"large": (512, 8), "small": (128, 4)}

GF2 = galois.GF(2)
failures = []


def check(condition, message):
    print(("ok    " if condition else "FAIL  ") + message, flush=True)
    if not condition:
        failures.append(message)


def transition_matrix(taps):
    matrix = np.zeros((WIDTH, WIDTH), dtype=int)
    matrix[0, WIDTH - 1] = 1
    for stage in range(1, WIDTH):
        matrix[stage, stage - 1] = 1
        if stage in taps:
            matrix[stage, WIDTH - 1] = 1
    return GF2(matrix)


def ring_matrix(connections):
    matrix = np.zeros((WIDTH, WIDTH), dtype=int)
    for stage in range(WIDTH):
        matrix[stage, (stage + WIDTH - 1) % WIDTH] = 1
    for source, destination in connections:
        matrix[destination, source] ^= 1
    return GF2(matrix)


def injection_matrix(injectors):
    matrix = np.zeros((WIDTH, len(injectors)), dtype=int)
    for channel, stages in enumerate(injectors):
        for stage in stages:
            matrix[stage, channel] ^= 1
    return GF2(matrix)


# ring generator structure


def parse_pairs(text, name):
    match = re.search(name + r"[^=]*=\s*'?\{(.*?)\};", text, re.DOTALL)
    if match is None:
        return None
    numbers = [int(number) for number in re.findall(r"\d+", match.group(1))]
    return [tuple(numbers[index : index + 2]) for index in range(0, len(numbers), 2)]


def read_ring_tables():
    tables = {}
    for path, names in (
        (
            os.path.join(REPOSITORY, "dv", "model", "clb_ring_table.h"),
            ("clb_ring_feedback", "clb_ring_large_injectors", "clb_ring_small_injectors"),
        ),
        (
            os.path.join(REPOSITORY, "rtl", "clb_ring_table_pkg.sv"),
            ("RING_FEEDBACK", "LARGE_INJECTORS", "SMALL_INJECTORS"),
        ),
    ):
        if not os.path.exists(path):
            return None
        with open(path) as handle:
            text = handle.read()
        tables[path] = [parse_pairs(text, name) for name in names]
    values = list(tables.values())
    check(all(table is not None for entry in values for table in entry), "ring tables found")
    check(values[0] == values[1], "C and SystemVerilog ring tables are the same")
    connections, large, small = values[0]
    return connections, {"large": large, "small": small}


def check_ring_structure(connections, injectors):
    print("ring connections (source, destination): %s" % connections)
    sources = [source for source, _ in connections]
    destinations = [destination for _, destination in connections]
    check(len(set(sources)) == len(sources), "fan-out: no stage drives more than one connection besides its successor")
    check(len(set(destinations)) == len(destinations), "one XOR: no stage takes two connections")
    for build, (_, channels) in BUILDS.items():
        stages = [stage for pair in injectors[build] for stage in pair]
        spacing = 32 // channels
        formula = [(spacing * channel + 1, spacing * channel + 33) for channel in range(channels)]
        check(injectors[build] == formula, "%s injector stages are (32 / %d) k + 1 and + 33" % (build, channels))
        check(len(set(stages)) == len(stages), "one XOR: no %s stage takes two injectors" % build)
        check(not set(stages) & set(destinations), "no %s stage takes both a connection and an injector" % build)
    for group in range(HOLD_GROUPS):
        inside = [d for d in destinations if group * HOLD_GROUP_WIDTH < d < (group + 1) * HOLD_GROUP_WIDTH]
        check(bool(inside), "hold group %d holds a connection strictly inside it (destinations %s)" % (group, inside))
    spans = [min((d - s) % WIDTH, (s - d) % WIDTH) for s, d in connections]
    print("connection spans %s, longest %d of %d stages" % (spans, max(spans), WIDTH))
    check(max(spans) <= WIDTH // 2, "every connection spans at most half the ring")


def characteristic_poly(matrix):
    # the field's own characteristic_poly expands cofactors, far too slow at 64, so the krylov
    # sequence of stage 0 gives the minimal polynomial, which is the characteristic one at full rank
    columns = [GF2(np.eye(WIDTH, dtype=int)[:, 0])]
    for _ in range(WIDTH):
        columns.append(matrix @ columns[-1])
    krylov = GF2(np.stack(columns[:WIDTH], axis=1))
    if np.linalg.matrix_rank(krylov) < WIDTH:
        return None
    coefficients = np.linalg.solve(krylov, columns[WIDTH])
    polynomial = galois.Poly([1] + [int(value) for value in coefficients[::-1]], field=GF2)

    # cayley-hamilton as a cross-check
    value = GF2(np.zeros((WIDTH, WIDTH), dtype=int))
    identity = GF2(np.eye(WIDTH, dtype=int))
    for coefficient in polynomial.coeffs:
        value = value @ matrix + (identity if coefficient else 0 * identity)
    return polynomial if not np.any(value) else None


def check_polynomials(ring):
    for name, matrix, text in (
        ("ring generator", ring, RING_POLYNOMIAL),
        ("MISR", transition_matrix(MISR_TAPS), MISR_POLYNOMIAL),
    ):
        documented = galois.Poly.Str(text)
        measured = characteristic_poly(matrix)
        check(measured == documented, "%s characteristic polynomial is %s" % (name, measured))
        check(
            measured is not None and measured.degree == WIDTH and measured.is_primitive(),
            "%s characteristic polynomial is primitive of degree %d" % (name, WIDTH),
        )


# phase shifter tables


def parse_taps(path, pattern):
    with open(path) as handle:
        text = handle.read()
    tables = {}
    for build in BUILDS:
        match = re.search(pattern % build, text, re.IGNORECASE | re.DOTALL)
        if match is None:
            return None
        numbers = [int(number) for number in re.findall(r"\d+", match.group(1))]
        tables[build] = [tuple(numbers[index : index + 3]) for index in range(0, len(numbers), 3)]
    return tables


# discrete logarithms in GF(2^64), vectorized over many elements


REDUCTION = np.uint64(int(galois.Poly.Str(RING_POLYNOMIAL)) & (2**WIDTH - 1))


def field_multiply(left, right):
    left = np.array(left, dtype=np.uint64, copy=True)
    right = np.asarray(right, dtype=np.uint64)
    product = np.zeros(np.broadcast(left, right).shape, dtype=np.uint64)
    for bit in range(WIDTH):
        product ^= np.where((right >> np.uint64(bit)) & np.uint64(1), left, np.uint64(0))
        carry = left >> np.uint64(WIDTH - 1)
        left = (left << np.uint64(1)) ^ (carry * REDUCTION)
    return product


def field_power(base, exponent):
    result = np.ones_like(np.asarray(base, dtype=np.uint64))
    square = np.array(base, dtype=np.uint64)
    while exponent:
        if exponent & 1:
            result = field_multiply(result, square)
        square = field_multiply(square, square)
        exponent >>= 1
    return result


def subgroup_logarithm(values, prime):
    # baby-step giant-step in the subgroup of order prime
    generator = field_power(np.uint64(2), ORDER // prime)
    targets = field_power(values, ORDER // prime)
    steps = math.isqrt(prime) + 1
    baby = np.empty(steps, dtype=np.uint64)
    element = np.uint64(1)
    for index in range(steps):
        baby[index] = element
        element = field_multiply(element, generator)
    order = np.argsort(baby)
    sorted_baby = baby[order]
    giant = field_power(generator, prime - steps)
    result = np.full(values.shape, -1, dtype=np.int64)
    current = targets.copy()
    for step in range(steps):
        position = np.clip(np.searchsorted(sorted_baby, current), 0, steps - 1)
        hit = (sorted_baby[position] == current) & (result < 0)
        result[hit] = step * steps + order[position[hit]]
        if np.all(result >= 0):
            break
        current = field_multiply(current, giant)
    assert np.all(result >= 0)
    return result


def field_logarithm(values):
    assert math.prod(ORDER_FACTORS) == ORDER
    logarithms = [0] * len(values)
    for prime in ORDER_FACTORS:
        cofactor = ORDER // prime
        weight = cofactor * pow(cofactor, -1, prime)
        for index, residue in enumerate(subgroup_logarithm(values, prime)):
            logarithms[index] = (logarithms[index] + int(residue) * weight) % ORDER
    return logarithms


def matrix_power(matrix, exponent):
    # plain integer products reduced mod 2, far faster than the field's own at this size
    result = np.eye(WIDTH, dtype=np.int64)
    square = np.array(matrix, dtype=np.int64)
    while exponent:
        if exponent & 1:
            result = (result @ square) & 1
        square = (square @ square) & 1
        exponent >>= 1
    return result


def output_phases(field, ring, outputs, compare_log):
    basis = GF2(np.zeros((WIDTH, WIDTH), dtype=int))
    row = GF2(np.eye(WIDTH, dtype=int)[0])
    for power in range(WIDTH):
        basis[power] = row
        row = row @ ring
    inverse = np.linalg.inv(basis)

    elements = []
    for stages in outputs:
        vector = GF2(np.zeros(WIDTH, dtype=int))
        vector[list(stages)] = 1
        coefficients = vector @ inverse
        elements.append(sum(1 << power for power in range(WIDTH) if coefficients[power]))
    phases = field_logarithm(np.array(elements, dtype=np.uint64))

    # every phase is confirmed with the field's own arithmetic
    alpha = field.primitive_element
    confirmed = all(alpha ** phase == field(element) for phase, element in zip(phases, elements))
    check(confirmed, "%d phases confirmed as powers of the primitive element" % len(phases))
    # the field's own logarithm searches its subgroups by brute force, so it is asked for one output only
    if compare_log:
        check(
            field(elements[0]).log() == phases[0],
            "phase of the first output agrees with the field logarithm",
        )

    # an output of phase p reads stage 0 p steps later, checked on the matrix for a few outputs
    stage0 = GF2(np.eye(WIDTH, dtype=int)[0])
    shown = True
    for index in range(0, len(outputs), max(1, len(outputs) // 4)):
        vector = GF2(np.zeros(WIDTH, dtype=int))
        vector[list(outputs[index])] = 1
        advanced = (np.array(stage0, dtype=np.int64) @ matrix_power(ring, phases[index])) & 1
        shown &= bool(np.array_equal(advanced, np.array(vector, dtype=np.int64)))
    check(shown, "sampled outputs equal stage 0 advanced by their phase")
    return phases


def check_phase_shifter(field, ring):
    header = parse_taps(
        os.path.join(REPOSITORY, "dv", "model", "clb_phase_shifter_table.h"),
        r"clb_phase_shifter_%s_taps[^=]*=\s*\{(.*?)\};",
    )
    package = parse_taps(
        os.path.join(REPOSITORY, "rtl", "clb_phase_shifter_table_pkg.sv"),
        r"%s_TAPS[^=]*=\s*'\{(.*?)\};",
    )
    check(header is not None and package is not None, "phase shifter tables found")
    if header is None or package is None:
        return
    check(header == package, "C and SystemVerilog tables are the same")

    for build, (chains, _) in BUILDS.items():
        taps = header[build]
        check(len(taps) == chains, "%s table has %d outputs" % (build, chains))
        chains_per_group = chains // HOLD_GROUPS
        outputs = [frozenset(bits) for bits in taps]
        in_group = all(
            len(set(bits)) == 3
            and all(bit // HOLD_GROUP_WIDTH == chain // chains_per_group for bit in bits)
            for chain, bits in enumerate(taps)
        )
        check(in_group, "%s outputs are three distinct bits of their own hold group" % build)
        check(len(set(outputs)) == chains, "%s outputs are distinct" % build)

        phases = sorted(output_phases(field, ring, outputs, build == "large"))
        gaps = [right - left for left, right in zip(phases, phases[1:])]
        gaps.append(phases[0] + ORDER - phases[-1])
        check(
            min(gaps) >= MIN_SEPARATION,
            "%s minimum phase separation {:,} cycles, at least {:,}".format(min(gaps), MIN_SEPARATION) % build,
        )


# MISR signatures against the model


def misr_stage(channels, channel):
    return (WIDTH // channels) * channel + 32 // channels


def check_ring_steps(model_path, ring, injectors, random):
    model = ctypes.CDLL(os.path.abspath(model_path))
    model.clb_model_ring_step.restype = ctypes.c_ulonglong
    model.clb_model_ring_step.argtypes = [ctypes.c_ulonglong, ctypes.c_uint, ctypes.c_int, ctypes.c_int]
    for build, (_, channels) in BUILDS.items():
        inject = injection_matrix(injectors[build])
        mismatches = 0
        for _ in range(200):
            start = int(random.integers(0, 2**63)) << 1 | int(random.integers(0, 2))
            word = int(random.integers(0, 2**channels))
            state = GF2([(start >> bit) & 1 for bit in range(WIDTH)])
            channel_bits = GF2([(word >> channel) & 1 for channel in range(channels)])
            expected = ring @ state + inject @ channel_bits
            value = sum(1 << bit for bit in range(WIDTH) if expected[bit])
            if value != model.clb_model_ring_step(start, word, channels, 1):
                mismatches += 1
        check(mismatches == 0, "%s ring steps with injection of 200 random states match the model" % build)


def check_misr_signatures(model_path, random):
    model = ctypes.CDLL(os.path.abspath(model_path))
    model.clb_model_misr_step.restype = ctypes.c_ulonglong
    model.clb_model_misr_step.argtypes = [ctypes.c_ulonglong, ctypes.c_uint, ctypes.c_int]
    misr = transition_matrix(MISR_TAPS)

    for build, (_, channels) in BUILDS.items():
        mismatches = 0
        for stream in range(8):
            length = int(random.integers(1, 200))
            start = int(random.integers(0, 2**63)) << 1 | int(random.integers(0, 2))
            words = random.integers(0, 2**channels, size=length)

            state = GF2([(start >> bit) & 1 for bit in range(WIDTH)])
            signature = start
            for word in words:
                injection = GF2(np.zeros(WIDTH, dtype=int))
                for channel in range(channels):
                    if (int(word) >> channel) & 1:
                        injection[misr_stage(channels, channel)] = 1
                state = misr @ state + injection
                signature = model.clb_model_misr_step(signature, int(word), channels)
            expected = sum(1 << bit for bit in range(WIDTH) if state[bit])
            if expected != signature:
                mismatches += 1
                print("  stream %d of %d words: matrix %016x, model %016x" % (stream, length, expected, signature))
        check(mismatches == 0, "%s MISR signatures of 8 random streams match the model" % build)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--model", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    random = np.random.default_rng(args.seed)

    tables = read_ring_tables()
    check(tables is not None, "ring table files present")
    if tables is None:
        print("TEST FAILED galois")
        return 1
    connections, injectors = tables
    ring = ring_matrix(connections)
    check_ring_structure(connections, injectors)
    check_polynomials(ring)
    field = galois.GF(
        2**WIDTH,
        irreducible_poly=galois.Poly.Str(RING_POLYNOMIAL),
        primitive_element=2,
        verify=False,
    )
    check_phase_shifter(field, ring)
    check_ring_steps(args.model, ring, injectors, random)
    check_misr_signatures(args.model, random)

    print("TEST FAILED galois" if failures else "TEST PASSED galois")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
