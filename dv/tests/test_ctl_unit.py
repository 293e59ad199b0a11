# ============================================================================
# test_ctl_unit.py : dt_ctl meeting points on one clock
# ============================================================================
import os
import shutil
import subprocess
from pathlib import Path

import numpy as np
import pytest

# The runs of this file share one harness build, so one worker runs them all
pytestmark = pytest.mark.xdist_group("ctl_unit")

REPO = Path(__file__).resolve().parents[2]
BUILD = REPO / "build" / "ctl_unit"
UNIT = REPO / "dv" / "unit" / "ctl"
RTL = sorted((REPO / "rtl" / "units").glob("dt_ctl*.v")) + [
    REPO / "rtl" / "units" / "dt_eqa_det.v",
    REPO / "rtl" / "units" / "dt_eqa_det_cordic.v",
    REPO / "rtl" / "common" / "dt_ram_1p.v",
]
CHECKERS = [REPO / "dv" / "checkers" / "dt_ctl_chk.sv"]
INCLUDES = [REPO / "rtl" / "include" / name
            for name in ("dt_params.vh", "dt_regs.vh", "dt_ctl.vh", "dt_eq.vh")]
P             = 4
RUN_TIMEOUT   = 120
BUILD_TIMEOUT = 1200

# ---- Register map (Interface Specification, section 4.1) -------------------
CTRL        = 0x004
STATUS      = 0x008
IRQ_STATUS  = 0x00C
EQ_CFG      = 0x040
CPR_SLIPS   = 0x050
RETRY_COUNT = 0x064
TIMEOUT0    = 0x080
TIMEOUT4    = 0x090
TIMEOUT5    = 0x094
TIMEOUT8    = 0x0E0
SNAP_CTRL   = 0x0A0
SNAP_STATUS = 0x0A4
TIMEOUT11   = 0x0EC
LOL_CFG     = 0x0F0
SNAP_BASE   = 0x1000

RUN          = 1 << 0
DP_RESET     = 1 << 1
MOD16        = 1 << 2
CD_FIXED     = 1 << 3
LOCK_LOST    = 1 << 1
SNAP_DONE    = 1 << 4
EQ_INIT      = 1 << 8
CAUSE_LSB    = 20
CAUSE        = {"los": 0, "tr": 1, "miss": 4, "sing": 6}
STATE_FLUSH      = 1
STATE_TIMING     = 4
STATE_CMA        = 5
STATE_FRAME_SRCH = 7
STATE_COARSE     = 8
STATE_DD         = 11
STATE_FRAME_LOCK = 12
STATE_LOCKED     = 13
STATE_FAIL       = 14

INPUTS = ["dp_rst_n", "psel", "penable", "pwrite", "paddr", "pwdata", "pstrb",
          "fe_valid", "fe_x", "fe_y", "fe_los", "cdc_swap_ack", "cdg_busy", "cde_done",
          "cde_fail", "tr_lock", "eqa_singular", "eqa_out_power", "fsync_found",
          "fsync_lagged", "fsync_lock", "fsync_ts_valid", "fsync_miss_count", "foe_coarse_done", "foe_lock",
          "cpr_lock", "cpr_slip_count", "cpr_err_power_x", "cpr_err_power_y", "dmap_sf_open",
          "dmap_drop_evt"]
OUTPUTS = ["cycle", "prdata", "pready", "pslverr", "irq", "ctl_eq_init", "ctl_llr_en",
           "ctl_eq_mode", "ctl_cd_load", "ctl_cde_start", "ctl_dp_reset"]
IDLE_LEVELS = {name: 0 for name in INPUTS}
IDLE_LEVELS["dp_rst_n"] = 1


# ==========================================================================
# Build and run
# ==========================================================================
def build():
    exe = BUILD / "tb"
    inputs = [UNIT / "tb_ctl.sv"] + RTL + CHECKERS + INCLUDES
    if exe.exists() and exe.stat().st_mtime > max(path.stat().st_mtime for path in inputs):
        return exe
    if shutil.which("verilator") is None:
        pytest.fail("verilator is not on PATH")
    BUILD.mkdir(parents=True, exist_ok=True)
    jobs = os.environ.get("DT_TB_BUILD_JOBS", "2")
    cmd = ["verilator", "--binary", "--timing", "--assert", "-j", jobs, "-Wno-fatal",
           "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0", "--x-initial", "unique",
           "-I%s" % (REPO / "rtl" / "include"), "--top-module", "tb_ctl", "-Mdir", str(BUILD),
           "-o", "tb", "-GP=%d" % P]
    cmd += [str(path) for path in [UNIT / "tb_ctl.sv"] + RTL + CHECKERS]
    result = subprocess.run(cmd, capture_output=True, text=True, timeout=BUILD_TIMEOUT)
    assert result.returncode == 0, result.stderr[-4000:]
    return exe


@pytest.fixture(scope="module")
def harness():
    return build()


class Script:
    """Inputs of dt_ctl clock by clock. Levels hold from their clock on,
    pulses last one clock, and an APB access is placed by the clock of its
    access phase, with its setup phase in the clock before."""

    def __init__(self, clocks):
        self.clocks = clocks
        self.levels = []
        self.pulses = {}
        self.apb = {}
        self.writes = []
        self.reads = []
        self.window_reads = []

    def level(self, clock, **values):
        self.levels.append((clock, values))

    def pulse(self, clock, **values):
        self.pulses.setdefault(clock, {}).update(values)

    def _access(self, clock, addr, write, data, strobe, waits=0):
        for phase in range(clock - 1 - waits, clock + 1):
            assert phase not in self.apb, "two APB transfers on clock %d" % phase
        self.apb[clock - 1 - waits] = dict(psel=1, penable=0, pwrite=write, paddr=addr,
                                           pwdata=data, pstrb=strobe)
        for phase in range(clock - waits, clock + 1):
            self.apb[phase] = dict(psel=1, penable=1, pwrite=write, paddr=addr, pwdata=data,
                                   pstrb=strobe)

    def write(self, clock, addr, data, strobe=0xF):
        self._access(clock, addr, 1, data, strobe)
        self.writes.append((clock, addr, data))
        return clock

    def read(self, clock, addr):
        self._access(clock, addr, 0, 0, 0)
        self.reads.append((clock, addr))
        return clock

    def read_window(self, clock, addr):
        """A snapshot read, which completes after one wait state."""
        self._access(clock, addr, 0, 0, 0, waits=1)
        self.window_reads.append((clock, addr))
        return clock

    def value(self, name, clock):
        """Input level at a clock, pulses aside."""
        current = IDLE_LEVELS[name]
        for start, values in sorted(self.levels, key=lambda item: item[0]):
            if start <= clock and name in values:
                current = values[name]
        return current

    def lines(self):
        current = dict(IDLE_LEVELS)
        changes = {}
        for start, values in self.levels:
            changes.setdefault(start, {}).update(values)
        out = []
        for clock in range(self.clocks):
            current.update(changes.get(clock, {}))
            row = dict(current)
            row.update(self.pulses.get(clock, {}))
            row.update(self.apb.get(clock, {}))
            out.append(" ".join("%x" % row[name] for name in INPUTS))
        return out


def run(exe, script, tmp_path, name, seed=1):
    lines = script.lines()
    stim = tmp_path / ("%s.in" % name)
    resp = tmp_path / ("%s.out" % name)
    stim.write_text("\n".join(lines) + "\n")
    # Every register starts from a random value, so nothing can rely on it
    result = subprocess.run([str(exe), "+in=%s" % stim, "+out=%s" % resp,
                             "+verilator+rand+reset+2", "+verilator+seed+%d" % seed],
                            capture_output=True, text=True, timeout=RUN_TIMEOUT)
    log = result.stdout + result.stderr
    assert result.returncode == 0, log[-4000:]
    assert "%Error" not in log and "Assertion failed" not in log, log[-4000:]
    rows = []
    for text in resp.read_text().splitlines():
        fields = text.split()
        assert len(fields) == len(OUTPUTS), "unparsed output line: %r" % text
        rows.append({key: int(field, 16) if key != "cycle" else int(field)
                     for key, field in zip(OUTPUTS, fields)})
    assert len(rows) == len(lines), "harness stopped after %d of %d clocks" % (len(rows),
                                                                            len(lines))
    assert [row["cycle"] for row in rows] == list(range(len(lines)))

    # Every register access completes in its access clock without error
    for clock, addr, _ in script.writes:
        assert rows[clock]["pready"] == 1 and rows[clock]["pslverr"] == 0, \
            "write of 0x%03x at clock %d did not complete" % (addr, clock)
    reads = {}
    for clock, addr in script.reads:
        assert rows[clock]["pready"] == 1 and rows[clock]["pslverr"] == 0, \
            "read of 0x%03x at clock %d did not complete" % (addr, clock)
        reads[clock] = rows[clock]["prdata"]
    for clock, addr in script.window_reads:
        assert rows[clock - 1]["pready"] == 0 and rows[clock]["pready"] == 1, \
            "snapshot read at clock %d without its one wait state" % clock
        assert rows[clock]["pslverr"] == 0, "snapshot read at clock %d failed" % clock
        reads[clock] = rows[clock]["prdata"]
    return rows, reads


def high_clocks(rows, name, first, last):
    return [k for k in range(first, last + 1) if rows[k][name]]


# ==========================================================================
# CPR_SLIPS write against a slip correction
# ==========================================================================
def slips_reference(script, reads):
    """CPR_SLIPS by the dt_ctl section: every clock adds the increase of
    cpr_slip_count over the clock before (a decrease adds nothing) to the
    register, or to zero in the clock of a write, saturating at 0xFFFF. A
    read returns the register as it stands in its access clock."""
    write_clocks = {clock for clock, addr, _ in script.writes if addr == CPR_SLIPS}
    expected = {}
    register = 0
    previous = script.value("cpr_slip_count", 0)
    for clock in range(script.clocks):
        count = script.value("cpr_slip_count", clock)
        if clock in reads:
            expected[clock] = register
        base = 0 if clock in write_clocks else register
        register = min(0xFFFF, base + max(0, count - previous))
        previous = count
    return expected


def test_slip_meets_clearing_write(harness, tmp_path):
    """A CPR_SLIPS write with a slip correction counted two clocks before
    it, one before, in its own clock, one after and two after, each with a
    count of 1 or 3 and with earlier corrections in the register. The
    correction in the clock of the write must survive the clear, and every
    read must match the counting rule of the dt_ctl section."""
    script = Script(700)
    count = 0
    same_clock = []
    segment = 20
    for offset in (-2, -1, 0, 1, 2, 0, -1, 1):
        step = 3 if len(same_clock) >= 1 and offset == 0 else 1
        count += 5
        script.level(segment, cpr_slip_count=count)
        script.read(segment + 4, CPR_SLIPS)
        write = script.write(segment + 10, CPR_SLIPS, 0xFFFF, 0x0 if offset == 1 else 0xF)
        count += step
        script.level(write + offset, cpr_slip_count=count)
        after = script.read(write + 6, CPR_SLIPS)
        if offset == 0:
            same_clock.append((after, step))
        segment += 40
    # A decrease, as after a datapath reset of dt_cpr, in the clock of a write
    script.level(segment, cpr_slip_count=count - 4)
    write = script.write(segment, CPR_SLIPS, 0)
    script.read(write + 4, CPR_SLIPS)
    script.level(segment + 20, cpr_slip_count=count - 2)
    script.read(segment + 24, CPR_SLIPS)

    rows, reads = run(harness, script, tmp_path, "slips")
    expected = slips_reference(script, reads)
    assert len(expected) == len(reads) == 18
    for clock, step in same_clock:
        assert reads[clock] == step, "read at %d: %d, the correction in the write's clock " \
            "was lost or counted twice (expected %d)" % (clock, reads[clock], step)
    bad = {clock: (reads[clock], expected[clock]) for clock in reads
           if reads[clock] != expected[clock]}
    assert not bad, "reads (clock: read, expected) %s" % bad
    print("CPR_SLIPS reads %s" % [reads[clock] for clock in sorted(reads)])


# ==========================================================================
# Mode-change write against a loss of lock
# ==========================================================================
LOCK_BY = 200
WRITE_AT = 260

# R2 / 1.32 at the reset R2 of 16,384, inside the CMA power band, so that an
# attempt in DP-16QAM after the mode change does not fail at the CMA dwell
OUT_POWER = 12412


def lock_script():
    """Every lock input high, short dwells and a stamp every 16 clocks, so
    that the sequencer runs from IDLE to LOCKED with CD_FIXED in DP-QPSK."""
    script = Script(WRITE_AT + 60)
    script.level(0, cdc_swap_ack=1, tr_lock=1, fsync_found=1, fsync_lock=1,
                 foe_coarse_done=1, foe_lock=1, cpr_lock=1, eqa_out_power=OUT_POWER)
    for clock in range(0, script.clocks, 16):
        script.pulse(clock, fsync_ts_valid=1)
    script.write(4, TIMEOUT0, 8)
    script.write(6, TIMEOUT4, 8)
    script.write(8, TIMEOUT11, 8)
    script.write(12, CTRL, RUN | CD_FIXED)
    return script


@pytest.mark.parametrize("cause", ["tr", "sing", "los"])
def test_mode_change_meets_loss_of_lock(harness, tmp_path, cause):
    """In LOCKED, a write that sets MOD16 meets a loss of lock (timing lock
    low, a singular firing or loss of signal). The mode change takes effect
    in the clock after the write, and the loss is placed from two clocks
    before that clock to two clocks after it. A loss before it is a loss of
    lock. A loss in that clock or later must set no LOCK_LOST, add no retry
    and load no cause, because the mode change wins and then the sequencer
    is in FLUSH. ctl_llr_en must fall in the clock of whichever comes first,
    and the FLUSH entered by the winner pulses ctl_eq_init in its first
    clock."""
    problems = []
    effect = WRITE_AT + 1
    for offset in (-2, -1, 0, 1, 2):
        script = lock_script()
        loss = effect + offset
        if cause == "tr":
            script.level(loss, tr_lock=0)
        elif cause == "sing":
            script.pulse(loss, eqa_singular=1)
        else:
            script.level(loss, fe_los=1)
            script.level(loss + 4, fe_los=0)
        script.write(WRITE_AT, CTRL, RUN | CD_FIXED | MOD16)
        irq_read = script.read(WRITE_AT + 12, IRQ_STATUS)
        retry_read = script.read(WRITE_AT + 14, RETRY_COUNT)
        status_read = script.read(WRITE_AT + 16, STATUS)
        rows, reads = run(harness, script, tmp_path, "mode_%s_%d" % (cause, offset))

        first = min(loss, effect)
        label = "%s at %+d" % (cause, offset)
        if high_clocks(rows, "ctl_llr_en", LOCK_BY, first - 1) != list(range(LOCK_BY, first)):
            problems.append("%s: not LOCKED from clock %d to the first event" % (label, LOCK_BY))
            continue
        if high_clocks(rows, "ctl_llr_en", first, script.clocks - 1):
            problems.append("%s: ctl_llr_en high at or after clock %d" % (label, first))
        lost = offset < 0
        flush = first + 1
        if high_clocks(rows, "ctl_eq_init", first - 2, flush) != [flush]:
            problems.append("%s: ctl_eq_init at %s, FLUSH expected from %d" % (
                label, high_clocks(rows, "ctl_eq_init", first - 2, flush), flush))
        lock_lost = bool(reads[irq_read] & LOCK_LOST)
        retries = reads[retry_read]
        causes = (reads[status_read] >> CAUSE_LSB) & 0x7F
        want_causes = (1 << CAUSE[cause]) if lost else 0
        if lock_lost != lost or retries != int(lost) or causes != want_causes:
            problems.append("%s: LOCK_LOST %d, RETRY_COUNT %d, CAUSE 0x%02x, expected "
                            "%d, %d, 0x%02x" % (label, lock_lost, retries, causes, lost,
                                                int(lost), want_causes))
    assert not problems, problems


# ==========================================================================
# Miss of the stamp training against MISS_LIMIT
# ==========================================================================
LOL_OTHERS = (64 << 8) | (16 << 16) | (1 << 24)


@pytest.mark.parametrize("limit,final,lost", [(2, 2, True), (3, 2, False), (255, 255, True)])
def test_stamp_training_miss_counts(harness, tmp_path, limit, final, lost):
    """In FRAME_LOCK fsync_lock rises, and the training whose stamp then
    enters LOCKED fails its search check before the stamp, so
    fsync_miss_count reads 1 in the first clock of LOCKED. That miss counts
    against MISS_LIMIT, so a later rise of fsync_miss_count to the limit
    loses lock with CAUSE MISS in the clock after it, and a limit one above
    it does not. At a limit of 255 the count must reach it."""
    script = Script(300)
    script.level(0, cdc_swap_ack=1, tr_lock=1, fsync_found=1, foe_coarse_done=1, foe_lock=1,
                 cpr_lock=1, eqa_out_power=OUT_POWER)
    script.write(4, TIMEOUT0, 8)
    script.write(6, TIMEOUT4, 8)
    script.write(8, TIMEOUT11, 8)
    script.write(12, CTRL, RUN | CD_FIXED)
    script.write(16, LOL_CFG, limit | LOL_OTHERS)
    frame_read = script.read(180, STATUS)
    script.level(190, fsync_lock=1)
    script.level(195, fsync_miss_count=1)
    stamp = 202
    script.pulse(stamp, fsync_ts_valid=1)
    locked_read = script.read(220, STATUS)
    rise = 240
    script.level(rise, fsync_miss_count=final)
    status_read = script.read(260, STATUS)
    rows, reads = run(harness, script, tmp_path, "stamp_miss_%d" % limit)

    assert reads[frame_read] & 0xF == STATE_FRAME_LOCK, "state %d before the lock" % (
        reads[frame_read] & 0xF)
    assert reads[locked_read] & 0xF == STATE_LOCKED, "state %d after the stamp" % (
        reads[locked_read] & 0xF)
    enabled = high_clocks(rows, "ctl_llr_en", stamp, script.clocks - 1)
    assert enabled[:1] == [stamp + 1], "LOCKED not entered at the stamp"
    causes = (reads[status_read] >> CAUSE_LSB) & 0x7F
    if lost:
        assert enabled == list(range(stamp + 1, rise + 1)), \
            "ctl_llr_en high at %s, expected to fall at %d" % (enabled[-3:], rise + 1)
        assert causes == 1 << CAUSE["miss"], "CAUSE 0x%02x" % causes
    else:
        assert enabled == list(range(stamp + 1, script.clocks)), "lock lost at limit %d" % limit
        assert causes == 0, "CAUSE 0x%02x" % causes
    print("MISS_LIMIT %d, fsync_miss_count 1 at LOCKED then %d: ctl_llr_en until %d, "
          "CAUSE 0x%02x" % (limit, final, enabled[-1], causes))


# ==========================================================================
# EQ_CFG.INIT write against the reload of FLUSH
# ==========================================================================
def test_init_write_meets_flush(harness, tmp_path):
    """With the sequencer waiting in TIMING, a one-clock loss of signal
    sends it to FLUSH, whose first clock pulses ctl_eq_init, and a write
    that sets EQ_CFG.INIT pulses it in the clock after the write. The write
    is placed so that its pulse falls six, two and one clocks before the
    FLUSH pulse, on it and one, two and six clocks after it. Each request
    must give its pulse, as one pulse when they coincide, with no other
    pulse near them, and the sequencer must go on in FLUSH."""
    offsets = (-6, -2, -1, 0, 1, 2, 6)
    script = Script(120 + 100 * len(offsets))
    script.level(0, cdc_swap_ack=1)
    script.write(4, TIMEOUT0, 8)
    script.write(8, CTRL, RUN | CD_FIXED)
    cases = []
    base = 60
    for offset in offsets:
        script.write(base, EQ_CFG, 0x007)
        timing_read = script.read(base + 30, STATUS)
        los = base + 50
        script.pulse(los, fe_los=1)
        init_write = script.write(los + offset, EQ_CFG, 0x007 | EQ_INIT)
        flush_read = script.read(los + 4, STATUS)
        cfg_read = script.read(los + 16, EQ_CFG)
        cases.append((offset, los, init_write, timing_read, flush_read, cfg_read))
        base += 100

    rows, reads = run(harness, script, tmp_path, "init_flush")
    problems = []
    for offset, los, init_write, timing_read, flush_read, cfg_read in cases:
        label = "INIT pulse %+d from FLUSH" % offset
        if reads[timing_read] & 0xF != STATE_TIMING:
            problems.append("%s: state %d before the loss of signal, TIMING expected" % (
                label, reads[timing_read] & 0xF))
            continue
        expected = sorted({los + 1, init_write + 1})
        seen = high_clocks(rows, "ctl_eq_init", los - 10, los + 10)
        if seen != expected:
            problems.append("%s: ctl_eq_init at %s, expected %s" % (label, seen, expected))
        if reads[flush_read] & 0xF != STATE_FLUSH:
            problems.append("%s: state %d after the meeting, FLUSH expected" % (
                label, reads[flush_read] & 0xF))
        if reads[cfg_read] != 0x007 | EQ_INIT:
            problems.append("%s: EQ_CFG reads 0x%x" % (label, reads[cfg_read]))
    assert not problems, problems


# ==========================================================================
# Datapath soft reset during a snapshot capture
# ==========================================================================
def pack_samples(values):
    """Complex 10-bit samples to a {Q, I} bus as hex, element 0 lowest."""
    word = 0
    for index, value in enumerate(values):
        word |= (int(value.real) & 0x3FF) << (20 * index)
        word |= (int(value.imag) & 0x3FF) << (20 * index + 10)
    return word


def entry(x, y):
    """{Y.Q, Y.I, X.Q, X.I}, each the eight most significant bits."""
    return sum((((int(part) & 0x3FF) >> 2) << (8 * k))
               for k, part in enumerate((x.real, x.imag, y.real, y.imag)))


def test_soft_reset_during_capture(harness, tmp_path):
    """A capture of the fe stream (TRIG 0, DECIM 0, lane 5) is running when
    software sets CTRL.DP_RESET, the datapath reset follows and the fe
    stream stops, and software clears the bit again. The capture must stay
    BUSY through the reset and go on when the stream resumes, so that the
    1,024 entries hold, in order, the element of every valid word presented
    while BUSY was set, with no gap and no entry written during the reset.
    DONE and IRQ_STATUS.SNAP_DONE must be set at its end."""
    rng = np.random.default_rng(61)
    lane = 5
    start = 10
    reset_write = 500
    release = reset_write + 80
    clear_write = reset_write + 70
    script = Script(4700)
    script.write(start, SNAP_CTRL, 1 | (0 << 1) | (lane << 4))

    # Valid words on most clocks, with gaps, and none around the reset
    quiet = range(reset_write + 5, release + 10)
    valid_clocks = [k for k in range(start - 4, 1500) if k % 5 != 3 and k not in quiet]
    words = {}
    for clock in valid_clocks:
        parts = rng.integers(-512, 512, (2, 2, 2 * P))
        x = parts[0, 0] + 1j * parts[0, 1]
        y = parts[1, 0] + 1j * parts[1, 1]
        words[clock] = (x[lane], y[lane])
        script.pulse(clock, fe_valid=1, fe_x=pack_samples(x), fe_y=pack_samples(y))

    # The harness stands in for the receiver's loop from ctl_dp_reset to dp_rst_n
    script.write(reset_write, CTRL, DP_RESET)
    script.level(reset_write + 20, dp_rst_n=0)
    busy_read = script.read(reset_write + 40, SNAP_STATUS)
    status_read = script.read(reset_write + 42, STATUS)
    script.write(clear_write, CTRL, 0)
    script.level(release, dp_rst_n=1)
    busy_after = script.read(release + 30, SNAP_STATUS)

    done_read = script.read(1520, SNAP_STATUS)
    irq_read = script.read(1522, IRQ_STATUS)
    entry_reads = [script.read_window(1530 + 3 * n, SNAP_BASE + 4 * n) for n in range(1024)]

    rows, reads = run(harness, script, tmp_path, "snap_dp_reset")
    captured = [clock for clock in valid_clocks if clock > start][:1024]
    assert len(captured) == 1024 and captured[-1] < 1500
    assert captured[0] < reset_write < captured[-1], "the reset is not inside the capture"
    print("capture from clock %d to %d, %d entries before the reset" % (
        captured[0], captured[-1], sum(1 for clock in captured if clock < reset_write)))

    assert reads[busy_read] & 0x3 == 0x1, "SNAP_STATUS 0x%x during the reset" % reads[busy_read]
    assert (reads[status_read] >> 13) & 1, "STATUS.DP_RESET low while dp_rst_n is low"
    assert reads[busy_after] & 0x3 == 0x1, "SNAP_STATUS 0x%x after the release" % (
        reads[busy_after])
    assert reads[done_read] & 0x3 == 0x2, "SNAP_STATUS 0x%x after the capture" % reads[done_read]
    assert reads[irq_read] & SNAP_DONE, "IRQ_STATUS.SNAP_DONE not set"
    bad = [(n, "%08x" % reads[clock], "%08x" % entry(*words[captured[n]]))
           for n, clock in enumerate(entry_reads) if reads[clock] != entry(*words[captured[n]])]
    assert not bad, "%d entries differ, first (entry, read, expected) %s" % (len(bad), bad[:4])


# ==========================================================================
# FRAME_SRCH against fsync_lagged
# ==========================================================================
def search_script(lagged_until):
    """Every lock input high and short dwells, as lock_script, with a
    FRAME_SRCH timeout of 120 clocks. fsync_lagged is high from clock 0 up
    to lagged_until (never low when None)."""
    script = Script(260)
    script.level(0, cdc_swap_ack=1, tr_lock=1, fsync_found=1, fsync_lock=1,
                 foe_coarse_done=1, foe_lock=1, cpr_lock=1, eqa_out_power=OUT_POWER)
    if lagged_until != 0:
        script.level(0, fsync_lagged=1)
    if lagged_until:
        script.level(lagged_until, fsync_lagged=0)
    for clock in range(0, script.clocks, 16):
        script.pulse(clock, fsync_ts_valid=1)
    script.write(4, TIMEOUT0, 8)
    script.write(6, TIMEOUT4, 8)
    script.write(8, TIMEOUT5, 120)
    script.write(10, TIMEOUT11, 8)
    script.write(12, CTRL, RUN | CD_FIXED)
    return script


@pytest.mark.parametrize("released_at", [110, None])
def test_frame_search_holds_while_lagged(harness, tmp_path, released_at):
    """fsync_found is high from the start, and fsync_lagged is high from the
    start and falls at clock 110 or never. FRAME_SRCH must not leave for
    COARSE while it is high, and without the release the attempt fails at
    T5 with FRAME_SRCH as the failed state."""
    script = search_script(released_at)
    search_read = script.read(100, STATUS)
    held_read = script.read(110, STATUS)
    later_read = script.read(150, STATUS)
    end_read = script.read(240, STATUS)
    rows, reads = run(harness, script, tmp_path, "lagged_%s" % released_at)

    state = {name: reads[read] & 0xF for name, read in
             (("search", search_read), ("held", held_read), ("later", later_read),
              ("end", end_read))}
    print("fsync_lagged released at %s: states %s" % (released_at, state))
    assert state["search"] == STATE_FRAME_SRCH, "state %d with fsync_lagged high" % state["search"]
    assert state["held"] == STATE_FRAME_SRCH, "state %d with fsync_lagged high" % state["held"]
    if released_at is None:
        assert state["later"] == STATE_FRAME_SRCH, "left FRAME_SRCH with fsync_lagged high"
        fail_state = (reads[end_read] >> 16) & 0xF
        assert fail_state == STATE_FRAME_SRCH, "FAIL_STATE %d" % fail_state
        assert not high_clocks(rows, "ctl_llr_en", 0, script.clocks - 1)
    else:
        assert state["later"] >= STATE_FRAME_LOCK, "state %d after the release" % state["later"]


def test_frame_search_leaves_at_once_without_lag(harness, tmp_path):
    """fsync_found is high and fsync_lagged low from the start, so the
    condition holds in the first clock of FRAME_SRCH and the next clock is
    in COARSE. STATUS is read at every clock from 16 to 99, the even clocks
    in one run and the odd ones in a second run with the same inputs."""
    trace = {}
    for parity in (0, 1):
        script = search_script(0)
        reads_at = [script.read(clock, STATUS) for clock in range(16 + parity, 100, 2)]
        rows, reads = run(harness, script, tmp_path, "unlagged_%d" % parity)
        trace.update({clock: reads[clock] & 0xF for clock in reads_at})
    states = [trace[clock] for clock in sorted(trace)]
    print("states from clock 16: %s" % states)
    search = [clock for clock in sorted(trace) if trace[clock] == STATE_FRAME_SRCH]
    assert len(search) == 1, "FRAME_SRCH at clocks %s" % search
    assert trace[search[0] - 1] == STATE_CMA, "state %d before FRAME_SRCH" % trace[search[0] - 1]
    assert trace[search[0] + 1] == STATE_COARSE, "state %d after FRAME_SRCH" % (
        trace[search[0] + 1])


# ==========================================================================
# Decision-error test at the end of DD
# ==========================================================================
# At the 16QAM level of 35 the limit 141 * L^2 / 256 lies between 674 and 675
DD_PASS        = 674
DD_FAIL        = 675
DD_DWELL       = 8


def dd_script(mod16, power_x, power_y):
    """Every lock input high and short dwells, with both decision-error
    powers held at the given levels."""
    script = Script(200)
    script.level(0, cdc_swap_ack=1, tr_lock=1, fsync_found=1, fsync_lock=1,
                 foe_coarse_done=1, foe_lock=1, cpr_lock=1, eqa_out_power=OUT_POWER,
                 cpr_err_power_x=power_x, cpr_err_power_y=power_y)
    for clock in range(0, script.clocks, 16):
        script.pulse(clock, fsync_ts_valid=1)
    script.write(4, TIMEOUT0, 8)
    script.write(6, TIMEOUT4, 8)
    script.write(8, TIMEOUT8, 8)
    script.write(10, TIMEOUT11, DD_DWELL)
    script.write(12, CTRL, RUN | CD_FIXED | (MOD16 if mod16 else 0))
    return script


def state_trace(script_of, name, tmp_path, first=16, last=120):
    """STATUS at every clock from first to last, from two runs of the same
    inputs that read the even and the odd clocks."""
    trace = {}
    for parity in (0, 1):
        script = script_of()
        reads_at = [script.read(clock, STATUS) for clock in range(first + parity, last, 2)]
        _, reads = run(script.harness, script, tmp_path, "%s_%d" % (name, parity))
        trace.update({clock: reads[clock] for clock in reads_at})
    return trace


@pytest.mark.parametrize("mod16,power_x,power_y,passes", [
    pytest.param(True, DD_PASS, DD_PASS, True, id="qam16_at_limit"),
    pytest.param(True, DD_FAIL, 0, False, id="qam16_x_over"),
    pytest.param(True, 0, DD_FAIL, False, id="qam16_y_over"),
    pytest.param(False, 65535, 65535, True, id="qpsk_no_test")])
def test_dd_exit_test(harness, tmp_path, mod16, power_x, power_y, passes):
    """At the DD timeout the sequencer goes to FRAME_LOCK when both
    decision-error powers are within 141/256 of L^2 (L = 35 with MOD16 and
    DD_LEVEL at 0) and to FAIL with DD as the failed state otherwise. A
    DP-QPSK attempt takes no test. DD must last T11 + 1 clocks."""
    def script_of():
        script = dd_script(mod16, power_x, power_y)
        script.harness = harness
        return script

    trace = state_trace(script_of, "dd_%d_%d_%d" % (mod16, power_x, power_y), tmp_path)
    states = {clock: value & 0xF for clock, value in trace.items()}
    dd = [clock for clock in sorted(states) if states[clock] == STATE_DD]
    assert dd, "DD never entered: %s" % [states[c] for c in sorted(states)]
    first = dd[0]
    dwell = [clock for clock in dd if clock <= first + DD_DWELL + 1]
    print("DD from clock %d, then %s" % (first, [states[c] for c in
                                                range(dwell[-1] + 1, dwell[-1] + 4)]))
    assert dwell == list(range(first, first + DD_DWELL + 1)), "DD at clocks %s" % dd
    after = states[first + DD_DWELL + 1]
    if passes:
        assert after == STATE_FRAME_LOCK, "state %d after DD" % after
    else:
        assert after == STATE_FAIL, "state %d after DD" % after
        fail_state = (trace[first + DD_DWELL + 4] >> 16) & 0xF
        assert fail_state == STATE_DD, "FAIL_STATE %d" % fail_state


@pytest.mark.parametrize("offset,passes", [(-2, True), (-1, False), (0, True)])
def test_dd_exit_test_takes_the_clock_before_the_timeout(harness, tmp_path, offset, passes):
    """With MOD16 set the X power is over the limit for one clock only, at
    the clock before the clock of the DD timeout (offset -1), at the one
    before that or at the timeout itself. Only the clock before the timeout
    decides."""
    def base():
        script = dd_script(True, DD_PASS, DD_PASS)
        script.harness = harness
        return script

    states = {clock: value & 0xF for clock, value in
              state_trace(base, "dd_base_%d" % (offset + 2), tmp_path).items()}
    dd = [clock for clock in sorted(states) if states[clock] == STATE_DD]
    assert dd, "DD never entered"
    timeout = dd[0] + DD_DWELL

    def script_of():
        script = base()
        script.level(timeout + offset, cpr_err_power_x=DD_FAIL)
        script.level(timeout + offset + 1, cpr_err_power_x=DD_PASS)
        return script

    after = state_trace(script_of, "dd_pulse_%d" % (offset + 2), tmp_path,
                        timeout - 2, timeout + 4)[timeout + 1] & 0xF
    print("X over the limit at clock %d, DD timeout at %d: state %d after DD" % (
        timeout + offset, timeout, after))
    assert after == (STATE_FRAME_LOCK if passes else STATE_FAIL), "state %d" % after
