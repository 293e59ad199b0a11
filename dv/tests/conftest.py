# ============================================================================
# conftest.py : shared pytest setup for the dv tests
# ============================================================================
import os
import shutil
import sys

import pytest

DV_DIR = os.path.normpath(os.path.join(os.path.dirname(__file__), ".."))
for folder in (DV_DIR, os.path.join(DV_DIR, "model"), os.path.join(DV_DIR, "tb")):
    if folder not in sys.path:
        sys.path.insert(0, folder)

import tbrun  # noqa: E402


def pytest_configure(config):
    config.addinivalue_line("markers", "sweep: release sweep, outside per-landing CI")
    config.addinivalue_line("markers", "gate: run on the synthesized netlist, in make gate only")


@pytest.fixture(scope="session")
def tb_build():
    """Build (or reuse) the testbench binary for one parameter set.

    A build that fails is a test failure, never a skip.
    """
    cache = {}

    def get(P, frame_len=8192, train_len=64, pilot_gap=32):
        key = (P, frame_len, train_len, pilot_gap)
        if key not in cache:
            try:
                cache[key] = tbrun.build(P, frame_len, train_len, pilot_gap)
            except (tbrun.BuildError, OSError) as error:
                pytest.fail("testbench build failed: %s" % error, pytrace=False)
        return cache[key]

    return get


@pytest.hookimpl(hookwrapper=True)
def pytest_runtest_makereport(item, call):
    outcome = yield
    report = outcome.get_result()
    setattr(item, "report_" + report.when, report)


@pytest.fixture
def run_dir(request):
    """Work folder of one test under build/tb/runs/<module>.

    The module's own folder keeps tests of one name in two files, which can
    run side by side in a sweep, from writing each other's records.
    """
    name = request.node.name.replace("[", "_").replace("]", "").replace("/", "_")
    module = os.path.splitext(os.path.basename(str(request.node.fspath)))[0]
    path = os.path.join(tbrun.BUILD_DIR, "runs", module, name)
    os.makedirs(path, exist_ok=True)
    yield path

    # With DT_CLEAN_RUNS set, a passing test's fields and records are removed,
    # because the whole suite leaves about 8 GB of them otherwise.
    report = getattr(request.node, "report_call", None)
    if os.environ.get("DT_CLEAN_RUNS") and report is not None and report.passed:
        for entry in os.listdir(path):
            if os.path.isdir(os.path.join(path, entry)):
                shutil.rmtree(os.path.join(path, entry), ignore_errors=True)
