# ============================================================================
# test_top_timing.py : timing loop, recentering and training timestamps
# ============================================================================
import dataclasses
import json
import os

import numpy as np
import pytest

import emu
import tbrun
from emu.channel import LIGHT_SPEED, WAVELENGTH
from tbcheck import (REG, Sizes, acquisition_script, ctrl, format_mismatches, log,
                     make_stimulus, measure_ber, poll, ppm_steps, read_axis, read_truth,
                     sampling_times, superframes, symbol_phase, time_base_offset,
                     timestamp_errors, wrap_symbol, write, FIELD_GUARD, FRAME_LOCK_BIT)
from dtmodel.check import STAGES, check_stages
from dtmodel.params import Params

SIZES = Sizes(16)
PARAMS = Params(*SIZES.args())
LOCK_LIMIT = 24000
OVERSAMPLE = 8

# ---- Requirement figures -------------------------------------------------------
RMS_PHASE_LIMIT = 1024.0 / 50.0          # 1/1024 symbol
TIMESTAMP_LIMIT = 2.0                    # 1/64 symbol
PULL_IN_PPM = 100.0

# ---- Scaled to P = 16 ------------------------------------------------------------
CD_RANGE = 10000.0 * SIZES.P / 64        # ps/nm

LOGGED = ("STATUS", "CD_APPLIED", "TR_PHASE", "EQ_STATUS", "FSYNC_STAT", "FOE_FREQ",
          "RETRY_COUNT", "IRQ_STATUS")
TR_LOCK_BIT = 1 << REG["DT_STAT_TR_LOCK"]

# The word that removes a clock offset, from the ADC model's rate
# 1 + ppm * 1e-6 + synth_freq * 2^-32
def ppm_word(ppm):
    return -ppm * 1e-6 * 2.0 ** 32


# ============================================================================
# Runs
# ============================================================================

@dataclasses.dataclass
class TimingRun:
    result: object
    info: object
    frames: list
    measured: object
    locked: int
    truth: dict
    registers: dict
    run_dir: str
    settings: dict

    @property
    def rec_dir(self):
        return self.result.rec_dir

    def marks(self, name):
        return [cycle for cycle, fields in self.result.entries("mark") if fields[0] == name]

    def require(self, frames=1):
        assert self.result.passed(), self.result.summary()
        assert len(self.frames) >= frames, "only %d complete superframes after lock" % len(
            self.frames)


def start_run(tb_build, run_dir, config, seed, cd_set, tr_loop=True, ppm=0.0, steps=(),
              phase=3.0, start_symbol=None, adc=None, extra_clocks=0, frames_after=3):
    """Stimulus, binary and the configuration lines of one timing run."""
    binary = tb_build(*SIZES.args())
    n_clocks = LOCK_LIMIT + (frames_after + 2) * SIZES.n_word + 1000 + extra_clocks
    settings = {"phase": phase, "latency": 4, "ppm": ppm}
    if steps:
        settings["ppm_steps"] = ppm_steps(steps)
    settings.update(adc or {})
    info, adc_config = make_stimulus(run_dir, SIZES, config, n_clocks, seed,
                                     start_symbol=start_symbol, **settings)
    settings["steps"] = list(steps)
    return binary, info, adc_config, n_clocks, settings


def locked_run(tb_build, run_dir, config, seed, cd_set, tr_loop=True, ppm=0.0, steps=(),
               phase=3.0, start_symbol=None, adc=None, frames_after=3, after_lock=(),
               setup=(), extra_clocks=0):
    """Acquire with the timing loop as asked, collect superframes, read registers."""
    binary, info, adc_config, n_clocks, settings = start_run(
        tb_build, run_dir, config, seed, cd_set, tr_loop, ppm, steps, phase, start_symbol,
        adc, extra_clocks, frames_after)
    script = acquisition_script(cd_set, config.mod16, lock_limit=LOCK_LIMIT, tr_loop=tr_loop,
                                setup=setup)
    script += list(after_lock)
    script += ["wait_sof %d %d" % (frames_after + 1, (frames_after + 2) * SIZES.n_word)]
    script += [log(name) for name in LOGGED] + ["end"]
    result = tbrun.run(binary, run_dir, script, adc_config, seed=seed, max_cycles=n_clocks)
    return finish_run(result, info, run_dir, settings, config)


def finish_run(result, info, run_dir, settings, config):
    marks = [cycle for cycle, fields in result.entries("mark") if fields[0] == "locked"]
    if not marks or not os.path.isfile(os.path.join(result.rec_dir, "axis.rec")):
        raise AssertionError("no lock mark or records: " + result.summary())
    locked = marks[0]
    frames = [frame for frame in superframes(read_axis(result.rec_dir), SIZES)
              if frame.complete and frame.sof_cycle >= locked]
    measured = measure_ber(frames, info, SIZES, config.mod16)
    registers = {}
    for name in LOGGED:
        entries = result.logged(name)
        if entries:
            registers[name] = entries[-1][1]
    print("locked at %d, %d complete superframes, BER %.3e over %d bits, STATUS %08x, run %s"
          % (locked, len(frames), measured.ber, measured.bits, registers.get("STATUS", 0),
             "clean" if result.passed() else "failed"))
    return TimingRun(result, info, frames, measured, locked, read_truth(run_dir), registers,
                     run_dir, settings)


def save_report(run_dir, report):
    with open(os.path.join(run_dir, "report.json"), "w") as handle:
        json.dump(report, handle, indent=1, default=float)


def model_mismatches(rec_dir, skip=("cde",)):
    stages = [stage for stage in STAGES if stage not in skip]
    return check_stages(rec_dir, *SIZES.args(), stages=stages)


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def events(rec_dir, name):
    found = []
    with open(os.path.join(rec_dir, "events.rec")) as handle:
        for line in handle:
            fields = line.split()
            if fields[1] == name:
                found.append((int(fields[0]), fields[2:]))
    return found


# ============================================================================
# Phase truth
# ============================================================================

def carrier_shift_samples(cd_ps_nm, carrier_hz):
    """Shift of the compensated stream in ADC samples for a carrier off the LO."""
    seconds = WAVELENGTH ** 2 * cd_ps_nm * 1e-3 * carrier_hz / LIGHT_SPEED
    return seconds * 2.0 * emu.SYMBOL_RATE


def read_tr(rec_dir):
    cycles, phases = [], []
    with open(os.path.join(rec_dir, "tr.rec")) as handle:
        for line in handle:
            fields = line.split()
            cycles.append(int(fields[0]))
            phases.append(signed(int(fields[3], 16), PARAMS.DT_TPHASE_W))
    return np.array(cycles), np.array(phases, dtype=float)


def phase_errors(run, config, first_cycle):
    """Interpolation phase error of every dt_tr word from first_cycle on.

    The true phase of a word is the offset of the nearest transmit symbol from
    its first sample, taken from the ADC model's own clock as rebuilt from the
    synth record. Recentering moves the target by one sample, which the taps
    take up, so each acknowledged move is added back.
    """
    settings = run.settings
    times, step = sampling_times(run.rec_dir, SIZES, FIELD_GUARD + settings["phase"],
                                 settings["latency"], settings["ppm"], settings["steps"],
                                 OVERSAMPLE)
    check_rebuilt_clock(run, times, step)

    cycles, phases = read_tr(run.rec_dir)
    keep = cycles >= first_cycle
    cycles, phases = cycles[keep], phases[keep]
    delay = PARAMS.DT_LAT_FE + PARAMS.DT_LAT_CDC + PARAMS.DT_LAT_TR
    words = cycles - delay
    assert words.min() > 0 and words.max() < times.size
    stream = PARAMS.DT_FE_DLY_SMP + PARAMS.DT_CDC_DLY_SMP
    shift = carrier_shift_samples(config.cd_ps_nm, config.freq_offset_hz)
    truth = symbol_phase(times[words], step[words], OVERSAMPLE) + 512.0 * (stream - shift)

    moves = np.zeros(cycles.size)
    requests = events(run.rec_dir, "eqa_shift_req")
    for cycle, _ in events(run.rec_dir, "tr_shift_ack"):
        before = [int(fields[0], 16) for request, fields in requests if request < cycle]
        if before:
            moves[cycles >= cycle] += 512.0 if before[-1] else -512.0
    return cycles, wrap_symbol(phases + moves - truth)


def check_rebuilt_clock(run, times, step):
    """The rebuilt clock must place every training arrival where the ADC model did."""
    arrivals = dict(zip(run.info.arrival_frames.tolist(), run.info.arrivals.tolist()))
    worst = 0.0
    for frame, position in run.truth.items():
        word = int(position // (2 * SIZES.P))
        if word + 1 >= times.size:
            continue
        rebuilt = word * 2 * SIZES.P + (arrivals[frame] - times[word]) / step[word]
        worst = max(worst, abs(rebuilt - position))
    assert worst < 1e-3, "rebuilt ADC clock misses an arrival by %.4f samples" % worst


def timing_figures(run, config, first_cycle):
    cycles, errors = phase_errors(run, config, first_cycle)
    rms = float(np.sqrt(np.mean(errors ** 2))) if errors.size else float("inf")
    synth = synth_after(run.rec_dir, first_cycle)
    return {"rms_error": rms, "mean_error": float(errors.mean()) if errors.size else None,
            "worst_error": float(np.abs(errors).max()) if errors.size else None,
            "words": int(errors.size), "synth_mean": float(synth.mean()) if synth.size else None,
            "synth_std": float(synth.std()) if synth.size else None}


def synth_after(rec_dir, first_cycle):
    from tbcheck import read_synth
    synth = read_synth(rec_dir)
    return synth[first_cycle:].astype(float)


# ============================================================================
# Pull-in at the edge of the range
# ============================================================================

#                 ppm     seed
PULL_IN = {"plus100":  (100.0, 2101),
           "minus100": (-100.0, 2102)}

# The tr stage of the model reports synth_freq mismatches from the first loop
# update on records with the loop enabled (open question on the clock of
# ctl_tr_loop_en in section 4.5.8 step 4). The cases below stay as expected
# failures while that is open.
LOOP_ISSUE = ("the tr stage mismatches synth_freq from the first loop update "
              "(clock of ctl_tr_loop_en in the Design Specification, section 4.5.8, step 4)")


@pytest.mark.parametrize("case", list(PULL_IN))
def test_pull_in_at_range_edge(tb_build, run_dir, case):
    """The loop pulls in from a sampling phase of 3/8 symbol at +100 and -100 ppm,
    holds timing lock and steers synth_freq to the word that cancels the offset."""
    ppm, seed = PULL_IN[case]
    config = emu.ChannelConfig(esn0_db=12.0, cd_ps_nm=800.0, freq_offset_hz=0.4e9,
                               linewidth_hz=100e3)
    run = locked_run(tb_build, run_dir, config, seed, cd_set=800, ppm=ppm, phase=3.0)
    figures = timing_figures(run, config, run.locked)
    expected = ppm_word(ppm)
    figures.update(ppm=ppm, expected_word=expected, ber=run.measured.ber,
                   status="%08x" % run.registers.get("STATUS", 0))
    save_report(run_dir, figures)
    print("%s: synth_freq mean %.0f (expected %.0f), std %.0f, RMS phase error %.2f/1024 "
          "symbol, BER %.2e" % (case, figures["synth_mean"], expected, figures["synth_std"],
                                figures["rms_error"], run.measured.ber))

    run.require()
    assert run.registers["STATUS"] & TR_LOCK_BIT, "STATUS %08x without TR_LOCK" % (
        run.registers["STATUS"])
    # Within 1 ppm of the offset, averaged over the superframes after lock
    assert abs(figures["synth_mean"] - expected) <= ppm_word(-1.0), figures
    assert run.measured.errors == 0 or run.measured.ber < 1e-4, "BER %.2e" % run.measured.ber
    mismatches = model_mismatches(run.rec_dir)
    assert not mismatches, "model mismatches:\n" + format_mismatches(mismatches)


# ============================================================================
# RMS phase error with the loop on
# ============================================================================

def test_rms_phase_error_loop_80ppm(tb_build, run_dir):
    """RMS interpolation phase error after lock at +80 ppm with the loop on,
    against the requirement's 1/50 symbol."""
    config = emu.ChannelConfig(esn0_db=12.0, cd_ps_nm=1500.0, freq_offset_hz=1.5e9,
                               linewidth_hz=200e3)
    run = locked_run(tb_build, run_dir, config, 2111, cd_set=1500, ppm=80.0, phase=5.0,
                     frames_after=4)
    figures = timing_figures(run, config, run.locked)
    figures.update(limit=RMS_PHASE_LIMIT, ber=run.measured.ber)
    save_report(run_dir, figures)
    print("test_rms_phase_error_loop_80ppm: RMS phase error %.2f/1024 symbol (limit %.2f), "
          "mean %.2f, worst %.1f over %d words" % (
              figures["rms_error"], RMS_PHASE_LIMIT, figures["mean_error"],
              figures["worst_error"], figures["words"]))
    run.require()
    assert figures["rms_error"] <= RMS_PHASE_LIMIT, "RMS phase error %.2f/1024 symbol" % (
        figures["rms_error"])
    mismatches = model_mismatches(run.rec_dir)
    assert not mismatches, "model mismatches:\n" + format_mismatches(mismatches)
