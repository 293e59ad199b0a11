# ============================================================================
# test_model_units.py : unit models against independent facts
# ============================================================================
import os
import sys

import numpy as np
import pytest

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "model"))

from dtmodel import cdc, cde, cdg, cpr, eqa, fe, float_model, foe, mimo, tr  # noqa: E402
from dtmodel.edge import unpack_edges  # noqa: E402
from dtmodel.pack import pack_cpx  # noqa: E402
from dtmodel.params import Params  # noqa: E402


# ---- dt_fe ------------------------------------------------------------------------
def test_interpolator_table():
    table = fe.interpolator_table()
    assert np.all(table.sum(axis=1) == 1024)
    assert list(table[0]) == [0, 0, 0, 1024, 0, 0, 0, 0]
    for phase in range(64):
        ideal = 1024 * float_model.interpolator_weights(phase)
        largest = int(np.argmax(ideal))
        others = np.delete(np.abs(table[phase] - ideal), largest)
        assert np.max(others) <= 0.5 + 1e-9
        assert abs(table[phase][largest] - ideal[largest]) <= 4
        assert np.all(np.abs(table[phase]) < 2048)


def test_fe_unity_path_is_four_times_input_eight_samples_late():
    P = 8
    rng = np.random.default_rng(1)
    adc = rng.integers(-128, 128, (20, 4, 2 * P))
    out_x, out_y = fe.Fe(P).step(adc)
    for lane, out in ((0, out_x.real), (1, out_x.imag), (2, out_y.real), (3, out_y.imag)):
        flat_in = adc[:, lane].reshape(-1)
        flat_out = out.reshape(-1)
        assert np.array_equal(flat_out[8:], 4 * flat_in[:-8])


def test_fe_dc_loop_removes_offset():
    P = 8
    rng = np.random.default_rng(2)
    adc = rng.integers(-4, 5, (3000, 4, 2 * P)) + np.array([10, -7, 3, 0])[None, :, None]
    config = fe.FeConfig(loop_en=1, loop_shift=0x003)
    out_x, out_y = fe.Fe(P).step(adc, config=config)
    tail = slice(2000, None)
    for part in (out_x[tail].real, out_x[tail].imag, out_y[tail].real):
        assert abs(np.mean(part)) < 1.0
    # The first DC update reaches the data at word 6
    assert abs(np.mean(out_x[1:6].real) - 40) < 4


# ---- dt_cdc and dt_cdg -----------------------------------------------------------------
@pytest.mark.parametrize("P", [4, 8, 16, 64])
def test_fft_against_numpy(P):
    rng = np.random.default_rng(P)
    model = cdc.Cdc(P)
    x = rng.integers(-511, 512, (30, 2 * P)) + 1j * rng.integers(-511, 512, (30, 2 * P))
    v_real, v_imag = model.transform(x, x)
    geometry = model.geometry
    got = (v_real + 1j * v_imag)[:, 0] / 2 ** geometry.c
    previous = np.concatenate([np.zeros((1, 2 * P)), x[:-1]])
    window = np.concatenate([previous, x], axis=1)
    ideal = np.fft.fft(window, axis=1)[:, geometry.bitrev] * 32 / geometry.N
    # Rounding of one LSB per twiddle stage, at most four stages
    assert np.max(np.abs(got - ideal)) < 2.0


def test_twiddle_table_formula():
    real, imag = cdc.twiddle_table()
    assert (real[0], imag[0]) == (4096, 0)
    assert (real[64], imag[64]) == (0, -4096)
    assert np.all(np.abs(real + 1j * imag - 4096 * np.exp(-2j * np.pi * np.arange(256) / 256)) <= 0.71)


def test_cdg_constants_follow_formulas():
    assert [cdg.k_integer(P) for P in (4, 8, 16, 32, 64)] == [45114119, 11278530, 2819632,
                                                              704908, 176227]
    assert cdg.angle_table() == [32768, 19344, 10221, 5188, 2604, 1303, 652, 326, 163, 81,
                                 41, 20, 10, 5]
    assert round(16384 / cdg.CORDIC_GAIN) == cdg.START_X


@pytest.mark.parametrize("cd_value", [0, 700, -1800, 2500])
def test_cdg_bank_near_ideal(cd_value):
    P = 16
    bank = cdg.Cdg(P).natural_bank(cd_value)
    ideal = 1024 * float_model.cd_bank(P, cd_value)
    assert np.max(np.abs(bank - ideal)) < 2.5


def test_cdc_with_bank_matches_float_filter():
    P = 16
    words = 200
    cd_value = 2000
    adc, _ = float_model.synthetic_adc(P, words, cd_value, 30.0)
    fe_x, fe_y = fe.Fe(P).step(adc)
    writes, requests = cdg.Cdg(P).run([(0, -cd_value)])
    timeline = cdc.BankTimeline(4 * P, writes, requests)
    out_x, _, _, _ = cdc.Cdc(P).step(fe_x, fe_y, np.arange(words) + 500, timeline)
    ideal_x, _ = float_model.cdc_float(fe_x, fe_y, float_model.cd_bank(P, -cd_value))
    assert float_model.snr_db(ideal_x[5:], out_x[5:]) > 40


def test_bank_swap_waits_for_end_of_writes():
    writes = [(10 + a, a, 0) for a in range(8)]
    timeline = cdc.BankTimeline(16, writes, [12])
    assert timeline.swaps == [18]
    assert timeline.swap_acks() == [19]
    assert timeline.select_at(18) == 0 and timeline.select_at(19) == 1


# ---- dt_cde ------------------------------------------------------------------------------
def test_ramp_constant():
    assert round(cde.ramp_constant(64) * 2 ** 24) == cde.RAMP_STEP


@pytest.mark.parametrize("cd_value", [1500, -900])
def test_cd_scan_finds_dispersion(cd_value):
    P = 16
    blocks_log2 = 6
    words = 32 * (1 << blocks_log2) + 60
    adc, _ = float_model.synthetic_adc(P, words, cd_value, 20.0, seed=4)
    fe_x, fe_y = fe.Fe(P).step(adc)
    model = cdc.Cdc(P)
    _, _, raw, _ = model.step(fe_x, fe_y)
    edges = unpack_edges(pack_cpx(raw.real, raw.imag, 16), model.geometry.nedge)
    cycles = np.arange(words)
    results = cde.Cde(P).run(edges, cycles, [0], lambda name, cycle: {
        "ctl_cde_blocks": blocks_log2, "ctl_cde_flat_ratio": 0}[name])
    assert len(results) == 1
    done, fail, value = results[0]
    assert fail == 0
    assert done == 32 * (1 << blocks_log2) + 26 + 2 * cde.tree_stages(model.geometry.nedge)
    # Within two coarse steps of 50 ps/nm at P = 16
    assert abs(value - cd_value) <= 100


# ---- dt_tr -----------------------------------------------------------------------------
def test_lagrange_weights_exact_points():
    weights = tr.lagrange_weights()
    assert list(weights[0]) == [0, 4096, 0, 0]
    assert list(weights[256]) == [-256, 2304, 2304, -256]
    ideal = 4096 * np.array([float_model.lagrange(mu) for mu in range(512)])
    assert np.max(np.abs(weights - ideal)) <= 0.5


def test_cordic_angle():
    angles = np.linspace(-0.49, 0.49, 41)
    vectors = 2 ** 20 * np.exp(2j * np.pi * angles)
    theta, _ = tr.cordic_angle(np.rint(vectors.real), np.rint(vectors.imag))
    assert np.max(np.abs(theta / 65536 - angles)) < 2e-4


def test_measured_phase_follows_delay():
    """The determinant turns by two turns per symbol of delay, so m follows a
    delay modulo half a symbol, and a clean signal is strong from the Nth
    block of the stretch on."""
    P = 16
    words = 120
    window, _ = tr.COHERENCE[P]
    phases = []
    for delay in (0.0, 0.15):
        adc = _delayed_adc(P, words, delay)
        fe_x, fe_y = fe.Fe(P).step(adc)
        _, _, _, cmp = cdc.Cdc(P).step(fe_x, fe_y)
        edges = unpack_edges(pack_cpx(cmp.real, cmp.imag, 16), 3 * P // 4)
        m, weak = tr.measured_phase(edges[10:], P)
        assert np.all(weak[:window - 1]) and not np.any(weak[window - 1:])
        phases.append(np.angle(np.mean(np.exp(4j * np.pi * m / 2 ** 18))) / (4 * np.pi))
    shift = (phases[1] - phases[0] + 0.25) % 0.5 - 0.25
    assert abs(shift - 0.15) < 0.03


def test_noise_blocks_are_weak():
    """A dark input is weak on every block. Band edges of noise alone are
    mostly weak at any power, from the coherence of the determinant and not
    its magnitude. At C = 4/16 about 11.5% of noise blocks pass at P = 16,
    and the windows of 64 blocks overlap, so the bound of 20% leaves room
    for the spread of 3,000 blocks."""
    P = 16
    window, _ = tr.COHERENCE[P]
    rng = np.random.default_rng(12)
    for scale in (0.0, 300.0, 3000.0):
        noise = rng.normal(size=(3000, 2, 2, 3 * P // 4, 2)) * scale
        edges = np.rint(noise[..., 0]) + 1j * np.rint(noise[..., 1])
        _, weak = tr.measured_phase(edges, P)
        passed = 1 - np.mean(weak[window - 1:])
        if scale == 0.0:
            assert passed == 0
        else:
            assert passed < 0.20, (scale, passed)


def test_coherence_threshold_exact():
    """strong is x2 * 2^(n+4) >= C * B on the sums of the last N blocks: a
    constant d is strong once N blocks are in, and with C = 4/16 at P = 16 a
    window of 64 holding k blocks of opposite sign has |A| / sum |d| =
    (64 - 2k)/64, strong for k = 22 (20/64) and weak for k = 26 (12/64)."""
    P = 16
    window, threshold = tr.COHERENCE[P]
    assert (window, threshold) == (64, 4)
    d_real = np.full(200, 4000, dtype=np.int64)
    d_imag = np.zeros(200, dtype=np.int64)
    _, x1 = tr.cordic(d_real, d_imag)
    strong = tr.coherence_strong(P, d_real, d_imag, x1)
    assert not strong[:window - 1].any() and strong[window - 1:].all()

    # Blocks 100 to 125 flipped
    d_real[100:126] = -4000
    _, x1 = tr.cordic(d_real, d_imag)
    strong = tr.coherence_strong(P, d_real, d_imag, x1)
    assert strong[99] and strong[121] and not strong[125]
    assert (20 * 16 >= threshold * 64) and (12 * 16 < threshold * 64)


def test_coherence_thresholds_per_size():
    """N and C of every build as the phase detector's table gives them, and
    N as the include file's window of 1024 symbols and at most 64 blocks."""
    table = {4: (64, 0), 8: (64, 0), 16: (64, 4), 32: (32, 8), 64: (16, 12)}
    include = Params(files=("dt_tr.vh",))
    for P, (window, threshold) in table.items():
        assert tr.COHERENCE[P] == (window, threshold)
        assert window == min(include.TR_COH_MAX, include.TR_COH_SYMBOLS // P)


def _delayed_adc(P, words, delay, seed=9):
    rng = np.random.default_rng(seed)
    count = words * P + 64
    adc = []
    freq = np.fft.fftfreq(2 * count, d=0.5)
    shape = np.where(np.abs(freq) <= 0.4, 1.0, np.where(np.abs(freq) <= 0.6, np.sqrt(
        0.5 * (1 + np.cos(np.pi / 0.2 * (np.abs(freq) - 0.4)))), 0.0))
    for _ in range(2):
        symbols = (rng.choice([-1, 1], count) + 1j * rng.choice([-1, 1], count)) / np.sqrt(2)
        up = np.zeros(2 * count, dtype=complex)
        up[::2] = symbols
        signal = np.fft.ifft(np.fft.fft(up) * shape * np.exp(-2j * np.pi * freq * delay))
        signal *= 40 / np.sqrt(np.mean(np.abs(signal) ** 2))
        adc += [signal.real, signal.imag]
    samples = np.clip(np.rint(np.stack(adc)[:, :words * 2 * P]), -128, 127).astype(np.int64)
    return samples.reshape(4, words, 2 * P).transpose(1, 0, 2)


# ---- dt_mimo and dt_eqa ------------------------------------------------------------------
def test_mimo_matches_float_filter():
    P = 8
    rng = np.random.default_rng(6)
    x = rng.integers(-300, 300, (40, 2 * P)) + 1j * rng.integers(-300, 300, (40, 2 * P))
    y = rng.integers(-300, 300, (40, 2 * P)) + 1j * rng.integers(-300, 300, (40, 2 * P))
    taps = rng.integers(-200, 200, (4, 15)) + 1j * rng.integers(-200, 200, (4, 15))
    fixed_x, fixed_y = mimo.Mimo(P).step(x, y, taps)
    float_x, float_y = float_model.mimo_float(x, y, taps / 1024)
    unsaturated = (np.abs(float_x.real) < 500) & (np.abs(float_x.imag) < 500)
    assert np.max(np.abs(fixed_x - float_x)[unsaturated]) <= 0.71
    assert np.all(np.abs(fixed_x.real) <= 512)


def test_centroid_values():
    taps = eqa.bus_from_internal(eqa.spike_taps())
    assert eqa.centroid(taps) == 0
    shifted = np.zeros((4, 15), dtype=complex)
    shifted[0, 8] = 1024
    assert eqa.centroid(shifted) == 512
    shifted[0, 6] = 1024
    assert eqa.centroid(shifted) == 0
    assert eqa.centroid(np.zeros((4, 15))) == 0


def test_cma_loop_converges():
    P = 8
    rng = np.random.default_rng(8)
    count = 1500
    symbols = (rng.choice([-1, 1], (2, count * P)) + 1j * rng.choice([-1, 1], (2, count * P))) * 90
    x = np.repeat(symbols[0], 2)
    y = np.repeat(symbols[1], 2)
    rx = np.rint(0.9 * x + 0.35j * y)
    ry = np.rint(0.35j * x + 0.9 * y)
    loop = eqa.MimoEqa(P, eqa.EqaConfig(mode=1, mu=6, avg=0, cma_r2=16200))
    out_x, _, _ = loop.step(rx.reshape(count, 2 * P), ry.reshape(count, 2 * P))
    spread_start = np.std(np.abs(out_x[:20]))
    spread_end = np.std(np.abs(out_x[-50:]))
    assert spread_end < spread_start / 10


def test_loop_update_lands_one_loop_later():
    """At P = 4 the loop is 16 + CPR_LAT_EQ = 26 clocks, so an update from
    word w is first used by word w + 25."""
    P = 4
    rng = np.random.default_rng(3)
    words = rng.integers(-200, 200, (60, 2 * P)) + 1j * rng.integers(-200, 200, (60, 2 * P))
    loop = eqa.MimoEqa(P, eqa.EqaConfig(mode=1, mu=2, avg=0, cma_r2=5000))
    _, _, taps = loop.step(words, words)
    changes = [k for k in range(1, 60) if not np.array_equal(taps[k], taps[k - 1])]
    assert changes[0] == 25 == loop.eqa.loop_words


# ---- dt_foe and dt_cpr -------------------------------------------------------------------
def test_nco_phasor_quadrants():
    table = foe.sincos_table()
    theta = np.arange(0, 1 << 24, 1 << 14)
    e_real, e_imag = foe.phasor(theta, table)
    ideal = 511 * np.exp(-2j * np.pi * (theta + (1 << 13)) / 2 ** 24)
    assert np.max(np.abs(e_real + 1j * e_imag - ideal)) < 1.0


def test_coarse_angle():
    for turns in (-0.4, -0.05, 0.0, 0.01, 0.3):
        z = 3e5 * np.exp(2j * np.pi * turns)
        assert abs(foe.coarse_angle(round(z.real), round(z.imag)) / 2 ** 24 - turns) < 1e-5


def test_test_phase_quantizer_against_angle():
    rng = np.random.default_rng(4)
    vectors = rng.standard_normal(5000) + 1j * rng.standard_normal(5000)
    scaled = np.rint(vectors * 5000)
    tp = cpr.test_phase(scaled.real.astype(np.int64), scaled.imag.astype(np.int64))
    ideal = np.angle(-scaled) / (2 * np.pi) * 32
    error = (tp - ideal + 16) % 32 - 16
    assert np.max(np.abs(error)) <= 0.5 + 1e-9


def test_unwrap_equals_sequential():
    P = 8
    rng = np.random.default_rng(5)
    words = 50
    phase = np.cumsum(rng.standard_normal(words * P) * 0.08)
    symbols = 120 * np.exp(1j * (np.pi / 4 + phase))
    x = (np.rint(symbols.real) + 1j * np.rint(symbols.imag)).reshape(words, P)
    model = cpr.Cpr(P, 256 * P, 16, 8)
    tp, _, _ = model.estimates(x, np.ones(words, dtype=bool))
    sequential = []
    quadrant = 0
    last = 0
    for value in tp.reshape(-1):
        d = int(value) - last
        quadrant = (quadrant + (1 if d < -16 else -1 if d > 15 else 0)) % 4
        sequential.append(quadrant)
        last = int(value)

    class Always:
        def __call__(self, cycle):
            return 1
    out_x, _, _ = model.run(x, x, np.zeros(words, dtype=np.int64), np.ones(words, dtype=bool),
                            Always(), [], (8, 3))
    _, y_real, y_imag = model.estimates(x, np.ones(words, dtype=bool))
    turns = np.array(sequential).reshape(words, P)
    expect_real, expect_imag = cpr.quarter_turns(y_real, y_imag, turns)
    assert np.array_equal(out_x, expect_real + 1j * expect_imag)


# ---- floating-point bound ------------------------------------------------------------------
def test_fixed_point_loss_is_bounded():
    stages = float_model.compare_datapath(16, 200)
    for name, value in stages.items():
        assert value > 40, name
        assert float_model.penalty_db(value, 15.0) < 0.05


def test_phase_recovery_close_to_float():
    result = float_model.compare_phase_recovery(16, 1500, float_model.QPSK_REFERENCE_ESN0)
    assert result["ser_float"] > 0
    assert result["ser_fixed"] < 1.3 * result["ser_float"] + 5e-4


def test_timing_loop_first_steps():
    P = 16
    base = 0x000100
    settings = {"ctl_tr_loop_en": 1, "ctl_synth_base": base, "ctl_tr_kp": 4,
                "ctl_tr_ki": 8, "ctl_tr_synth_lat": 2, "ctl_tr_rail": tr.RAIL_RESET}
    words = tr.synth_words(P, [(10, 1000)], 30, lambda name, cycle: settings[name])
    # PTW is 10 at P = 16. ep = 1000 from clock 11, so from clock 12
    # p = (-1000 * 2^10) >> 7 and I = (-1000 * 2^26) >> 15, and w from 13.
    # synth_freq has no register, so it shows w in the same clock.
    p = (-1000 << 10) >> 7
    word = (((-1000 << 26) >> 15) >> 16) + p
    assert list(words[:13]) == [base] * 13
    assert words[13] == base + word
    # The new proportional part is sent at 13, enters the line at 14 and is
    # counted in pend three clocks later, which a new s would then see.
    assert words[20] == base + word


def test_timing_loop_disabled_passes_base():
    """With the loop off synth_freq is ctl_synth_base in the same clock, from
    reset on."""
    settings = {"ctl_tr_loop_en": 0, "ctl_synth_base": 0x7FFFF0, "ctl_tr_kp": 0,
                "ctl_tr_ki": 0, "ctl_tr_synth_lat": 0, "ctl_tr_rail": tr.RAIL_RESET}
    words = tr.synth_words(16, [(5, 1 << 20)], 12, lambda name, cycle: settings[name], 4)
    assert all(w == 0x7FFFF0 for w in words)


def test_timing_loop_integrator_rail():
    """A constant phase error drives the integrator into the rail within 13
    updates. The proportional part does not depend on the integrator, so two
    rails give words that differ by exactly the difference of the rails."""
    smoothed = [(10 + 4 * k, 200) for k in range(40)]
    words = {}
    for rail in (5000, 6000):
        settings = {"ctl_tr_loop_en": 1, "ctl_synth_base": 0, "ctl_tr_kp": 4,
                    "ctl_tr_ki": 0, "ctl_tr_synth_lat": 0, "ctl_tr_rail": rail}
        words[rail] = tr.synth_words(16, smoothed, 200, lambda name, cycle: settings[name])
    difference = words[5000][80:] - words[6000][80:]
    assert np.all(difference == 1000)
    assert words[5000][-1] < -5000


def test_smoothing_wraps_half_a_symbol_around_the_centre():
    """s loses half a symbol once it lies half a symbol from 256 c (section 4.5.4)."""
    half = 1 << 17
    assert tr.half_symbol_wrap(half + 5, 0) == half
    assert tr.half_symbol_wrap(-half - 1, 0) == -half
    assert tr.half_symbol_wrap(half - 1, 0) == 0
    assert tr.half_symbol_wrap(-half, 0) == 0
    assert tr.half_symbol_wrap(half + 256 * 100, 100) == half
    assert tr.half_symbol_wrap(half + 256 * 100 - 1, 100) == 0


def _walk(values, config, last, weak=(), shifts=()):
    """A walk on given smoothed phases, one new s every second clock from 10."""
    blocks = [(10 + 2 * i, value, i in weak) for i, value in enumerate(values)]
    return tr.LoopWalk(16, blocks, [], shifts, config, last, smoothing=False)


def _settings(**changes):
    settings = {"ctl_tr_loop_en": 0, "ctl_synth_base": 0, "ctl_tr_kp": 4, "ctl_tr_ki": 8,
                "ctl_tr_synth_lat": 2, "ctl_tr_rail": tr.RAIL_RESET}
    settings.update(changes)
    return settings


def test_timing_lock_window():
    """tr_lock rises at the 64th update of a clean window within 64 of its
    reference, stays 1 through a window of 47 weak blocks, drops at the end
    of a window of 48, and drops when a u leaves the hold tolerance of 256."""
    values = [0] * 260 + [300 << 8] * 4 + [0] * 60
    walk = _walk(values, lambda name, cycle: _settings()[name], 700,
                 weak=set(range(70, 117)) | set(range(130, 178)))
    # The result of a window is present two clocks after its last new s
    last_of = lambda window: 10 + 2 * (64 * window + 63)
    assert walk.lock[last_of(0) + 1] == 0 and walk.lock[last_of(0) + 2] == 1

    # 47 weak blocks in the second window, 48 in the third
    assert walk.lock[last_of(1) + 2] == 1
    assert walk.lock[last_of(2) + 1] == 1 and walk.lock[last_of(2) + 2] == 0

    # A clean fourth window locks again, and 300 against a reference of 0
    # fails the hold tolerance in the fifth
    assert walk.lock[last_of(3) + 2] == 1
    assert walk.lock[last_of(4) + 2] == 0
    assert [value for _, value in walk.windows] == [1, 1, 0, 1, 0]


def test_timing_weak_limits_match_include():
    include = Params(files=("dt_tr.vh",))
    assert (tr.LOCK_WEAK, tr.HOLD_WEAK) == (48, 16)
    assert (include.TR_LOCK_WEAK, include.TR_HOLD_WEAK) == (tr.LOCK_WEAK, tr.HOLD_WEAK)
    assert (include.TR_LOCK_TOL, include.TR_HOLD_TOL) == (tr.LOCK_ENTER, tr.LOCK_HOLD)


def test_timing_weak_block_clears_proportional_part():
    """An update from a weak block sets p to 0 and holds I, so the word
    carries the integrator alone until the next strong block."""
    values = [1000] * 20
    walk = _walk(values, lambda name, cycle: _settings(ctl_tr_loop_en=1)[name], 60,
                 weak={10})
    clock = lambda block: 10 + 2 * block
    # The update of block 10 is at clock(10) + 1, its p and I from + 2
    assert walk.integrator[clock(10) + 2] == walk.integrator[clock(10) + 1]
    assert walk.integrator[clock(11) + 2] != walk.integrator[clock(11) + 1]
    # The word of the weak update is the integrator alone, sent two clocks on
    integrator = int(walk.integrator[clock(10) + 2])
    assert walk.synth[clock(10) + 4] == integrator >> 16


def test_timing_loop_centre_follows_target():
    """The centre steps by one toward g at every 64th strong loop update,
    weak blocks do not count, and it is 0 while the loop is off."""
    enable_at = 5
    off_at = 10 + 2 * 500
    config = lambda name, cycle: _settings(ctl_tr_loop_en=int(enable_at <= cycle < off_at))[name]
    walk = _walk([0] * 600, config, 10 + 2 * 600, weak={30}, shifts=[(8, 1)])
    clock = lambda block: 10 + 2 * block
    # The 64th strong update is that of block 64, with the weak block 30
    # left out, and the centre moves the clock after it
    assert walk.centre[clock(64) + 1] == 0 and walk.centre[clock(64) + 2] == 1
    assert walk.centre[clock(128) + 2] == 2
    assert walk.centre[off_at + 1] == 0


def test_timing_weak_block_holds_smoothed_phase():
    """A weak block leaves s as it is but still counts as an update of u."""
    blocks = [(10 + 2 * i, (5000 if i == 20 else 0), i == 20) for i in range(40)]
    config = lambda name, cycle: _settings()[name]
    walk = tr.LoopWalk(16, blocks, [], (), config, 100)
    smoothed = dict(walk.smoothed_at)
    assert smoothed[10 + 2 * 20] == smoothed[10 + 2 * 19] == 0
    assert len(walk.updates) == 40


def test_timing_lock_refuses_a_moving_phase():
    """Every u of a window must lie within the tolerance of its reference, not
    only the last one."""
    values = [0] * 64 + [0] * 30 + [300 << 8] * 4 + [0] * 30
    walk = _walk(values, lambda name, cycle: _settings()[name], 400)
    last_of = lambda window: 10 + 2 * (64 * window + 63)
    assert walk.lock[last_of(0) + 2] == 1
    assert walk.lock[last_of(1) + 2] == 0


def test_timing_weak_window_holds_integrator():
    """A window of 16 weak blocks sets V, and the strong updates of the next
    window change p but leave I and the centre count alone, while a window
    of 15 weak blocks leaves V at 0. V rises at 16 although the window is
    still clean for lock."""
    values = [1000] * 200
    config = lambda name, cycle: _settings(ctl_tr_loop_en=1)[name]
    clock = lambda block: 10 + 2 * block
    walk = _walk(values, config, 500, weak=set(range(64, 80)))

    # V is taken at the 64th update of the second window (block 127) and
    # holds from two clocks after that block's s
    held = walk.integrator[clock(128) + 1:clock(190) + 1]
    assert np.all(held == held[0])
    assert walk.integrator[clock(127) + 2] != walk.integrator[clock(126) + 2]
    assert walk.windows[1][1] == 1

    # 15 weak blocks: every strong update of the third window moves I
    walk = _walk(values, config, 500, weak=set(range(64, 79)))
    steps = [walk.integrator[clock(b) + 2] != walk.integrator[clock(b) + 1]
             for b in range(128, 191)]
    assert all(steps)


def test_timing_second_move_waits_for_the_centre():
    """A request is taken at once when the new target lies within 768 of the
    centre, and a second one the same way waits until the centre has
    followed the first move to within 256."""
    blocks = [(10 + 2 * i, 0, False) for i in range(17500)]
    config = lambda name, cycle: _settings(ctl_tr_loop_en=1)[name]
    walk = tr.LoopWalk(16, blocks, [], [(20, 1), (200, 1)], config, 10 + 2 * 17500,
                       smoothing=False)
    assert walk.taken[0] == (20, 1)
    second = walk.taken[1][0]
    assert walk.centre[second] == 256 and walk.centre[second - 1] == 255
    assert walk.target[second] == 512 and walk.target[second + 1] == 1024


# ---- dt_eqa delay and DGD engine -------------------------------------------------
def test_engine_delay_and_dgd_of_spikes():
    """A spike one sample above the center tap in xx and yy gives E = 512,
    and spikes one sample either side give one symbol of DGD, which the
    two-term arcsine reads 2.4% low (section 4.7.11)."""
    from dtmodel import eqdet
    taps = np.zeros((4, 15), dtype=complex)
    taps[0, 8] = taps[3, 8] = 1000
    assert eqdet.delay(taps) == 512 and eqdet.dgd(taps) == 0
    taps = np.zeros((4, 15), dtype=complex)
    taps[0, 8] = taps[3, 6] = 1000
    assert eqdet.delay(taps) == 0
    assert abs(eqdet.dgd(taps) - 0.976 * 1024) <= 2
    assert eqdet.delay(np.zeros((4, 15), dtype=complex)) == 0
    assert eqdet.dgd(np.zeros((4, 15), dtype=complex)) == 0


def test_delay_timeline_moves_and_training():
    """D_now takes E + the moves since the start at the ready clock, steps
    with every move, and eqa_delay is D_now of 17 clocks earlier."""
    from dtmodel import eqdet
    taps = np.zeros((4, 15), dtype=complex)
    taps[0, 8] = taps[3, 8] = 1000
    timeline = eqdet.DelayTimeline([0], [taps], starts=[100], moves=[(110, 1), (300, 0)],
                                   inits=[], first=0)
    ready = 100 + eqdet.DELAY_READY
    assert timeline.d_now(ready) == -512 and timeline.d_now(ready + 1) == 512 - 512
    assert timeline.d_now(300) == 0 and timeline.d_now(301) == 512
    assert timeline(ready + 1 + eqdet.DELAY_PIPE) == 0
    assert timeline(301 + eqdet.DELAY_PIPE) == 512
    reset = eqdet.DelayTimeline([0], [taps], starts=[100], moves=[], inits=[120], first=0)
    assert reset.d_now(ready + 5) == 0


def _fractional_row(delay, peak):
    """Hann-windowed sinc row of 15 bus taps at delay samples from the
    centre tap, its largest part peak."""
    index = np.arange(15) - 7
    row = np.sinc(index - delay) * np.hanning(17)[1:-1]
    return np.round(row / np.max(np.abs(row)) * peak) + 0j


def test_delay_timeline_unwraps_after_row_move():
    """A lag-0 X row with a quarter of the energy at +2.2 samples and a Y
    row at +0.2 samples, the Y row moved up by two taps. The engine reads
    the moved pair two symbols low, and D_now must follow the rows, whose
    delays are 1.2 and 2.2 samples by construction. After a ctl_eq_init
    the first result is taken as it is."""
    from dtmodel import eqdet
    before = np.zeros((4, 15), dtype=complex)
    before[0] = _fractional_row(2.2, round(1024 * np.sqrt(1 / 3)))
    before[3] = _fractional_row(0.2, 1024)
    after = before.copy()
    after[3] = np.concatenate([[0, 0], before[3, :-2]])
    assert abs(eqdet.delay(after) - 2.2 * 512) > 1024, "the moved pair does not alias"
    ready = eqdet.DELAY_READY
    timeline = eqdet.DelayTimeline([0, 201], [before, after], starts=[100, 300],
                                   moves=[(200, 0)], inits=[], first=0)
    assert abs(timeline.d_now(100 + ready + 1) - 1.2 * 512) <= 8
    assert timeline.d_now(201) == timeline.d_now(100 + ready + 1) + 512
    assert abs(timeline.d_now(300 + ready + 1) - 2.2 * 512) <= 8
    restarted = eqdet.DelayTimeline([0, 201], [before, after], starts=[100, 300],
                                    moves=[(200, 0)], inits=[250], first=0)
    assert restarted.d_now(300 + ready + 1) == eqdet.delay(after)


def test_reload_after_reset_init_and_firing():
    """eqa_reload is set by reset, a ctl_eq_init and a firing, and clears in
    the clock after the next start, which after a ctl_eq_init must come
    INIT_WAIT clocks after the pulse and after a firing once its hold has
    run out."""
    from dtmodel import eqa
    hold = eqa.RELOAD_SYMBOLS // 16
    reload = eqa.reload_function([1000], [10, 52, 60, 1100, 1000 + hold + 5], [50], 16, first=0)
    assert reload(0) and reload(10) and not reload(11)
    assert not reload(50) and reload(51) and reload(60) and not reload(61)
    assert eqa.INIT_WAIT == 4
    assert not reload(1000) and reload(1001) and reload(1101)
    assert reload(1000 + hold + 5) and not reload(1000 + hold + 6)
    merged = eqa.reload_function([100], [120, 100 + hold + 1, 100 + hold + 2], [101], 16, first=0)
    assert reload(0) and merged(119) and not merged(121)


def _quadratic_taps(curve, slope=0.0):
    """Integer taps of a common filter with phase curve*f^2 + slope*f over
    the band, the same in xx and yy and zero across."""
    freq = np.linspace(-0.5, 0.5, 257)
    index = np.arange(15) - 7
    basis = np.exp(-1j * np.pi * np.outer(freq, index))
    target = np.exp(-1j * (curve * freq**2 + slope * freq))
    row = np.linalg.lstsq(basis, target, rcond=None)[0]
    row *= 1000 / np.abs(np.concatenate([row.real, row.imag])).max()
    row = np.round(row.real) + 1j * np.round(row.imag)
    taps = np.zeros((4, 15), dtype=complex)
    taps[0] = taps[3] = row
    return taps


def test_engine_curvature_of_quadratic_phase():
    """b is the curvature of the determinant's phase over -1/8, 0 and +1/8
    (section 4.7.11): a phase c*f^2 in each of xx and yy gives a determinant
    phase of 2c*f^2 and b = -2 * 2c/64 turns, whatever a linear phase adds.
    A spike has none, within the CORDIC's few LSB."""
    from dtmodel import eqdet
    spike = np.zeros((4, 15), dtype=complex)
    spike[0, 8] = spike[3, 8] = 1000
    assert abs(eqdet.curvature(spike)) <= 4
    index = np.arange(15) - 7

    def det_phase(taps, freq):
        w = [np.sum(row * np.exp(-1j * np.pi * freq * index)) for row in taps]
        return np.angle(w[0] * w[3] - w[1] * w[2])

    for curve in (-6.0, -2.0, 2.0, 6.0):
        for slope in (0.0, 1.5):
            taps = _quadratic_taps(curve, slope)
            # float curvature of the same integer taps, and the channel's own
            turns = (det_phase(taps, 0.125) + det_phase(taps, -0.125)
                     - 2 * det_phase(taps, 0.0)) / (2 * np.pi)
            exact = (turns + 0.5) % 1.0 - 0.5
            ideal = -2 * 2 * curve / 64 / (2 * np.pi)
            b = eqdet.curvature(taps)
            assert abs(b - 65536 * exact) <= 8, (curve, slope, b, 65536 * exact)
            assert abs(exact - ideal) <= 0.1 * abs(ideal), (curve, slope, exact, ideal)
    # the delay is the slope's and the curvature does not move it
    assert eqdet.delay(_quadratic_taps(4.0)) == eqdet.delay(_quadratic_taps(0.0))


def test_curvature_filter_start_and_gain():
    """The first result loads directly, the shift grows as the count passes
    1, 3, 7, 15 and 31, and a constant b is then held exactly (section
    4.7.11)."""
    from dtmodel import eqdet
    state = eqdet.CurvatureFilter()
    assert (state.value, state.valid) == (0, 0)
    assert state.take(1000) == 1000 and state.valid == 1
    assert state.take(2000) == 1500
    for _ in range(400):
        state.take(300)
    # the floor of the shifted step leaves the state up to 31 LSB under 32 b
    assert 299 <= state.value <= 300 and state.count == 31
    # gain of 1/32 in steady state
    before = state.acc
    state.take(300 + 64)
    assert state.acc - before == (32 * 364 - before) >> 5
    # a b that wraps is followed through the wrap
    state.clear()
    state.take(32767)
    assert state.take(-32768) in (32767, -32768)


def test_curvature_timeline_shows_and_cancels():
    """eqa_curv shows a result 3 clocks after the delay is ready, and a
    ctl_eq_init within those clocks cancels it and clears the bit."""
    from dtmodel import eqdet
    taps = _quadratic_taps(4.0)
    b = eqdet.curvature(taps)
    ready = 100 + eqdet.DELAY_READY
    timeline = eqdet.DelayTimeline([0], [taps], starts=[100, 400], moves=[], inits=[],
                                   first=0)
    assert timeline.curv(ready + 2) == (0, 0)
    assert timeline.curv(ready + 3) == (b, 1)
    cancelled = eqdet.DelayTimeline([0], [taps], starts=[100], moves=[],
                                    inits=[ready + 2], first=0)
    assert cancelled.curv(ready + 3) == (0, 0) and cancelled.curv(ready + 100) == (0, 0)
    later = eqdet.DelayTimeline([0], [taps], starts=[100, 400], moves=[], inits=[300],
                                first=0)
    assert later.curv(ready + 3) == (b, 1) and later.curv(301) == (0, 0)
    assert later.curv(400 + eqdet.DELAY_READY + 3) == (b, 1)


def test_curvature_restarts_at_firing():
    """A singular firing restarts the filter and clears eqa_curv_valid in
    the next clock, a run in flight at the firing adds nothing, and the
    first result on the reloaded taps loads the filter directly. A row
    move does not restart it (section 4.7.11)."""
    from dtmodel import eqa, eqdet
    p = 16
    hold = eqa.RELOAD_SYMBOLS // p
    ready = eqdet.DELAY_READY
    old, new = _quadratic_taps(4.0), _quadratic_taps(-2.0)
    b_old, b_new = eqdet.curvature(old), eqdet.curvature(new)
    assert b_old != b_new
    fire = 300
    late = fire + hold + 10
    starts = [100, fire - 10, late]
    reload = eqa.reload_function([fire], starts, [], p, first=0)
    timeline = eqdet.DelayTimeline([0, fire + 1], [old, new], starts, moves=[], inits=[],
                                   first=0, reload=reload, replacements=[fire], firings=[fire])
    assert timeline.curv(fire) == (b_old, 1)
    assert timeline.curv(fire + 1) == (0, 0)
    assert timeline.curv(fire - 10 + ready + 3) == (0, 0)
    assert timeline.curv(late + ready + 2) == (0, 0)
    assert timeline.curv(late + ready + 3) == (b_new, 1)

    # a firing while a result is pending cancels it
    for offset in range(3):
        pending = [100 + ready + offset]
        cancelled = eqdet.DelayTimeline([0], [old], [100], moves=[], inits=[], first=0,
                                        reload=eqa.reload_function(pending, [100], [], p, 0),
                                        replacements=pending, firings=pending)
        assert cancelled.curv(100 + ready + 3) == (0, 0), offset
    with pytest.raises(ValueError):
        eqdet.DelayTimeline([0], [old], [100], moves=[], inits=[], first=0, firings=[fire])

    moved = eqdet.DelayTimeline([0], [old], [100, 400], moves=[(200, 0)], inits=[], first=0,
                                replacements=[200])
    assert moved.curv(201) == (b_old, 1)
    assert moved.curv(400 + ready + 3) == (b_old, 1)


def test_curvature_waits_after_init():
    """A run that starts within INIT_WAIT clocks after a ctl_eq_init is on
    a training filtered with the replaced taps and does not enter the
    filter, and one that starts a clock later does."""
    from dtmodel import eqa, eqdet
    taps = _quadratic_taps(4.0)
    b = eqdet.curvature(taps)
    shown = 100 + eqdet.DELAY_READY + 3
    early = eqdet.DelayTimeline([0], [taps], [100], moves=[], inits=[100 - eqa.INIT_WAIT],
                                first=0)
    assert early.curv(shown) == (0, 0) and early.curv(shown + 1000) == (0, 0)
    ready = eqdet.DelayTimeline([0], [taps], [100], moves=[], inits=[99 - eqa.INIT_WAIT],
                                first=0)
    assert ready.curv(shown - 1) == (0, 0) and ready.curv(shown) == (b, 1)


def _valid_by_clock(starts, inits, replacements, end):
    """eqa_delay_valid's D_now bit stepped clock by clock from the rules of
    the valid bit (section 4.7.11), with the engine idle between runs."""
    from dtmodel import eqdet
    inits, replacements, starts = set(inits), set(replacements), set(starts)
    valid = ok = wait = 0
    ready_at = None
    out = []
    for clock in range(end):
        out.append(valid)
        starting = clock in starts and clock not in inits and ready_at in (None, clock)
        if clock in inits or clock in replacements:
            valid, ok, wait = 0, 0, 4
            if clock in inits or ready_at == clock:
                ready_at = None
            if starting:
                ready_at = clock + eqdet.DELAY_READY
            continue
        if ready_at == clock:
            valid = ok
            ready_at = None
        if starting:
            ok = int(wait == 0)
            ready_at = clock + eqdet.DELAY_READY
        wait = max(wait - 1, 0)
    return out


def test_delay_valid_follows_replacements():
    """eqa_delay_valid is low from every replacement until a result of a run
    that started at least 5 clocks after it, with no replacement up to its
    ready clock, and eqa_delay_valid is that bit 17 clocks later."""
    from dtmodel import eqdet
    taps = np.zeros((4, 15), dtype=complex)
    taps[0, 7] = taps[3, 7] = 1000
    starts = [100 + 300 * k for k in range(8)]
    cases = [
        ((), ()),
        ((), (395,)),
        ((), (396,)),
        ((), (400,)),
        ((), (436,)),
        ((), (437,)),
        ((), (420, 1000)),
        ((396,), ()),
        ((395,), (1036,)),
        ((), (101, 699, 1300)),
    ]
    for inits, replacements in cases:
        timeline = eqdet.DelayTimeline([0], [taps], starts=starts, moves=[], inits=inits,
                                       first=0, replacements=replacements)
        want = _valid_by_clock(starts, inits, replacements, 2600)
        got = [timeline.valid_now(clock) for clock in range(2600)]
        assert got == want, (inits, replacements)
        for clock in (200, 700, 1500, 2400):
            assert timeline.valid(clock + eqdet.DELAY_PIPE) == timeline.valid_now(clock)
    plain = eqdet.DelayTimeline([0], [taps], starts=starts, moves=[], inits=[], first=0)
    ready = 100 + eqdet.DELAY_READY
    assert plain.valid_now(ready) == 0 and plain.valid_now(ready + 1) == 1
    near = eqdet.DelayTimeline([0], [taps], starts=starts, moves=[], inits=[], first=0,
                               replacements=[396])
    assert near.valid_now(397) == 0 and near.valid_now(437) == 0
    assert near.valid_now(736) == 0 and near.valid_now(737) == 1
    far = eqdet.DelayTimeline([0], [taps], starts=starts, moves=[], inits=[], first=0,
                              replacements=[395])
    assert far.valid_now(436) == 0 and far.valid_now(437) == 1


def test_timestamp_withheld_on_delay_valid():
    """A training whose eqa_delay_valid is low 14 clocks after it is no
    stamp and does not close the average, so the next stamp takes its own
    d and no average holds a delay from before the replacement."""
    from dtmodel import fsync as fsync_model
    params = Params(16)
    sync = fsync_model.Fsync(16, params.FRAME_LEN, params.TRAIN_LEN, params.PILOT_GAP)
    words = sync.fp.words
    cycles = np.arange(0, 6 * words)
    index = cycles % words
    found = np.ones(cycles.size, dtype=bool)
    lane = np.zeros(cycles.size, dtype=np.int64)
    conj = np.zeros(cycles.size, dtype=np.int64)
    low_from, low_to = 2 * words - 10, 3 * words + 40

    def delay(cycle):
        return 1024 if low_from <= cycle < low_to else 0

    def terms(cycle):
        late = cycle + fsync_model.CENT_DELAY
        return (16 * cycle, 0, delay(late), 0, 0, 0, 1, int(not low_from <= late < low_to))
    terms.k0 = 0
    stamps = sync.timestamps(cycles, found, lane, index, conj, lambda cycle: True, terms)
    stamped = [cycle - fsync_model.TS_DELAY for cycle, _ in stamps]
    assert stamped == [0, words, 4 * words, 5 * words]
    shift = 4 + int(np.log2(words))
    for t0, (_, value) in zip(stamped, stamps):
        assert value == 64 * 16 * t0 + ((8 * words) >> shift)


def test_timestamp_curvature_term_and_valid_bit():
    """A training with eqa_curv_valid low is no stamp and does not open the
    average, and q = (curv * (Fo >>> 9) + 2^15) >>> 16 joins the fixed part
    (section 4.8.7)."""
    from dtmodel import fsync as fsync_model
    params = Params(16)
    sync = fsync_model.Fsync(16, params.FRAME_LEN, params.TRAIN_LEN, params.PILOT_GAP)
    words = sync.fp.words
    cycles = np.arange(0, 4 * words)
    index = cycles % words
    found = np.ones(cycles.size, dtype=bool)
    lane = np.zeros(cycles.size, dtype=np.int64)
    conj = np.zeros(cycles.size, dtype=np.int64)

    def run(curv, valid_from, freq):
        def terms(cycle):
            return (16 * cycle, 0, 0, 0, freq, curv, int(cycle >= valid_from), 1)
        terms.k0 = 0
        return sync.timestamps(cycles, found, lane, index, conj, lambda cycle: True, terms)

    plain = run(0, 0, 1 << 20)
    held = run(0, words, 1 << 20)
    assert len(held) == len(plain) - 1 and held == plain[1:]
    bent = run(3240, 0, 589824)
    flat = run(0, 0, 589824)
    q = (3240 * (589824 >> 9) + (1 << 15)) >> 16
    assert q == 57
    shift = 4 + int(np.log2(words))
    for (cycle_a, a), (cycle_b, b) in zip(bent, flat):
        assert cycle_a == cycle_b
        assert a - b == ((words * q + 8 * words) >> shift) - ((8 * words) >> shift)


class _Level:
    def __init__(self, value):
        self.value = value

    def __call__(self, cycle):
        return self.value

    def first_low(self, after, upto=None):
        return None if self.value else after + 1


def test_fine_loop_follows_pilot_rotation():
    pilots = []
    for k in range(6):
        turn = np.exp(1j * (0.3 + 0.05 * k))
        error = (int(round(200 * turn.real)), int(round(200 * turn.imag)))
        pilots.append((100 + 16 * k, [[error, error]]))
    settings = {"ctl_foe_kp": 2, "ctl_foe_ki": 6}
    changes, done = foe.Foe.frequency([(50, 1000)], pilots, _Level(1), _Level(1),
                                      lambda name, cycle: settings[name])
    assert done == [(50, 1000)]
    assert changes[1] == (50, 1000)
    # The first pilot is only stored, so the first step lands at 116 + 3
    assert changes[2][0] == 119
    assert all(value > 1000 for _, value in changes[2:])
    first, second = pilots[0][1][0][0], pilots[1][1][0][0]
    eps = 2 * (second[1] * first[0] - second[0] * first[1])
    # Acquisition gear: both shifts one less
    assert changes[2][1] == 1000 + (eps >> 5) + (eps >> 1)


def test_fine_loop_reads_every_pilot_of_a_word():
    """Two slots per word: the first is compared with the stored pilot, the
    second with the first, and an all-zero slot is absent."""
    settings = {"ctl_foe_kp": 3, "ctl_foe_ki": 5}
    a, b, c = (100, 0), (90, 40), (70, 70)
    pilots = [(100, [[a, a], [b, b]]), (110, [[c, c], [(0, 0), (0, 0)]])]
    changes, _ = foe.Foe.frequency([(50, 0)], pilots, _Level(1), _Level(1),
                                   lambda name, cycle: settings[name])

    def step(new, old):
        return 2 * (new[1] * old[0] - new[0] * old[1])
    first = step(b, a)
    second = step(c, b)
    values = dict(changes)
    grown = first >> 4
    assert values[103] == grown + (first >> 2)
    grown += second >> 4
    assert values[113] == grown + (second >> 2)


def test_fine_loop_gear_changes_after_256_updates():
    settings = {"ctl_foe_kp": 6, "ctl_foe_ki": 4}
    pilots = [(100 + 2 * k, [[(100, 0), (100, 0)]] if k % 2 == 0 else [[(0, 100), (0, 100)]])
              for k in range(259)]
    changes, _ = foe.Foe.frequency([(50, 0)], pilots, _Level(1), _Level(1),
                                   lambda name, cycle: settings[name])
    values = dict(changes)
    # Steps alternate +-20000, so the proportional term shows the gear
    assert values[100 + 2 * 256 + 3] - values[100 + 2 * 255 + 3] == (-20000 >> 3) + (-20000 >> 5) - (20000 >> 5)
    grown = values[100 + 2 * 256 + 3] - (-20000 >> 5)
    assert values[100 + 2 * 257 + 3] == grown + (20000 >> 4) + (20000 >> 6)


def test_singularity_rule_and_reinit():
    taps = np.zeros((4, 15), dtype=complex)
    taps[0, 7] = 1024
    taps[1, 6] = 300j
    assert not eqa.singular(taps)
    parallel = taps.copy()
    parallel[2], parallel[3] = taps[0], taps[1]
    assert eqa.singular(parallel)
    h_int = parallel * 1024
    h_int[1, 3] = -(1 << 21) + 5j
    fresh = eqa.reinit_y(h_int)
    assert np.array_equal(fresh[:2], h_int[:2])
    assert fresh[2, 14 - 6] == -np.conj(h_int[1, 6])
    assert fresh[3, 14 - 7] == np.conj(h_int[0, 7])
    # -2^21 saturates on negation
    assert fresh[2, 11].real == (1 << 21) - 1
    assert eqa.singular_shift(eqa.bus_from_internal(fresh)) is None
    # The X row's weight lies near tap 4, so only a reload about r leaves no delay
    centre = eqa.reload_centre(eqa.bus_from_internal(h_int))
    assert centre == 8
    assert eqa.row_delay(eqa.bus_from_internal(fresh))
    assert not eqa.singular(eqa.bus_from_internal(eqa.reinit_y(h_int, centre)))
    # A row below the energy floor never fires, whatever its correlation
    weak = taps.copy()
    weak[2, 7] = 60
    weak[3, 7] = -1
    assert not eqa.singular(weak)
    weak[2, 7] = 256
    assert eqa.singular(weak)


def _still_run(h_int, words=40, **kwargs):
    """The model on zero samples, so CMA leaves the taps as they are."""
    P = 4
    model = eqa.Eqa(P)
    model.h_int = h_int
    symbols = np.full((words, P), 128 + 0j)
    samples = np.zeros((words, 2 * P), dtype=complex)
    cycles = 20 + np.arange(words)
    timeline, _ = model.run(samples, samples, symbols, symbols, cycles,
                            eqa.EqaConfig(mode=1, mu=4, avg=0, cma_r2=16384), **kwargs)
    return model, timeline


def _pair_apart(x_tap, y_tap):
    h_int = np.zeros((4, 15), dtype=complex)
    h_int[0, x_tap] = 1 << 20
    h_int[1, x_tap - 1] = 1 << 18
    h_int[2, y_tap] = 3 << 18
    h_int[3, y_tap - 1] = 3 << 16
    return h_int


def test_singularity_blocked_after_move():
    """Rows one symbol apart would fire at clock 35 on the copy of clock 15
    (the first copy, at clock -1, holds the reset spike). A row move applied
    at clock 10 restarts the cycle with a copy at 11, so the firing comes at
    31, and the reload is reversed about the moved X row."""
    h_int = np.zeros((4, 15), dtype=complex)
    h_int[0, 9] = 1 << 20
    h_int[2, 7] = 1 << 20
    assert eqa.singular_shift(eqa.bus_from_internal(h_int)) == 2
    model, timeline = _still_run(h_int, row_moves=[(10, 0, 1)])
    assert model.row_moves == [(10, 0, 1)]
    assert model.singular_cycles == [31]
    moved = eqa.move_row(h_int, 0, 1)
    assert eqa.reload_centre(eqa.bus_from_internal(moved)) == 14
    reloaded = [taps for cycle, taps in timeline if cycle == 33]
    assert reloaded and np.array_equal(reloaded[0], eqa.bus_from_internal(eqa.reinit_y(moved, 14)))


def test_singularity_fires_once_on_a_parallel_start():
    h_int = np.zeros((4, 15), dtype=complex)
    h_int[0, 7] = h_int[2, 7] = 1 << 20
    h_int[1, 5] = h_int[3, 5] = 1 << 18
    model, timeline = _still_run(h_int)
    assert model.singular_cycles == [35]
    assert timeline[1][0] == 37
    assert np.array_equal(timeline[1][1], eqa.bus_from_internal(eqa.reinit_y(h_int)))
    assert len(timeline) == 2


@pytest.mark.parametrize("x_tap, y_tap, shift, centre", [
    (9, 5, 4, 18), (5, 9, -4, 10), (10, 4, 6, 20), (4, 10, -6, 8)])
def test_singularity_pair_symbols_apart(x_tap, y_tap, shift, centre):
    """Both rows on one polarization two or three symbols apart. The shifts
    of one symbol either way do not see the pair, the wider test fires at
    clock 35 on the copy of clock 15 at the pair's own shift, and the Y row
    is reloaded about twice the X row's centroid, which is 2 x_tap - 0.12
    here and rounds to 2 x_tap."""
    h_int = _pair_apart(x_tap, y_tap)
    bus = eqa.bus_from_internal(h_int)
    for near in (-2, 0, 2):
        c_real, c_imag = (part >> 12 for part in eqa.row_correlation(bus, near))
        assert 4 * (c_real ** 2 + c_imag ** 2) <= 3 * (int(np.sum(np.abs(bus[:2]) ** 2)) >> 12) * \
            (int(np.sum(np.abs(bus[2:]) ** 2)) >> 12)
    assert eqa.singular_shift(bus) == shift
    assert eqa.reload_centre(bus) == centre
    model, timeline = _still_run(h_int)
    assert model.singular_cycles == [35]
    assert model._control.watch.shifts == [shift]
    reloaded = [taps for cycle, taps in timeline if cycle == 37]
    assert reloaded and np.array_equal(reloaded[0], eqa.bus_from_internal(eqa.reinit_y(h_int, centre)))
    assert eqa.singular_shift(reloaded[0]) is None


def test_singularity_restarts_on_init():
    """A ctl_eq_init at clock 5 clears the flag and loads the spike, which
    is not singular, so the pair three symbols apart never fires."""
    model, _ = _still_run(_pair_apart(10, 4), init_cycles=[5])
    assert model.singular_cycles == []


def test_singularity_cycle_takes_a_later_change():
    """The copies are taken at clocks -1, 15, 31 and so on. A pair two
    symbols apart built by a row move at clock 0 is on the bus from 1, its
    cycle restarts with a copy at 1, and it fires at 21 instead of 35."""
    h_int = _pair_apart(7, 5)
    assert eqa.singular_shift(eqa.bus_from_internal(h_int)) == 2
    model, _ = _still_run(h_int, row_moves=[(0, 1, 1)])
    assert model.row_moves == [(0, 1, 1)]
    assert eqa.singular_shift(eqa.bus_from_internal(eqa.move_row(h_int, 1, 1))) == 4
    assert model.singular_cycles == [21]
    assert model._control.watch.shifts == [4]


@pytest.mark.parametrize("name", ["30 ps 6 dB", "30 ps 6 dB along the axes"])
def test_singularity_quiet_on_a_converged_pair(name):
    """A healthy pair converged by CMA in the floating-point loop behind
    30 ps DGD and 6 dB PDL scores well below 3/4 at every shift, its
    smoothed row centroids lie within 2.5 taps, and the watch over its
    bus taps does not fire."""
    from dtmodel import eqfloat
    case = [c for c in eqfloat.SINGULAR_CASES if c[0] == name][0]
    _, samples = eqfloat.channel_samples(case, 1, 2048 * 64 + 4096)
    loop = eqfloat.Loop(samples, 64)
    loop.run(2048, "cma", 7, False)
    bus = eqfloat.bus_filters(loop)
    scores = eqfloat.shift_scores(bus)
    assert set(scores) == set(range(-14, 15, 2))
    assert max(scores.values()) < 0.3
    assert max(v for s, v in scores.items() if abs(s) >= 4) < 0.05
    assert abs(_smoothed_gap(bus)) < 2.5
    assert eqa.singular_shift(bus) is None
    assert not eqa.row_delay(bus)
    model, _ = _still_run(np.round(bus) * 1024)
    assert model.singular_cycles == []


# ---- Row delay test ----------------------------------------------------------------

def _spec_delay(bus):
    """Delay verdict and r in plain integers, with N' summed from tap 14
    down as the detector sums it."""
    def smooth(values):
        padded = [0] + values + [0]
        return [(padded[m] + 2 * padded[m + 1] + padded[m + 2] + 2) >> 2 for m in range(15)]

    found = []
    for filters in ((0, 1), (2, 3)):
        energy = [0] * 15
        for f in filters:
            for part in (bus[f].real, bus[f].imag):
                taps = smooth([int(v) for v in part])
                for m in range(15):
                    energy[m] += taps[m] * taps[m]
        total, moment = energy[14], 0
        for m in range(13, -1, -1):
            moment += total
            total += energy[m]
        found += [total >> 8, moment >> 8]
    ex, nx, ey, ny = found
    delay = 2 * abs(nx * ey - ny * ex) > 5 * ex * ey and ex >= 256 and ey >= 256
    return delay, sum(1 for j in range(28) if 4 * nx > (2 * j + 1) * ex)


def _smoothed_gap(bus):
    """X row centroid less Y row centroid in taps, smoothed without rounding."""
    energy = np.zeros((4, 15))
    for f in range(4):
        energy[f] = np.abs(np.convolve(bus[f], [0.25, 0.5, 0.25], mode="same")) ** 2
    x_row, y_row = energy[0] + energy[1], energy[2] + energy[3]
    index = np.arange(15)
    return (x_row @ index) / x_row.sum() - (y_row @ index) / y_row.sum()


def _x_double_centre(bus, smoothed=True):
    energy = np.zeros(15)
    for f in range(2):
        taps = np.convolve(bus[f], [0.25, 0.5, 0.25], mode="same") if smoothed else bus[f]
        energy += np.abs(taps) ** 2
    return 2 * (energy @ np.arange(15)) / energy.sum()


def _spike_rows(x_tap, y_tap, x_size=1024, y_size=1024):
    bus = np.zeros((4, 15), dtype=complex)
    bus[0, x_tap] = x_size
    bus[3, y_tap] = y_size
    return bus


def test_row_delay_threshold_and_floor():
    """A spike of 1024 smooths to (256, 512, 256) and two beside each other
    to (256, 768, 768, 256), whose moments drop no bits at the shift of 8.
    Centroids exactly 2.5 taps apart therefore do not fire, and 3 apart do.
    A spike of 418 smooths to (105, 209, 105), energy 65,731 and
    ex' = 256, the floor. One of 417 gives 255. Rounding half up makes a
    negative spike need one more: -419 smooths to (-105, -209, -105) and
    -418 to (-104, -209, -104)."""
    assert np.array_equal(eqa.smooth_taps(_spike_rows(5, 8))[0, 4:7], [256, 512, 256])
    assert eqa.smoothed_moments(_spike_rows(5, 8)) == (1536, 5 * 1536, 1536, 8 * 1536)
    wide = _spike_rows(5, 7)
    wide[3, 8] = 1024
    assert eqa.smoothed_moments(wide) == (1536, 5 * 1536, 5120, 38400)
    assert not eqa.row_delay(wide)
    assert not eqa.row_delay(wide[[2, 3, 0, 1]])
    assert eqa.row_delay(_spike_rows(5, 8))
    assert eqa.row_delay(_spike_rows(8, 5))
    assert eqa.singular_shift(_spike_rows(5, 8)) is None
    assert eqa.smoothed_moments(_spike_rows(3, 11, y_size=418))[2] == 256
    assert eqa.smoothed_moments(_spike_rows(3, 11, y_size=417))[2] == 255
    assert eqa.row_delay(_spike_rows(3, 11, y_size=418))
    assert not eqa.row_delay(_spike_rows(3, 11, y_size=417))
    assert eqa.row_delay(_spike_rows(11, 3, x_size=-419))
    assert not eqa.row_delay(_spike_rows(11, 3, x_size=-418))
    # Rounding half up: -3 smooths to -1 beside the tap and -1 on it
    odd = _spike_rows(7, 7, x_size=-3)
    assert np.array_equal(eqa.smooth_taps(odd)[0, 6:9], [-1, -1, -1])


def test_row_delay_matches_plain_arithmetic():
    """The verdict and r on random tap sets, rows of random shape about
    random centres from weak to full scale, against the rule written out
    in plain integers."""
    rng = np.random.default_rng(29)
    index = np.arange(15)
    verdicts, near = [], 0
    for trial in range(400):
        bus = np.zeros((4, 15), dtype=complex)
        for row in range(2):
            centre = rng.uniform(0, 14)
            width = rng.uniform(0.5, 4)
            scale = rng.choice([300, 600, 1500, 4000])
            for f in (2 * row, 2 * row + 1):
                weight = scale * rng.uniform(0, 1) * np.exp(-((index - centre) / width) ** 2)
                values = weight * (rng.normal(size=15) + 1j * rng.normal(size=15))
                bus[f] = (np.clip(np.round(values.real), -2048, 2047)
                          + 1j * np.clip(np.round(values.imag), -2048, 2047))
        delay, centre = _spec_delay(bus)
        assert eqa.row_delay(bus) == delay, trial
        assert eqa.reload_centre(bus) == centre, trial
        verdicts.append(delay)
        if np.abs(bus).sum() and abs(abs(_smoothed_gap(bus)) - 2.5) < 0.25:
            near += 1
    assert 50 < sum(verdicts) < 350
    assert near >= 10


def test_reload_centre_from_smoothed_row():
    """A band pulse about tap 4 with an alternating residue about tap 7,
    the out-of-band part that CMA leaves of the start spike. The raw
    centroid lies near 5.0 and the smoothed one near 4.1, and r follows the
    smoothed row."""
    bus = np.zeros((4, 15), dtype=complex)
    bus[0, 2:7] = [300, 800, 1000, 800, 300]
    bus[0, 6:9] += [-500, 1000, -500]
    bus[1, 3:6] = [150j, 200j, 150j]
    double = _x_double_centre(bus)
    assert abs(double - round(double)) < 0.3
    raw = _x_double_centre(bus, smoothed=False)
    assert abs(raw - round(raw)) < 0.3 and round(raw) - round(double) == 2
    assert eqa.reload_centre(bus) == round(double)


@pytest.fixture(scope="module")
def converged_pair():
    from dtmodel import eqfloat
    _, samples = eqfloat.channel_samples(eqfloat.SINGULAR_CASES[0], 1, 2048 * 64 + 4096)
    loop = eqfloat.Loop(samples, 64)
    loop.run(2048, "cma", 7, False)
    return loop.filters()


def _pair_bus(filters):
    bus = filters * 1024.0
    return np.clip(np.round(bus.real), -2048, 2047) + 1j * np.clip(np.round(bus.imag), -2048, 2047)


def _expect_delay_firing(bus):
    """The watch fires at clock 35 on the copy of clock 15 by the delay
    test alone, and reloads Y about the smoothed X row's centroid, after
    which neither test fires."""
    h_int = bus * 1024
    centre = eqa.reload_centre(bus)
    assert abs(centre - _x_double_centre(bus)) <= 0.62
    model, timeline = _still_run(h_int)
    assert model.singular_cycles == [35]
    assert model._control.watch.shifts == [None]
    assert model._control.watch.delays == [True]
    reloaded = [taps for cycle, taps in timeline if cycle == 37]
    assert reloaded and np.array_equal(reloaded[0], eqa.bus_from_internal(eqa.reinit_y(h_int, centre)))
    assert abs(_smoothed_gap(reloaded[0])) < 1.0
    assert not eqa.singular(reloaded[0])


@pytest.mark.parametrize("distance", [1, 2, -2, 4, -4])
def test_delay_two_polarizations_apart(converged_pair, distance):
    """A healthy pair from the floating-point loop (15 ps DGD, its smoothed
    rows 0.5 tap apart, both outputs at one symbol) with the Y output moved
    distance symbols behind the X output. No shift makes the rows parallel.
    Pairs two and four symbols apart fire the delay test. The pair one
    symbol apart, with the DGD opposing the lag, does not, and its lag is
    left to dt_fsync's lag check."""
    from dtmodel import eqfloat
    bus = _pair_bus(eqfloat.lagged_pair(converged_pair, distance))
    gap = abs(_smoothed_gap(bus))
    assert abs(gap - 2.5) > 0.5
    assert max(eqfloat.shift_scores(bus).values()) < 0.3
    assert eqa.singular_shift(bus) is None
    assert eqa.row_delay(bus) == (abs(distance) >= 2) == (gap > 2.5)
    if abs(distance) >= 2:
        _expect_delay_firing(bus)
    else:
        model, _ = _still_run(bus * 1024)
        assert model.singular_cycles == []


@pytest.mark.parametrize("distance", [2, -2])
def test_delay_one_signal_with_spike_residue(distance):
    """One signal on both outputs of a noise-free input, two symbols apart,
    each row keeping the out-of-band part of its start spike about tap 7.
    The residue holds the raw centroids within 2.5 taps and the rows score
    below 3/4 at every shift, so only the smoothed centroids separate the
    pair."""
    from dtmodel import eqfloat
    _, samples = eqfloat.channel_samples(eqfloat.SINGULAR_CASES[0], 1, 2048 * 64 + 4096,
                                         esn0_db=eqfloat.NOISE_FREE_DB)
    loop = eqfloat.Loop(samples, 64)
    loop.run(2048, "cma", 7, False)
    bus = _pair_bus(eqfloat.noise_free_pair(loop, distance, single=True))
    assert abs(eqfloat.raw_gap(bus)) < 2.4
    assert abs(_smoothed_gap(bus)) > 3.5
    assert max(eqfloat.shift_scores(bus).values()) < 0.5
    assert eqa.singular_shift(bus) is None
    assert eqa.row_delay(bus)
    _expect_delay_firing(bus)


def test_recentering_request_and_move():
    P = 4
    model = eqa.Eqa(P)
    h_int = np.zeros((4, 15), dtype=complex)
    h_int[0, 8] = h_int[3, 8] = 1 << 20
    model.h_int = h_int
    words = 60
    symbols = np.full((words, P), 128 + 0j)
    samples = np.zeros((words, 2 * P), dtype=complex)
    cycles = 100 + np.arange(words)
    timeline, _ = model.run(samples, samples, symbols, symbols, cycles,
                            eqa.EqaConfig(mode=1, mu=4, avg=0, cma_r2=16384), acks=[10, 40])
    # The centroid of +512 is seen 17 clocks after the bus, so the request
    # is decided at 17 and leaves at 18. The ack at 10 comes before it and is ignored.
    assert model.requests == [(18, 1)]
    assert [cycle for cycle, _ in timeline] == [0, 41]
    assert np.array_equal(timeline[1][1], eqa.bus_from_internal(eqa.shift_taps(h_int, 1)))
    assert timeline[1][1][0, 7] == 1024


def test_frame_search_ignores_constant_and_scores_training():
    """With the training mean removed a constant stream scores 0 on every
    hypothesis, and a noise-free training scores E on hypothesis 0."""
    from dtmodel import fsync
    model = fsync.Fsync(16)
    constant = np.full((24, 16), 200 + 200j)
    assert search_metrics_max(model, constant, constant) == 0

    frame = model.fp.frame
    words = []
    for pol in range(2):
        stream = np.full(24 * 16, 200 + 200j)
        stream[64:64 + 64] = 200 * frame.training[pol]
        words.append(stream.reshape(24, 16))
    metrics = fsync.search_metrics(model.fp, words[0], words[1])
    # Training symbol 0 is lane 0 of word 4, delivered with word 4 + D
    assert metrics[4 + model.fp.depth, 0, 0] == model.fp.energy
    assert model.matches(model.fp.energy)


def search_metrics_max(model, words_x, words_y):
    from dtmodel import fsync
    metrics = fsync.search_metrics(model.fp, words_x, words_y)
    return int(metrics[model.fp.depth + 1:].max())


# ============================================================================
# Chunked replay
# ============================================================================

def test_chunked_replay_matches_whole(monkeypatch):
    """dt_cdc, dt_mimo and the dt_eqa gradients give the same words when a
    record goes through in chunks, with a bank swap and a recentering edit
    inside a chunk and at a chunk's first word."""
    P = 4
    rng = np.random.default_rng(17)
    count = 40

    def words(width):
        return (rng.integers(-300, 300, (count, width))
                + 1j * rng.integers(-300, 300, (count, width))).astype(complex)

    fe_x, fe_y = words(2 * P), words(2 * P)
    bank = [(5, a, int(rng.integers(0, 1 << 48))) for a in range(2 * P)]
    taps = (rng.integers(-200, 200, (count, 4, 15))
            + 1j * rng.integers(-200, 200, (count, 4, 15))).astype(complex)
    ack = np.zeros(count, dtype=bool)
    ack[[9, 16, 23]] = True
    direction = np.array([index % 2 for index in range(count)])
    seam_x, seam_y = words(1)[:, 0], words(1)[:, 0]
    errors_x, errors_y = words(P), words(P)

    def replay():
        timeline = cdc.BankTimeline(4 * P, bank, [6])
        out_cdc = cdc.Cdc(P).step(fe_x, fe_y, np.arange(count), timeline)
        out_mimo = mimo.Mimo(P).step(fe_x, fe_y, taps, ack, direction, seam_x, seam_y)
        out_eqa = eqa.Eqa(P).gradients(fe_x, fe_y, errors_x, errors_y)
        return out_cdc + out_mimo + out_eqa

    whole = replay()
    for module in (cdc, mimo, eqa):
        name = "WORD_CHUNK" if hasattr(module, "WORD_CHUNK") else "CHUNK_WORDS"
        monkeypatch.setattr(module, name, 8)
    chunked = replay()
    assert len(whole) == len(chunked)
    for expected, actual in zip(whole, chunked):
        assert np.array_equal(expected, actual)
