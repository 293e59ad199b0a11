# ============================================================================
# eqdet.py : equalizer delay and DGD engine of dt_eqa
# ============================================================================
import math

import numpy as np

# ---- Engine constants ----------------------------------------------------------
COS_TABLE   = (1024, 946, 724, 392, 0, -392, -724, -946)
SIN_TABLE   = (0, 392, 724, 946, 1024, 946, 724, 392)
ANGLE_TABLE = (8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1)
SCALED_BITS = 14
RATIO_BITS  = 24
ASIN_GAIN   = 683
DGD_GAIN    = 1304

# ---- Schedule --------------------------------------------------------------------
DELAY_READY = 36
DGD_READY   = 82
DELAY_PIPE  = 17
MOVE_STEP   = 512
VALID_WAIT  = 4
DGD_BLOCK   = 128
DGD_SHOWN   = 83

# ---- Curvature filter --------------------------------------------------------------
CURV_FRAC   = 5
CURV_ACC_W  = 21
CURV_W      = 16
CURV_COUNT  = 31
CURV_SHOWN  = 3

# Filters in bus order
XX, XY, YX, YY = 0, 1, 2, 3


def _cos(k):
    return COS_TABLE[abs(k)]


def _sin(k):
    return SIN_TABLE[abs(k)] if k >= 0 else -SIN_TABLE[abs(k)]


def responses(taps):
    """U_f = W(+1/8) and V_f = W(-1/8) of each filter, exact complex integers
    as (real, imag) pairs."""
    taps = np.asarray(taps)
    upper, lower = [], []
    for f in range(4):
        a_real = a_imag = b_real = b_imag = 0
        for m in range(15):
            k = m - 7
            h_real, h_imag = int(taps[f, m].real), int(taps[f, m].imag)
            a_real += h_real * _cos(k)
            a_imag += h_imag * _cos(k)
            b_real += h_real * _sin(k)
            b_imag += h_imag * _sin(k)
        # A - jB and A + jB
        upper.append((a_real + b_imag, a_imag - b_real))
        lower.append((a_real - b_imag, a_imag + b_real))
    return upper, lower


def _span_bits(values):
    """Smallest b with every part in [-2^b, 2^b)."""
    bits = 0
    for real, imag in values:
        for part in (real, imag):
            while not -(1 << bits) <= part < (1 << bits):
                bits += 1
    return bits


def _scaled(values):
    shift = max(0, _span_bits(values) - SCALED_BITS)
    return [(real >> shift, imag >> shift) for real, imag in values]


def _mul(a, b):
    return (a[0] * b[0] - a[1] * b[1], a[0] * b[1] + a[1] * b[0])


def _sub(a, b):
    return (a[0] - b[0], a[1] - b[1])


def cordic(x, y):
    """Vectoring CORDIC of section 4.7.11: angle in 1/65536 turn and the
    magnitude times 1.6468."""
    z = 0
    if x < 0:
        x, y, z = -x, -y, 32768
    for i, step in enumerate(ANGLE_TABLE):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + step
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - step
    return z % 65536, x


def _signed(value, width):
    value %= 1 << width
    return value - (1 << width) if value >> (width - 1) else value


def centre_sums(taps):
    """S_f = 1024 times the tap sum of each filter, W(0), as (real, imag)."""
    taps = np.asarray(taps)
    return [(1024 * sum(int(h.real) for h in taps[f]), 1024 * sum(int(h.imag) for h in taps[f]))
            for f in range(4)]


def _angles(taps):
    upper, lower = responses(taps)
    scaled = _scaled(upper + lower)
    u, v = scaled[:4], scaled[4:]
    w = _scaled(centre_sums(taps))
    d_plus = _sub(_mul(u[XX], u[YY]), _mul(u[XY], u[YX]))
    d_minus = _sub(_mul(v[XX], v[YY]), _mul(v[XY], v[YX]))
    d_zero = _sub(_mul(w[XX], w[YY]), _mul(w[XY], w[YX]))
    return cordic(*d_plus)[0], cordic(*d_minus)[0], cordic(*d_zero)[0]


def delay_and_curvature(taps):
    """E in 1/1024 symbol and b in 1/65536 turn of one bus tap set (4, 15)."""
    z_plus, z_minus, z_zero = _angles(taps)
    a = _signed(z_plus - z_minus, 16)
    b = _signed(z_plus + z_minus - 2 * z_zero, 16)
    return -((a + 16) >> 5), b


def delay(taps):
    """E, the equalizer delay in 1/1024 symbol, of one bus tap set (4, 15)."""
    return delay_and_curvature(taps)[0]


def curvature(taps):
    """b, the curvature of the phase of det W over -1/8, 0 and +1/8, in
    1/65536 turn."""
    return delay_and_curvature(taps)[1]


class CurvatureFilter:
    """C_acc, its count and eqa_curv of section 4.7.11, one result at a time."""

    def __init__(self):
        self.clear()

    def clear(self):
        self.acc = 0
        self.count = 0
        self.value = 0
        self.valid = 0

    def take(self, b):
        difference = _signed((b << CURV_FRAC) - self.acc, CURV_ACC_W)
        shift = min((self.count + 1).bit_length() - 1, CURV_FRAC)
        self.acc = _signed(self.acc + (difference >> shift), CURV_ACC_W)
        self.count = min(self.count + 1, CURV_COUNT)
        self.value = _signed((self.acc + (1 << (CURV_FRAC - 1))) >> CURV_FRAC, CURV_W)
        self.valid = 1
        return self.value


def dgd(taps):
    """DGD in 1/1024 symbol of one bus tap set (4, 15), the engine's DGD stage."""
    upper, lower = responses(taps)
    scaled = _scaled(upper + lower)
    u, v = scaled[:4], scaled[4:]
    q00 = _sub(_mul(u[XX], v[YY]), _mul(u[XY], v[YX]))
    q01 = _sub(_mul(u[XY], v[XX]), _mul(u[XX], v[XY]))
    q10 = _sub(_mul(u[YX], v[YY]), _mul(u[YY], v[YX]))
    q11 = _sub(_mul(u[YY], v[XX]), _mul(u[YX], v[XY]))
    q00, q01, q10, q11 = _scaled([q00, q01, q10, q11])
    t = ((q00[0] - q11[0]) >> 1, (q00[1] - q11[1]) >> 1)
    d_value = (_mul(t, t)[0] + _mul(q01, q10)[0], _mul(t, t)[1] + _mul(q01, q10)[1])
    g_value = _sub(_mul(q00, q11), _mul(q01, q10))
    _, m_d = cordic(*d_value)
    _, m_g = cordic(*g_value)
    if m_g == 0:
        ratio = 0
    elif m_d >= m_g:
        ratio = (1 << RATIO_BITS) - 1
    else:
        ratio = (m_d << RATIO_BITS) // m_g
    y = math.isqrt(ratio)
    y2 = (y * y) >> 12
    y3 = (y2 * y) >> 12
    w = y + ((y3 * ASIN_GAIN) >> 12)
    return (w * DGD_GAIN + 2048) >> 12


def wrap_delay(value):
    """A delay difference modulo two symbols, in [-1024, 1024)."""
    return _signed(value, 11)


class DelayTimeline:
    """eqa_delay by clock (section 4.7.11) from the tap bus, the engine's
    starts on dt_fsync's training words, the recentering moves and the
    ctl_eq_init pulses of one stretch after reset, and eqa_delay_valid.

    taps: (cycles, tap sets) of every bus change. starts: clocks at which a
    training word is on dt_fsync's output with ctl_eq_init low. moves:
    (clock of the tap move, direction). inits: ctl_eq_init clocks. reload:
    eqa_reload by clock, by default that of reset at first and of the
    ctl_eq_init pulses without a firing. A run started with it low is
    unwrapped against the tracked delay, and a result ready with it high
    does not enter the curvature filter. replacements: clocks of the
    singular firings and of the applied row moves, which with reset and
    ctl_eq_init clear the valid bit. firings: the singular firing clocks,
    which restart the curvature filter as ctl_eq_init does. Firings need
    a reload function that knows them."""

    def __init__(self, taps_cycles, tap_sets, starts, moves, inits, first=0, reload=None,
                 replacements=(), firings=()):
        self.taps_cycles = np.asarray(taps_cycles, dtype=np.int64)
        self.tap_sets = tap_sets
        step_at = {}
        for clock, direction in moves:
            step_at[int(clock)] = step_at.get(int(clock), 0) + (-MOVE_STEP if direction
                                                                 else MOVE_STEP)
        init_set = set(int(clock) for clock in inits)
        start_set = sorted(int(clock) for clock in starts)
        firings = sorted(int(clock) for clock in firings)
        if reload is None:
            if firings:
                raise ValueError("firings need the reload function of their hold")
            from .eqa import reload_function
            reload = reload_function((), start_set, sorted(init_set), None, first)

        replaced = set(int(clock) for clock in replacements)

        # Clocks at which anything happens, walked in order
        events = sorted(set(step_at) | init_set | replaced | set(start_set)
                        | {clock + DELAY_READY for clock in start_set})
        d_now = s_mv = 0
        ready_at = None
        result = bend = 0
        tracked = False
        completed = []
        changes = [(first, 0)]
        self.results = []

        # A result counts only if no replacement fell from VALID_WAIT clocks
        # before its start to its ready clock
        valid_now = run_ok = 0
        last_replaced = first - 1 - VALID_WAIT
        valid_changes = [(first, 0)]
        for clock in events:
            step = step_at.get(clock, 0)
            if clock in init_set or clock in replaced:
                valid_now = run_ok = 0
                last_replaced = clock
                valid_changes.append((clock + 1, 0))
            if clock in init_set:
                d_now = s_mv = 0
                ready_at = None
                changes.append((clock + 1, 0))
                continue
            starting = clock in start_set and ready_at in (None, clock)
            ready = ready_at == clock
            s_next = step if starting else s_mv + step
            if ready and tracked:
                d_next = d_now + wrap_delay(result + s_mv - d_now) + step
            elif ready:
                d_next = result + s_mv + step
            else:
                d_next = d_now + step
            if ready:
                ready_at = None
                completed.append((clock, bend))
                if clock not in replaced:
                    valid_now = run_ok
                    valid_changes.append((clock + 1, valid_now))
            if starting:
                result, bend = delay_and_curvature(self.bus_at(clock))
                ready_at = clock + DELAY_READY
                tracked = not reload(clock)
                self.results.append((clock, result))
                run_ok = int(clock not in replaced and clock > last_replaced + VALID_WAIT)
            s_mv, d_now = s_next, _signed(d_next, 16)
            changes.append((clock + 1, d_now))
        self.cycles = np.array([clock for clock, _ in changes], dtype=np.int64)
        self.values = [value for _, value in changes]
        self.valid_cycles = np.array([clock for clock, _ in valid_changes], dtype=np.int64)
        self.valid_values = [value for _, value in valid_changes]
        self.completed = completed
        self._curvature_timeline(completed, sorted(init_set | set(firings)), first, reload)

    def _curvature_timeline(self, completed, restarts, first, reload):
        """eqa_curv and eqa_curv_valid by clock. A result ready at clock k
        with eqa_reload low shows from k + 3 unless a restart (a ctl_eq_init
        or a singular firing) in clocks k to k + 2 cancels it, and a restart
        clears both from the next clock."""
        events = [(clock, 0, None) for clock in restarts]
        events += [(clock, 1, b) for clock, b in completed]
        events.sort()
        restart_clocks = np.asarray(restarts, dtype=np.int64)
        state = CurvatureFilter()
        changes = [(first, 0, 0)]
        for clock, kind, b in events:
            if kind == 0:
                state.clear()
                changes.append((clock + 1, 0, 0))
                continue
            position = int(np.searchsorted(restart_clocks, clock, side="left"))
            if (position < len(restart_clocks)
                    and restart_clocks[position] <= clock + CURV_SHOWN - 1):
                continue
            if reload(clock):
                continue
            state.take(b)
            changes.append((clock + CURV_SHOWN, state.value, state.valid))
        changes.sort(key=lambda item: item[0])
        self.curv_cycles = np.array([clock for clock, _, _ in changes], dtype=np.int64)
        self.curv_values = [(value, valid) for _, value, valid in changes]

    def curv(self, clock):
        """(eqa_curv, eqa_curv_valid) at a clock."""
        position = int(np.searchsorted(self.curv_cycles, clock, side="right")) - 1
        return self.curv_values[position] if position >= 0 else (0, 0)

    def bus_at(self, clock):
        position = int(np.searchsorted(self.taps_cycles, clock, side="right")) - 1
        if position < 0:
            raise ValueError("no tap set on the bus at clock %d" % clock)
        return self.tap_sets[position]

    def d_now(self, clock):
        position = int(np.searchsorted(self.cycles, clock, side="right")) - 1
        return self.values[position] if position >= 0 else 0

    def __call__(self, clock):
        """eqa_delay at a clock: D_now of DELAY_PIPE clocks earlier."""
        return self.d_now(clock - DELAY_PIPE)

    def valid_now(self, clock):
        position = int(np.searchsorted(self.valid_cycles, clock, side="right")) - 1
        return self.valid_values[position] if position >= 0 else 0

    def valid(self, clock):
        """eqa_delay_valid at a clock, the valid bit of D_now DELAY_PIPE
        clocks earlier."""
        return self.valid_now(clock - DELAY_PIPE)
