# ============================================================================
# line_coverage.py : coverage build of the testbench and its report
# ============================================================================
import collections
import glob
import json
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.normpath(os.path.join(os.path.dirname(__file__), "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "tb"))

import tbrun  # noqa: E402

COVERAGE_DIR = os.path.join(ROOT, "build", "coverage")
DATA_DIR = os.path.join(COVERAGE_DIR, "data")
EXCLUSIONS = os.path.join(ROOT, "dv", "coverage", "exclusions.tsv")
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
# Loaded with -p, it retargets tbrun at a coverage build in build/coverage and
# keeps every run's coverage data and cover points under the test's name. The
# build also binds every unit checker, which the plain testbench build leaves
# out, so that their assertions run at the top level.

_counter = collections.Counter()
_outcomes = {}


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


def _current_test():
    current = os.environ.get("PYTEST_CURRENT_TEST", "unknown").split(" ")[0]
    return re.sub(r"[^A-Za-z0-9_.-]+", "_", current.split("::", 1)[-1])


def _run_with_coverage(run):
    def wrapper(binary, workdir, *args, **kwargs):
        for stale in ("coverage.dat", os.path.join("logs", "coverage.dat")):
            path = os.path.join(os.path.abspath(workdir), stale)
            if os.path.exists(path):
                os.remove(path)
        result = run(binary, workdir, *args, **kwargs)
        test = _current_test()
        _counter[test] += 1
        stem = os.path.join(DATA_DIR, "%s-%d" % (test, _counter[test]))
        for written in ("coverage.dat", os.path.join("logs", "coverage.dat")):
            path = os.path.join(result.workdir, written)
            if os.path.isfile(path):
                shutil.move(path, stem + ".dat")
                break
        points = cover_points(result.rec_dir) if result.rec_dir else []
        with open(stem + ".json", "w") as handle:
            json.dump({"test": test, "passed": result.passed(), "points": points}, handle)
        return result
    return wrapper


def pytest_configure(config):
    os.makedirs(DATA_DIR, exist_ok=True)
    checkers = sorted(glob.glob(os.path.join(ROOT, "dv", "checkers", "dt_*_chk.sv")))
    tbrun.TB_SOURCES = [path for path in checkers if path not in tbrun.TB_SOURCES] \
        + tbrun.TB_SOURCES
    # The coverage counters make the largest generated files very slow to
    # compile at -O2 (over 20 CPU minutes each), so this build uses -O1, and -O0
    # for the code that runs once.
    flags = ["OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" if flag.startswith("OPT_FAST=")
             else flag for flag in tbrun.VERILATOR_FLAGS]
    tbrun.VERILATOR_FLAGS = flags + ["--coverage-line"]
    tbrun.BUILD_DIR = os.path.join(COVERAGE_DIR, "tb")
    tbrun.run = _run_with_coverage(tbrun.run)


def _write_outcomes():
    path = os.path.join(DATA_DIR, "outcomes-%d.json" % os.getpid())
    with open(path, "w") as handle:
        json.dump(_outcomes, handle, indent=1)


# Outcomes are written after every test, so that an interrupted run still
# reports the tests it finished.
def pytest_runtest_logreport(report):
    test = re.sub(r"[^A-Za-z0-9_.-]+", "_", report.nodeid.split("::", 1)[-1])
    if report.when == "call" or report.outcome != "passed":
        if _outcomes.get(test) in (None, "passed"):
            _outcomes[test] = report.outcome
            _write_outcomes()


# ---- Report ----------------------------------------------------------------------

def split_key(key):
    """Verilator keys are \\x01name\\x02value pairs."""
    fields = {}
    for chunk in key.split("\x01"):
        if "\x02" in chunk:
            name, value = chunk.split("\x02", 1)
            fields[name] = value
    return fields


def read_points(path):
    points = []
    with open(path, encoding="latin-1") as handle:
        for text in handle:
            if not text.startswith("C '"):
                continue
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


def report():
    outcomes = {}
    for name in sorted(os.listdir(DATA_DIR)) if os.path.isdir(DATA_DIR) else []:
        if name.startswith("outcomes-"):
            with open(os.path.join(DATA_DIR, name)) as handle:
                outcomes.update(json.load(handle))
    if not outcomes:
        print("coverage: no test outcomes in %s" % DATA_DIR)
        return 1
    failed = sorted(test for test, outcome in outcomes.items() if outcome != "passed")
    for test in failed:
        print("coverage: %s did not pass, its data is left out" % test)

    data, covered = [], set()
    for name in sorted(os.listdir(DATA_DIR)):
        if not name.endswith(".json") or name.startswith("outcomes-"):
            continue
        with open(os.path.join(DATA_DIR, name)) as handle:
            run = json.load(handle)
        if outcomes.get(run["test"]) != "passed" or not run["passed"]:
            continue
        dat = os.path.join(DATA_DIR, name[:-5] + ".dat")
        if not os.path.isfile(dat):
            print("coverage: %s passed but wrote no coverage data" % run["test"])
            return 1
        data.append(dat)
        covered.update(run["points"])
    if not data:
        print("coverage: no passing run wrote coverage data")
        return 1

    merged = os.path.join(COVERAGE_DIR, "merged.dat")
    annotated = os.path.join(COVERAGE_DIR, "annotated")
    shutil.rmtree(annotated, ignore_errors=True)
    subprocess.run(["verilator_coverage", "--write", merged] + data, check=True, cwd=ROOT)
    subprocess.run(["verilator_coverage", "--annotate", annotated, "--annotate-min", "1",
                    merged], check=True, stdout=subprocess.DEVNULL, cwd=ROOT)

    # A point is hit where any instance of it is hit
    exclusions = read_exclusions()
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

    totals = collections.defaultdict(lambda: [0, 0, 0, 0, 0])
    used = set()
    for (path, line, _, kind, _), count in best.items():
        excluded = [row for row in exclusions if row[0] == path and row[1] <= line <= row[2]]
        unit = unit_of(path)
        if excluded:
            used.update(excluded)
            totals[unit][4] += 1
            continue
        slot = 0 if kind == "line" else 2
        totals[unit][slot] += 1
        totals[unit][slot + 1] += count > 0
    for row in exclusions:
        if row not in used:
            print("coverage: exclusion of %s matches no point" % row[0])

    def percent(hit, total):
        return "%7.1f%%" % (100.0 * hit / total) if total else "    n/a "

    def below_target(hit, total):
        return total > 0 and 100.0 * hit / total < TARGET

    print("\n%-8s %15s %8s %15s %8s %9s" % ("unit", "lines hit", "lines", "branches hit",
                                           "branches", "excluded"))
    below = []
    overall = [0, 0, 0, 0, 0]
    for unit in sorted(totals):
        line_total, line_hit, branch_total, branch_hit, skipped = totals[unit]
        overall = [a + b for a, b in zip(overall, totals[unit])]
        if below_target(line_hit, line_total) or below_target(branch_hit, branch_total):
            below.append(unit)
        print("%-8s %7d / %5d %s %7d / %5d %s %9d" % (
            unit, line_hit, line_total, percent(line_hit, line_total), branch_hit,
            branch_total, percent(branch_hit, branch_total), skipped))
    print("%-8s %7d / %5d %s %7d / %5d %s %9d" % (
        "rtl", overall[1], overall[0], percent(overall[1], overall[0]),
        overall[3], overall[2], percent(overall[3], overall[2]), overall[4]))

    print("\ncover points")
    for name, text in COVER_POINTS:
        print("  %-17s %-4s %s" % (name, "hit" if name in covered else "MISS", text))
    missed = [name for name, _ in COVER_POINTS if name not in covered]

    print("\n%d passing runs merged into %s" % (len(data), os.path.relpath(merged, ROOT)))
    if below:
        print("BELOW THE %.0f%% TARGET: %s" % (TARGET, " ".join(below)))
    if missed:
        print("COVER POINTS MISSED: %s" % " ".join(missed))
    return 0


if __name__ == "__main__":
    if sys.argv[1:] != ["report"]:
        print("usage: line_coverage.py report")
        sys.exit(2)
    sys.exit(report())
