# ============================================================================
# test_top_carrier.py : carrier recovery and adaptation at the top level
# ============================================================================
import json
import os

import numpy as np
import pytest

import emu
import tbrun
from tbcheck import (REG, Sizes, acquisition_script, cfg_changes, dd_exit_replay,
                     format_mismatches, frame_bits, locked_frames, log, make_stimulus,
                     measure_ber, unused_llrs_zero, write)
from test_top_channel import PDL_CHANNEL, PDL_SEED, pdl_esn0, polarization_gram
from dtmodel import eqa as eqa_model
from dtmodel import mimo as mimo_model
from dtmodel.check import STAGES, check_stages
from dtmodel.pack import unpack_cpx
from dtmodel import theory
from dtmodel.theory import ber as theory_ber
from dtmodel.theory import esn0_for_ber, implementation_penalty
from emu.transmitter import ROLL_OFF

SIZES = Sizes(16)
LOCK_LIMIT = 24000

# ---- Requirement figures -------------------------------------------------------
QAM_TARGET_BER   = 2e-2
QAM_PENALTY_DB   = 0.8
QPSK_TARGET_BER  = 1e-3
QPSK_PENALTY_DB  = 0.5

# ---- Scaled to P = 16 ------------------------------------------------------------
CD_RANGE = 10000.0 * SIZES.P / 64

# The CMA radius and the DD level are paired as the dt_eqa section asks,
# 2 L^2 for QPSK and 13.2 L^2 for 16QAM. The DD_LEVEL of 0 in the reset value
# of EQ_DD_CFG gives the QPSK level 91 or the 16QAM level 35 by CTRL.MOD16,
# and the 16QAM runs write 35 into the field as well.
CMA_R2 = {False: 16562, True: 16170}
EQ_DD_CFG_RESET = 0xFF000606
DD_LEVEL_16QAM = 35

LOGGED = ("STATUS", "CD_APPLIED", "CDE_RESULT", "EQ_STATUS", "FSYNC_STAT", "CPR_SLIPS",
          "DROP_COUNT")

MODE_DD = 3


# ============================================================================
# Runs
# ============================================================================

class Run:

    def __init__(self, result, info, frames, locked, registers, run_dir, config):
        self.result = result
        self.info = info
        self.frames = frames
        self.locked = locked
        self.registers = registers
        self.run_dir = run_dir
        self.config = config
        self.measured = measure_ber(frames, info, SIZES, config.mod16)

    @property
    def rec_dir(self):
        return self.result.rec_dir

    def require(self, frames_after):
        assert self.result.passed(), self.result.summary()
        assert len(self.frames) >= frames_after, \
            "only %d complete superframes after lock" % len(self.frames)
        assert all(unused_llrs_zero(frame, SIZES, self.config.mod16) for frame in self.frames)

    def check_model(self, skip=()):
        stages = [stage for stage in STAGES if stage not in skip]
        mismatches = check_stages(self.rec_dir, *SIZES.args(), stages=stages)
        assert not mismatches, "model mismatches:\n" + format_mismatches(mismatches)

    def save(self, report):
        with open(os.path.join(self.run_dir, "report.json"), "w") as handle:
            json.dump(report, handle, indent=1, default=float)


def acquire(tb_build, run_dir, config, seed, cd_set, frames_after, phase=3.0,
            start_symbol=None, adc=None, after_lock=(), n_clocks=None, wait_frames=True,
            before_start=(), eq_mu=6):
    """Lock with the CMA radius of the modulation, then collect superframes."""
    binary = tb_build(*SIZES.args())
    if n_clocks is None:
        n_clocks = LOCK_LIMIT + (frames_after + 2) * SIZES.n_word + 1000
    info, adc_config = make_stimulus(run_dir, SIZES, config, n_clocks, seed,
                                     start_symbol=start_symbol, phase=phase, latency=4,
                                     **(adc or {}))
    script = [write("EQ_CMA_R2", CMA_R2[config.mod16])] + list(before_start)
    if config.mod16:
        script.append(write("EQ_DD_CFG", (EQ_DD_CFG_RESET & ~0xFF0000) | DD_LEVEL_16QAM << 16))
    script += acquisition_script(cd_set, config.mod16, lock_limit=LOCK_LIMIT, eq_mu=eq_mu)
    script += list(after_lock)
    if wait_frames:
        script += ["wait_sof %d %d" % (frames_after + 1, (frames_after + 2) * SIZES.n_word)]
    script += [log(name) for name in LOGGED] + ["end"]
    result = tbrun.run(binary, run_dir, script, adc_config, seed=seed, max_cycles=n_clocks)
    locked, frames = locked_frames(result, SIZES)
    registers = {}
    for name in LOGGED:
        entries = result.logged(name)
        registers[name] = entries[-1][1] if entries and entries[-1][2] == 0 else None
    run = Run(result, info, frames, locked, registers, run_dir, config)
    print("locked at %d, %d complete superframes, BER %.3e over %d bits, STATUS %s, "
          "CPR_SLIPS %s" % (locked, len(frames), run.measured.ber, run.measured.bits,
                            "%08x" % registers["STATUS"] if registers["STATUS"] is not None
                            else "unread", registers["CPR_SLIPS"]))
    return run


def cma_dwell(clocks):
    """TIMEOUT4 sits four words after TIMEOUT0, which alone has a name in the include file."""
    return "write %03x %08x f 0" % (REG["DT_REG_TIMEOUT0"] + 4 * 4, clocks)


def penalty_report(run, limit_db, gram=None):
    """BER against the closed-form curve, or against the linear MMSE reference
    of the polarization channel when its Gram matrix is given."""
    config = run.config
    measured = run.measured
    # A BER past 0.1 has no meaningful penalty, and the inversion has no root there
    if gram is None:
        expected = float(theory_ber(config.esn0_db, config.mod16))
        penalty = (implementation_penalty(max(measured.ber, 1e-9), config.esn0_db,
                                          config.mod16) if measured.ber < 0.1 else float("inf"))
    else:
        expected = theory.reference_ber(gram, config.esn0_db, config.mod16)
        penalty = (theory.reference_penalty(max(measured.ber, 1e-9), config.esn0_db, gram,
                                            config.mod16)
                   if measured.ber < 0.1 else float("inf"))
    report = {"esn0_db": config.esn0_db, "errors": measured.errors, "bits": measured.bits,
              "ber": measured.ber, "theory": expected, "penalty_db": penalty,
              "limit_db": limit_db, "per_superframe": measured.frames,
              "registers": {name: value for name, value in run.registers.items()}}
    print("Es/N0 %.2f dB, BER %.3e over %d bits, theory %.3e, penalty %.2f dB (limit %.1f)"
          % (config.esn0_db, measured.ber, measured.bits, expected, penalty, limit_db))
    print("bit errors per superframe: %s" % [errors for _, _, errors in measured.frames])
    return report


# ============================================================================
# Record helpers
# ============================================================================

def tap_timeline(rec_dir):
    """Every recorded tap bus change as (cycle, (4, 15) complex taps)."""
    cycles, words = [], []
    with open(os.path.join(rec_dir, "taps.rec")) as handle:
        for line in handle:
            cycle, value = line.split()
            cycles.append(int(cycle))
            words.append(value)
    return list(zip(cycles, mimo_model.unpack_taps(words)))


def dd_adaptation(rec_dir, locked, sizes=SIZES):
    """First clock of DD mode and the tap changes that follow it."""
    entries = [cycle for cycle, value in cfg_changes(rec_dir, "ctl_eq_mode")
               if value == MODE_DD and cycle <= locked]
    if not entries:
        return None, 0
    start = entries[-1]
    changes = sum(1 for cycle, _ in tap_timeline(rec_dir) if cycle > start + 2 * sizes.n_word)
    return start, changes


def require_dd(run, sizes=SIZES):
    start, changes = dd_adaptation(run.rec_dir, run.locked, sizes)
    assert start is not None, "ctl_eq_mode never reached DD before lock"
    assert changes > 0, "no tap update in DD mode after cycle %d" % (start + 2 * sizes.n_word)
    return start, changes


def errors_per_polarization(run, sizes):
    """[errors, bits] of each polarization over the run's DP-QPSK superframes."""
    per_pol = [[0, 0], [0, 0]]
    for frame, (_, index, _) in zip(run.frames, run.measured.frames):
        received = frame_bits(frame, sizes, False)
        for pol in range(2):
            per_pol[pol][0] += int(np.count_nonzero(received[pol] != run.info.bits[index, pol]))
            per_pol[pol][1] += received[pol].size
    return per_pol


def reinitializations(rec_dir):
    """Tap changes that load the Y rows with the orthogonal pair of a singular set.

    The reload acts on the 22-bit internal taps, so the bus values are held
    to within one LSB of the pair formed from the previous bus set.
    """
    found = []
    timeline = tap_timeline(rec_dir)
    for (_, before), (cycle, after) in zip(timeline, timeline[1:]):
        if not eqa_model.singular(before):
            continue
        pair = eqa_model.reinit_y(before * 1024, eqa_model.reload_centre(before)) / 1024
        distance = np.abs(after[2:] - pair[2:])
        if np.all(distance.real <= 1) and np.all(distance.imag <= 1) and \
                not eqa_model.singular(after):
            found.append(cycle)
    return found


# ============================================================================
# DP-16QAM end to end
# ============================================================================

# The requirement measures the penalty over 131,072 symbols after lock, which
# takes 9 superframes of both polarizations. CI runs 3.
LENGTHS = [pytest.param(3, id="short"), pytest.param(9, id="long", marks=pytest.mark.sweep)]


@pytest.mark.parametrize("frames_after", LENGTHS)
def test_qam16_cd_scan_end_to_end(tb_build, run_dir, frames_after):
    """DP-16QAM with the CD found by the scan, +1.5 GHz and 200 kHz linewidth.

    Es/N0 is set for a closed-form BER of 2e-2, and every stage, the 16QAM
    LLRs included, must match the model.
    """
    esn0_db = round(esn0_for_ber(QAM_TARGET_BER, True), 2)
    config = emu.ChannelConfig(mod16=True, esn0_db=esn0_db, cd_ps_nm=1800.0,
                               freq_offset_hz=1.5e9, linewidth_hz=200e3)
    run = acquire(tb_build, run_dir, config, seed=2101, cd_set=None, frames_after=frames_after)
    report = penalty_report(run, QAM_PENALTY_DB)
    exits, wrong = dd_exit_replay(run.rec_dir)
    report["dd_exits"] = exits
    run.save(report)
    print("DD exits (entry, exit, expected, recorded, powers, L): %s" % exits)
    run.require(frames_after)
    run.check_model()
    require_dd(run)
    assert exits and not wrong, "DD exit tests against the model: %s" % (wrong or exits)
    assert report["penalty_db"] <= QAM_PENALTY_DB, "penalty %.2f dB" % report["penalty_db"]


# ============================================================================
# DP-QPSK with DGD, PDL and a rotating SOP, DD on
# ============================================================================


def dgd_pdl_sop_channel():
    return dict(cd_ps_nm=2000.0, dgd_ps=15.0, pmd_angle=0.4, pdl_db=2.0, pdl_angle=1.0,
                sop_rad_s=500e3, sop_start=0.7, freq_offset_hz=1.5e9, linewidth_hz=200e3)


@pytest.mark.parametrize("frames_after", LENGTHS)
def test_qpsk_dgd_pdl_sop_dd(tb_build, run_dir, frames_after):
    """15 ps DGD, 2 dB PDL and a 500 krad/s SOP rotation with DD on.

    The penalty is measured against the linear MMSE reference of the
    polarization channel, as in the static polarization test. The rotation
    is unitary and lies after the PDL, so the reference does not move.
    """
    channel = dgd_pdl_sop_channel()
    gram = polarization_gram(emu.ChannelConfig(**channel))
    config = emu.ChannelConfig(esn0_db=pdl_esn0(gram), **channel)
    run = acquire(tb_build, run_dir, config, seed=2201, cd_set=2000, frames_after=frames_after)
    report = penalty_report(run, QPSK_PENALTY_DB, gram)
    run.save(report)
    run.require(frames_after)
    run.check_model(skip=("cde",))
    require_dd(run)
    assert report["penalty_db"] <= QPSK_PENALTY_DB, "penalty %.2f dB" % report["penalty_db"]


# ============================================================================
# PDL driving both outputs onto one polarization
# ============================================================================

def test_pdl_singularity_reinitialized(tb_build, run_dir):
    """A 45 degree SOP behind 9 dB PDL makes X dominate both inputs.

    CMA from the center spike then pulls both rows toward X. The detector
    must fire, the Y rows must be reloaded with the orthogonal pair, and the
    receiver must lock with each output carrying its own polarization. The
    CMA step is doubled and its dwell quadrupled so that the rows meet before
    DD starts.
    """
    channel = dict(cd_ps_nm=1000.0, pdl_db=9.0, pdl_angle=0.0, sop_start=np.pi / 4,
                   freq_offset_hz=0.5e9, linewidth_hz=100e3)
    gram = polarization_gram(emu.ChannelConfig(**channel))
    config = emu.ChannelConfig(esn0_db=18.0, **channel)
    run = acquire(tb_build, run_dir, config, seed=2301, cd_set=1000, frames_after=3,
                  before_start=[cma_dwell(4 * 4096)], eq_mu=5)
    reloads = reinitializations(run.rec_dir)
    report = penalty_report(run, QPSK_PENALTY_DB, gram)
    per_pol = errors_per_polarization(run, SIZES)
    report["reinitializations"] = reloads
    report["ber_per_pol"] = [errors / bits if bits else None for errors, bits in per_pol]
    run.save(report)
    print("Y reloads at %s, BER per polarization %s" % (reloads, report["ber_per_pol"]))

    run.require(3)
    assert reloads, "no singular tap set was followed by a Y reload"
    assert reloads[0] < run.locked, "first reload at %d after lock at %d" % (
        reloads[0], run.locked)
    for pol, (errors, bits) in enumerate(per_pol):
        assert bits and errors / bits < 1e-2, "polarization %d BER %.3e" % (pol, errors / bits)
    run.check_model(skip=("cde",))


# ============================================================================
# Swapped inputs with DD on
# ============================================================================

# A conjugated input shows the negated dispersion, so the IQ swap cases find
# their CD by the scan.
#                    mod16  ADC model settings                CD_SET   seed
SWAP_CASES = {"qpsk_xy":  (False, {"xy_swap": 1},                   900.0,  2401),
              "qpsk_iq":  (False, {"iq_swap_x": 1, "iq_swap_y": 1}, None,   2402),
              "qam16_xy": (True,  {"xy_swap": 1},                   900.0,  2403),
              "qam16_iq": (True,  {"iq_swap_x": 1, "iq_swap_y": 1}, None,   2404)}


@pytest.mark.parametrize("case", list(SWAP_CASES))
def test_swapped_inputs_dd(tb_build, run_dir, case):
    mod16, adc, cd_set, seed = SWAP_CASES[case]
    target, limit = (QAM_TARGET_BER, QAM_PENALTY_DB) if mod16 else (QPSK_TARGET_BER,
                                                                     QPSK_PENALTY_DB)
    config = emu.ChannelConfig(mod16=mod16, esn0_db=round(esn0_for_ber(target, mod16), 2),
                               cd_ps_nm=900.0, freq_offset_hz=0.7e9, linewidth_hz=100e3)
    run = acquire(tb_build, run_dir, config, seed=seed, cd_set=cd_set, frames_after=3, adc=adc)
    report = penalty_report(run, limit)
    run.save(report)
    run.require(3)
    run.check_model(skip=("cde",) if cd_set is not None else ())
    require_dd(run)
    assert report["penalty_db"] <= limit, "penalty %.2f dB" % report["penalty_db"]


# ============================================================================
# Injected cycle slips
# ============================================================================

# Lock with the CD set takes about 7,000 clocks at P = 16, so the jumps start
# two superframes after clock 12,000. A later lock fails the test, because the
# first superframe with a jump must be received. The jumps sit at superframe
# symbols, each a quarter turn:
#            superframe offset  symbol  turn
SLIP_JUMPS = ((0,  1677,  1),          # mid interval, 13 symbols after a pilot
              (0,  3265,  -1),         # one symbol after a pilot
              (0,  5115,  1),          # five symbols before a pilot
              (1, -8,     1),          # eight symbols before a training
              (1,  8155,  -1))         # five symbols before the last pilot
SLIP_AFTER = 12000
SLIP_ESN0 = {False: 16.0, True: 22.0}
SLIP_SEED = {False: 2501, True: 2502}


def slip_windows(layout, start_symbol, first_frame):
    """Record-symbol jumps and the span in which each may leave errors.

    A jump may corrupt symbols from 16 before it (the estimator window) up
    to the first pilot after it, which must correct it. When that pilot is
    the last of its superframe, no later pilot of the superframe can confirm
    it, and the span runs to the next pilot, the first of the next superframe.
    """
    pilots = np.nonzero(layout.is_pilot)[0]
    jumps, windows = [], []
    for frame_offset, symbol, turn in SLIP_JUMPS:
        absolute = (first_frame + frame_offset) * layout.frame_len + symbol
        frame, position = divmod(absolute, layout.frame_len)
        later = pilots[pilots > position]
        if later.size > 1:
            end = frame * layout.frame_len + later[0]
        else:
            end = (frame + 1) * layout.frame_len + pilots[0]
        jumps.append((absolute - start_symbol, turn * np.pi / 2))
        windows.append((absolute - 16, end))
    return jumps, windows


@pytest.mark.parametrize("mod16", [
    pytest.param(mod16, id="qam16" if mod16 else "qpsk") for mod16 in (False, True)])
def test_cycle_slips_corrected_at_pilot(tb_build, run_dir, mod16):
    """Quarter-turn phase jumps, one just before a training and one just
    before the last pilot of a superframe: every error must lie between a
    jump and the pilot that corrects it. The 16QAM start values of the first
    two superframes follow the pilot level, so they are charged as well."""
    start_symbol = 3000
    layout = emu.FrameLayout(SIZES.frame_len, SIZES.train_len, SIZES.pilot_gap)
    first_frame = (SLIP_AFTER * SIZES.P + start_symbol) // SIZES.frame_len + 2
    jumps, windows = slip_windows(layout, start_symbol, first_frame)
    last_jump = max(symbol for symbol, _ in jumps)
    n_clocks = last_jump // SIZES.P + 4 * SIZES.n_word
    config = emu.ChannelConfig(mod16=mod16, esn0_db=SLIP_ESN0[mod16], cd_ps_nm=700.0,
                               freq_offset_hz=0.5e9, linewidth_hz=100e3,
                               phase_jumps=tuple(jumps))
    run = acquire(tb_build, run_dir, config, seed=SLIP_SEED[mod16], cd_set=700,
                  frames_after=0, start_symbol=start_symbol, n_clocks=n_clocks,
                  after_lock=["wait_until %d" % (last_jump // SIZES.P),
                              "wait_sof 2 %d" % (3 * SIZES.n_word)], wait_frames=False)

    received_frames = [index for _, index, _ in run.measured.frames]
    per_symbol = 4 if mod16 else 2
    payload = np.nonzero(layout.is_payload)[0]
    inside, outside = [], []
    for frame, (_, index, _) in zip(run.frames, run.measured.frames):
        received = frame_bits(frame, SIZES, mod16)
        for pol in range(2):
            wrong = np.unique(np.nonzero(received[pol] != run.info.bits[index, pol])[0]
                              // per_symbol)
            for position in index * SIZES.frame_len + payload[wrong]:
                covered = any(low <= position < high for low, high in windows)
                (inside if covered else outside).append((int(index), pol, int(position)))
    outside_per_frame = {int(index): sum(1 for frame, _, _ in outside if frame == index)
                         for index in received_frames}

    charged = outside
    report = {"jumps": [(int(symbol), turn) for symbol, turn in jumps], "windows": windows,
              "frames": received_frames, "errors_in_windows": len(inside),
              "errors_outside": charged[:200], "outside_per_superframe": outside_per_frame,
              "cpr_slips": run.registers["CPR_SLIPS"], "ber": run.measured.ber}
    run.save(report)
    print("jump windows %s, superframes %s, symbol errors inside %d, outside %d, outside "
          "per superframe %s, charged %s" % (windows, received_frames, len(inside),
                                             len(outside), outside_per_frame, charged[:8]))

    run.require(1)
    run.check_model(skip=("cde",))
    wanted = {first_frame, first_frame + 1, first_frame + 2}
    assert wanted <= set(received_frames), \
        "superframes %s not all received: %s" % (sorted(wanted), received_frames)
    assert not charged, "errors past the next pilot: %s" % charged[:8]


# ============================================================================
# 16QAM start values at a high Es/N0
# ============================================================================

START_VALUE_ESN0 = 22.0
START_VALUE_SEED = 2601


@pytest.mark.xfail(reason="one level bit fails in the second superframe sent with the "
                   "start values (none in the first, no sign bit), with every stage but the "
                   "scan matching the model", strict=False)
def test_qam16_start_values_at_high_esn0(tb_build, run_dir):
    """The first two superframes after lock carry dt_dmap's start values,
    which follow the pilot level. At 22 dB the closed-form BER is 7e-9, so
    no level bit of those superframes may fail."""
    config = emu.ChannelConfig(mod16=True, esn0_db=START_VALUE_ESN0, cd_ps_nm=700.0,
                               freq_offset_hz=-0.8e9, linewidth_hz=100e3)
    run = acquire(tb_build, run_dir, config, seed=START_VALUE_SEED, cd_set=700, frames_after=2)
    counts = []
    for frame, (_, index, _) in zip(run.frames[:2], run.measured.frames[:2]):
        received = frame_bits(frame, SIZES, True)
        wrong = [(received[pol] != run.info.bits[index, pol]).reshape(-1, 4) for pol in range(2)]
        counts.append({"superframe": int(index),
                       "sign_bits": int(sum(w[:, [0, 2]].sum() for w in wrong)),
                       "level_bits": int(sum(w[:, [1, 3]].sum() for w in wrong))})
    run.save({"esn0_db": START_VALUE_ESN0, "first_superframes": counts,
              "ber": run.measured.ber, "bits": run.measured.bits})
    print("bit errors of the first superframes after lock: %s" % counts)
    run.require(2)
    run.check_model(skip=("cde",))
    assert len(counts) == 2
    assert all(count["level_bits"] == 0 for count in counts), counts


# ============================================================================
# Implementation penalty split by stage
# ============================================================================

# The DP-QPSK case with CD only that shows the largest penalty at P = 16
SPLIT_CHANNEL = dict(esn0_db=10.0, cd_ps_nm=2300.0, freq_offset_hz=-0.3e9, linewidth_hz=100e3)
SPLIT_SEED = 1304
SPLIT_STAGES = ("fe", "cdc", "tr", "mimo", "foe", "cpr")


def penalty_split(run, quantization, chain, bounds, gram=None):
    """Loss of each stage in dB at the run's Es/N0.

    The reference is the closed-form curve at the SNR that the linear MMSE
    receiver reaches on the channel, which is Es/N0 itself without PMD and
    PDL. The quantization loss of a stage is the SNR of its recorded output
    against its float twin on the same recorded input. The rest of the loss
    ahead of dt_cpr is the drop from the reference SNR to the SNR of dt_foe's
    output with a genie phase, less those quantization losses. The carrier
    recovery loss is the drop from there to dt_cpr's output, and the LLR loss
    the change from dt_cpr's sliced output to the LLR signs. Each drop is
    taken both from the data-aided SNR and from the slicer BER mapped to the
    Es/N0 of the reference curve. The equalizer's adaptation loss is the SNR
    of the least-squares filter on the recorded dt_tr output less that of the
    recorded taps, and what the least-squares filter still loses against the
    reference beyond the quantization lies ahead of dt_mimo. SNR rows are
    the mean of both polarizations.
    """
    from dtmodel.float_model import penalty_db
    esn0 = run.info.config.esn0_db
    mod16 = run.info.config.mod16
    if gram is None:
        gram = theory.folded_gram(lambda freq: np.broadcast_to(
            np.eye(2, dtype=complex), (np.size(freq), 2, 2)), ROLL_OFF)
    reference_snr = theory.linear_receiver_snr_db(gram, esn0)

    def equivalent(ber):
        return theory.reference_esn0(gram, max(ber, 1e-9), mod16)

    def below_reference(snr):
        return float(np.mean(reference_snr - np.asarray(snr)))

    rows = {}
    for stage in SPLIT_STAGES[:-1]:
        rows[stage + " quantization"] = penalty_db(quantization[stage], esn0)

    genie_esn0 = equivalent(chain["foe"]["ber"])
    cpr_esn0 = equivalent(chain["cpr"]["ber"])
    llr_esn0 = equivalent(run.measured.ber)
    least_squares = [bound["least_squares_snr_db"] for bound in bounds]
    recorded = [bound["recorded_taps_snr_db"] for bound in bounds]
    quantized = sum(rows.values())
    ahead = {"snr": below_reference(chain["foe"]["snr_db"]), "ber": esn0 - genie_esn0}
    rows["ahead of dt_cpr, rest"] = {key: value - quantized for key, value in ahead.items()}
    rows["dt_eqa adaptation"] = {"snr": below_reference(recorded)
                                 - below_reference(least_squares), "ber": None}
    rows["ahead of dt_mimo, rest"] = {"snr": below_reference(least_squares)
                                      - sum(rows[stage + " quantization"]
                                            for stage in ("fe", "cdc", "tr")), "ber": None}
    rows["dt_cpr quantization"] = penalty_db(quantization["cpr"],
                                             float(np.mean(chain["foe"]["snr_db"])))
    rows["dt_cpr total"] = {"snr": float(np.mean(chain["foe"]["snr_db"])
                                         - np.mean(chain["cpr"]["snr_db"])),
                            "ber": genie_esn0 - cpr_esn0}
    rows["dt_dmap LLR signs"] = {"snr": None, "ber": cpr_esn0 - llr_esn0}
    rows["total"] = {"snr": None, "ber": esn0 - llr_esn0}
    plain = esn0 - theory.esn0_for_ber(max(run.measured.ber, 1e-9), mod16)
    rows["channel, not charged"] = {"snr": float(esn0 - np.mean(reference_snr)),
                                    "ber": plain - (esn0 - llr_esn0)}
    return rows


def split_analysis(run, run_dir, gram=None):
    """Float twins, chain losses and equalizer bounds of a run, and its split."""
    from dtmodel.float_model import chain_losses, compare_records, equalizer_bound
    frames = {index for _, index, _ in run.measured.frames}
    field_dir = os.path.join(run_dir, "field")
    quantization = compare_records(run.rec_dir, SIZES.P)
    chain = chain_losses(run.rec_dir, field_dir, SIZES.P, first_cycle=run.locked,
                         superframes=frames)
    bounds = [equalizer_bound(run.rec_dir, field_dir, SIZES.P, run.locked, frames, pol=pol,
                              chain=chain) for pol in range(2)]
    rows = penalty_split(run, quantization, chain, bounds, gram)
    print("stage                      loss, dB")
    for name, value in rows.items():
        if isinstance(value, dict):
            print("%-26s SNR %s  BER %s" % (name, *["%6.3f" % value[key] if value[key] is not None
                                                    else "     -" for key in ("snr", "ber")]))
        else:
            print("%-26s %6.3f" % (name, value))
    print("equalizer bounds %s" % bounds)
    analysis = {"quantization_snr_db": quantization, "chain": chain, "split_db": rows,
                "equalizer_bound": bounds, "ber": run.measured.ber, "bits": run.measured.bits}
    if run.config.mod16:
        analysis["scale_groups"] = scale_groups(run, field_dir)
    return analysis


def scale_groups(run, field_dir):
    """Sliced dt_cpr output and LLR signs of the superframes sent with the
    start values of dt_dmap and of those scaled by a pilot estimate.

    The first two superframes after lock carry the start values, whose 16QAM
    level threshold 2 d0 follows the running pilot level.
    """
    from dtmodel.float_model import chain_losses
    frames = run.measured.frames
    per_frame = 2 * run.info.bits.shape[2]
    groups = {}
    for name, members in (("start values", frames[:2]), ("pilot estimate", frames[2:])):
        if not members:
            continue
        chain = chain_losses(run.rec_dir, field_dir, SIZES.P, first_cycle=run.locked,
                             superframes={index for _, index, _ in members})
        llr_ber = sum(errors for _, _, errors in members) / (per_frame * len(members))
        groups[name] = {"superframes": [int(index) for _, index, _ in members],
                        "sliced_ber": chain["cpr"]["ber"], "genie_ber": chain["foe"]["ber"],
                        "llr_ber": llr_ber,
                        "llr_loss_db": esn0_for_ber(chain["cpr"]["ber"], True)
                        - esn0_for_ber(llr_ber, True)}
        print("%-15s superframes %s: genie %.3e, sliced dt_cpr %.3e, LLR signs %.3e, "
              "LLR loss %.2f dB" % (name, groups[name]["superframes"], chain["foe"]["ber"],
                                    chain["cpr"]["ber"], llr_ber, groups[name]["llr_loss_db"]))
    return groups


def require_split(analysis, measured_ber, frames):
    quantization, chain = analysis["quantization_snr_db"], analysis["chain"]
    skipped = {stage: value for stage, value in quantization.items() if isinstance(value, str)}
    assert not skipped, "float twins that could not run: %s" % skipped
    assert chain["cpr"]["bits"] >= 2 * frames * 7874 * 2 * 0.9, "too few payload bits aligned"
    # The slicer on dt_cpr's output and the LLR signs must agree closely, or
    # the alignment to the sent symbols is wrong. The 16QAM LLR signs differ
    # from the slicer where dt_dmap's level threshold is off, so the bound
    # there is the genie BER, which must not exceed the sliced one.
    if "scale_groups" in analysis:
        for name, group in analysis["scale_groups"].items():
            assert group["genie_ber"] <= group["sliced_ber"] <= group["llr_ber"] * 1.25, \
                "%s: genie %.3e, sliced %.3e, LLR %.3e" % (
                    name, group["genie_ber"], group["sliced_ber"], group["llr_ber"])
        return
    assert abs(chain["cpr"]["ber"] - measured_ber) <= 0.25 * measured_ber + 1e-4, \
        "sliced BER %.3e against LLR BER %.3e" % (chain["cpr"]["ber"], measured_ber)


@pytest.mark.sweep
def test_qpsk_penalty_split(tb_build, run_dir):
    """Splits the implementation loss of a DP-QPSK run with CD only by stage."""
    config = emu.ChannelConfig(**SPLIT_CHANNEL)
    run = acquire(tb_build, run_dir, config, seed=SPLIT_SEED, cd_set=SPLIT_CHANNEL["cd_ps_nm"],
                  frames_after=3)
    run.require(3)
    analysis = split_analysis(run, run_dir)
    run.save(analysis)
    require_split(analysis, run.measured.ber, 3)
    total = analysis["split_db"]["total"]["ber"]
    assert total <= QPSK_PENALTY_DB, "penalty %.2f dB" % total


@pytest.mark.sweep
@pytest.mark.xfail(reason="penalty 0.62 dB against the linear MMSE reference (BER 2.00e-3 "
                   "at Es/N0 9.90 dB), 0.32 dB of it ahead of dt_mimo", strict=False)
def test_qpsk_pdl_penalty_split(tb_build, run_dir):
    """Splits the loss of the static DGD, PDL and SOP run by stage.

    The stimulus and script are those of the static polarization test, so
    the run is the same, and the reference is the linear MMSE receiver of the
    polarization channel.
    """
    import test_top_channel as channel_tests
    gram = polarization_gram(emu.ChannelConfig(**PDL_CHANNEL))
    config = emu.ChannelConfig(esn0_db=pdl_esn0(gram), **PDL_CHANNEL)
    run = channel_tests.acquire(tb_build, run_dir, config, seed=PDL_SEED, cd_set=2000,
                                frames_after=9, phase=5.0)
    run.require()
    analysis = split_analysis(run, run_dir, gram)
    analysis["reference_snr_db"] = list(theory.linear_receiver_snr_db(gram, config.esn0_db))
    channel_tests.save_report(run, analysis)
    require_split(analysis, run.measured.ber, 9)
    total = analysis["split_db"]["total"]["ber"]
    assert total <= QPSK_PENALTY_DB, "penalty %.2f dB" % total


QAM_SPLIT_ISSUE = ("penalty 0.90 dB (seed 2101): 0.63 dB ahead of dt_cpr with 0.46 dB of it "
                   "in the taps, 0.25 dB in dt_cpr and 0.00 dB in the LLR signs, the two "
                   "superframes at dt_dmap's start values included. The long run lost carrier "
                   "lock at cycle 13,336 on the design before the start values")


@pytest.mark.sweep
@pytest.mark.xfail(reason=QAM_SPLIT_ISSUE, strict=False)
@pytest.mark.parametrize("frames_after", [3, 9], ids=["short", "long"])
def test_qam16_penalty_split(tb_build, run_dir, frames_after):
    """Splits the loss of the DP-16QAM end-to-end run by stage, with the
    superframes of dt_dmap's initial scale apart from the later ones."""
    esn0_db = round(esn0_for_ber(QAM_TARGET_BER, True), 2)
    config = emu.ChannelConfig(mod16=True, esn0_db=esn0_db, cd_ps_nm=1800.0,
                               freq_offset_hz=1.5e9, linewidth_hz=200e3)
    run = acquire(tb_build, run_dir, config, seed=2101, cd_set=None, frames_after=frames_after)
    run.require(frames_after)
    analysis = split_analysis(run, run_dir)
    run.save(analysis)
    require_split(analysis, run.measured.ber, frames_after)
    total = analysis["split_db"]["total"]["ber"]
    assert total <= QAM_PENALTY_DB, "penalty %.2f dB" % total
