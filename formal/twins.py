#!/usr/bin/env python3
"""Runs the simulation twins of the formal properties in the replay, hold, crossing FIFO and port
flush tests."""

import argparse
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
RTL = REPO / "rtl"
UNIT_TESTS = REPO / "dv" / "tests" / "unit"
BUILD_ARGS = ["--assert", "--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal"]
SMALL = {"SEQ_BITS": 4, "FLIT_BEATS": 2}

UNITS = {
    "replay": {
        "toplevel": "um_replay_tb",
        "test_module": "test_replay",
        "test_dir": UNIT_TESTS / "replay",
        "parameters": dict(SMALL, RETRY_FLITS=4, CRC_DELAY=1),
        "rtl": [
            "um_pkg.sv",
            "if/um_retry_if.sv",
            "if/um_rx_lc_if.sv",
            "if/um_alarm_if.sv",
            "if/um_link_status_if.sv",
            "lib/um_secded_pkg.sv",
            "lib/um_secded_encode.sv",
            "lib/um_secded_decode.sv",
            "lib/um_ram_1p.sv",
            "lib/um_ram_1p_ecc.sv",
            "lib/um_vote_reg.sv",
            "replay/um_retry_buffer.sv",
            "replay/um_replay_queue.sv",
            "replay/um_replay_controller.sv",
            "replay/um_replay.sv",
        ],
        "sources": [
            "dv/checkers/um_reset_seen.sv",
            "dv/checkers/um_replay_checker.sv",
            "dv/tests/unit/replay/um_replay_tb.sv",
            "formal/um_replay_props.sv",
            "formal/um_retry_buffer_lemmas.sv",
            "formal/um_replay_lemmas.sv",
            "formal/um_retry_data_lemmas.sv",
            "formal/um_replay_props_bind.sv",
        ],
        "plusargs": [],
    },
    "hold": {
        "toplevel": "um_hold_buffer_tb",
        "test_module": "test_hold_buffer",
        "test_dir": UNIT_TESTS / "hold",
        "parameters": dict(SMALL, HOLD_FLITS=4),
        "rtl": [
            "um_pkg.sv",
            "if/um_hold_if.sv",
            "if/um_release_if.sv",
            "if/um_link_status_if.sv",
            "lib/um_secded_pkg.sv",
            "lib/um_ram_2p.sv",
            "lib/um_secded_encode.sv",
            "lib/um_secded_decode.sv",
            "lib/um_ram_2p_ecc.sv",
            "lib/um_vote_reg.sv",
            "hold/um_hold_buffer.sv",
        ],
        "sources": [
            "dv/checkers/um_reset_seen.sv",
            "dv/checkers/um_hold_buffer_checker.sv",
            "dv/tests/unit/hold/um_hold_buffer_tb.sv",
            "formal/um_hold_buffer_props.sv",
            "formal/um_hold_buffer_props_bind.sv",
        ],
        "plusargs": ["+seq_bits=4", "+hold_flits=4", "+flit_beats=2"],
    },
    "async_fifo": {
        "toplevel": "um_async_fifo",
        "test_module": "test_async_fifo",
        "test_dir": UNIT_TESTS / "lib",
        "parameters": {"WIDTH": 2, "DEPTH": 4},
        "defines": {"UM_SYNC_RANDOM_DELAY": 1},
        "rtl": ["lib/um_sync.sv", "lib/um_async_fifo.sv"],
        "sources": ["dv/checkers/um_async_fifo_checker.sv"],
        "plusargs": [],
    },
    "port_flush": {
        "toplevel": "um_port_flush",
        "test_module": "test_port_flush",
        "test_dir": UNIT_TESTS / "lib",
        "parameters": {},
        "defines": {"UM_SYNC_RANDOM_DELAY": 1},
        "rtl": ["lib/um_sync.sv", "lib/um_port_flush.sv"],
        "sources": ["dv/checkers/um_port_flush_checker.sv"],
        "plusargs": [],
    },
}


def testcases(unit):
    # The replay test lists the cases that run at the proof sizes, and the hold test runs all
    # of its cases at any size
    if unit == "replay":
        import test_replay

        return list(test_replay.SMALL_TESTS)
    # The crossing FIFO's and the port flush's twins are in their bound checkers, and their cases
    # without upsets run in one simulator run
    if unit == "async_fifo":
        import test_async_fifo

        return [list(test_async_fifo.CLEAN_CASES)]
    if unit == "port_flush":
        import test_port_flush

        return [list(test_port_flush.CLEAN_CASES)]
    return [None]


def run_unit(unit, build_root):
    from cocotb_tools.runner import get_results, get_runner

    spec = UNITS[unit]
    sys.path.insert(0, str(spec["test_dir"]))
    sys.path.insert(0, str(REPO / "dv"))
    sources = [RTL / path for path in spec["rtl"]] + [REPO / path for path in spec["sources"]]
    for path in sources:
        if not path.is_file():
            raise FileNotFoundError(path)
    build_dir = build_root / unit
    runner = get_runner("verilator")
    runner.build(
        sources=sources,
        hdl_toplevel=spec["toplevel"],
        parameters=spec["parameters"],
        defines=spec.get("defines", {}),
        build_args=BUILD_ARGS,
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
        waves=False,
    )
    # One simulator run per case, as the unit tests do
    total = 0
    failures = 0
    for case in testcases(unit):
        try:
            results = runner.test(
                hdl_toplevel=spec["toplevel"],
                hdl_toplevel_lang="verilog",
                test_module=spec["test_module"],
                testcase=case,
                build_dir=build_dir,
                test_dir=build_dir,
                seed=20261220,
                plusargs=["+verilator+rand+reset+2", "+verilator+seed+20261220"]
                + spec["plusargs"],
                timescale=("1ns", "1ps"),
            )
            case_total, case_failures = get_results(results)
        except Exception as error:  # an assertion stops the simulator, which is a failure
            print(f"twins {unit}: {case or 'all cases'} stopped: {error}")
            case_total, case_failures = 1, 1
        total += case_total
        failures += case_failures
    return total, failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=Path, default=REPO / "build" / "formal" / "twins")
    parser.add_argument("units", nargs="*", default=list(UNITS))
    args = parser.parse_args()
    status = 0
    for unit in args.units:
        try:
            total, failures = run_unit(unit, args.build.resolve())
        except Exception as error:  # a build error or a missing file is a failure
            print(f"twins {unit}: ERROR {error}")
            status = 1
            continue
        verdict = "pass" if failures == 0 and total > 0 else "FAIL"
        print(f"twins {unit}: {verdict} ({total - failures} of {total} unit tests with twins bound)")
        if verdict != "pass":
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
