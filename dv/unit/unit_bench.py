# Unit testbench build and run

import fcntl
import os
from pathlib import Path

from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner
from test_runner import BUILD_STEP, MAKE_FLAGS

ROOT = Path(__file__).resolve().parents[2]

# Count lines, branches and cover properties in every run, unless ODR_COVERAGE is 0
COVERAGE = [str(ROOT / "dv" / "coverage.vlt"), "--coverage-line", "--coverage-user"] \
    if os.environ.get("ODR_COVERAGE", "1") != "0" else []


class UnitBench:
    """A unit testbench under Verilator, built once per configuration and session.

    unit names the bench in progress lines, folder its build folder below ODR_BUILD_DIR, and path the folders that
    the test module imports from.
    """

    def __init__(self, unit, toplevel, test_module, sources, folder, path):
        self.unit = unit
        self.toplevel = toplevel
        self.test_module = test_module
        self.sources = sources
        self.root = Path(os.environ.get("ODR_BUILD_DIR", ROOT / "build")) / folder
        self.path = os.pathsep.join(str(entry) for entry in path)
        self.runners = {}

    def build(self, config, parameters):
        directory = self.root / config
        if config not in self.runners:
            print(f"{self.unit}: building the {config} testbench in {directory}", flush=True)
            runner = get_runner("verilator")

            # Build under a file lock, so that parallel workers share one build
            self.root.mkdir(parents=True, exist_ok=True)
            with open(self.root / f"{config}.lock", "w") as lock:
                fcntl.flock(lock, fcntl.LOCK_EX)
                runner.build(
                    sources=self.sources,
                    hdl_toplevel=self.toplevel,
                    parameters=parameters,
                    build_args=[*COVERAGE, "--assert", "-Wno-fatal", *MAKE_FLAGS, *BUILD_STEP],
                    build_dir=directory,
                )
            self.runners[config] = runner
        return directory, self.runners[config]

    def run(self, testcase, name, seed=1, config="tb", parameters=None, env=None):
        """Run one test in the folder name of its configuration's build, and fail unless it passed."""
        directory, runner = self.build(config, parameters or {})
        print(f"{self.unit}: running {testcase} with seed {seed} on the {config} testbench", flush=True)
        results = runner.test(
            test_module=self.test_module,
            testcase=testcase,
            hdl_toplevel=self.toplevel,
            build_dir=directory,
            test_dir=directory / name,
            test_args=[],
            seed=seed,
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed + 1}"],
            extra_env={"PYTHONPATH": self.path, **(env or {})},
        )
        total, failed = get_results(results)
        assert total == 1 and failed == 0, f"{name} failed on the {config} testbench"
