"""Loopback bring-up and traffic test on the synthesized um_link netlist."""

import os
import resource
import subprocess
import sys
import time
import xml.etree.ElementTree as tree
from pathlib import Path

import pytest

REPO_ROOT = Path(__file__).resolve().parents[2]
TOP_TESTS = REPO_ROOT / "dv" / "tests" / "top"
PDK_ROOT = Path(os.environ.get("PDK_ROOT", "/opt/pdk"))
LIBS_REF = PDK_ROOT / "ihp-sg13g2/libs.ref"
STDCELL_LIBERTY = LIBS_REF / "sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib"
SRAM_LIBERTY = [
    LIBS_REF / "sg13g2_sram/lib/RM_IHPSG13_1P_256x64_c2_bm_bist_typ_1p20V_25C.lib",
    LIBS_REF / "sg13g2_sram/lib/RM_IHPSG13_2P_256x32_c2_bm_bist_typ_1p20V_25C.lib",
]
SRAM_VERILOG = LIBS_REF / "sg13g2_sram/verilog"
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
JOBS = os.environ.get("UM_GATE_JOBS", "3")

TOPLEVEL = "um_loop_tb"
TESTCASE = "loop_bringup_traffic"
TESTBENCH = [REPO_ROOT / "rtl/um_pkg.sv", REPO_ROOT / "dv/tb/um_loop_tb.sv"]

sys.path.insert(0, str(REPO_ROOT / "dv"))
sys.path.insert(0, str(TOP_TESTS))

import cocotb_run  # noqa: E402
from env import CLOCK_NS  # noqa: E402
from test_top import check_results  # noqa: E402

# Cell logic from the Liberty functions, macros as black boxes. Every standard
# cell is flattened into simple gates, so a buffer is left as a plain connection
# that opt_clean removes. The two clock gates have no Liberty function and are
# not read, which makes hierarchy -check stop if the netlist uses one.
FLATTEN_SCRIPT = """\
read_liberty -ignore_miss_func {stdcell}
{macros}
read_verilog {netlist}
hierarchy -check -top um_link
setattr -mod -unset keep_hierarchy *
flatten
opt_clean -purge
opt
opt_clean -purge
select -assert-none t:sg13g2_*
stat
write_verilog -noattr {flat}
"""

steps = []


def require(paths):
    for path in paths:
        if not path.is_file():
            pytest.fail(f"{path} not found")


def current(stamp, inputs, outputs):
    """True when every output exists and the stamp lists the same inputs."""
    return stamp.is_file() and stamp.read_text() == inputs and all(output.is_file() for output in outputs)


def fingerprint(sources, text=""):
    return "\n".join(f"{source}:{source.stat().st_mtime_ns}" for source in sources) + "\n" + text


def timed(step, action):
    """Run one step and record its wall and CPU time, the CPU time of every child process included."""
    started = time.monotonic()
    before = resource.getrusage(resource.RUSAGE_CHILDREN)
    result = action()
    after = resource.getrusage(resource.RUSAGE_CHILDREN)
    wall = time.monotonic() - started
    cpu = (after.ru_utime - before.ru_utime) + (after.ru_stime - before.ru_stime)
    steps.append((step, wall, cpu))
    print(f"gate: {step} took {wall:.0f} s wall, {cpu:.0f} s CPU")
    return result


def run(command, log, timeout, environment=None):
    """Run one tool into its log and fail with the log's tail if it does not finish cleanly."""
    with open(log, "w", encoding="utf-8") as handle:
        try:
            result = subprocess.run(
                command, stdout=handle, stderr=subprocess.STDOUT, timeout=timeout, check=False, env=environment
            )
        except subprocess.TimeoutExpired:
            pytest.fail(f"{command[0]} did not finish in {timeout} s, see {log}")
    if result.returncode != 0:
        tail = "".join(Path(log).read_text(encoding="utf-8", errors="replace").splitlines(True)[-30:])
        pytest.fail(f"{command[0]} failed ({result.returncode}), see {log}\n{tail}")


def flatten():
    """One flat netlist of simple gates and the SRAM macros, redone when any input changes."""
    flat = BUILD / "um_link_flat.v"
    sources = [NETLIST, STDCELL_LIBERTY] + SRAM_LIBERTY
    require(sources)
    script = FLATTEN_SCRIPT.format(
        stdcell=STDCELL_LIBERTY,
        macros="\n".join(f"read_liberty -lib {liberty}" for liberty in SRAM_LIBERTY),
        netlist=NETLIST,
        flat=flat,
    )
    stamp = BUILD / "flatten.stamp"
    inputs = fingerprint(sources, script)
    if current(stamp, inputs, [flat]):
        steps.append(("Yosys flatten", None, None))
        return flat

    stamp.unlink(missing_ok=True)
    script_file = BUILD / "flatten.ys"
    script_file.write_text(script)
    command = ["yosys", "-q", "-l", str(BUILD / "flatten.log"), "-s", str(script_file)]
    environment = dict(os.environ, TMPDIR=os.environ.get("TMPDIR", "/tmp"))
    timed("Yosys flatten", lambda: run(command, BUILD / "flatten.out", 3600, environment))
    stamp.write_text(inputs)
    return flat


def build(flat):
    """Verilator build of the testbench around the flat netlist, redone when any input changes."""
    sim = BUILD / "sim"
    sim.mkdir(parents=True, exist_ok=True)
    sources = TESTBENCH + [flat] + SRAM_MODELS
    require(sources)

    import cocotb_tools.config

    # Only the testbench ports are public, because the runner's build makes every
    # net public, which takes many times longer for this netlist. The C++ is
    # compiled without optimization, which builds about five times faster and
    # still runs the test in well under a minute.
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
        "-Wwarn-WIDTH",
        "-Wwarn-PINMISSING",
        "--x-assign",
        "unique",
        "--x-initial",
        "unique",
        "-MAKEFLAGS",
        "OPT_FAST=-O0",
        "-MAKEFLAGS",
        "OPT_SLOW=-O0",
        "-MAKEFLAGS",
        "OPT_GLOBAL=-O0",
        str(cocotb_tools.config.share_dir / "lib" / "verilator" / "verilator.cpp"),
        *[str(source) for source in sources],
    ]
    stamp = sim / "inputs.stamp"
    inputs = fingerprint(sources, " ".join(command))
    binary = sim / TOPLEVEL
    if current(stamp, inputs, [binary]):
        steps.append(("Verilator build", None, None))
        return sim

    stamp.unlink(missing_ok=True)
    log = BUILD / "verilator.log"
    timed("Verilator build", lambda: run(command, log, 3600))
    if not binary.is_file():
        pytest.fail(f"Verilator left no {binary}")

    # A port that the flat netlist lost or resized only warns, so it is caught here.
    lines = log.read_text(errors="replace").splitlines()
    warnings = [line for line in lines if line.startswith("%Warning") and "um_loop_tb.sv" in line]
    if warnings:
        pytest.fail("Verilator warns on the testbench around the netlist:\n" + "\n".join(warnings[:20]))
    stamp.write_text(inputs)
    return sim


def simulated_cycles(results):
    stop = None
    for prop in tree.parse(results).getroot().iter("property"):
        if prop.get("name") == "sim_time_stop":
            stop = float(prop.get("value"))
    if stop is None:
        pytest.fail(f"{results} has no simulated time")
    return int(stop // CLOCK_NS)


def test_gate_loop_bringup_traffic():
    if not NETLIST.is_file():
        pytest.fail(f"netlist {NETLIST} not found, run make synth first or set GATE_NETLIST")
    BUILD.mkdir(parents=True, exist_ok=True)
    sim = build(flatten())

    from cocotb_tools.runner import get_runner

    test_dir = BUILD / f"run_{TESTCASE}"
    test_dir.mkdir(exist_ok=True)
    results = timed(
        "simulation",
        lambda: get_runner("verilator").test(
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
        ),
    )
    cycles = simulated_cycles(results)
    summary = [f"netlist {NETLIST}", f"{TESTCASE}: {cycles} cycles simulated"]
    for step, wall, cpu in steps:
        took = "up to date, not rerun" if wall is None else f"{wall:.0f} s wall, {cpu:.0f} s CPU"
        summary.append(f"{step}: {took}")
    try:
        check_results(results)
    except AssertionError as failure:
        summary.append(f"{TESTCASE}: FAIL {failure}")
        raise
    else:
        summary.append(f"{TESTCASE}: PASS")
    finally:
        (BUILD / "gate_summary.txt").write_text("\n".join(summary) + "\n")
        print("gate: " + "\ngate: ".join(summary))
