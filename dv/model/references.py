"""Independent Reed-Solomon references: galois, loaded so that dv/ folders cannot shadow its imports."""

import sys
from pathlib import Path

DV_DIR = Path(__file__).resolve().parent.parent


def import_galois():
    # numba, under galois, imports `coverage` when it can, and dv/coverage/ would be
    # taken for that package while dv/ is on the path
    saved = list(sys.path)
    shadow = sys.modules.get("coverage")
    if shadow is not None and getattr(shadow, "__file__", None) is None:
        del sys.modules["coverage"]
    sys.path[:] = [entry for entry in sys.path if Path(entry or ".").resolve() != DV_DIR]
    try:
        import galois
    finally:
        sys.path[:] = saved
    return galois


def galois_rs():
    """GF(2^8) with 0x11D and alpha = 2, and the RS(255, 253) code with roots alpha^0, alpha^1."""
    galois = import_galois()
    # python-calculate avoids about 15 s of JIT compilation per process
    field = galois.GF(2**8, irreducible_poly=0x11D, primitive_element=2, compile="python-calculate")
    return field, galois.ReedSolomon(255, 253, c=0, field=field)
