"""Pytest parameters for the named top-level cases of one test module."""

from dataclasses import dataclass

import pytest

@dataclass
class Case:
    """A named cocotb test, the builds it runs on and its known issue (one reason, or one per build)."""
    builds: tuple = ("small",)
    known: object = None
    slow: bool = False
    watchdog: int = None


def params(cases):
    out = []
    for name, case in cases.items():
        for build in case.builds:
            marks = []
            reason = case.known.get(build) if isinstance(case.known, dict) else case.known
            if reason:
                marks.append(pytest.mark.xfail(reason=reason, strict=True))
            if case.slow:
                marks.append(pytest.mark.slow)
            out.append(pytest.param(build, name, id=f"{build}-{name}", marks=marks))
    return out
