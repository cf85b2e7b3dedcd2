import sys
from pathlib import Path

DV = Path(__file__).resolve().parents[2]
for path in (DV / "tb", DV / "tests", DV / "model", DV / "tests" / "cases"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))


def pytest_configure(config):
    config.addinivalue_line("markers", "slow: long top-level run kept out of the default CI set")
