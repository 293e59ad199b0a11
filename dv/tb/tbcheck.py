# ============================================================================
# tbcheck.py : stimulus setup and output analysis for top-level tests
# ============================================================================
import dataclasses
import json
import math
import os
import re

import numpy as np
from scipy.signal import correlate

import emu
import tbrun
from dtmodel.check import STAGES, check_stages
from dtmodel.pack import unpack_cpx
from dtmodel.params import Params
from dtmodel.record import read_stream

REGS_FILE = os.path.join(tbrun.ROOT, "rtl", "include", "dt_regs.vh")


def read_registers():
    """Register offsets and field positions of the register include file."""
    values = {}
    with open(REGS_FILE) as handle:
        text = handle.read()
    for name, width, base, digits in re.findall(
            r"localparam\s+\[\d+:0\]\s+(DT_\w+)\s*=\s*(\d+)'([hd])([0-9A-Fa-f_]+)", text):
        values[name] = int(digits.replace("_", ""), 16 if base == "h" else 10)
    for name, number in re.findall(r"localparam\s+integer\s+(DT_\w+)\s*=\s*(\d+)\s*;", text):
        values[name] = int(number)
    return values


REG = read_registers()


# ---- Frame arithmetic --------------------------------------------------------

@dataclasses.dataclass
class Sizes:
    P: int
    frame_len: int = 8192
    train_len: int = 64
    pilot_gap: int = 32

    @property
    def n_word(self):
        return self.frame_len // self.P

    @property
    def cnt_w(self):
        return int(math.log2(self.P)) + 1

    @property
    def tuser_w(self):
        return 3 + self.cnt_w + 48

    @property
    def tdata_w(self):
        return 2 * self.P * 4 * 5

    def payload_counts(self):
        """Payload symbols of each word of a superframe that produces a beat."""
        layout = emu.FrameLayout(self.frame_len, self.train_len, self.pilot_gap)
        counts = layout.word_counts(self.P)
        return counts[counts > 0]

    def args(self):
        return (self.P, self.frame_len, self.train_len, self.pilot_gap)


# ---- Stimulus ------------------------------------------------------------------

# Emulator samples ahead of the first ADC sample, for the interpolator and skew
FIELD_GUARD = 64.0


def make_stimulus(run_dir, sizes, config, n_clocks, seed, start_symbol=None, phase=0.0, **adc):
    """Emulator field for n_clocks of ADC words and the ADC model settings.

    phase is the first ADC sampling instant in emulator samples after the guard.
    """
    field_dir = os.path.join(run_dir, "field")
    n_symbols = int(n_clocks * sizes.P * 1.01) + 4 * sizes.P + 256
    info = emu.generate(field_dir, config, n_symbols, seed, sizes.frame_len, sizes.train_len,
                        sizes.pilot_gap, start_symbol=start_symbol)
    settings = {"start_time": FIELD_GUARD + phase, "scale": 40.0, "seed": seed}
    settings.update(adc)
    config_path = os.path.join(run_dir, "adc.cfg")
    tbrun.write_adc_config(config_path, field_dir, os.path.join(run_dir, "truth.txt"),
                           **settings)
    return info, config_path


def read_truth(run_dir):
    """Receive-grid sample position of every training arrival, by superframe."""
    truth = {}
    with open(os.path.join(run_dir, "truth.txt")) as handle:
        for line in handle:
            frame, position = line.split()
            truth[int(frame)] = float(position)
    return truth


# DD dwell, TIMEOUT11 at reset
DD_DWELL_RESET = 0x200


# ---- Script lines --------------------------------------------------------------

def write(name, value, strb=0xF, error=0):
    return "write %03x %08x %x %d" % (REG["DT_REG_" + name], value & 0xFFFFFFFF, strb, error)


def read(name_or_addr, value, mask=0xFFFFFFFF, error=0):
    addr = REG["DT_REG_" + name_or_addr] if isinstance(name_or_addr, str) else name_or_addr
    return "read %03x %08x %08x %d" % (addr, value & 0xFFFFFFFF, mask, error)


def log(name):
    return "log %03x %s" % (REG["DT_REG_" + name], name)


def poll(name, mask, value, limit):
    return "poll %03x %08x %08x %d" % (REG["DT_REG_" + name], mask, value, limit)


def ctrl(run=True, mod16=False, cd_fixed=True, tr_loop=False, dp_reset=False):
    return ((run << REG["DT_CTRL_RUN"]) | (dp_reset << REG["DT_CTRL_DP_RESET"])
            | (mod16 << REG["DT_CTRL_MOD16"]) | (cd_fixed << REG["DT_CTRL_CD_FIXED"])
            | (tr_loop << REG["DT_CTRL_TR_LOOP"]))


FRAME_LOCK_BIT = 1 << REG["DT_STAT_FRAME_LOCK"]

# At P = 16 a band edge holds 12 bins, and the tone-matrix metric of a clean
# signal peaks less than twice above the mean of the coarse metrics, so the
# scans of that size lower the flat ratio from its reset value of 32/16. The
# model puts noise alone at 17 to 19/16 and a clean signal at Es/N0 9 to
# 12 dB at 20 to 27/16 of the mean.
SCAN_FLAT_RATIO = {16: 20}
SCAN_BLOCKS = 6


def scan_setup(P):
    """CDE_CFG lines for a scan at size P, none where the reset value holds."""
    if P not in SCAN_FLAT_RATIO:
        return []
    return [write("CDE_CFG", (SCAN_FLAT_RATIO[P] << 8) | SCAN_BLOCKS)]


def acquisition_script(cd_ps_nm=None, mod16=False, synth_latency=4, lock_limit=60000,
                       los_threshold=None, eq_mu=6, tr_loop=False, setup=(), P=16):
    """Configure, start the sequencer and wait for frame lock. Without a CD
    the sequencer scans with the flat ratio of size P."""
    # The CMA step's reset value suits the product size. A block of P = 16
    # symbols sums a quarter of the gradient terms, so it takes a step one
    # binade larger to converge within the acquisition budget.
    lines = [write("TR_CFG", 0x0084 | (synth_latency << 8)), write("EQ_CFG", eq_mu)]
    if los_threshold is not None:
        lines.append(write("FE_LOS", los_threshold))
    if cd_ps_nm is not None:
        lines.append(write("CD_SET", int(round(cd_ps_nm)) & 0xFFFF))
    else:
        lines += scan_setup(P)
    lines += list(setup)
    lines.append(write("CTRL", ctrl(mod16=mod16, cd_fixed=cd_ps_nm is not None,
                                    tr_loop=tr_loop)))
    lines.append(poll("STATUS", FRAME_LOCK_BIT, FRAME_LOCK_BIT, lock_limit))
    lines.append("mark locked")
    return lines


def switch_stimulus(run_dir, sizes, config, n_clocks, seed, start_symbol=None, cycle=None):
    """A second field of the same symbols, noise and oscillator through another
    channel, taken by the ADC model at the end of a loss of signal or at a
    fixed cycle. The seed and start symbol must be those of the first field."""
    field_dir = os.path.join(run_dir, "field_switch")
    n_symbols = int(n_clocks * sizes.P * 1.01) + 4 * sizes.P + 256
    emu.generate(field_dir, config, n_symbols, seed, sizes.frame_len, sizes.train_len,
                 sizes.pilot_gap, start_symbol=start_symbol)
    with open(os.path.join(run_dir, "adc.cfg"), "a") as handle:
        handle.write("field_switch %s\n" % os.path.join(os.path.abspath(field_dir), "field.bin"))
        if cycle is not None:
            handle.write("field_switch_cycle %d\n" % cycle)


def ppm_steps(steps):
    """ADC model setting for clock-offset steps [(cycle, ppm), ...]."""
    return ",".join("%d:%g" % (cycle, ppm) for cycle, ppm in steps)


# ---- Sampling instants -----------------------------------------------------------

def read_synth(rec_dir):
    """synth_freq per clock as signed values, from the synth record."""
    cycles, words = [], []
    with open(os.path.join(rec_dir, "synth.rec")) as handle:
        for line in handle:
            cycle, value = line.split()
            word = int(value, 16)
            cycles.append(int(cycle))
            words.append(word - (1 << 24) if word >> 23 else word)
    synth = np.zeros(max(cycles) + 1, dtype=np.int64)
    synth[np.array(cycles)] = words
    return synth


def sampling_times(rec_dir, sizes, start_time, latency, ppm=0.0, steps=(), oversample=8):
    """Field time of the first sample of every ADC word and the sample step.

    This repeats the ADC model's clock: the word sampled at cycle w is spaced
    by the synth_freq of cycle w - 1 - latency and the clock offset at w.
    """
    synth = read_synth(rec_dir)
    count = synth.size + 1
    words = np.arange(count)
    applied = np.where(words - 1 - latency >= 0, synth[np.clip(words - 1 - latency, 0, None)], 0)
    offset = np.full(count, float(ppm))
    for cycle, value in steps:
        offset[words >= cycle] = value
    rate = 1.0 + offset * 1e-6 + applied * 2.0 ** -32
    step = 0.5 * oversample / rate
    times = np.zeros(count)
    times[1:] = start_time + np.concatenate([[0.0], np.cumsum(2 * sizes.P * step[1:-1])])
    return times, step


def symbol_phase(times, step, oversample=8):
    """Receive-sample offset of the nearest transmit symbol from each word's first
    sample, in 1/1024 symbol, wrapped to [-512, 512)."""
    nearest = np.round(times / oversample) * oversample
    return wrap_symbol(512.0 * (nearest - times) / step)


def wrap_symbol(value):
    return (np.asarray(value, dtype=float) + 512.0) % 1024.0 - 512.0


# ---- Sequencer trace ---------------------------------------------------------------

SEQ_STATES = {REG[name]: name[len("DT_SEQ_"):] for name in REG if name.startswith("DT_SEQ_")}


def trace(name, mask, value, limit):
    return "trace %03x %08x %08x %d" % (REG["DT_REG_" + name], mask, value, limit)


def watch(name, limit):
    return "watch %03x %d" % (REG["DT_REG_" + name], limit)


def state_dwell(result, start, end=None):
    """Clocks spent in each sequencer state, from a trace of STATUS.

    Each state is charged from the read that first showed it to the read that
    showed the next one, so every figure is exact to the read period.
    """
    samples = [(cycle, int(fields[1], 16) & 0xF) for cycle, fields in result.entries("trace")
               if int(fields[0], 16) == REG["DT_REG_STATUS"] and cycle >= start]
    if end is not None:
        samples = [sample for sample in samples if sample[0] <= end]
    changes = [sample for index, sample in enumerate(samples)
               if index == 0 or sample[1] != samples[index - 1][1]]
    dwell = []
    for (cycle, state), following in zip(changes, changes[1:] + [None]):
        finish = following[0] if following else cycle
        dwell.append((SEQ_STATES.get(state, str(state)), cycle, finish - cycle))
    return dwell


# ---- Output stream -------------------------------------------------------------

@dataclasses.dataclass
class Beat:
    cycle: int
    tdata: str
    tuser: int
    tlast: int
    tready: int


def read_axis(rec_dir):
    beats = []
    with open(os.path.join(rec_dir, "axis.rec")) as handle:
        for line in handle:
            cycle, tdata, tuser, tlast, tready = line.split()
            beats.append(Beat(int(cycle), tdata, int(tuser, 16), int(tlast, 16),
                              int(tready, 16)))
    return beats


def tuser_fields(tuser, sizes):
    sof = tuser & 1
    abort = (tuser >> 1) & 1
    count = (tuser >> 2) & ((1 << sizes.cnt_w) - 1)
    stamp = (tuser >> (2 + sizes.cnt_w)) & ((1 << 48) - 1)
    return sof, abort, count, stamp


def tuser_stamped(tuser, sizes):
    """TS_VALID: the marker carries the timestamp of its own training."""
    return (tuser >> (2 + sizes.cnt_w + 48)) & 1


def beat_llrs(beats, sizes):
    """Signed LLRs as an array (beats, pol, slot, bit)."""
    width = sizes.tdata_w
    digits = (width + 3) // 4
    raw = "".join(beat.tdata.rjust(digits + (digits & 1), "0") for beat in beats)
    data = np.frombuffer(bytes.fromhex(raw), dtype=np.uint8).reshape(len(beats), -1)[:, ::-1]
    bits = np.unpackbits(data, axis=1, bitorder="little")[:, :width]
    fields = bits.reshape(len(beats), -1, 5).astype(np.int64)
    values = fields @ (1 << np.arange(5))
    values = np.where(values >= 16, values - 32, values)
    return values.reshape(len(beats), 2, sizes.P, 4)


@dataclasses.dataclass
class Superframe:
    sof_cycle: int
    stamp: int
    beats: list
    complete: bool
    stamped: int = 1


def superframes(beats, sizes):
    """Group beats into superframes; aborted or unfinished ones are incomplete."""
    frames = []
    current = None
    for beat in beats:
        sof, abort, _, stamp = tuser_fields(beat.tuser, sizes)
        if abort:
            if current is not None:
                frames.append(current)
            current = None
            continue
        if sof:
            if current is not None:
                frames.append(current)
            current = Superframe(beat.cycle, stamp, [], False, tuser_stamped(beat.tuser, sizes))
        if current is None:
            continue
        current.beats.append(beat)
        if beat.tlast:
            current.complete = True
            frames.append(current)
            current = None
    if current is not None:
        frames.append(current)
    return frames


def frame_bits(frame, sizes, mod16):
    """Hard decisions of one superframe, (pol, bits), in transmit order."""
    llrs = beat_llrs(frame.beats, sizes)
    per_symbol = 4 if mod16 else 2
    out = [[], []]
    for index, beat in enumerate(frame.beats):
        count = tuser_fields(beat.tuser, sizes)[2]
        for pol in range(2):
            out[pol].append((llrs[index, pol, :count, :per_symbol] < 0).reshape(-1))
    return [np.concatenate(bits).astype(np.uint8) for bits in out]


def unused_llrs_zero(frame, sizes, mod16):
    """Slots past the count, and bits 2 and 3 in QPSK, must carry zeros."""
    llrs = beat_llrs(frame.beats, sizes)
    for index, beat in enumerate(frame.beats):
        count = tuser_fields(beat.tuser, sizes)[2]
        if np.any(llrs[index, :, count:, :]):
            return False
        if not mod16 and np.any(llrs[index, :, :, 2:]):
            return False
    return True


@dataclasses.dataclass
class BerResult:
    errors: int
    bits: int
    frames: list

    @property
    def ber(self):
        return self.errors / self.bits if self.bits else float("nan")


def measure_ber(frames, info, sizes, mod16, first_cycle=0):
    """Bit errors of complete superframes against the emulator's payload.

    The transmit superframe of each received one is the one whose payload
    matches the first 256 bits of both polarizations best, so a lost
    superframe cannot shift the count.
    """
    errors = 0
    total = 0
    matched = []
    for frame in frames:
        if not frame.complete or frame.sof_cycle < first_cycle:
            continue
        received = frame_bits(frame, sizes, mod16)
        head = min(256, received[0].size)
        scores = [sum(np.count_nonzero(info.bits[k, pol, :head] != received[pol][:head])
                      for pol in range(2)) for k in range(info.bits.shape[0])]
        best = int(np.argmin(scores))
        frame_errors = 0
        for pol in range(2):
            sent = info.bits[best, pol]
            if received[pol].size != sent.size:
                raise AssertionError("superframe at cycle %d carries %d bits, expected %d"
                                     % (frame.sof_cycle, received[pol].size, sent.size))
            frame_errors += int(np.count_nonzero(received[pol] != sent))
        errors += frame_errors
        total += 2 * info.bits.shape[2]
        matched.append((frame.sof_cycle, best, frame_errors))
    return BerResult(errors, total, matched)


def time_base_offset(rec_dir, P):
    """Symbol-counter value minus P times the cycle, from the cfg record."""
    with open(os.path.join(rec_dir, "cfg.rec")) as handle:
        for line in handle:
            cycle, name, value = line.split()
            if name == "ctl_symtime" and int(value, 16) > 0:
                return int(value, 16) - P * int(cycle)
    raise AssertionError("cfg record holds no running ctl_symtime")


def timestamp_errors(frames, matched, truth, offset):
    """Marker timestamp minus the true arrival, in 1/64 symbol, for every
    superframe whose marker has TS_VALID set. A superframe without it carries
    no timestamp and gives no error, so a caller that needs a stamp on every
    superframe must compare the count.

    Receive-grid sample s sits at symbol time s/2 on the counter, so the true
    arrival is 64 * (position / 2 + offset).
    """
    errors = []
    for frame, (_, index, _) in zip(frames, matched):
        if not frame.stamped:
            continue
        expected = 64.0 * (truth[index] / 2.0 + offset)
        difference = (frame.stamp - expected + 2.0 ** 47) % 2.0 ** 48 - 2.0 ** 47
        errors.append(difference)
    return errors


def format_mismatches(mismatches, limit=8):
    lines = ["%(stage)s cycle %(cycle)s word %(word)s %(field)s expected %(expected)s "
             "actual %(actual)s" % item for item in mismatches[:limit]]
    return "\n".join(lines)


def model_mismatches(rec_dir, sizes, skip=()):
    stages = [stage for stage in STAGES if stage not in skip]
    return check_stages(rec_dir, *sizes.args(), stages=stages)


def locked_frames(result, sizes):
    """Clock of the first lock mark and the complete superframes from it on."""
    marks = [cycle for cycle, fields in result.entries("mark") if fields[0] == "locked"]
    if not marks or not os.path.isfile(os.path.join(result.rec_dir, "axis.rec")):
        raise AssertionError("no lock mark or records: " + result.summary())
    locked = marks[0]
    frames = [frame for frame in superframes(read_axis(result.rec_dir), sizes)
              if frame.complete and frame.sof_cycle >= locked]
    return locked, frames


# ---- Records ---------------------------------------------------------------------

def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def tag_fields(tag, params):
    """Valid, lane and index of a dt_fsync tag."""
    index = tag & ((1 << params.DT_WIDX_W) - 1)
    lane = (tag >> params.DT_TAG_LANE_LSB) & ((1 << params.DT_LANE_W) - 1)
    valid = (tag >> params.DT_TAG_VLD_BIT) & 1
    return valid, lane, index


def events(rec_dir, name):
    found = []
    with open(os.path.join(rec_dir, "events.rec")) as handle:
        for line in handle:
            fields = line.split()
            if fields[1] == name:
                found.append((int(fields[0]), fields[2:]))
    return found


def cfg_changes(rec_dir, name):
    changes = []
    with open(os.path.join(rec_dir, "cfg.rec")) as handle:
        for line in handle:
            cycle, key, value = line.split()
            if key == name:
                changes.append((int(cycle), int(value, 16)))
    return changes


def sent_symbols(info):
    with np.load(os.path.join(info.directory, "meta.npz")) as data:
        return data["symbols"].astype(complex)


def output_alignment(rec_dir, info, sizes, first_cycle, symbols=4096, last_cycle=None):
    """Sent polarization and transmit index of each mimo output.

    The words from first_cycle on are taken, or the last of them before
    last_cycle when it is given. The products of neighbouring symbols drop
    the carrier offset and phase, so each output is correlated with both sent
    polarizations, as sent and conjugated, at every shift. The lag is the Y
    output's transmit index less the X output's, in symbols.
    """
    params = Params(*sizes.args())
    mimo = read_stream(rec_dir, "mimo", params)
    count = symbols // sizes.P
    start = int(np.searchsorted(mimo.cycles, first_cycle))
    end = start + count
    if last_cycle is not None:
        end = int(np.searchsorted(mimo.cycles, last_cycle))
        start = max(start, end - count)
    sent = [values[1:] * np.conj(values[:-1]) for values in sent_symbols(info)]
    found = []
    for name in ("mimo_x", "mimo_y"):
        real, imag = unpack_cpx(mimo.fields[name], params.DT_SYM_W, sizes.P)
        words = (real + 1j * imag)[start:end].reshape(-1)
        received = words[1:] * np.conj(words[:-1])
        best = None
        for pol, reference in enumerate(sent):
            for conj in (False, True):
                score = np.abs(correlate(np.conj(reference) if conj else reference, received,
                                         mode="valid", method="fft"))
                shift = int(np.argmax(score))
                peak = float(score[shift] / (np.abs(received).sum() or 1.0))
                if best is None or peak > best["peak"]:
                    best = {"pol": pol, "conj": conj, "index": shift, "peak": peak}
        found.append(best)
    return {"outputs": found, "lag": found[1]["index"] - found[0]["index"]}


def step_at(changes, cycle, reset):
    """Value of a (cycle, value) change list at a cycle, reset before the first."""
    value = reset
    for at, new in changes:
        if at > cycle:
            break
        value = new
    return value


def dd_exit_replay(rec_dir, timeout=DD_DWELL_RESET):
    """Every DD state of a run with the outcome that the decision-error test
    of the Design Specification, dt_ctl section 4.12.3, gives it from the
    recorded cpr_err_power, against the recorded one, as dtmodel.ctl.dd_exits
    returns them, and the entries whose outcome differs."""
    from dtmodel.ctl import dd_exits
    powers = [(cycle, (int(fields[0], 16), int(fields[1], 16)))
              for cycle, fields in events(rec_dir, "cpr_err_power")]
    modes = cfg_changes(rec_dir, "ctl_eq_mode")
    quads = cfg_changes(rec_dir, "ctl_quad_en")
    mod16 = cfg_changes(rec_dir, "ctl_mod16")
    level = cfg_changes(rec_dir, "ctl_eq_dd_level")
    exits = dd_exits(modes, quads, lambda cycle: step_at(mod16, cycle, 0),
                     lambda cycle: step_at(powers, cycle, (65535, 65535)),
                     lambda cycle: step_at(level, cycle, 91), timeout)
    wrong = [entry for entry in exits if entry[1] is not None and entry[2] != entry[3]]
    return exits, wrong


def save_report(run_dir, report):
    with open(os.path.join(run_dir, "report.json"), "w") as handle:
        json.dump(report, handle, indent=1, default=float)
