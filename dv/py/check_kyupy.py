#!/usr/bin/env python3
import argparse
import ctypes
import os
import subprocess
import sys

import numpy as np
from kyupy import logic_sim, verilog
from kyupy.techlib import TechLib

REPOSITORY = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CORE_SOURCE = os.path.join(REPOSITORY, "dv", "tests", "cases", "core_capture.v")

# (chains, domains, pins, length)
CONFIGURATIONS = [(8, 4, 8, 4), (12, 3, 8, 5), (20, 4, 4, 3)]
SAMPLES = 512

# the simple gates that synthesis leaves after abc -g
YOSYS_GATES = TechLib(r"""
$_NOT_  input(A)   output(Y) Y=INV1(A)    ;
$_AND_  input(A,B) output(Y) Y=AND2(A,B)  ;
$_NAND_ input(A,B) output(Y) Y=NAND2(A,B) ;
$_OR_   input(A,B) output(Y) Y=OR2(A,B)   ;
$_NOR_  input(A,B) output(Y) Y=NOR2(A,B)  ;
$_XOR_  input(A,B) output(Y) Y=XOR2(A,B)  ;
$_XNOR_ input(A,B) output(Y) Y=XNOR2(A,B) ;
""")


def gate_netlist(work, chains, domains, pins, length):
    netlist = os.path.join(work, "core_capture_%d_%d_%d_%d.v" % (chains, domains, pins, length))
    script = (
        "read_verilog %s; "
        "chparam -set NUM_CHAINS %d -set NUM_DOMAINS %d -set NUM_IO %d -set LENGTH %d core_capture; "
        "synth -flatten -top core_capture; "
        "abc -g AND,OR,XOR,NAND,NOR,XNOR; "
        "opt_clean -purge; "
        "write_verilog -noattr -noexpr %s"
    ) % (CORE_SOURCE, chains, domains, pins, length, netlist)
    # abc hangs when TMPDIR is long, so keep it short
    environment = dict(os.environ, TMPDIR="/tmp")
    subprocess.run(["yosys", "-q", "-p", script], check=True, env=environment)
    return netlist


def simulate(circuit, inputs):
    samples = next(iter(inputs.values())).shape[0]
    simulator = logic_sim.LogicSim(circuit, sims=samples, m=2)
    for location, node in enumerate(circuit.io_nodes):
        if node.name in inputs:
            packed = np.packbits(inputs[node.name].astype(np.uint8), bitorder="little")
            simulator.s[0, location, 0, :] = packed
    simulator.s_to_c()
    simulator.c_prop()
    simulator.c_to_s()
    outputs = {}
    for location, node in enumerate(circuit.io_nodes):
        if node.name not in inputs:
            bits = np.unpackbits(simulator.s[1, location, 0, :], bitorder="little")
            outputs[node.name] = bits[:samples]
    return outputs


def check_configuration(model, work, random, chains, domains, pins, length):
    circuit = verilog.load(gate_netlist(work, chains, domains, pins, length), tlib=YOSYS_GATES)
    circuit.resolve_tlib_cells(YOSYS_GATES)

    state = random.integers(0, 2, size=(SAMPLES, chains * length), dtype=np.uint8)
    core_in = random.integers(0, 2, size=(SAMPLES, pins), dtype=np.uint8)
    domain = random.integers(0, domains, size=SAMPLES)

    inputs = {}
    for index in range(chains * length):
        inputs["state[%d]" % index] = state[:, index]
    for index in range(pins):
        inputs["core_in[%d]" % index] = core_in[:, index]
    for index in range(domains):
        inputs["capture[%d]" % index] = (domain == index).astype(np.uint8)
    outputs = simulate(circuit, inputs)

    errors = 0
    for sample in range(SAMPLES):
        expected = (ctypes.c_ubyte * (chains * length))()
        model.clb_model_core_capture(
            chains,
            domains,
            pins,
            length,
            int(domain[sample]),
            (ctypes.c_ubyte * (chains * length))(*state[sample]),
            (ctypes.c_ubyte * pins)(*core_in[sample]),
            expected,
        )
        for index in range(chains * length):
            captured = outputs["next[%d]" % index][sample]
            if captured != expected[index]:
                errors += 1
                if errors <= 10:
                    print(
                        "mismatch: %d chains, sample %d, domain %d, chain %d bit %d: "
                        "netlist %d, model %d"
                        % (
                            chains,
                            sample,
                            domain[sample],
                            index // length,
                            index % length,
                            captured,
                            expected[index],
                        )
                    )
    print(
        "%d chains of %d bits, %d domains, %d pins: %d samples, %d mismatches"
        % (chains, length, domains, pins, SAMPLES, errors)
    )
    return errors == 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--model", required=True)
    parser.add_argument("--work", default="build/kyupy")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    model = ctypes.CDLL(os.path.abspath(args.model))
    model.clb_model_core_capture.restype = None
    model.clb_model_core_capture.argtypes = [ctypes.c_int] * 5 + [ctypes.c_void_p] * 3
    os.makedirs(args.work, exist_ok=True)
    random = np.random.default_rng(args.seed)

    passed = True
    for configuration in CONFIGURATIONS:
        passed &= check_configuration(model, args.work, random, *configuration)
    print("TEST PASSED kyupy" if passed else "TEST FAILED kyupy")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
