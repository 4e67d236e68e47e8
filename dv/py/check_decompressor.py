#!/usr/bin/env python3
import argparse
import ctypes
import os
import re
import sys

import galois
import numpy as np

REPOSITORY = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(REPOSITORY, "dv", "model", "clb_phase_shifter_table.h")
RING_TABLE = os.path.join(REPOSITORY, "dv", "model", "clb_ring_table.h")

WIDTH = 64
NUM_CHAINS = 128
NUM_CHANNELS = 4
NUM_DOMAINS = 4
CODE_WIDTH = 9

ADDR_COMMAND = 0x002
ADDR_CTRL = 0x003
ADDR_CHAIN_CFG = 0x006
ADDR_TOGGLE_CFG = 0x00A
BIT_X = 2

GF2 = galois.GF(2)
failures = []


def check(condition, message):
    print(("ok    " if condition else "FAIL  ") + message, flush=True)
    if not condition:
        failures.append(message)


def read_taps():
    with open(TABLE) as handle:
        text = handle.read()
    match = re.search(r"small_taps\s*\[[^]]*\]\s*\[3\]\s*=\s*\{(.*?)\};", text, re.DOTALL)
    numbers = [int(number) for number in re.findall(r"\d+", match.group(1))]
    return [numbers[index : index + 3] for index in range(0, len(numbers), 3)]


def read_pairs(name):
    with open(RING_TABLE) as handle:
        text = handle.read()
    match = re.search(name + r"\s*\[[^]]*\]\s*\[2\]\s*=\s*\{(.*?)\};", text, re.DOTALL)
    numbers = [int(number) for number in re.findall(r"\d+", match.group(1))]
    return [tuple(numbers[index : index + 2]) for index in range(0, len(numbers), 2)]


CONNECTIONS = read_pairs("clb_ring_feedback")
INJECTORS = read_pairs("clb_ring_small_injectors")


def ring_step(ring, word_column):
    # ring holds one row of channel-bit coefficients per stage, and the step is A r ^ B u
    following = np.roll(ring, 1, axis=0)
    for source, destination in CONNECTIONS:
        following[destination] ^= ring[source]
    for channel in range(NUM_CHANNELS):
        for stage in INJECTORS[channel]:
            following[stage, word_column + channel] ^= 1
    return following


def load_equations(taps, init_cycles, shifts):
    """Chain-bit equations of one load with low-toggle off, and the rank of each cycle."""
    num_vars = (init_cycles + shifts) * NUM_CHANNELS
    ring = np.zeros((WIDTH, num_vars), dtype=np.uint8)
    hold = np.zeros((WIDTH, num_vars), dtype=np.uint8)
    ranks = []

    # init cycle 0 clears the ring and injects, the others fill the hold register
    for cycle in range(init_cycles):
        if cycle == 0:
            ring = ring_step(np.zeros_like(ring), 0)
            hold = np.zeros_like(hold)
        else:
            hold = ring.copy()
            ring = ring_step(ring, cycle * NUM_CHANNELS)
        ranks.append(("init %d" % cycle, rank(ring), None))

    # every shift drives the phase shifter from the hold register, then every group updates
    chain_in = np.zeros((shifts, NUM_CHAINS, num_vars), dtype=np.uint8)
    for shift in range(shifts):
        for chain in range(NUM_CHAINS):
            row = np.zeros(num_vars, dtype=np.uint8)
            for stage in taps[chain]:
                row ^= hold[stage]
            chain_in[shift, chain] = row
        ranks.append(("shift %d" % shift, rank(chain_in[shift]), rank(chain_in[: shift + 1].reshape(-1, num_vars))))
        hold = ring.copy()
        ring = ring_step(ring, (init_cycles + shift) * NUM_CHANNELS)

    # position p of a chain holds the bit of shift shifts - 1 - p
    equations = chain_in[::-1]
    return equations, ranks


def rank(rows):
    if not rows.any():
        return 0
    return int(np.linalg.matrix_rank(GF2(rows)))


def variables(words, init_cycles, shifts):
    bits = np.zeros((init_cycles + shifts) * NUM_CHANNELS, dtype=np.uint8)
    for cycle in range(init_cycles + shifts):
        for channel in range(NUM_CHANNELS):
            bits[cycle * NUM_CHANNELS + channel] = (words[cycle] >> channel) & 1
    return bits


def solvable(rows, values):
    matrix = GF2(np.array(rows, dtype=np.uint8))
    augmented = GF2(np.column_stack([np.array(rows, dtype=np.uint8), np.array(values, dtype=np.uint8)]))
    return np.linalg.matrix_rank(matrix) == np.linalg.matrix_rank(augmented)


def open_model(path, init_cycles, length):
    model = ctypes.CDLL(os.path.abspath(path))
    int_array = ctypes.POINTER(ctypes.c_int)
    model.clb_model_cs_encode_cube.argtypes = [ctypes.c_int, ctypes.c_int, int_array, int_array, int_array, int_array]
    model.clb_model_cs_load.argtypes = [ctypes.c_int, int_array]
    model.clb_model_cs_chain_bit.restype = ctypes.c_uint
    model.clb_model_access.argtypes = [
        ctypes.c_int,
        ctypes.c_int,
        ctypes.c_int,
        ctypes.c_uint,
        ctypes.c_int,
        ctypes.POINTER(ctypes.c_uint),
    ]
    model.clb_model_init(NUM_CHAINS, NUM_CHANNELS, NUM_DOMAINS, 8, 16)
    unused = ctypes.c_uint()
    model.clb_model_access(1, 1, ADDR_CTRL, 0x3, 15, ctypes.byref(unused))
    model.clb_model_set_test_active(1)
    model.clb_model_access(1, 1, ADDR_CHAIN_CFG, length | (2 << 16) | (init_cycles << 24), 15, ctypes.byref(unused))
    model.clb_model_access(1, 1, ADDR_TOGGLE_CFG, 0, 15, ctypes.byref(unused))
    check(model.clb_model_access(1, 1, ADDR_COMMAND, 1, 15, ctypes.byref(unused)) == 0, "model starts compressed scan")
    return model


def check_encoder(model_path, taps, init_cycles, shifts, cubes, random):
    equations, _ = load_equations(taps, init_cycles, shifts)
    model = open_model(model_path, init_cycles, shifts)
    num_words = init_cycles + shifts
    capacity = num_words * NUM_CHANNELS - CODE_WIDTH
    solved_count = 0
    unsolved_count = 0
    for cube in range(cubes):
        cares = int(random.integers(capacity // 10, capacity * 8 // 10 + 1))
        cells = random.choice(NUM_CHAINS * shifts, size=cares, replace=False)
        chains = [int(cell) // shifts for cell in cells]
        positions = [int(cell) % shifts for cell in cells]
        values = [int(value) for value in random.integers(0, 2, size=cares)]
        words = (ctypes.c_int * num_words)()
        solved = model.clb_model_cs_encode_cube(
            shifts,
            cares,
            (ctypes.c_int * cares)(*chains),
            (ctypes.c_int * cares)(*positions),
            (ctypes.c_int * cares)(*values),
            words,
        )
        rows = [equations[position, chain] for chain, position in zip(chains, positions)]

        # mask code bits of the last init words are part of the system the encoder solves
        code_rows = []
        for bit in range(CODE_WIDTH):
            row = np.zeros(num_words * NUM_CHANNELS, dtype=np.uint8)
            row[(init_cycles - 1 - bit // NUM_CHANNELS) * NUM_CHANNELS + bit % NUM_CHANNELS] = 1
            code_rows.append(row)
        expected_solvable = solvable(rows + code_rows, values + [0] * CODE_WIDTH)
        if not solved:
            unsolved_count += 1
            check(not expected_solvable, "cube %d with %d care bits: encoder finds no solution, equations agree" % (cube, cares))
            continue
        solved_count += 1
        bits = variables(list(words), init_cycles, shifts)
        wrong = sum(int(row.dot(bits) % 2) != value for row, value in zip(rows, values))
        check(wrong == 0, "cube %d with %d care bits: encoder solution meets every care bit (%d wrong)" % (cube, cares, wrong))
        code = sum(int(bits[row.argmax()]) << bit for bit, row in enumerate(code_rows))
        check(code == 0, "cube %d: mask code of the solution is NONE" % cube)

        # the model's own load of the solution against the equations for every chain bit
        model.clb_model_cs_load(num_words, words)
        predicted = equations.dot(bits) % 2
        differences = 0
        for chain in range(NUM_CHAINS):
            for position in range(shifts):
                bit = model.clb_model_cs_chain_bit(chain, position)
                if bit != BIT_X and bit != predicted[position, chain]:
                    differences += 1
        check(differences == 0, "cube %d: model load matches the equations in every chain bit" % cube)
    print("%d cubes solved, %d without a solution, capacity %d channel bits" % (solved_count, unsolved_count, capacity))
    check(solved_count > 0, "at least one cube solved")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--model", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--init-cycles", type=int, default=3)
    parser.add_argument("--shifts", type=int, default=24)
    parser.add_argument("--cubes", type=int, default=12)
    args = parser.parse_args()
    random = np.random.default_rng(args.seed)
    taps = read_taps()
    check(len(taps) == NUM_CHAINS, "small phase shifter table has %d outputs" % NUM_CHAINS)
    print("ring connections %s, small injectors %s" % (CONNECTIONS, INJECTORS))
    check(len(INJECTORS) == NUM_CHANNELS, "small build has %d channels of injectors" % NUM_CHANNELS)

    # ranks of a small load, the ring taking NUM_CHANNELS new bits per cycle until it is full
    equations, ranks = load_equations(taps, args.init_cycles, args.shifts)
    print("cycle      ring or chain_in rank   all chain bits so far")
    for name, cycle_rank, total in ranks:
        print("%-10s %-23d %s" % (name, cycle_rank, "" if total is None else total))
    ring_ranks = [cycle_rank for name, cycle_rank, _ in ranks if name.startswith("init")]
    check(
        all(value == min(WIDTH, (cycle + 1) * NUM_CHANNELS) for cycle, value in enumerate(ring_ranks)),
        "ring rank after init cycle i is min(64, 4(i + 1))",
    )
    check(ranks[args.init_cycles][1] == min(WIDTH, (args.init_cycles - 1) * NUM_CHANNELS), "first shift depends on init words 0 to I - 2 only")
    total = ranks[-1][2]
    reaching = (args.init_cycles + args.shifts - 2) * NUM_CHANNELS
    check(total == reaching, "rank of the whole load equals the %d channel bits that reach the chains" % reaching)
    print("rank of the whole load %d of %d channel bits" % (total, equations.shape[2]))

    check_encoder(args.model, taps, args.init_cycles, args.shifts, args.cubes, random)
    check_encoder(args.model, taps, args.init_cycles + 16, args.shifts, args.cubes // 2, random)

    print("TEST FAILED decompressor" if failures else "TEST PASSED decompressor")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
