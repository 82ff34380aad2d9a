"""Makes the reference model importable as `model` without putting dv/ on the path.

dv/ also holds folders (coverage/) whose names shadow installed packages, so
the model package is loaded from its file location instead.
"""

import importlib.util
import sys
from pathlib import Path

MODEL_DIR = Path(__file__).resolve().parent.parent.parent / "model"

if "model" not in sys.modules:
    spec = importlib.util.spec_from_file_location(
        "model", MODEL_DIR / "__init__.py", submodule_search_locations=[str(MODEL_DIR)]
    )
    module = importlib.util.module_from_spec(spec)
    sys.modules["model"] = module
    spec.loader.exec_module(module)
