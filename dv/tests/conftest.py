"""Make the testbench helpers and the reference model importable from every test folder."""
import sys
from pathlib import Path

DV = Path(__file__).resolve().parents[1]
for path in (DV, DV / "model"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))
