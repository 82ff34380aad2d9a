"""Build and run a cocotb test on Verilator; dv/tests/unit/lib/test_lib.py shows the use."""

import fcntl
import inspect
import os
import shutil
import sys
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.runner import get_runner

REPO_ROOT = Path(__file__).resolve().parent.parent

DEFAULT_SEED = 20261220

BUILD_ARGS = [
    "--assert",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
]

TIMESCALE = ("1ns", "1ps")

# UM_COVERAGE=1 counts lines, branches and the cover points, builds apart from the normal
# builds and leaves each run's counts in build/coverage/<name>.dat
COVERAGE = os.environ.get("UM_COVERAGE") == "1"
COVERAGE_ROOT = REPO_ROOT / "build" / "coverage"
COVER_POINT_ARGS = ["-v", str(REPO_ROOT / "dv" / "cover" / "um_cover_points.sv")]
if COVERAGE:
    # The PDK macro models trip MULTIDRIVEN only in a coverage build, past their file waiver.
    # The two-instance testbench gets one coverage set-up function of 14,000 calls, which took
    # gcc -O2 16 minutes alone, so functions are split at 1,000 statements.
    BUILD_ARGS += ["--coverage-line", "--coverage-user", "-Wno-MULTIDRIVEN",
                   "--output-split-cfuncs", "1000"] + COVER_POINT_ARGS

# Compile jobs of one build. Mutant rows build side by side, so run.py sets UM_BUILD_JOBS to keep
# the number of compilers, and the memory, near the core count. make test leaves cocotb's default.
BUILD_JOBS = os.environ.get("UM_BUILD_JOBS")
if BUILD_JOBS:
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = max(1, int(BUILD_JOBS))

# Every build compiles the same Verilator runtime library, which ccache keeps when installed
if shutil.which("ccache"):
    os.environ.setdefault("OBJCACHE", "ccache")
    os.environ.setdefault("CCACHE_DIR", str(REPO_ROOT / "build" / "ccache"))


class BuildError(RuntimeError):
    """The design or testbench did not compile."""


def sole_failure(results: Path) -> tuple[str, str] | None:
    """Exception class name and message of the only failure of a run that had exactly one cocotb
    test, otherwise None."""
    import xml.etree.ElementTree as tree

    try:
        root = tree.parse(results).getroot()
    except (OSError, tree.ParseError):
        return None
    cases = list(root.iter("testcase"))
    failures = [child for case in cases for child in case if child.tag in ("failure", "error")]
    if len(cases) != 1 or len(failures) != 1:
        return None
    return failures[0].get("type") or "", failures[0].get("message") or ""


def results_file(test_dir: Path) -> Path:
    """Results that a cocotb runner's test step writes in `test_dir` when pytest calls it."""
    current = os.environ.get("PYTEST_CURRENT_TEST", "")
    name = current.rsplit(":", maxsplit=1)[-1].split(" ", maxsplit=1)[0]
    return test_dir / (f"{name}.result.xml" if name else "results.xml")


def run_listed(test, results: Path, listed: type[Exception] | None):
    """Call `test`, a cocotb runner's test step. When the run's only failure is an exception of
    the class `listed` (a failure that the known issues list, which the run raises last, once
    every other check has passed), that exception is raised in place of the runner's exit, so an
    expected-failure mark can accept it alone. Every other end of the run is passed on as it is."""
    try:
        return test()
    except SystemExit:
        found = sole_failure(results) if listed is not None else None
        if found is not None and found[0] == listed.__name__:
            raise listed(found[1]) from None
        raise


def rtl_root() -> Path:
    """RTL folder used by the build, moved by UM_RTL_ROOT for mutant runs."""
    override = os.environ.get("UM_RTL_ROOT")
    return Path(override).resolve() if override else REPO_ROOT / "rtl"


def build_root() -> Path:
    # A mutant run builds beside its own rtl copy, never over the normal builds
    override = os.environ.get("UM_RTL_ROOT")
    if override:
        return Path(override).resolve().parent / "sim"
    if COVERAGE:
        return COVERAGE_ROOT / "sim"
    return REPO_ROOT / "build" / "sim"


def run_dir(name: str, test_module: str, testcase: str | list[str] | None = None) -> Path:
    """Folder of one run on the shared build `name`."""
    cases = [testcase] if isinstance(testcase, str) else list(testcase or [])
    return build_root() / name / "_".join(["run", test_module] + cases)


def _inputs_stamp(toplevel: str, files: list[Path], lists: list[Path], args: list[str],
                  parameters: dict, defines: dict) -> str:
    """Everything a build depends on, with the modification time of every source."""
    sources = list(files)
    for listed in lists:
        sources.append(listed)
        for line in listed.read_text().split():
            if not line.startswith(("-", "+", "//")):
                sources.append(listed.parent / line)
    lines = [f"top {toplevel}", f"args {args}", f"parameters {parameters}", f"defines {defines}"]
    lines += [f"{path}:{path.stat().st_mtime_ns}" for path in sources]
    return "\n".join(lines) + "\n"


def _record_status(name: str, status: str) -> None:
    status_file = os.environ.get("UM_RUN_STATUS")
    if status_file:
        with open(status_file, "a", encoding="utf-8") as handle:
            handle.write(f"{status} {name}\n")


def run(
    name: str,
    toplevel: str,
    rtl: list[str] = (),
    filelists: list[str] = (),
    sources: list[str] = (),
    test_module: str | None = None,
    parameters: dict | None = None,
    defines: dict | None = None,
    build_args: list[str] = (),
    plusargs: list[str] = (),
    testcase: str | list[str] | None = None,
    seed: int = DEFAULT_SEED,
    shared: bool = False,
    listed: type[Exception] | None = None,
) -> Path:
    """Build `toplevel` into build/sim/<name> and run the cocotb tests of `test_module`.

    `rtl` and `filelists` are relative to the RTL folder (file lists are read
    with -F, so their paths are relative to the list). `sources` are testbench
    files, relative to the repository or absolute. `test_module` defaults to
    the calling test file.

    With `shared`, every call with the same `name` uses one build, made once
    under a lock, and each call runs in its own folder beside it, named after
    the test module and cases, so parallel workers can run cases of one build
    at the same time.

    `listed` names the one failure that an expected-failure mark of the calling test accepts
    (see `run_listed`).
    """
    caller = Path(inspect.stack()[1].filename).resolve()
    if test_module is None:
        test_module = caller.stem
    if str(caller.parent) not in sys.path:
        sys.path.insert(0, str(caller.parent))

    root = rtl_root()
    files = [root / path for path in rtl] + [REPO_ROOT / path for path in sources]
    for path in files + [root / path for path in filelists]:
        if not path.is_file():
            raise FileNotFoundError(f"{name}: source {path} not found")
    list_args = []
    for path in filelists:
        list_args += ["-F", str(root / path)]

    base_args = BUILD_ARGS
    build_dir = build_root() / name
    test_dir = run_dir(name, test_module, testcase) if shared else build_dir
    if COVERAGE:
        # The cover points bind into um_link and need the package, which unit builds may lack
        if "um_link.sv" not in [Path(path).name for path in rtl] and "um_link.f" not in filelists:
            base_args = [arg for arg in BUILD_ARGS if arg not in COVER_POINT_ARGS]
        # cases that share a build keep their counts apart
        label = name
        if shared:
            label = f"{name}-{test_dir.name}"
        elif isinstance(testcase, str) and not name.endswith(testcase):
            label = f"{name}-{testcase}"
        plusargs = [f"+verilator+coverage+file+{COVERAGE_ROOT / label}.dat"] + list(plusargs)
    runner = get_runner("verilator")
    all_args = base_args + list_args + list(build_args)

    def build():
        try:
            runner.build(
                sources=files,
                hdl_toplevel=toplevel,
                parameters=parameters or {},
                defines=defines or {},
                build_args=all_args,
                build_dir=build_dir,
                timescale=TIMESCALE,
                waves=False,
            )
        except (RuntimeError, OSError) as error:
            _record_status(name, "build-failed")
            raise BuildError(f"{name}: build failed ({error})") from error

    if shared:
        build_dir.mkdir(parents=True, exist_ok=True)
        stamp = build_dir / "inputs.stamp"
        inputs = _inputs_stamp(toplevel, files, [root / path for path in filelists], all_args,
                               parameters or {}, defines or {})
        with open(build_dir.parent / f"{name}.lock", "w", encoding="utf-8") as lock:
            fcntl.flock(lock, fcntl.LOCK_EX)
            if not stamp.is_file() or stamp.read_text() != inputs or not (build_dir / toplevel).is_file():
                stamp.unlink(missing_ok=True)
                build()
                stamp.write_text(inputs)
        test_dir.mkdir(exist_ok=True)
    else:
        build()
    _record_status(name, "built")

    return run_listed(
        lambda: runner.test(
            hdl_toplevel=toplevel,
            hdl_toplevel_lang="verilog",
            test_module=test_module,
            testcase=testcase,
            build_dir=build_dir,
            test_dir=test_dir,
            seed=seed,
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
            + list(plusargs),
            timescale=TIMESCALE,
        ),
        results_file(test_dir),
        listed,
    )
