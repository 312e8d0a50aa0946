"""Make the testbench helpers and the reference model importable, and order the tests longest first."""
import sys
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parents[1]
for path in (DV, DV / "model"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

# Model build of each test, by test or by file; tests of one build run on one worker after one compile
BUILDS = {
    "dec_core/test_dec_core.py::test_dec_core_lanes384": "dec_core_384",
    "dec_core/test_dec_core.py::test_dec_core_lanes64": "dec_core_64",
    "top/test_top.py::test_top_lanes384": "top384",
    "top/test_top.py::test_top_halves_lanes384": "top384",
    "top/test_top.py::test_top_abort_held_lanes384": "top384",
    "top/test_top.py::test_top_harq_fmt_lanes384": "top384",
    "top/test_top.py::test_top_throughput_formats_lanes384": "top384",
    "top/test_top.py": "top64",
    "inline/test_inline.py::test_inline_multi_block": "inline_lanes384",
    "inline/test_inline.py::test_inline_harq_wait_multi_block": "inline_lanes384",
    "inline/test_inline.py::test_inline_halves_multi_block": "inline_lanes384",
    "inline/test_inline.py::test_inline_harq_fmt_multi_block": "inline_lanes384",
    "inline/test_inline.py::test_inline_abort_held_multi_block": "inline_lanes384",
    "inline/test_inline.py": "inline",
}

# Processor minutes of build and runs of each shared build, measured with make test, so that the longest start first.
# make test keeps this order (--no-loadscope-reorder), because xdist otherwise starts the groups with most tests.
MINUTES = {
    "dec_core_384": 16,
    "top64": 12,
    "inline": 9,
    "top384": 9,
    "inline_lanes384": 8,
    "dec_core_64": 8,
}
DEFAULT_MINUTES = 2


def build_of(item):
    """Return the model build that a test uses, or its own node id when it shares none."""
    name = item.nodeid.split("dv/tests/", 1)[-1]
    return BUILDS.get(name) or BUILDS.get(name.split("::")[0]) or item.nodeid


def pytest_configure(config):
    config.addinivalue_line("markers", "long: too long to build or run for every landing, so only make test-long runs it")


@pytest.hookimpl(tryfirst=True)
def pytest_collection_modifyitems(items):
    """Group the tests of each shared build and put the longest builds first."""
    for item in items:
        build = build_of(item)
        if build != item.nodeid:
            item.add_marker(pytest.mark.xdist_group(build))
    order = {item.nodeid: index for index, item in enumerate(items)}
    items.sort(key=lambda item: (-MINUTES.get(build_of(item), DEFAULT_MINUTES), build_of(item), order[item.nodeid]))
