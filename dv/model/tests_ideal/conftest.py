# ----------------------------------------------------------------------------
# conftest.py : import path of the double-precision model
# ----------------------------------------------------------------------------
import pathlib
import sys

MODEL = pathlib.Path(__file__).resolve().parents[1]
if str(MODEL) not in sys.path:
    sys.path.insert(0, str(MODEL))
