import os
import sys

# ASSERTION REWRITING
# Left unset, cocotb rewrites the asserts of every module imported after it
# starts, galois, numba and numpy included, which cost about 7 CPU seconds a
# run. The rewriting is kept to the project's own files, which import this
# package before the libraries.
if "COCOTB_REWRITE_ASSERTION_FILES" not in os.environ:
    for finder in sys.meta_path:
        if type(finder).__name__ == "AssertionRewritingHook" and hasattr(finder, "fnpats"):
            finder.fnpats = ["*/dv/*.py"]
