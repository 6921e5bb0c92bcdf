# ---------------------------------------------------------------------------
# conftest.py : import path for the model self-checks
# ---------------------------------------------------------------------------
import pathlib
import sys

MODEL_ROOT = pathlib.Path(__file__).resolve().parents[1]
TEST_ROOT = pathlib.Path(__file__).resolve().parent
for path in (MODEL_ROOT, TEST_ROOT):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))
