# ============================================================================
# tbrun.py : Verilator build cache and simulation runs of the testbench
# ============================================================================
import dataclasses
import fcntl
import glob
import hashlib
import os
import re
import shutil
import subprocess

ROOT      = os.path.normpath(os.path.join(os.path.dirname(__file__), "..", ".."))
TB_DIR    = os.path.join(ROOT, "dv", "tb")
BUILD_DIR = os.path.join(ROOT, "build", "tb")

# DT_TB_RTL_ROOT names another folder that holds an rtl/ tree to build
# against, for bring-up on a frozen copy of the design.
RTL_ROOT  = os.path.abspath(os.environ.get("DT_TB_RTL_ROOT", ROOT))
BUILD_JOBS = int(os.environ.get("DT_TB_BUILD_JOBS", min(8, os.cpu_count() or 1)))
RTL_LIST  = os.path.join(RTL_ROOT, "rtl", "dt_rx.f")

# Every unit's bound checker runs in every top-level test on the RTL
CHECKERS   = sorted(glob.glob(os.path.join(ROOT, "dv", "checkers", "dt_*_chk.sv")))
TB_FILES   = [os.path.join(TB_DIR, "dt_tb_sink.sv"),
              os.path.join(TB_DIR, "dt_tb_rec.sv"),
              os.path.join(TB_DIR, "dt_tb_top.sv")]
TB_SOURCES = CHECKERS + TB_FILES
ADC_MODEL = os.path.join(TB_DIR, "dt_adc_model.c")

VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "--timescale", "1ns/1ps",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique",
    "--output-split", "20000",
    "-MAKEFLAGS", "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2",
]

TOP_OPTIONS   = ["--top-module", "dt_tb_top", "-Irtl/include", "-Irtl/common",
                 "-o", "Vdt_tb_top"]
MODEL_COMPILE = ["gcc", "-O2", "-c"]

# The short runs at P = 4 and 8 take far less time than the compile of their
# model, so those builds are compiled without optimization.
SMALL_OPT = "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"


class BuildError(Exception):
    pass


def _read_list(path, seen=None):
    """Source files and options of a Verilator file list, paths from the RTL root."""
    seen = seen if seen is not None else set()
    items = []
    with open(path) as handle:
        tokens = re.sub(r"//[^\n]*|#[^\n]*", "", handle.read()).split()
    iterator = iter(tokens)
    for token in iterator:
        if token == "-f":
            nested = os.path.join(RTL_ROOT, next(iterator))
            if nested not in seen:
                seen.add(nested)
                items += _read_list(nested, seen)
        else:
            items.append(token)
    return items


def rtl_items(rtl_list=RTL_LIST):
    if not os.path.isfile(rtl_list):
        raise BuildError("RTL file list %s is missing" % rtl_list)
    return [item for item in _read_list(rtl_list) if not item.startswith("-G")]


def _digest(rtl_paths, tb_paths, extra):
    """Each source is named by its path within its own tree, so that a build
    made in one worktree is valid in another that holds the same sources."""
    digest = hashlib.sha256("\n".join(extra).encode())
    named = [(os.path.relpath(path, RTL_ROOT), path) for path in set(rtl_paths)]
    named += [(os.path.relpath(path, ROOT), path) for path in set(tb_paths)]
    for name, path in sorted(named):
        digest.update(name.encode())
        with open(path, "rb") as handle:
            digest.update(handle.read())
    return digest.hexdigest()


def build_stamp(P, frame_len=8192, train_len=64, pilot_gap=32, rtl_list=RTL_LIST,
                checkers=None):
    """Cache folder name, folder, source digest and testbench sources of one
    parameter set.

    The digest covers every source by its path within its tree, the flags,
    the parameters and the compile recipe, and nothing of where the tree lies.
    checkers, if given, replaces the list of bound checkers.
    """
    tb_sources = TB_SOURCES if checkers is None else list(checkers) + TB_FILES
    name = "sim_p%d_f%d_t%d_g%d" % (P, frame_len, train_len, pilot_gap)
    if rtl_list != RTL_LIST or RTL_ROOT != ROOT:
        name += "_" + hashlib.sha256(os.path.abspath(rtl_list).encode()).hexdigest()[:8]
    directory = os.path.join(BUILD_DIR, name)
    os.makedirs(BUILD_DIR, exist_ok=True)

    items = rtl_items(rtl_list)
    sources = [os.path.join(RTL_ROOT, item) for item in items
               if not item.startswith(("-", "+"))]
    include_dir = os.path.join(RTL_ROOT, "rtl", "include")
    includes = [os.path.join(include_dir, name) for name in os.listdir(include_dir)]
    parameters = ["-GP=%d" % P, "-GFRAME_LEN=%d" % frame_len,
                  "-GTRAIN_LEN=%d" % train_len, "-GPILOT_GAP=%d" % pilot_gap]
    flags = [SMALL_OPT if P <= 8 and flag.startswith("OPT_FAST=") else flag
             for flag in VERILATOR_FLAGS]
    stamp = _digest(sources + includes, tb_sources + [ADC_MODEL],
                    flags + parameters + items + TOP_OPTIONS + MODEL_COMPILE)
    return name, directory, stamp, flags, parameters, items, tb_sources


def build(P, frame_len=8192, train_len=64, pilot_gap=32, rtl_list=RTL_LIST, jobs=None,
          checkers=None):
    """Verilate the testbench for one parameter set and return the binary path.

    The build is cached under build/tb and rebuilt when any source changes.
    A file lock keeps parallel tests from building the same set twice.
    """
    name, directory, stamp, flags, parameters, items, tb_sources = build_stamp(
        P, frame_len, train_len, pilot_gap, rtl_list, checkers)
    binary = os.path.join(directory, "Vdt_tb_top")

    with open(os.path.join(BUILD_DIR, name + ".lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        stamp_path = os.path.join(directory, "stamp")
        if os.path.isfile(binary) and os.path.isfile(stamp_path):
            with open(stamp_path) as handle:
                if handle.read() == stamp:
                    return binary
        # The folder is kept so that make recompiles only what changed
        os.makedirs(directory, exist_ok=True)
        if os.path.exists(stamp_path):
            os.remove(stamp_path)

        model_object = os.path.join(directory, "dt_adc_model.o")
        subprocess.run(MODEL_COMPILE + ["-o", model_object, ADC_MODEL], check=True)
        command = (["verilator"] + flags + parameters + TOP_OPTIONS
                   + ["--Mdir", directory, "--build-jobs", str(jobs or BUILD_JOBS)]
                   + items + tb_sources + [model_object])
        log_path = os.path.join(directory, "build.log")
        with open(log_path, "w") as log:
            result = subprocess.run(command, cwd=RTL_ROOT, stdout=log, stderr=subprocess.STDOUT)
        if result.returncode != 0 or not os.path.isfile(binary):
            with open(log_path) as log:
                tail = log.read()[-4000:]
            raise BuildError("Verilator build %s failed:\n%s" % (name, tail))
        with open(stamp_path, "w") as handle:
            handle.write(stamp)
    return binary


# ---- Runs -------------------------------------------------------------------

@dataclasses.dataclass
class RunResult:
    returncode: int
    output: str
    lines: list
    workdir: str
    rec_dir: str

    def entries(self, kind):
        return [(cycle, fields) for cycle, name, fields in self.lines if name == kind]

    @property
    def status(self):
        found = self.entries("status")
        return found[-1][1][0] if found else None

    @property
    def sink(self):
        found = self.entries("sink")
        if not found:
            return None
        fields = found[-1][1]
        return {fields[i]: int(fields[i + 1]) for i in range(0, len(fields) - 1, 2)}

    def errors(self):
        text = ["%d %s" % (cycle, " ".join(fields)) for cycle, fields in self.entries("error")]
        text += [line for line in self.output.splitlines()
                 if "%Error" in line or "Assertion failed" in line or "ERROR" in line]
        return text

    def logged(self, name):
        return [(cycle, int(fields[1], 16), int(fields[2]), int(fields[3]))
                for cycle, fields in self.entries("log") if fields[0] == name]

    def passed(self):
        return self.returncode == 0 and self.status == "PASS" and not self.errors()

    def summary(self):
        lines = self.errors()[:20]
        return "return code %d, status %s, sink %s\n%s" % (
            self.returncode, self.status, self.sink, "\n".join(lines))


def write_adc_config(path, field_dir, truth_path, **settings):
    field_dir = os.path.abspath(field_dir)
    with open(path, "w") as handle:
        handle.write("field %s\n" % os.path.join(field_dir, "field.bin"))
        handle.write("arrivals %s\n" % os.path.join(field_dir, "arrivals.txt"))
        handle.write("truth %s\n" % os.path.abspath(truth_path))
        for key, value in settings.items():
            handle.write("%s %s\n" % (key, value))


def run(binary, workdir, script, adc_config=None, record=True, seed=1, random_reset=False,
        max_cycles=200000, timeout=900):
    """Run one script. A crash or a time-out comes back as a failed result."""
    workdir = os.path.abspath(workdir)
    adc_config = os.path.abspath(adc_config) if adc_config else None
    os.makedirs(workdir, exist_ok=True)
    rec_dir = os.path.join(workdir, "rec")
    if record:
        shutil.rmtree(rec_dir, ignore_errors=True)
        os.makedirs(rec_dir)
    script_path = os.path.join(workdir, "script.txt")
    with open(script_path, "w") as handle:
        handle.write("\n".join(script) + "\n")
    results_path = os.path.join(workdir, "results.txt")
    if os.path.exists(results_path):
        os.remove(results_path)
    command = [binary, "+script=" + script_path, "+results=" + results_path,
               "+max_cycles=%d" % max_cycles, "+verilator+error+limit+100",
               "+verilator+seed+%d" % seed,
               "+verilator+rand+reset+%d" % (2 if random_reset else 0)]
    if adc_config:
        command.append("+adc=" + adc_config)
    if record:
        command.append("+rec_dir=" + rec_dir)
    try:
        process = subprocess.run(command, cwd=workdir, stdout=subprocess.PIPE,
                                 stderr=subprocess.STDOUT, text=True, timeout=timeout)
        returncode, output = process.returncode, process.stdout
    except subprocess.TimeoutExpired as expired:
        returncode = -1
        output = (expired.stdout or b"").decode(errors="replace") + "\nERROR wall-clock time-out"
    with open(os.path.join(workdir, "sim.log"), "w") as handle:
        handle.write(output)
    lines = []
    if os.path.isfile(results_path):
        with open(results_path) as handle:
            for text in handle:
                tokens = text.split()
                if len(tokens) >= 2:
                    lines.append((int(tokens[0]), tokens[1], tokens[2:]))
    return RunResult(returncode, output, lines, workdir, rec_dir if record else None)
