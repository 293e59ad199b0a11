# ============================================================================
# line_coverage.py : coverage build of the testbench and its report
# ============================================================================
import collections
import json
import os
import re
import shutil
import subprocess
import sys

import pytest

ROOT = os.path.normpath(os.path.join(os.path.dirname(__file__), "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "tb"))

import tbrun  # noqa: E402

COVERAGE_DIR = os.path.join(ROOT, "build", "coverage")
DATA_DIR = os.path.join(COVERAGE_DIR, "data")
EXCLUSIONS = os.path.join(ROOT, "dv", "coverage", "exclusions.tsv")
PLAN = os.path.join(ROOT, "doc", "verification.rst")
KNOWN_ISSUES_TITLE = "12 Known issues"
TARGET = 90.0

# Test plan cover points, read from the records of each passing run
COVER_POINTS = [
    ("bank_swap",        "CD bank swap requested and acknowledged"),
    ("scan_found",       "CD scan ends with a result"),
    ("scan_failed",      "CD scan reports a flat metric"),
    ("coarse_offset",    "coarse frequency estimate done"),
    ("timestamp",        "training timestamp reported"),
    ("initial_quadrant", "initial quadrant handed to dt_cpr"),
    ("recenter",         "tap recentering requested and acknowledged"),
    ("pilot_error",      "pilot decision error reported"),
    ("marker_beat",      "beat with the start-of-superframe marker"),
    ("last_beat",        "beat with tlast"),
    ("abort_beat",       "closing beat with the abort bit"),
    ("dropped_beat",     "beat offered with tready low"),
    ("dp_reset",         "datapath soft reset asserted"),
    ("mod16",            "16QAM mode selected"),
]


# ---- Pytest plugin -------------------------------------------------------------
# Loaded with -p, it turns every Verilator build of the session into a
# coverage build under build/coverage, the top-level testbench through tbrun
# and the unit harnesses through their own build folders, and gives every
# simulation its own coverage file, named after the test.

NO_OPT = "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
UNIT_BUILD_DIR = os.path.join(COVERAGE_DIR, "unit")

_counter = collections.Counter()
_outcomes = {}
_problems = collections.defaultdict(list)
_last_stem = [None]
_subprocess_run = subprocess.run

# The coverage counters and -O0 make every build and run several times
# slower, so each wall-clock limit that a test sets is raised. The cycle
# watchdogs are left as they are.
TIMEOUT_FACTOR = 4


def _longer(kwargs):
    if kwargs.get("timeout"):
        kwargs["timeout"] = TIMEOUT_FACTOR * kwargs["timeout"]
    return kwargs


def _events(rec_dir, name):
    path = os.path.join(rec_dir, name + ".rec")
    if not os.path.isfile(path):
        return []
    with open(path) as handle:
        return [line.split() for line in handle if line.strip()]


def cover_points(rec_dir):
    events = _events(rec_dir, "events")
    names = collections.Counter(fields[1] for fields in events)
    scans = [fields for fields in events if fields[1] == "cde_done"]
    beats = _events(rec_dir, "axis")
    config = _events(rec_dir, "cfg")
    hit = {
        "bank_swap":        names["cdg_swap_req"] > 0 and names["cdc_swap_ack"] > 0,
        "scan_found":       any(int(fields[3], 16) == 0 for fields in scans),
        "scan_failed":      any(int(fields[3], 16) != 0 for fields in scans),
        "coarse_offset":    names["foe_coarse_done"] > 0,
        "timestamp":        names["fsync_ts_valid"] > 0,
        "initial_quadrant": names["fsync_quad_valid"] > 0,
        "recenter":         names["eqa_shift_req"] > 0 and names["tr_shift_ack"] > 0,
        "pilot_error":      names["cpr_pilot_valid"] > 0,
        "marker_beat":      any(int(fields[2], 16) & 1 for fields in beats),
        "last_beat":        any(int(fields[3], 16) for fields in beats),
        "abort_beat":       any(int(fields[2], 16) & 2 for fields in beats),
        "dropped_beat":     any(int(fields[4], 16) == 0 for fields in beats),
        "dp_reset":         any(f[1] == "ctl_dp_reset" and int(f[2], 16) for f in config),
        "mod16":            any(f[1] == "ctl_mod16" and int(f[2], 16) for f in config),
    }
    return sorted(name for name, value in hit.items() if value)


def test_key(nodeid):
    return re.sub(r"[^A-Za-z0-9_.-]+", "_", nodeid.split("/")[-1])


def _current_test():
    return test_key(os.environ.get("PYTEST_CURRENT_TEST", "unknown").split(" ")[0])


def _write_run(stem, test, passed, points):
    with open(stem + ".json", "w") as handle:
        json.dump({"test": test, "passed": passed, "points": points}, handle)


def _coverage_build(command):
    command = list(command)
    if "--coverage-line" not in command:
        command.insert(1, "--coverage-line")
    if "-MAKEFLAGS" in command:
        command[command.index("-MAKEFLAGS") + 1] = NO_OPT
    else:
        command += ["-MAKEFLAGS", NO_OPT]
    if "--output-split" not in command:
        command += ["--output-split", "20000"]
    jobs = os.environ.get("DT_TB_BUILD_JOBS")
    for option in ("-j", "--build-jobs"):
        if jobs and option in command:
            command[command.index(option) + 1] = jobs
    return command


# A run of a coverage binary writes its own file. The run counts as passed
# here on a zero exit code, and tbrun's wrapper below replaces that with the
# testbench's own verdict and adds the cover points of its records.
def _coverage_simulation(command, args, kwargs):
    test = _current_test()
    _counter[test] += 1
    stem = os.path.join(DATA_DIR, "%s-%d-%d" % (test, os.getpid(), _counter[test]))
    _last_stem[0] = stem
    _write_run(stem, test, False, [])
    try:
        result = _subprocess_run(list(command) + ["+verilator+coverage+file+" + stem + ".dat"],
                                 *args, **_longer(kwargs))
    except subprocess.TimeoutExpired:
        _problems[test].append("wall-clock time-out of a run")
        raise
    _write_run(stem, test, result.returncode == 0, [])
    return result


def _run(command, *args, **kwargs):
    if isinstance(command, (list, tuple)) and command:
        program = str(command[0])
        if os.path.basename(program) == "verilator":
            try:
                result = _subprocess_run(_coverage_build(command), *args, **_longer(kwargs))
            except subprocess.TimeoutExpired:
                _problems[_current_test()].append("wall-clock time-out of a build")
                raise
            if result.returncode != 0:
                _problems[_current_test()].append("build error")
            return result
        if os.path.abspath(program).startswith(COVERAGE_DIR + os.sep):
            return _coverage_simulation(command, args, kwargs)
    return _subprocess_run(command, *args, **kwargs)


# tbrun turns a time-out into a failed result, which is noted here so that
# an expected failure cannot hide it.
def _tbrun_with_points(run):
    def wrapper(binary, workdir, *args, **kwargs):
        kwargs.setdefault("timeout", 900)
        _last_stem[0] = None
        result = run(binary, workdir, *args, **kwargs)
        stem = _last_stem[0]
        if stem is None:
            raise RuntimeError("coverage: tbrun ran %s outside the coverage build" % binary)
        if "wall-clock time-out" in result.output:
            _problems[_current_test()].append("wall-clock time-out of a run")
        points = cover_points(result.rec_dir) if result.rec_dir else []
        _write_run(stem, _current_test(), result.passed(), points)
        return result
    return wrapper


def pytest_configure(config):
    os.makedirs(DATA_DIR, exist_ok=True)
    subprocess.run = _run
    tbrun.VERILATOR_FLAGS = _coverage_build(["verilator"] + tbrun.VERILATOR_FLAGS)[1:]
    tbrun.SMALL_OPT = NO_OPT
    tbrun.BUILD_DIR = os.path.join(COVERAGE_DIR, "tb")
    tbrun.run = _tbrun_with_points(tbrun.run)


# The unit test files keep their harness builds in a module-level BUILD
# folder, which is moved under build/coverage so that the plain builds are
# left alone.
def pytest_collection_modifyitems(session, config, items):
    for module in {item.module for item in items if item.module is not None}:
        name = module.__name__.rsplit(".", 1)[-1]
        if name.endswith("_unit") and hasattr(module, "BUILD"):
            module.BUILD = type(module.BUILD)(os.path.join(UNIT_BUILD_DIR, name))


def _write_outcomes():
    path = os.path.join(DATA_DIR, "outcomes-%d.json" % os.getpid())
    with open(path, "w") as handle:
        json.dump(_outcomes, handle, indent=1)


# An expected failure counts as one only when it ends on its own check, an
# assertion, with every build and run of the test complete. Anything else
# under the marker is recorded as an error.
@pytest.hookimpl(hookwrapper=True)
def pytest_runtest_makereport(item, call):
    outcome = yield
    report = outcome.get_result()
    if call.excinfo is not None:
        report.coverage_exception = call.excinfo.typename
    report.coverage_problems = list(_problems.get(test_key(item.nodeid), []))


def _outcome_of(report):
    if not (hasattr(report, "wasxfail") and report.skipped):
        return report.outcome
    exception = getattr(report, "coverage_exception", None)
    problems = getattr(report, "coverage_problems", [])
    if exception != "AssertionError" or problems:
        return "xfail-error: ended on %s" % ", ".join(problems or [exception or "no exception"])
    return "xfailed " + report.nodeid.split("::")[-1].split("[")[0]


# Outcomes are written after every test, so that an interrupted run still
# reports the tests it finished.
def pytest_runtest_logreport(report):
    test = test_key(report.nodeid)
    if report.when == "call" or report.outcome != "passed":
        outcome = _outcome_of(report)
        if _outcomes.get(test) in (None, "passed"):
            _outcomes[test] = outcome
            _write_outcomes()


def pytest_collectreport(report):
    if report.failed:
        _outcomes[test_key(report.nodeid + "::collect")] = "error"
        _write_outcomes()


# ---- Report ----------------------------------------------------------------------

def split_key(key):
    """Verilator keys are \x01name\x02value pairs."""
    fields = {}
    for chunk in key.split("\x01"):
        if "\x02" in chunk:
            name, value = chunk.split("\x02", 1)
            fields[name] = value
    return fields


def read_points(path):
    points = []
    with open(path, encoding="latin-1") as handle:
        for number, text in enumerate(handle, 1):
            if text.startswith("#") or not text.strip():
                continue
            if not text.startswith("C '"):
                raise ValueError("unparsed line %d of %s: %r" % (number, path, text[:200]))
            key, count = text[3:].rstrip("\n").rsplit("' ", 1)
            fields = split_key(key)
            if "f" not in fields or "l" not in fields or "t" not in fields:
                raise ValueError("unparsed coverage point in %s: %r" % (path, text[:200]))
            points.append((fields["f"], int(fields["l"]), fields.get("n", ""), fields["t"],
                           fields.get("o", ""), int(count)))
    return points


def read_exclusions():
    """(file, first line, last line, reason) rows; a line of * is the whole file."""
    rows = []
    with open(EXCLUSIONS) as handle:
        for number, text in enumerate(handle, 1):
            if not text.strip() or text.startswith("#"):
                continue
            parts = text.rstrip("\n").split("\t")
            if len(parts) != 3 or not parts[2].strip():
                raise ValueError("%s:%d needs file, lines and a reason" % (EXCLUSIONS, number))
            path, lines, reason = parts
            if not os.path.isfile(os.path.join(ROOT, path)):
                raise ValueError("%s:%d names a missing file %s" % (EXCLUSIONS, number, path))
            if lines == "*":
                first, last = 0, 1 << 30
            else:
                first, _, last = lines.partition("-")
                first, last = int(first), int(last or first)
            rows.append((path, first, last, reason))
    return rows


def unit_of(path):
    name = os.path.basename(path)
    if path.startswith("rtl/common/"):
        return "common"
    match = re.match(r"dt_([a-z]+)", name)
    return match.group(1) if match else name


def known_issues_text():
    """Section 12 of the Verification Plan, where every expected failure
    must be listed."""
    with open(PLAN) as handle:
        text = handle.read()
    start = text.find("\n" + KNOWN_ISSUES_TITLE + "\n")
    if start < 0:
        raise ValueError("%s has no section %r" % (PLAN, KNOWN_ISSUES_TITLE))
    return text[start:]


def read_outcomes():
    outcomes = {}
    for name in sorted(os.listdir(DATA_DIR)) if os.path.isdir(DATA_DIR) else []:
        if name.startswith("outcomes-"):
            with open(os.path.join(DATA_DIR, name)) as handle:
                outcomes.update(json.load(handle))
    return outcomes


# Lines are Verilator's line points (statement blocks and case arms) and
# branches its branch points (if and else arms) together with the case arms.
def classify(kind, comment):
    if kind == "line":
        return ("line", "branch") if comment == "case" else ("line",)
    if kind == "branch":
        return ("branch",)
    raise ValueError("coverage point of unknown type %r" % kind)


def report(expected_files):
    outcomes = read_outcomes()
    if not outcomes:
        print("coverage: no test outcomes in %s" % DATA_DIR)
        return 1
    errors = []
    for path in expected_files:
        prefix = test_key(os.path.basename(path))
        if not any(test.startswith(prefix) for test in outcomes):
            errors.append("no outcome of any test in %s" % path)
    known = known_issues_text()
    for test, outcome in sorted(outcomes.items()):
        if outcome.startswith("xfailed "):
            name = outcome.split(" ", 1)[1]
            if name not in known:
                errors.append("%s is an expected failure not listed in section 12 of the "
                              "Verification Plan" % test)
            print("coverage: %s failed as expected, its data is left out" % test)
        elif outcome != "passed":
            errors.append("%s %s, its data is left out" % (test, outcome))

    data, covered, hit_by = [], set(), collections.defaultdict(list)
    seen_elsewhere = collections.defaultdict(set)
    for name in sorted(os.listdir(DATA_DIR)):
        if not name.endswith(".json") or name.startswith("outcomes-"):
            continue
        with open(os.path.join(DATA_DIR, name)) as handle:
            run = json.load(handle)
        if outcomes.get(run["test"]) != "passed" or not run["passed"]:
            for point in run["points"]:
                seen_elsewhere[point].add(run["test"])
            continue
        dat = os.path.join(DATA_DIR, name[:-5] + ".dat")
        if not os.path.isfile(dat):
            print("coverage: %s passed but wrote no coverage data" % run["test"])
            return 1
        data.append(dat)
        covered.update(run["points"])
        for point in run["points"]:
            hit_by[point].append(run["test"])
    if not data:
        print("coverage: no passing run wrote coverage data")
        return 1

    merged = os.path.join(COVERAGE_DIR, "merged.dat")
    annotated = os.path.join(COVERAGE_DIR, "annotated")
    shutil.rmtree(annotated, ignore_errors=True)
    subprocess.run(["verilator_coverage", "--write", merged] + data, check=True, cwd=ROOT)
    subprocess.run(["verilator_coverage", "--annotate", annotated, "--annotate-min", "1",
                    merged], check=True, stdout=subprocess.DEVNULL, cwd=ROOT)

    # A point is hit where any instance of it is hit, in any build
    best = {}
    for path, line, column, kind, comment, count in read_points(merged):
        relative = os.path.relpath(os.path.join(ROOT, path) if not os.path.isabs(path) else path,
                                   ROOT)
        if not relative.startswith("rtl/"):
            continue
        key = (relative, line, column, kind, comment)
        best[key] = max(best.get(key, 0), count)
    if not best:
        print("coverage: the merged data holds no point of rtl/")
        return 1

    exclusions = read_exclusions()
    totals = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "excluded": 0})
    used, missed_points = set(), []
    for (path, line, column, kind, comment), count in sorted(best.items()):
        classes = classify(kind, comment)
        unit = unit_of(path)
        excluded = [row for row in exclusions if row[0] == path and row[1] <= line <= row[2]]
        if excluded:
            used.update(excluded)
            totals[unit]["excluded"] += 1
            continue
        for name in classes:
            totals[unit][name][0] += 1
            totals[unit][name][1] += count > 0
        if count == 0:
            missed_points.append("%s:%d %s %s" % (path, line, kind, comment))
    for row in exclusions:
        if row not in used:
            print("coverage: exclusion of %s lines %d-%d matches no point" % row[:3])
    with open(os.path.join(COVERAGE_DIR, "missed.txt"), "w") as handle:
        handle.write("\n".join(missed_points) + "\n")

    def percent(pair):
        return "%6.1f%%" % (100.0 * pair[1] / pair[0]) if pair[0] else "    n/a"

    def below_target(pair):
        return pair[0] > 0 and 100.0 * pair[1] / pair[0] < TARGET

    header = "%-8s %14s %8s %14s %8s %9s" % ("unit", "lines hit", "", "branches hit", "",
                                             "excluded")
    print("\n" + header)
    below = []
    overall = {"line": [0, 0], "branch": [0, 0], "excluded": 0}
    for unit in sorted(totals):
        row = totals[unit]
        for name in ("line", "branch"):
            overall[name] = [a + b for a, b in zip(overall[name], row[name])]
        overall["excluded"] += row["excluded"]
        if below_target(row["line"]) or below_target(row["branch"]):
            below.append(unit)

    def print_row(unit, row):
        print("%-8s %6d / %5d %8s %6d / %5d %8s %9d" % (
            unit, row["line"][1], row["line"][0], percent(row["line"]), row["branch"][1],
            row["branch"][0], percent(row["branch"]), row["excluded"]))

    for unit in sorted(totals):
        print_row(unit, totals[unit])
    print_row("total", overall)

    print("\ncover points, with the passing top-level runs that hit each")
    for name, text in COVER_POINTS:
        tests = sorted(set(hit_by.get(name, [])))
        print("  %-17s %-4s %-46s %3d runs %s" % (
            name, "hit" if name in covered else "MISS", text, len(hit_by.get(name, [])),
            " ".join(tests[:2]) + (" and %d more tests" % (len(tests) - 2)
                                   if len(tests) > 2 else "")))
    missed = [name for name, _ in COVER_POINTS if name not in covered]
    for name in missed:
        if seen_elsewhere[name]:
            print("  %s occurs only in runs of tests that did not pass: %s" % (
                name, " ".join(sorted(seen_elsewhere[name]))))

    print("\n%d passing runs merged into %s, uncovered points in %s" % (
        len(data), os.path.relpath(merged, ROOT),
        os.path.relpath(os.path.join(COVERAGE_DIR, "missed.txt"), ROOT)))
    status = 0
    if below_target(overall["line"]) or below_target(overall["branch"]):
        print("FAIL: total below the %.0f%% target" % TARGET)
        status = 1
    if below:
        print("FAIL: units below the %.0f%% target: %s" % (TARGET, " ".join(below)))
        status = 1
    if missed:
        print("FAIL: cover points missed: %s" % " ".join(missed))
        status = 1
    for error in errors:
        print("FAIL: %s" % error)
        status = 1
    return status


if __name__ == "__main__":
    if sys.argv[1:2] != ["report"]:
        print("usage: line_coverage.py report [test file ...]")
        sys.exit(2)
    sys.exit(report(sys.argv[2:]))
