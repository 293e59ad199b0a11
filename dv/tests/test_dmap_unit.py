# ============================================================================
# test_dmap_unit.py : dt_dmap under Icarus against the model
# ============================================================================
import subprocess
import sys
from pathlib import Path
from types import SimpleNamespace

import numpy as np
import pytest

REPO = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO / "dv" / "model"))
sys.path.insert(0, str(REPO / "dv" / "tb"))

from dtmodel.dmap import Dmap  # noqa: E402
from dtmodel.frame import Frame  # noqa: E402
from dtmodel.pack import pack_real  # noqa: E402
from dtmodel.params import Params  # noqa: E402
from dtmodel.record import Signal  # noqa: E402
from unitrun import pack  # noqa: E402

# The harness build is shared, so one worker runs every case
pytestmark = pytest.mark.xdist_group("dmap_unit")

BUILD = REPO / "build" / "dmap_icarus"
HARNESS = REPO / "dv" / "unit" / "dmap" / "tb_dmap.v"
RTL = sorted((REPO / "rtl" / "units").glob("dt_dmap*.v"))
INCLUDE_DIR = REPO / "rtl" / "include"

# ---- P = 4 build -------------------------------------------------------------
P         = 4
FRAME_LEN = 256
TRAIN_LEN = 16
PILOT_GAP = 8
PARAMS    = Params(P=P, FRAME_LEN=FRAME_LEN, TRAIN_LEN=TRAIN_LEN, PILOT_GAP=PILOT_GAP,
                   files=("dt_params.vh", "dt_regs.vh", "dt_ctl.vh"))
WORDS       = FRAME_LEN // P
TRAIN_WORDS = TRAIN_LEN // P

# ---- Stream ------------------------------------------------------------------
SUPERFRAMES = 6
LEAD        = 12
TAIL        = 24
VALID_FROM  = 2
TAG_EARLY   = 5
TS_LEAD     = 3
RUN_TIMEOUT = 300

# ---- Pass limits ---------------------------------------------------------------
# Four whole superframes of beats, and a hard decision on most of their bits
MIN_BEATS     = 4 * (WORDS - TRAIN_WORDS)
MIN_DECISIONS = 4 * 2 * 200 * 2
MIN_DROPS     = 20
MARGIN        = 16

CASES = {
    "qpsk": dict(seed=401, mod16=0, lane=3, noise=25.0),
    "qam16": dict(seed=402, mod16=1, lane=1, noise=10.0, enable_from=LEAD + 20),
    "qpsk_drops": dict(seed=403, mod16=0, lane=0, noise=25.0, drops=True),
}


# ==========================================================================
# Build and run
# ==========================================================================
def build():
    """Compile the harness with Icarus and return it with the warning lines."""
    BUILD.mkdir(parents=True, exist_ok=True)
    exe = BUILD / "tb_dmap.vvp"
    if exe.exists():
        exe.unlink()
    cmd = ["iverilog", "-g2005", "-I%s" % INCLUDE_DIR, "-s", "tb_dmap", "-o", str(exe),
           str(HARNESS)] + [str(path) for path in RTL]
    result = subprocess.run(cmd, capture_output=True, text=True, timeout=RUN_TIMEOUT)
    output = (result.stdout + result.stderr).splitlines()
    assert result.returncode == 0 and exe.exists(), \
        "iverilog failed:\n" + "\n".join(output[-40:])
    return exe, [line for line in output if "warning" in line.lower()]


def run(exe, lines, name):
    stim = BUILD / ("%s.in" % name)
    resp = BUILD / ("%s.out" % name)
    stim.write_text("\n".join(lines) + "\n")
    if resp.exists():
        resp.unlink()
    result = subprocess.run(["vvp", "-n", str(exe), "+in=%s" % stim, "+out=%s" % resp],
                            capture_output=True, text=True, timeout=RUN_TIMEOUT)
    output = result.stdout + result.stderr
    assert result.returncode == 0, output[-4000:]
    assert "error" not in output.lower(), output[-4000:]
    rows = [line.split() for line in resp.read_text().splitlines()]
    assert len(rows) == len(lines), "harness wrote %d rows for %d lines" % (len(rows), len(lines))
    return rows


# ==========================================================================
# Stimulus
# ==========================================================================
def changes(values):
    """(clock, value) change list of a per-clock array, for the model's Signal."""
    cycles = [0] + [t for t in range(1, len(values)) if values[t] != values[t - 1]]
    return cycles, [int(values[t]) for t in cycles]


class Stimulus:
    """SUPERFRAMES superframes of known symbols, with the end of the one
    before and the start of the one after. Word LEAD holds training symbol 0
    at the start lane, and the tags are valid from a few words earlier."""

    def __init__(self, name, seed, mod16, lane, noise, enable_from=0, drops=False):
        self.name = name
        self.seed = seed
        self.mod16 = mod16
        self.lane = lane
        rng = np.random.default_rng(seed)
        frame = Frame(FRAME_LEN, TRAIN_LEN, PILOT_GAP)
        level = PARAMS.DT_CTL_LEVEL_16QAM if mod16 else PARAMS.DT_CTL_LEVEL_QPSK
        self.bits_per_symbol = 4 if mod16 else 2

        # Superframes -1 to SUPERFRAMES, stored from index 0
        self.sent_bits = []
        self.received = []
        for _ in range(SUPERFRAMES + 2):
            bits = rng.integers(0, 2, (2, frame.n_payload * self.bits_per_symbol))
            pols = []
            for pol in range(2):
                clean = frame.symbols(pol, bits[pol], mod16) * level
                noisy = clean + noise * (rng.normal(size=FRAME_LEN)
                                         + 1j * rng.normal(size=FRAME_LEN))
                pols.append(np.clip(np.floor(noisy.real + 0.5), -512, 511)
                            + 1j * np.clip(np.floor(noisy.imag + 0.5), -512, 511))
            self.sent_bits.append(bits.reshape(2, frame.n_payload, self.bits_per_symbol))
            self.received.append(np.array(pols))
        stream = np.concatenate(self.received, axis=1)

        self.clocks = LEAD + SUPERFRAMES * WORDS + TAIL
        position = np.arange(self.clocks * P) - (P * LEAD + lane) + FRAME_LEN
        self.words = [stream[pol][position].reshape(self.clocks, P) for pol in range(2)]
        t = np.arange(self.clocks)
        self.valid = (t >= VALID_FROM).astype(np.int64)
        index_bits, lane_bits = PARAMS.DT_WIDX_W, PARAMS.DT_LANE_W
        self.tag_layout = (index_bits, lane_bits)
        self.tags = (((t >= LEAD - TAG_EARLY).astype(np.int64) << (index_bits + lane_bits))
                     | (lane << index_bits) | ((t - LEAD) % WORDS))

        # One timestamp per superframe, a few clocks before its word 0 reaches dt_dmap
        self.ts_valid = np.zeros(self.clocks, dtype=np.int64)
        self.ts = np.zeros(self.clocks, dtype=np.int64)
        self.frame_of_stamp = {}
        for number in range(SUPERFRAMES + 1):
            clock = LEAD + number * WORDS - TS_LEAD
            stamp = int(rng.integers(1, 1 << PARAMS.DT_TS_W))
            self.ts_valid[clock] = 1
            self.ts[clock] = stamp
            self.frame_of_stamp[stamp] = number

        self.llr_en = (t >= enable_from).astype(np.int64)
        self.ready = np.ones(self.clocks, dtype=np.int64)
        self.clear = np.zeros(self.clocks, dtype=np.int64)
        if drops:
            self.ready[rng.random(self.clocks) < 0.2] = 0
            self.ready[LEAD + 2 * WORDS + 10:LEAD + 2 * WORDS + 22] = 0
            self.clear[LEAD + 4 * WORDS + 30] = 1
            # A short dip of the enable closes superframe 3 with an abort beat
            self.llr_en[LEAD + 3 * WORDS + 30:LEAD + 3 * WORDS + 33] = 0

    def lines(self):
        out = []
        for t in range(self.clocks):
            out.append("%x %s %s %x %x %x %x %x %x %x" % (
                self.valid[t], pack(self.words[0][t]), pack(self.words[1][t]), self.tags[t],
                self.ts[t], self.ts_valid[t], self.llr_en[t], self.mod16, self.clear[t],
                self.ready[t]))
        return out

    def model_beats(self):
        keep = np.nonzero(self.valid)[0]
        enable = Signal(SimpleNamespace(has=lambda name: True,
                                        changes={"ctl_llr_en": changes(self.llr_en)}),
                        "ctl_llr_en")
        stamps = [(int(t), int(self.ts[t])) for t in np.nonzero(self.ts_valid)[0]]
        model = Dmap(PARAMS)
        beats = model.run(self.words[0][keep], self.words[1][keep], self.tags[keep], keep,
                          self.tag_layout, enable, stamps, mod16=lambda cycle: self.mod16,
                          first_cycle=0)
        return [(beat.cycle, int(pack_real(beat.data.reshape(1, -1), PARAMS.DT_LLR_W)[0], 16),
                 model.tuser(beat), int(beat.last)) for beat in beats]


# ==========================================================================
# Checks
# ==========================================================================
def first_unknown(rows):
    for row in rows:
        if any(char in "xXzZ" for char in "".join(row[1:])):
            return row
    return None


def recorded_beats(rows):
    return [(int(row[0]), int(row[4], 16), int(row[5], 16), int(row[6]))
            for row in rows if row[1] == "1"]


def compare_beats(stim, expected, actual):
    """First difference as a short text, or None."""
    fields = ("cycle", "tdata", "tuser", "tlast")
    for number, (want, got) in enumerate(zip(expected, actual)):
        for field, value, seen in zip(fields, want, got):
            if value != seen:
                return "seed %d case %s beat %d cycle %d field %s expected %x actual %x" % (
                    stim.seed, stim.name, number, want[0], field, value, seen)
    if len(expected) != len(actual):
        shorter = min(len(expected), len(actual))
        extra = (expected if len(expected) > shorter else actual)[shorter]
        return "seed %d case %s cycle %d field tvalid expected %d beats actual %d" % (
            stim.seed, stim.name, extra[0], len(expected), len(actual))
    return None


def payload_numbers():
    return [n for n in range(FRAME_LEN) if n >= TRAIN_LEN and n % PILOT_GAP != 0]


def llr_elements(data):
    values = [(data >> (5 * k)) & 31 for k in range(2 * P * 4)]
    return np.array([v - 32 if v >= 16 else v for v in values]).reshape(2, P, 4)


def part_decisions(value, sign_bit, level_bit, mod16):
    """(bit, llr element) pairs of one part whose received value lies at
    least MARGIN inside the decision region of the sent bit."""
    out = []
    if (value >= MARGIN) if sign_bit == 0 else (value <= -MARGIN):
        out.append((sign_bit, 0))
    if mod16:
        # Inner levels carry a level bit of 1; the threshold is twice the inner level
        threshold = 2 * PARAMS.DT_CTL_LEVEL_16QAM
        if (abs(value) >= threshold + MARGIN) if level_bit == 0 \
                else (abs(value) <= threshold - MARGIN):
            out.append((level_bit, 1))
    return out


def check_decisions(stim, beats):
    """Hard decisions of the payload LLRs against the sent bits, worked out
    from the frame layout and the beat order alone. Returns the count
    checked and the first wrong decision."""
    payload = payload_numbers()
    order = {n: k for k, n in enumerate(payload)}
    sof_bit, abort_bit = PARAMS.DT_TUSER_SOF, PARAMS.DT_TUSER_ABORT
    stamp_bit, stamp_lsb = PARAMS.DT_TUSER_TS_VALID, PARAMS.DT_TUSER_TS_LSB
    checked = 0
    frame_number = None
    index = 0
    for cycle, data, user, last in beats:
        if (user >> sof_bit) & 1:
            assert (user >> stamp_bit) & 1, "marker at cycle %d has no timestamp" % cycle
            stamp = (user >> stamp_lsb) & ((1 << PARAMS.DT_TS_W) - 1)
            assert stamp in stim.frame_of_stamp, "marker at cycle %d has an unknown stamp" % cycle
            frame_number = stim.frame_of_stamp[stamp]
            index = TRAIN_WORDS
        assert frame_number is not None, "beat at cycle %d outside a superframe" % cycle
        if (user >> abort_bit) & 1:
            frame_number = None
            continue
        llrs = llr_elements(data)
        numbers = [n for n in range(P * index, P * index + P) if n in order]
        for pol in range(2):
            for slot, n in enumerate(numbers):
                value = stim.received[frame_number + 1][pol][n]
                bits = stim.sent_bits[frame_number + 1][pol][order[n]]
                if stim.mod16:
                    parts = [(value.real, bits[0], bits[1], 0), (value.imag, bits[2], bits[3], 2)]
                else:
                    parts = [(value.real, bits[0], 0, 0), (value.imag, bits[1], 0, 1)]
                for part, sign_bit, level_bit, base in parts:
                    for bit, offset in part_decisions(part, sign_bit, level_bit, stim.mod16):
                        llr = llrs[pol, slot, base + offset]
                        checked += 1
                        if (llr < 0) != bool(bit) or llr == 0:
                            return checked, ("seed %d case %s cycle %d pol %d symbol %d of "
                                             "superframe %d: bit %d, LLR %d" % (
                                                 stim.seed, stim.name, cycle, pol, n,
                                                 frame_number, bit, llr))
        index += 1
        if last:
            frame_number = None
    return checked, None


def check_drops(stim, rows, beat_cycles):
    """Drop count and event from the beats offered while tready was low."""
    beats = set(beat_cycles)
    count = 0
    drops = 0
    for t in range(len(rows) - 1):
        dropped = t in beats and not stim.ready[t]
        drops += dropped
        count = 0 if stim.clear[t] else min(count + dropped, 65535)
        row = rows[t + 1]
        assert int(row[2], 16) == count, "seed %d case %s cycle %d field dmap_drop_count " \
            "expected %d actual %d" % (stim.seed, stim.name, t + 1, count, int(row[2], 16))
        if not stim.clear[t]:
            assert int(row[3]) == dropped, "seed %d case %s cycle %d field dmap_drop_evt " \
                "expected %d actual %s" % (stim.seed, stim.name, t + 1, dropped, row[3])
    return drops


# ==========================================================================
# Tests
# ==========================================================================
@pytest.fixture(scope="module")
def harness():
    return build()


# Icarus warns of an @* block with an empty event list, such as one that
# reads its inputs only inside a function body, and never runs it, so every
# warning fails.
def test_build_without_warnings(harness):
    _, warnings = harness
    for line in warnings:
        print(line)
    assert not warnings, "iverilog warned:\n" + "\n".join(warnings)


@pytest.mark.parametrize("case", list(CASES))
def test_llr_stream(case, harness):
    stim = Stimulus(case, **CASES[case])
    rows = run(harness[0], stim.lines(), case)

    unknown = first_unknown(rows)
    assert unknown is None, "seed %d case %s cycle %s: x or z on the outputs: %s" % (
        stim.seed, case, unknown[0], " ".join(unknown[1:])[:120])

    expected = [beat for beat in stim.model_beats() if beat[0] < len(rows)]
    actual = recorded_beats(rows)
    mismatch = compare_beats(stim, expected, actual)
    assert mismatch is None, mismatch
    assert len(actual) >= MIN_BEATS, "only %d beats compared" % len(actual)

    checked, wrong = check_decisions(stim, actual)
    assert wrong is None, wrong
    assert checked >= MIN_DECISIONS, "only %d hard decisions checked" % checked

    drops = check_drops(stim, rows, [beat[0] for beat in actual])
    if case == "qpsk_drops":
        assert drops >= MIN_DROPS, "only %d beats dropped" % drops
    else:
        assert drops == 0
    print("%s: %d beats, %d hard decisions, %d drops" % (case, len(actual), checked, drops))
