# ============================================================================
# test_top_cd_sign.py : sign of the dispersion at the registers
# ============================================================================
import pytest

import emu
import tbrun
from tbcheck import (REG, Sizes, ctrl, events, format_mismatches, log, make_stimulus,
                     measure_ber, model_mismatches, poll, read_axis, save_report, scan_setup,
                     signed, superframes, write)

# A scan result may be off by the product's coarse step, a residual that the
# equalizer takes up at every size
CD_TOLERANCE = 200.0
ACQ_LIMIT = 24000
EQ_MU = {16: 6, 64: 7}
RUN_TIMEOUT = 3600                       # s, two P = 64 acquisitions

STATE_MASK = (1 << REG["DT_STAT_STATE_W"]) - 1
STATE_LOCKED = REG["DT_SEQ_LOCKED"]
CONJ_BIT = 3


# ============================================================================
# Run
# ============================================================================

def sign_run(tb_build, run_dir, sizes, cd_ps_nm, seed, conjugated):
    """Lock with the CD found by the scan, then, for a plain input, lock again
    with CD_FIXED and CD_SET at the fiber's value."""
    binary = tb_build(*sizes.args())
    lock_clocks = ACQ_LIMIT + 4 * sizes.n_word
    n_clocks = (1 if conjugated else 2) * lock_clocks + 1000
    config = emu.ChannelConfig(esn0_db=14.0, cd_ps_nm=cd_ps_nm, freq_offset_hz=0.6e9,
                               linewidth_hz=100e3)
    adc = {"iq_swap_x": 1, "iq_swap_y": 1} if conjugated else {}
    info, adc_config = make_stimulus(run_dir, sizes, config, n_clocks, seed, phase=2.0,
                                     latency=4, **adc)

    # Scan
    script = [write("TR_CFG", 0x0484), write("EQ_CFG", EQ_MU[sizes.P])] + scan_setup(sizes.P)
    script += [write("CTRL", ctrl(cd_fixed=False, tr_loop=True)), "mark scan_start",
              poll("STATUS", STATE_MASK, STATE_LOCKED, ACQ_LIMIT), "mark scan_locked",
              log("CDE_RESULT"), log("CD_APPLIED"), log("CD_CHANNEL"), log("FSYNC_STAT"),
              "wait_sof 2 %d" % (3 * sizes.n_word)]

    # CD_SET at the fiber's value
    if not conjugated:
        script += [write("CTRL", 0), write("CD_SET", int(cd_ps_nm) & 0xFFFF), "wait 16",
                   write("CTRL", ctrl(cd_fixed=True, tr_loop=True)), "mark fixed_start",
                   poll("STATUS", STATE_MASK, STATE_LOCKED, ACQ_LIMIT), "mark fixed_locked",
                   log("CD_APPLIED"), log("CD_CHANNEL"), log("RETRY_COUNT"),
                   "wait_sof 2 %d" % (3 * sizes.n_word)]
    script += [log("STATUS"), "end"]
    result = tbrun.run(binary, run_dir, script, adc_config, seed=seed, max_cycles=n_clocks,
                       timeout=RUN_TIMEOUT)

    marks = {fields[0]: cycle for cycle, fields in result.entries("mark")}
    locked = [int(fields[1], 16) & STATE_MASK == STATE_LOCKED
              for _, fields in result.entries("polled")]
    logged = {}
    for name in ("CDE_RESULT", "CD_APPLIED", "CD_CHANNEL", "FSYNC_STAT", "RETRY_COUNT"):
        logged[name] = [value for _, value, _, _ in result.logged(name)]
    scans = [(cycle, signed(int(fields[0], 16), 16), int(fields[1], 16) & 1)
             for cycle, fields in events(result.rec_dir, "cde_done")] if result.rec_dir else []
    report = {"P": sizes.P, "cd_ps_nm": cd_ps_nm, "conjugated": conjugated, "seed": seed,
              "marks": marks, "scans": scans, "passed": result.passed(),
              "scan_locked": bool(locked and locked[0])}
    if report["scan_locked"]:
        report["scan_lock_clocks"] = marks["scan_locked"] - marks["scan_start"]
        report["cde_result_cd"] = signed(logged["CDE_RESULT"][0], 16)
        report["cd_channel_scan"] = signed(logged["CD_CHANNEL"][0], 16)
        report["conj"] = (logged["FSYNC_STAT"][0] >> CONJ_BIT) & 1
    if "fixed_start" in marks:
        report["fixed_lock_clocks"] = (marks["fixed_locked"] - marks["fixed_start"]
                                       if len(locked) > 1 and locked[1] else None)
        report["cd_applied_fixed"] = signed(logged["CD_APPLIED"][-1], 16)
        report["cd_channel_fixed"] = signed(logged["CD_CHANNEL"][-1], 16)
        report["retries_fixed"] = logged["RETRY_COUNT"][-1] & 0xFFFF
    save_report(run_dir, report)
    print("P %d, fiber %+d ps/nm%s: scans %s, lock after %s clocks, CDE_RESULT.CD %s, "
          "CD_CHANNEL %s, CONJ %s; CD_SET %+d: lock after %s clocks, CD_APPLIED %s, "
          "CD_CHANNEL %s, retries %s"
          % (sizes.P, cd_ps_nm, " conjugated" if conjugated else "", scans,
             report.get("scan_lock_clocks"), report.get("cde_result_cd"),
             report.get("cd_channel_scan"), report.get("conj"),
             cd_ps_nm, report.get("fixed_lock_clocks"), report.get("cd_applied_fixed"),
             report.get("cd_channel_fixed"), report.get("retries_fixed")))
    return result, report, info


def check_sign(result, report, info, sizes):
    """The scan and CD_CHANNEL carry the fiber's sign, a conjugated input shows
    the negated value in CDE_RESULT, and CD_SET at the fiber's value locks."""
    fiber = report["cd_ps_nm"]
    assert report["scan_locked"], "no lock after the scan: " + result.summary()
    scanned = -fiber if report["conjugated"] else fiber
    assert abs(report["cde_result_cd"] - scanned) <= CD_TOLERANCE, \
        "CDE_RESULT.CD %d for a fiber of %+d ps/nm%s" % (
            report["cde_result_cd"], fiber, " seen conjugated" if report["conjugated"] else "")
    assert report["conj"] == int(report["conjugated"]), "FSYNC_STAT.CONJ %d" % report["conj"]
    assert abs(report["cd_channel_scan"] - fiber) <= CD_TOLERANCE, \
        "CD_CHANNEL %d for a fiber of %+d ps/nm" % (report["cd_channel_scan"], fiber)
    if not report["conjugated"]:
        assert report.get("fixed_lock_clocks") is not None, \
            "no lock with CD_SET %+d at the fiber's value: %s" % (fiber, result.summary())
        assert report["cd_applied_fixed"] == int(fiber)
        assert report["cd_channel_fixed"] == int(fiber)
    assert result.passed(), result.summary()

    frames = [frame for frame in superframes(read_axis(result.rec_dir), sizes) if frame.complete]
    measured = measure_ber(frames, info, sizes, False, report["marks"]["scan_locked"])
    print("BER %.2e over %d bits in %d superframes" % (measured.ber, measured.bits,
                                                     len(measured.frames)))
    assert measured.bits and measured.ber < 1e-4, "BER %.2e" % measured.ber
    mismatches = model_mismatches(result.rec_dir, sizes)
    assert not mismatches, "model mismatches:\n" + format_mismatches(mismatches)


# ============================================================================
# Tests
# ============================================================================

# The P = 16 range is a quarter of the product's
#                        ps/nm    conjugated  seed
SIGN_P16 = {"m1500":      (-1500.0, False,     3901),
            "m1500_conj": (-1500.0, True,      3902)}


@pytest.mark.parametrize("case", list(SIGN_P16))
def test_cd_sign_p16(tb_build, run_dir, case):
    sizes = Sizes(16)
    cd_ps_nm, conjugated, seed = SIGN_P16[case]
    result, report, info = sign_run(tb_build, run_dir, sizes, cd_ps_nm, seed, conjugated)
    check_sign(result, report, info, sizes)


#                        ps/nm    conjugated  seed
SIGN_P64 = {"m4000":      (-4000.0, False,     3911),
            "p4000":      (4000.0,  False,     3912),
            "p4000_conj": (4000.0,  True,      3913)}


@pytest.mark.sweep
@pytest.mark.parametrize("case", list(SIGN_P64))
def test_cd_sign_p64(tb_build, run_dir, case):
    sizes = Sizes(64)
    cd_ps_nm, conjugated, seed = SIGN_P64[case]
    result, report, info = sign_run(tb_build, run_dir, sizes, cd_ps_nm, seed, conjugated)
    check_sign(result, report, info, sizes)
