"""Loopback bring-up and traffic test on the synthesized um_link netlist."""

import os
import subprocess
import sys
import time
from pathlib import Path

import pytest

REPO_ROOT = Path(__file__).resolve().parents[2]
TOP_TESTS = REPO_ROOT / "dv" / "tests" / "top"
PDK_ROOT = Path(os.environ.get("PDK_ROOT", "/opt/pdk"))
STDCELL_LIBERTY = PDK_ROOT / "ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib"
SRAM_VERILOG = PDK_ROOT / "ihp-sg13g2/libs.ref/sg13g2_sram/verilog"
SRAM_MODELS = [
    SRAM_VERILOG / "RM_IHPSG13_1P_256x64_c2_bm_bist.v",
    SRAM_VERILOG / "RM_IHPSG13_1P_core_behavioral_bm_bist.v",
    SRAM_VERILOG / "RM_IHPSG13_2P_256x32_c2_bm_bist.v",
    SRAM_VERILOG / "RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v",
]
NETLIST = Path(
    os.environ.get(
        "UM_GATE_NETLIST",
        REPO_ROOT / "build/syn/results/ihp-sg13g2/um_link/base/1_2_yosys.v",
    )
).resolve()
BUILD = Path(os.environ.get("UM_GATE_BUILD", REPO_ROOT / "build/gate")).resolve()
JOBS = os.environ.get("UM_GATE_JOBS", "2")

TOPLEVEL = "um_loop_tb"
TESTCASE = "loop_bringup_traffic"
TESTBENCH = [REPO_ROOT / "rtl/um_pkg.sv", REPO_ROOT / "dv/tb/um_loop_tb.sv"]

sys.path.insert(0, str(REPO_ROOT / "dv"))
sys.path.insert(0, str(TOP_TESTS))

import cocotb_run  # noqa: E402
from test_top import check_results  # noqa: E402


def run(command, log, timeout):
    """Run one build step into its log and fail with the log's tail if it does not finish cleanly."""
    started = time.monotonic()
    with open(log, "w", encoding="utf-8") as handle:
        try:
            result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, timeout=timeout, check=False)
        except subprocess.TimeoutExpired:
            pytest.fail(f"{command[0]} did not finish in {timeout} s, see {log}")
    if result.returncode != 0:
        tail = "".join(Path(log).read_text(encoding="utf-8", errors="replace").splitlines(True)[-30:])
        pytest.fail(f"{command[0]} failed ({result.returncode}), see {log}\n{tail}")
    print(f"gate: {Path(log).stem} took {time.monotonic() - started:.0f} s")


def cell_models():
    """Verilog models of the standard cells from the functions in their Liberty file."""
    models = BUILD / "sg13g2_liberty_cells.v"
    if not STDCELL_LIBERTY.is_file():
        pytest.fail(f"{STDCELL_LIBERTY} not found")
    if models.is_file() and models.stat().st_mtime > STDCELL_LIBERTY.stat().st_mtime:
        return models
    # The two clock gates have no function in the Liberty file, so they get no model.
    # They are on the synthesis don't-use list, and Verilator stops if one turns up.
    script = f"read_liberty -ignore_miss_func {STDCELL_LIBERTY}; write_verilog -noattr {models}"
    run(["yosys", "-q", "-p", script], BUILD / "cell_models.log", 600)
    return models


def build(models):
    """Verilator build of the testbench around the netlist, redone when any input changes."""
    sim = BUILD / "sim"
    sim.mkdir(parents=True, exist_ok=True)
    sources = TESTBENCH + [NETLIST, models] + SRAM_MODELS
    for source in sources:
        if not source.is_file():
            pytest.fail(f"{source} not found")
    stamp = sim / "inputs.stamp"
    inputs = "\n".join(f"{source}:{source.stat().st_mtime_ns}" for source in sources)
    binary = sim / TOPLEVEL
    if stamp.is_file() and stamp.read_text() == inputs and binary.is_file():
        return sim

    import cocotb_tools.config

    stamp.unlink(missing_ok=True)
    # The runner's build makes every net public, which for this netlist takes
    # many times longer to build and run. Only the testbench ports are public here.
    command = [
        "verilator",
        "-cc",
        "--exe",
        "--build",
        "-j",
        JOBS,
        "-Mdir",
        str(sim),
        "--top-module",
        TOPLEVEL,
        "--vpi",
        "--public-depth",
        "1",
        "--prefix",
        "Vtop",
        "-o",
        TOPLEVEL,
        "-LDFLAGS",
        f"-Wl,-rpath,{cocotb_tools.config.libs_dir} -L{cocotb_tools.config.libs_dir} -lcocotbvpi_verilator",
        "--timescale",
        "/".join(cocotb_run.TIMESCALE),
        "-DFUNCTIONAL",
        "-Wno-fatal",
        "-Wno-lint",
        "-Wno-style",
        "-Wno-MULTIDRIVEN",
        "--x-assign",
        "unique",
        "--x-initial",
        "unique",
        "-CFLAGS",
        "-O1",
        str(cocotb_tools.config.share_dir / "lib" / "verilator" / "verilator.cpp"),
        *[str(source) for source in sources],
    ]
    run(command, BUILD / "verilator.log", 7200)
    if not binary.is_file():
        pytest.fail(f"Verilator left no {binary}")
    stamp.write_text(inputs)
    return sim


def test_gate_loop_bringup_traffic():
    if not NETLIST.is_file():
        pytest.fail(f"netlist {NETLIST} not found, run make synth first or set UM_GATE_NETLIST")
    BUILD.mkdir(parents=True, exist_ok=True)
    sim = build(cell_models())

    from cocotb_tools.runner import get_runner

    test_dir = BUILD / f"run_{TESTCASE}"
    test_dir.mkdir(exist_ok=True)
    started = time.monotonic()
    results = get_runner("verilator").test(
        hdl_toplevel=TOPLEVEL,
        hdl_toplevel_lang="verilog",
        test_module="test_top",
        testcase=TESTCASE,
        build_dir=sim,
        test_dir=test_dir,
        seed=cocotb_run.DEFAULT_SEED,
        extra_env={"PYTHONPATH": str(TOP_TESTS)},
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{cocotb_run.DEFAULT_SEED}"],
        timescale=cocotb_run.TIMESCALE,
    )
    print(f"gate: {TESTCASE} on {NETLIST} took {time.monotonic() - started:.0f} s")
    check_results(results)
