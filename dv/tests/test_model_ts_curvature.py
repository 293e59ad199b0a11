# ============================================================================
# test_model_ts_curvature.py : timestamp curvature term against the channel
# ============================================================================
import numpy as np
import pytest

WAVELENGTH  = 1550e-9
LIGHT_SPEED = 299792458.0
SYMBOL_RATE = 25.6e9
NTAP        = 15
PEAK        = 1024

COS_TABLE   = (1024, 946, 724, 392, 0, -392, -724, -946)
SIN_TABLE   = (0, 392, 724, 946, 1024, 946, 724, 392)
ANGLE_TABLE = (8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1)

# Residual CD ps/nm, carrier Hz, DGD ps, PDL dB
CASES = {
    "m300_p0g9":         (-300, 0.9e9, 0, 0),
    "p300_m2g5":         (300, -2.5e9, 0, 0),
    "zero_p1g5_pmd_pdl": (0, 1.5e9, 15, 3),
    "m300_m2g5_pmd_pdl": (-300, -2.5e9, 15, 3),
}


# ---- Engine arithmetic, written from the dt_eqa and dt_fsync sections -------
def _twiddle(k):
    sine = SIN_TABLE[abs(k)] if k >= 0 else -SIN_TABLE[abs(k)]
    return COS_TABLE[abs(k)], sine


def _scaled(values):
    bits = 0
    for value in values:
        for part in (value[0], value[1]):
            while not -(1 << bits) <= part < (1 << bits):
                bits += 1
    shift = max(0, bits - 14)
    return [(real >> shift, imag >> shift) for real, imag in values]


def _determinant(w):
    def mul(p, q):
        return p[0] * q[0] - p[1] * q[1], p[0] * q[1] + p[1] * q[0]

    main, cross = mul(w[0], w[3]), mul(w[1], w[2])
    return main[0] - cross[0], main[1] - cross[1]


def _angle(x, y):
    z = 0
    if x < 0:
        x, y, z = -x, -y, 32768
    for i, step in enumerate(ANGLE_TABLE):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + step
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - step
        z %= 65536
    return z


def _signed16(value):
    value %= 65536
    return value - 65536 if value >= 32768 else value


def engine(taps):
    """E in 1/1024 symbol and b in 1/65536 turn for integer taps[4][15]."""
    upper, lower, centre = [], [], []
    for row in taps:
        a_re = a_im = b_re = b_im = s_re = s_im = 0
        for m in range(NTAP):
            c, s = _twiddle(m - 7)
            h_re, h_im = int(row[m].real), int(row[m].imag)
            a_re += h_re * c
            a_im += h_im * c
            b_re += h_re * s
            b_im += h_im * s
            s_re += h_re * 1024
            s_im += h_im * 1024
        upper.append((a_re + b_im, a_im - b_re))
        lower.append((a_re - b_im, a_im + b_re))
        centre.append((s_re, s_im))

    scaled = _scaled(upper + lower)
    z_plus = _angle(*_determinant(scaled[:4]))
    z_minus = _angle(*_determinant(scaled[4:]))
    z_zero = _angle(*_determinant(_scaled(centre)))

    slope = _signed16(z_plus - z_minus)
    delay = -((slope + 16) >> 5)
    curvature = _signed16(z_plus + z_minus - 2 * z_zero)
    return delay, curvature


def curvature_term(curvature, freq_word, conj=False):
    carrier = -freq_word if conj else freq_word
    return (curvature * (carrier >> 9) + (1 << 15)) >> 16


# ---- Floating-point channel and taps ------------------------------------------
def _rotation(theta, phi):
    return np.array([[np.cos(theta), -np.sin(theta) * np.exp(-1j * phi)],
                     [np.sin(theta) * np.exp(1j * phi), np.cos(theta)]])


def channel(freq, residual, dgd_ps, pdl_db):
    """Jones transfer at freq cycles per symbol from the local oscillator, with
    the residual CD in the fiber's sign, exp(+j pi lambda^2 R f^2 / c)."""
    beta = np.pi * WAVELENGTH**2 * residual * 1e-3 / LIGHT_SPEED * SYMBOL_RATE**2
    spread = dgd_ps * 1e-12 * SYMBOL_RATE
    pmd = np.diag([np.exp(-1j * np.pi * freq * spread), np.exp(1j * np.pi * freq * spread)])
    pdl = np.diag([1.0, 10 ** (-pdl_db / 20)])
    first = _rotation(0.4, 0.7)
    return np.exp(1j * beta * freq**2) * _rotation(1.1, 0.3) @ pdl @ first @ pmd @ first.conj().T


def fitted_taps(residual, carrier, dgd_ps, pdl_db):
    """Integer T/2 taps fitted to the inverse channel over the signal band."""
    freq = np.linspace(carrier - 0.6, carrier + 0.6, 481)
    offset = np.abs(freq - carrier)
    weight = np.where(offset <= 0.4, 1.0, np.cos(np.pi / 2 * (offset - 0.4) / 0.2) ** 2) + 1e-3
    index = np.arange(NTAP) - 7
    basis = np.exp(-1j * np.pi * np.outer(freq, index)) * np.sqrt(weight)[:, None]
    inverse = np.array([np.linalg.inv(channel(f, residual, dgd_ps, pdl_db)) for f in freq])

    taps = np.zeros((4, NTAP), complex)
    for row, (i, j) in enumerate(((0, 0), (0, 1), (1, 0), (1, 1))):
        target = inverse[:, i, j] * np.sqrt(weight)
        taps[row] = np.linalg.lstsq(basis, target, rcond=None)[0]
    taps *= PEAK / np.abs(np.concatenate([taps.real, taps.imag])).max()
    return np.round(taps.real) + 1j * np.round(taps.imag)


def carrier_delay(taps, carrier):
    """Half the phase slope of det W at the carrier, 1/1024 symbol."""
    index = np.arange(NTAP) - 7

    def phase(freq):
        w = [np.sum(row * np.exp(-1j * np.pi * freq * index)) for row in taps]
        return np.angle(w[0] * w[3] - w[1] * w[2])

    step = 1e-4
    slope = np.angle(np.exp(1j * (phase(carrier + step) - phase(carrier - step)))) / (2 * step)
    return -slope / (4 * np.pi) * 1024


# ---- Tests ------------------------------------------------------------------------
@pytest.mark.parametrize("name", sorted(CASES))
def test_delay_at_carrier(name):
    residual, carrier_hz, dgd_ps, pdl_db = CASES[name]
    carrier = carrier_hz / SYMBOL_RATE
    freq_word = int(round(carrier * 2**24))
    taps = fitted_taps(residual, carrier, dgd_ps, pdl_db)

    delay, curvature = engine(taps)
    term = curvature_term(curvature, freq_word)
    reference = carrier_delay(taps, carrier)
    ideal_curvature = -2048 * WAVELENGTH**2 * residual * 1e-3 * SYMBOL_RATE**2 / LIGHT_SPEED
    print(f"{name}: F {freq_word} E {delay} b {curvature} (ideal {ideal_curvature:.0f}) "
          f"q {term} reference {reference:+.1f} error {(delay - term - reference) / 16:+.3f}/64")

    assert abs(curvature - ideal_curvature) <= 0.01 * abs(ideal_curvature) + 16
    assert abs(delay - term - reference) <= 1.5


def test_term_rounding_and_conjugation():
    rng = np.random.default_rng(65)
    for _ in range(2000):
        curvature = int(rng.integers(-32768, 32768))
        freq_word = int(rng.integers(-(1 << 23), 1 << 23))
        exact = curvature * freq_word / 2**25
        assert abs(curvature_term(curvature, freq_word) - exact) <= 1.0
        assert abs(curvature_term(curvature, freq_word, conj=True) + exact) <= 1.0


@pytest.mark.parametrize("name", sorted(CASES))
def test_model_engine_matches(name):
    """The bit-accurate model's engine gives the same E and b as the
    arithmetic above on the fitted taps."""
    import os
    import sys
    sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "model"))
    from dtmodel import eqdet
    residual, carrier_hz, dgd_ps, pdl_db = CASES[name]
    taps = fitted_taps(residual, carrier_hz / SYMBOL_RATE, dgd_ps, pdl_db)
    assert eqdet.delay_and_curvature(taps) == engine(taps)


# ---- Filter restart at a singular firing ------------------------------------------
# b of a P = 64 lock at -874 MHz of carrier offset, on the taps before a
# singular firing in FRAME_LOCK, which carry one polarization on both
# outputs, and on the reloaded rows after it
COLLAPSED_B = (-24922, 3224, 18876, -2676, -14872, 4450, 24754)
RELOADED_B  = (-48, 168, 122, -26, -66, 30)
RESTART_F   = -572785
STAMP_LIMIT = 32                         # 2/64 symbol in 1/1024 symbol


def filtered(results):
    """eqa_curv after each result, from the filter steps of the dt_eqa
    section, starting from a cleared filter."""
    acc, count, out = 0, 0, []
    for b in results:
        difference = ((32 * b - acc + (1 << 20)) % (1 << 21)) - (1 << 20)
        shift = min(int(np.floor(np.log2(count + 1))), 5)
        acc = ((acc + (difference >> shift) + (1 << 20)) % (1 << 21)) - (1 << 20)
        count = min(count + 1, 31)
        out.append((((acc + 16) >> 5) + (1 << 15)) % (1 << 16) - (1 << 15))
    return out


def test_restart_at_firing_keeps_term_in_limit():
    """With the collapsed taps' results kept, q stays beyond 2/64 symbol
    after the firing. Restarted at the firing, the filter holds only the
    reloaded rows' results and q stays within the limit from the first
    one. The model's filter gives the same values."""
    import os
    import sys
    sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "model"))
    from dtmodel import eqdet
    kept = filtered(COLLAPSED_B + RELOADED_B)[len(COLLAPSED_B):]
    restarted = filtered(RELOADED_B)
    kept_terms = [curvature_term(value, RESTART_F) for value in kept]
    restarted_terms = [curvature_term(value, RESTART_F) for value in restarted]
    print("q kept %s, restarted %s (1/1024 symbol)" % (kept_terms, restarted_terms))
    assert all(abs(term) > STAMP_LIMIT for term in kept_terms[:4])
    assert all(abs(term) <= STAMP_LIMIT for term in restarted_terms)

    state = eqdet.CurvatureFilter()
    for b in COLLAPSED_B:
        state.take(b)
    state.clear()
    assert [state.take(b) for b in RELOADED_B] == restarted
