#!/usr/bin/env python3
"""Run the synthesized netlist of the small build from X and under a top-level test."""

import argparse
import os
import re
import subprocess
import sys
import time
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
GATE = REPO / "dv" / "gate"
CELL_MODELS = ("AO", "INVBUF", "OA", "SEQ", "SIMPLE")
MACRO_MODELS = [GATE / "odr_gate_fakeram.v", *sorted(GATE.glob("fakeram7_*.v"))]
PACKAGE = REPO / "rtl" / "pkg" / "odr_pkg.sv"
HARNESS = REPO / "dv" / "tb" / "odr_tb.sv"
PARAMETERS = {"NUM_PORTS": 2, "WCB_LINES": 8}
SEED = 20240607
TOP_TEST = ("test_gate_top", "test_single_writes")

for folder in ("gate", "tests", "tb", "model"):
    sys.path.insert(0, str(REPO / "dv" / folder))


def step(message):
    print(f"gate: {message}", flush=True)


def cell_models():
    platform = Path(os.environ.get("FLOW_HOME", "")) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = [next(iter(sorted(platform.glob(f"asap7sc7p5t_{group}_RVT_TT_*.v"))), None) for group in CELL_MODELS]
    if not os.environ.get("FLOW_HOME") or None in models:
        sys.exit(f"gate: FAIL, ASAP7 cell models not found in {platform}")
    return models


def prepare(netlist, build):
    # Give the netlist's top the build parameters that the harness passes, which the flow drops.
    # The copy is kept while its source is unchanged, so that the compiled models are reused.
    gate = build / "odr_top_gate.v"
    stamp = build / "odr_top_gate.source"
    source = f"{netlist.resolve()} {netlist.stat().st_mtime_ns} {netlist.stat().st_size}"
    if gate.exists() and stamp.exists() and stamp.read_text() == source:
        return gate
    text = netlist.read_text()
    header = re.compile(r"^module odr_top\s*\(", re.M)
    if len(header.findall(text)) != 1:
        sys.exit(f"gate: FAIL, no single odr_top module in {netlist}")
    parameters = ", ".join(f"parameter {name} = {value}" for name, value in PARAMETERS.items())
    gate.write_text(header.sub(f"module odr_top #({parameters}) (", text, count=1))
    stamp.write_text(source)
    return gate


def reset_check(gate, build):
    step("compiling the reset check under Icarus")
    binary = build / "reset.vvp"
    started = time.time()
    subprocess.run(["iverilog", "-g2012", "-I", str(HARNESS.parent), "-o", str(binary), "-s", "odr_gate_reset_tb",
                    str(PACKAGE), str(GATE / "odr_gate_reset_tb.sv"), *map(str, MACRO_MODELS), *map(str, cell_models()),
                    str(gate)],
                   check=True)
    step(f"compiled in {time.time() - started:.0f} s, running from X")
    passed = False
    with subprocess.Popen(["vvp", "-n", str(binary)], stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                          text=True) as simulation:
        for line in simulation.stdout:
            print(line, end="", flush=True)
            passed |= line.startswith("gate reset: PASS")
    if simulation.returncode != 0 or not passed:
        sys.exit("gate: FAIL, a control output is unknown after reset")


def top_test(gate, build):
    from cocotb_tools.check_results import get_results
    from cocotb_tools.runner import get_runner

    # Run the test under Icarus too. Verilator needs more memory for the netlist than the
    # machine has, and the test is short.
    module, testcase = TOP_TEST
    runner = get_runner("icarus")
    step("compiling the harness and netlist for the top-level test")
    started = time.time()
    runner.build(
        sources=[PACKAGE, HARNESS, *MACRO_MODELS, *cell_models(), gate],
        hdl_toplevel="odr_tb",
        parameters=PARAMETERS,
        build_dir=build / "top",
        timescale=("1ns", "1ps"),
    )
    step(f"compiled in {time.time() - started:.0f} s, running {module}.{testcase}, seed {SEED}")
    started = time.time()
    results = runner.test(
        hdl_toplevel_lang="verilog",
        test_module=module,
        testcase=testcase,
        hdl_toplevel="odr_tb",
        build_dir=build / "top",
        test_dir=build / "top" / "run",
        seed=SEED,
        extra_env={"ODR_SEED": str(SEED)},
    )
    total, failed = get_results(results)
    step(f"{module}.{testcase} ran in {time.time() - started:.0f} s, {total} run, {failed} failed")
    if total != 1 or failed:
        sys.exit(f"gate: FAIL, {module}.{testcase} on the netlist")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--build", type=Path, required=True)
    args = parser.parse_args()
    if not args.netlist.is_file():
        sys.exit(f"gate: FAIL, netlist {args.netlist} missing, run make synth first")
    args.build.mkdir(parents=True, exist_ok=True)

    step(f"reading {args.netlist}")
    gate = prepare(args.netlist, args.build)
    reset_check(gate, args.build)
    top_test(gate, args.build)
    step("PASS")


if __name__ == "__main__":
    main()
