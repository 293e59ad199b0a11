# ============================================================================
# eqa.py : tap adaptation, singularity and recentering model
# ============================================================================
import bisect

import numpy as np

from .fixed import sat
from .mimo import HISTORY, N_FILT, N_TAP, Mimo

HINT_WIDTH = 22
RELOAD_SYMBOLS = 16384
BUS_WIDTH  = 12
ERR_WIDTH  = 10
SPIKE      = 1 << 20
RECIP      = [65536, 32768, 21845, 16384, 13107, 10923, 9362, 8192]
OOB_RATE   = 14
OOB_KERNEL = (1, -8, 28, -56, 70, -56, 28, -8, 1)

# Offsets from the clock a word is on mimo_x
R2_AT      = 1
SELECT_AT  = 10
AVERAGE_AT = 16
UPDATE_AT  = 17
VISIBLE_AT = 19
LOOP_WORDS = 22
SINGULAR_STEP    = 4
SINGULAR_CYCLE   = 16
SINGULAR_VERDICT = 20
SINGULAR_HOLDOFF = 63
CENT_PIPE        = 17
RECENTER_LIMIT   = 384
RECENTER_SETTLE  = 255
RECENTER_SKIP    = 16
CHUNK_WORDS      = 1024

MODE_CMA  = 1
MODE_RDE  = 2
MODE_DD   = 3

# Step and average inputs of each adapting mode
STEP_INPUTS = {MODE_CMA: ("ctl_eq_mu", "ctl_eq_avg"),
               MODE_RDE: ("ctl_eq_rde_mu", "ctl_eq_rde_avg"),
               MODE_DD:  ("ctl_eq_dd_mu", "ctl_eq_dd_avg")}

# dt_mimo's latency, tr_x to mimo_x
MIMO_LATENCY = 4

# Clocks after mimo_x at which the decision-error inputs of a word are on the ports
FSYNC_AT  = 1
FOE_AT    = 3

# Clocks after a ctl_eq_init in which a training word on dt_fsync's output
# was filtered with the taps from before it
INIT_WAIT = MIMO_LATENCY + FSYNC_AT - 1

# 16QAM targets and thresholds as fractions K / 65536 of R2
RING_1    = 18213
RING_2    = 51224
RING_3    = 91624
THRESH_12 = 29789
THRESH_23 = 69508


def cma_error(symbols, r2, rde=None, r2_before=None):
    """Per-symbol blind error as complex integers. r2 is ctl_eq_cma_r2 at the
    clock that forms d; where rde is set, the target is the nearest 16QAM ring,
    with the ring constants from r2_before, the value one clock earlier."""
    real = np.asarray(symbols.real, dtype=np.int64)
    imag = np.asarray(symbols.imag, dtype=np.int64)
    r2 = np.asarray(r2, dtype=np.int64)
    if r2.ndim == 1:
        r2 = r2[:, None]
    power = real * real + imag * imag
    target = np.broadcast_to(r2, power.shape)
    if rde is not None and np.any(rde):
        base = np.asarray(r2_before, dtype=np.int64)
        base = base[:, None] if base.ndim == 1 else base
        rings = np.where(power < (base * THRESH_12) >> 16, (base * RING_1) >> 16,
                         np.where(power < (base * THRESH_23) >> 16, (base * RING_2) >> 16,
                                  (base * RING_3) >> 16))
        rde = np.asarray(rde, dtype=bool)
        rde = rde[:, None] if rde.ndim == 1 else rde
        target = np.where(rde, rings, target)
    distance = target - power
    err_real = sat((real * distance + (1 << 13)) >> 14, ERR_WIDTH)
    err_imag = sat((imag * distance + (1 << 13)) >> 14, ERR_WIDTH)
    return err_real + 1j * err_imag


def blind_errors(symbols_x, symbols_y, cycles, config):
    """Errors of both outputs for words on mimo_x at the given clocks."""
    r2 = np.array([int(config("ctl_eq_cma_r2", int(c) + R2_AT)) for c in cycles], dtype=np.int64)
    r2_before = np.array([int(config("ctl_eq_cma_r2", int(c) + R2_AT - 1)) for c in cycles],
                         dtype=np.int64)
    rde = np.array([int(config("ctl_eq_mode", int(c) + R2_AT)) == MODE_RDE for c in cycles])
    return (cma_error(symbols_x, r2, rde, r2_before), cma_error(symbols_y, r2, rde, r2_before))


def limit(values, bound):
    return np.minimum(bound, np.maximum(-bound, values))


def dd_errors(dec_err, test_phase, phasors, swap, conj, bound):
    """Decision error of one word on the filter side, rows X and Y.

    dec_err and test_phase are (2, P) by dt_cpr's polarization, phasors (P,)
    complex NCO phasors of the word, swap and conj dt_fsync's flags. Returns
    the turned errors e and the limited errors a, both (2, P) complex.
    """
    from .cpr import phasor_table
    table = phasor_table()
    sign = -1 if conj else 1
    n_real = np.asarray(phasors.real, dtype=np.int64)
    n_imag = np.asarray(phasors.imag, dtype=np.int64)
    errors, limited = [], []
    for row in range(2):
        source = row ^ int(swap)
        eps = dec_err[source]
        k = np.asarray(test_phase[source], dtype=np.int64)
        a_real = -limit(np.asarray(eps.real, dtype=np.int64), bound)
        a_imag = -sign * limit(np.asarray(eps.imag, dtype=np.int64), bound)
        c = table[0][k + 16]
        s = table[1][k + 16]
        b_real = sat((a_real * c - sign * a_imag * s + 256) >> 9, ERR_WIDTH)
        b_imag = sat((a_imag * c + sign * a_real * s + 256) >> 9, ERR_WIDTH)
        e_real = sat((b_real * n_real + sign * b_imag * n_imag + 256) >> 9, ERR_WIDTH)
        e_imag = sat((b_imag * n_real - sign * b_real * n_imag + 256) >> 9, ERR_WIDTH)
        errors.append(e_real + 1j * e_imag)
        limited.append(a_real + 1j * a_imag)
    return np.array(errors), np.array(limited)


class DdInputs:
    """Clock-indexed decision-error inputs of dt_eqa: dt_cpr's stream, dt_foe's
    phasors and dt_fsync's flags, each as recorded at its own port clock."""

    def __init__(self, cpr_cycles, dec_err, test_phase, foe_cycles, phasors, fsync_cycles,
                 swap, conj):
        self.cpr = {int(c): index for index, c in enumerate(cpr_cycles)}
        self.dec_err = dec_err
        self.test_phase = test_phase
        self.foe = {int(c): index for index, c in enumerate(foe_cycles)}
        self.phasors = phasors
        self.fsync = {int(c): index for index, c in enumerate(fsync_cycles)}
        self.swap = swap
        self.conj = conj

    def valid(self, select):
        return select in self.cpr

    def word(self, mimo_cycle, select):
        """(dec_err, test_phase, phasors, swap, conj) of the word on mimo_x at
        mimo_cycle, or None where a port had no word at its clock."""
        cpr = self.cpr.get(select)
        foe = self.foe.get(mimo_cycle + FOE_AT)
        fsync = self.fsync.get(mimo_cycle + FSYNC_AT)
        if cpr is None:
            return None
        phasors = self.phasors[foe] if foe is not None else np.zeros(self.phasors.shape[1])
        swap = self.swap[fsync] if fsync is not None else 0
        conj = self.conj[fsync] if fsync is not None else 0
        return self.dec_err[cpr], self.test_phase[cpr], phasors, swap, conj


def spike_taps():
    taps = np.zeros((N_FILT, N_TAP), dtype=np.int64)
    taps[0, 7] = taps[3, 7] = SPIKE
    return taps + 0j


def bus_from_internal(h_int):
    real = sat((h_int.real.astype(np.int64) + (1 << 9)) >> 10, BUS_WIDTH)
    imag = sat((h_int.imag.astype(np.int64) + (1 << 9)) >> 10, BUS_WIDTH)
    return real + 1j * imag


def centroid(bus_taps):
    """Tap-energy centroid less the center tap, in 1/1024 symbol."""
    real = np.asarray(bus_taps.real, dtype=np.int64)
    imag = np.asarray(bus_taps.imag, dtype=np.int64)
    energy = real * real + imag * imag
    den = int(energy.sum())
    num = int((energy * np.arange(N_TAP)[None, :]).sum())
    if den == 0:
        return 0
    offset = num - 7 * den
    quotient = (1024 * abs(offset) + den) // (2 * den)
    return -quotient if offset < 0 else quotient


class EqaConfig:
    def __init__(self, mode=MODE_CMA, mu=8, avg=0, cma_r2=16384, rde_mu=7, rde_avg=0,
                 dd_mu=7, dd_avg=0, dd_limit=255):
        self.mode = mode
        self.mu = mu
        self.avg = avg
        self.cma_r2 = cma_r2
        self.rde_mu = rde_mu
        self.rde_avg = rde_avg
        self.dd_mu = dd_mu
        self.dd_avg = dd_avg
        self.dd_limit = dd_limit
        self.init = 0

    def __call__(self, name, cycle):
        return getattr(self, name[7:])


def select_offset(P):
    """S1 less the clock on mimo_x: dt_fsync, dt_foe and dt_cpr's decision
    path, whose window waits ceil(16/P) words."""
    return FSYNC_AT + 2 + 6 + -(-16 // P)


class Eqa:
    """Word-level model of dt_eqa. Blocks are the mimo words, each paired in
    order with the tr word that produced it."""

    def __init__(self, P):
        self.P = P
        self.select_at = select_offset(P)
        self.average_at = self.select_at + AVERAGE_AT - SELECT_AT
        self.update_at = self.select_at + UPDATE_AT - SELECT_AT
        self.visible_at = self.select_at + VISIBLE_AT - SELECT_AT
        self.loop_words = self.select_at + LOOP_WORDS - SELECT_AT
        self.log2p = int(np.log2(P))
        self.leak = OOB_RATE - self.log2p + 8
        self.update_clock = None
        self.history = np.zeros((2, HISTORY), dtype=complex)
        self.h_int = spike_taps()
        self.internal_log = [(-(1 << 62), self.h_int.copy())]
        self.err_power = 0
        self._reset_average()

    def _reset_average(self):
        self.avg_mode = None
        self.avg_count = 0
        self.avg_blocks = 1
        self.avg_mu = 0
        self.avg_sum = None
        self.avg_energy = 0

    # ---- Gradients of a run of blocks --------------------------------------------
    def gradients(self, tr_x, tr_y, errors_x, errors_y):
        """Blocks go through CHUNK_WORDS at a time, because the sample windows
        of a whole P = 64 record take gigabytes. The history carries over."""
        count = tr_x.shape[0]
        if count <= CHUNK_WORDS:
            return self._gradient_rows(tr_x, tr_y, errors_x, errors_y)
        parts = [self._gradient_rows(tr_x[first:first + CHUNK_WORDS],
                                     tr_y[first:first + CHUNK_WORDS],
                                     errors_x[first:first + CHUNK_WORDS],
                                     errors_y[first:first + CHUNK_WORDS])
                 for first in range(0, count, CHUNK_WORDS)]
        return (np.concatenate([grad for grad, _ in parts]),
                np.concatenate([energy for _, energy in parts]))

    def _gradient_rows(self, tr_x, tr_y, errors_x, errors_y):
        count = tr_x.shape[0]
        streams = [np.concatenate([self.history[pol], words.reshape(-1)])
                   for pol, words in enumerate((tr_x, tr_y))]
        for pol in range(2):
            self.history[pol] = streams[pol][-HISTORY:]
        word = np.arange(count)[:, None, None]
        symbol = np.arange(self.P)[None, :, None]
        tap = np.arange(N_TAP)[None, None, :]
        index = HISTORY + 2 * self.P * word + 2 * symbol + 1 - tap
        windows = [np.conj(stream[index]) for stream in streams]
        grad = np.empty((count, N_FILT, N_TAP), dtype=complex)
        for out_pol, errors in enumerate((errors_x, errors_y)):
            for in_pol in range(2):
                grad[:, 2 * out_pol + in_pol] = np.sum(errors[:, :, None] * windows[in_pol], axis=1)
        energy = np.zeros(count, dtype=np.int64)
        for errors in (errors_x, errors_y):
            real = errors.real.astype(np.int64)
            imag = errors.imag.astype(np.int64)
            energy += np.sum(real * real + imag * imag, axis=1)
        return grad, energy

    # ---- One block through select, average and update -----------------------------
    def block(self, gradient, energy, mode, read_avg_mu):
        """Returns True when this block completes an average and updates."""
        if mode not in (MODE_CMA, MODE_RDE, MODE_DD):
            self._reset_average()
            return False
        if self.avg_count == 0 or mode != self.avg_mode:
            self._reset_average()
            self.avg_mode = mode
            avg, mu = read_avg_mu()
            self.avg_blocks = avg + 1
            self.avg_mu = mu
            start = (1 << (mu - 1)) if mu else 0
            self.avg_sum = np.full((N_FILT, N_TAP), start + 1j * start)
            self.avg_energy = 0
        self.avg_sum = self.avg_sum + gradient
        self.avg_energy += int(energy)
        self.avg_count += 1
        if self.avg_count < self.avg_blocks:
            return False
        mu = self.avg_mu
        h_real = self.h_int.real.astype(np.int64)
        h_imag = self.h_int.imag.astype(np.int64)
        step_real = self.avg_sum.real.astype(np.int64) >> mu
        step_imag = self.avg_sum.imag.astype(np.int64) >> mu

        # DD leak of the out-of-band part, from the taps of the clock before
        if self.avg_mode == MODE_DD and self.leak is not None:
            before = self.taps_before(self.update_clock)
            step_real = step_real - oob_leak(before.real.astype(np.int64), self.leak)
            step_imag = step_imag - oob_leak(before.imag.astype(np.int64), self.leak)
        self.h_int = (sat(h_real + step_real, HINT_WIDTH)
                      + 1j * sat(h_imag + step_imag, HINT_WIDTH))
        self.logged(None if self.update_clock is None else self.update_clock + 1)
        self.err_power = min(65535, (self.avg_energy * RECIP[self.avg_blocks - 1])
                             >> (17 + self.log2p))
        self._reset_average()
        return True

    def init(self):
        self.h_int = spike_taps()
        self._reset_average()

    # ---- Internal taps by clock, for the leak -----------------------------------------
    def logged(self, present_from):
        """Keep the internal taps with the first clock that holds them."""
        if present_from is None:
            return
        while self.internal_log and self.internal_log[-1][0] >= present_from:
            self.internal_log.pop()
        self.internal_log.append((present_from, self.h_int.copy()))

    def taps_before(self, update_clock):
        """Internal taps held in the clock before an update clock, or the
        present ones for an update without a clock."""
        if update_clock is None:
            return self.h_int
        starts = [clock for clock, _ in self.internal_log]
        position = bisect.bisect_right(starts, update_clock - 1) - 1
        return self.internal_log[position][1] if position >= 0 else self.h_int

    # ---- Recorded streams -------------------------------------------------------------
    def run(self, tr_x, tr_y, mimo_x, mimo_y, mimo_cycles, config, init_cycles=(), end=None,
            acks=(), dd=None, row_moves=(), reload=lambda clock: 0, first=0):
        """Open-loop replay. first: clock of the first word after reset.
        acks: clocks of tr_shift_ack. dd: DdInputs for
        blocks in DD mode. row_moves: (clock of fsync_move, row, direction).
        Returns the tap bus changes as a list of (cycle, (4, 15) complex
        taps) and the error power changes. The recentering requests are left
        in self.requests and the applied row moves in self.row_moves.
        reload gives eqa_reload by clock, which cancels a row move."""
        self.reload = reload
        count = min(len(mimo_cycles), tr_x.shape[0])
        mimo_cycles = np.asarray(mimo_cycles[:count], dtype=np.int64)
        errors_x, errors_y = blind_errors(mimo_x[:count], mimo_y[:count], mimo_cycles, config)
        modes = [int(config("ctl_eq_mode", int(c) + self.select_at)) for c in mimo_cycles]
        dd_energy = {}
        for index, cycle in enumerate(mimo_cycles):
            if modes[index] != MODE_DD:
                continue
            select = int(cycle) + self.select_at
            word = dd.word(int(cycle), select) if dd is not None else None
            if word is None:
                modes[index] = 0
                continue
            bound = int(config("ctl_eq_dd_limit", select))
            errors, limited = dd_errors(*word, bound)
            errors_x[index], errors_y[index] = errors
            dd_energy[index] = int(np.sum(limited.real.astype(np.int64) ** 2
                                          + limited.imag.astype(np.int64) ** 2))
        grads, energies = self.gradients(tr_x[:count], tr_y[:count], errors_x, errors_y)
        for index, energy in dd_energy.items():
            energies[index] = energy
        if end is None:
            end = (int(mimo_cycles[-1]) if count else 0) + self.visible_at + 1

        pulses = sorted(int(c) for c in init_cycles)
        self._control = _Control(config, pulses, sorted(int(c) for c in acks),
                                 self.select_at + MIMO_LATENCY, row_moves, first)
        changes = _Changes(bus_from_internal(self.h_int))
        power = []
        self.internal_log = [(-(1 << 62), self.h_int.copy())]
        for index in range(count):
            cycle = int(mimo_cycles[index])
            select = cycle + self.select_at
            update = cycle + self.update_at
            self._advance(changes, update)
            self.update_clock = update
            if self._control.disturbed(select, update):
                self._reset_average()
                continue
            mode = modes[index]

            def read_avg_mu(cycle=cycle, mode=mode):
                mu_name, avg_name = STEP_INPUTS[mode]
                return (int(config(avg_name, cycle + self.average_at)),
                        int(config(mu_name, cycle + self.average_at)))
            if self.block(grads[index], energies[index], mode, read_avg_mu):
                changes.append((cycle + self.visible_at, 0, bus_from_internal(self.h_int)))
                power.append((cycle + self.visible_at, self.err_power))
        self._advance(changes, end)
        self.singular_cycles = self._control.watch.fired
        self.requests = self._control.requests
        self.row_moves = self._control.row_moves
        return _bus_timeline(changes.items), power

    def _advance(self, changes, until):
        """Apply every control event (init, singularity, recentering request
        and move) up to clock until, in time order."""
        control = self._control
        while True:
            fixed = control.next_fixed()
            if fixed is not None and fixed <= control.clock + 1 and fixed <= until:
                kind, at = control.take_fixed()
                if kind == "init":
                    self.init()
                    control.watch.cleared(at)
                    control.cleared(at)
                    changes.append((at + 1, 1, bus_from_internal(self.h_int)))
                    self.logged(at)
                elif kind == "row":
                    request = control.take_row(at, self.reload)
                    if request is not None:
                        self.h_int = move_row(self.h_int, *request)
                        self._reset_average()
                        changes.append((at + 1, 1, bus_from_internal(self.h_int)))
                        self.logged(at)
                elif control.pending is not None:
                    self.h_int = shift_taps(self.h_int, control.pending)
                    self._reset_average()
                    control.moved(at)
                    changes.append((at + 1, 1, bus_from_internal(self.h_int)))
                    self.logged(at)
                control.clock = max(control.clock, at)
                continue
            if control.clock >= until:
                return
            stop = min(until, control.clock + SINGULAR_STEP)
            if fixed is not None:
                stop = min(stop, fixed - 1)
            self._fires(control.watch, changes, stop)
            control.scan_requests(changes, stop)
            control.clock = stop

    def _fires(self, watch, changes, until):
        """Apply every singularity firing up to clock until; return the last."""
        last = None
        while True:
            found = watch.next_fire(changes, until)
            if found is None:
                return last
            fire, centre = found
            self.h_int = reinit_y(self.h_int, centre)
            self._reset_average()
            changes.append((fire + 2, 0, bus_from_internal(self.h_int)))
            self.logged(fire + 1)
            last = fire

def oob_leak(part, shift):
    """L of section 4.7.5 for one part (real or imaginary) of the four
    filters: the high-pass K over the taps, zero outside taps 0 to 14,
    rounded half up by 2^shift."""
    part = np.asarray(part, dtype=np.int64)
    padded = np.zeros((part.shape[0], N_TAP + 8), dtype=np.int64)
    padded[:, 4:4 + N_TAP] = part
    total = np.zeros_like(part)
    for k, weight in enumerate(OOB_KERNEL):
        total += weight * padded[:, k:k + N_TAP]
    return (total + (1 << (shift - 1))) >> shift


def move_row(h_int, row, direction):
    """Move both filters of one row by two taps, direction 1 toward tap 0."""
    out = h_int.copy()
    for filt in (2 * row, 2 * row + 1):
        out[filt] = 0
        if direction:
            out[filt, :-2] = h_int[filt, 2:]
        else:
            out[filt, 2:] = h_int[filt, :-2]
    return out


def row_move_clocks(requests, acks, inits, reload=lambda clock: 0):
    """Clock at which each row move request is applied, with its row and
    direction. A request at k is applied at k, or at k + 1 when a
    recentering move is applied at k, and a ctl_eq_init or eqa_reload high
    in that clock cancels it."""
    acks = set(int(clock) for clock in acks)
    inits = set(int(clock) for clock in inits)
    applied = []
    for clock, row, direction in requests:
        at = int(clock) + 1 if int(clock) in acks else int(clock)
        if at not in inits and not reload(at):
            applied.append((at, int(row), int(direction)))
    return applied


def reload_function(firings, starts, inits, P, first=None):
    """eqa_reload by clock. Reset at first, a ctl_eq_init at c and a firing
    at k set it from first, c + 1 and k + 1. It clears in the clock after
    the engine's next start at or after every clearing bound set since it
    last cleared: c + 1 + INIT_WAIT for a ctl_eq_init, which also lifts a
    firing's bound, and k + 1 + the reload hold for a firing. A start in the
    clock of a ctl_eq_init or a firing does not clear it. firings: firing
    clocks (eqa_singular less one)."""
    starts = sorted(int(clock) for clock in starts)
    events = [(int(clock), 0) for clock in inits]
    events += [(int(clock), 1) for clock in firings]
    if first is not None:
        events.append((int(first) - 1, 2))
    events.sort()

    def bound_after(bound, clock, kind):
        if kind == 0:
            return clock + 1 + INIT_WAIT
        if kind == 1:
            limit = clock + 1 + RELOAD_SYMBOLS // P
            return limit if bound is None else max(bound, limit)
        return clock + 1

    def cleared(bound):
        later = [start for start in starts if start >= bound]
        return later[0] + 1 if later else 1 << 62

    spans = []
    index = 0
    while index < len(events):
        clock, kind = events[index]
        index += 1
        begin = clock + 1
        bound = bound_after(None, clock, kind)
        end = cleared(bound)
        # A set in the clock of the clearing start or before it extends the span
        while index < len(events) and events[index][0] <= end - 1:
            clock, kind = events[index]
            index += 1
            bound = bound_after(bound, clock, kind)
            end = cleared(bound)
        spans.append((begin, end))

    def reload(clock):
        return int(any(low <= clock < high for low, high in spans))
    return reload


def shift_taps(h_int, direction):
    """Move every filter by one tap: down for direction 1, up for 0."""
    out = np.zeros_like(h_int)
    if direction:
        out[:, :-1] = h_int[:, 1:]
    else:
        out[:, 1:] = h_int[:, :-1]
    return out


class _Control:
    """Clock-ordered control state of dt_eqa: init pulses, tap moves on
    tr_shift_ack, recentering requests and the singularity watch."""

    def __init__(self, config, pulses, acks, restart_window, row_moves=(), first=0):
        self.config = config
        self.restart_window = restart_window
        self.inits = []
        self.row_requests = {}
        for clock, row, direction in row_moves:
            self.row_requests.setdefault(int(clock), []).append((int(row), int(direction)))
        self.fixed = sorted([(p, 0, "init") for p in pulses] + [(a, 1, "ack") for a in acks]
                            + [(r, 2, "row") for r in self.row_requests])
        self.fixed_index = 0
        self.watch = SingularWatch(config, pulses, first)
        self.clock = -1
        self.pending = None
        self.settle_end = 0
        self.requests = []
        self.scanned = -1
        self.events = []
        self.moves = []
        self.row_moves = []
        self.deferred = None

    def next_fixed(self):
        if self.fixed_index < len(self.fixed):
            return self.fixed[self.fixed_index][0]
        return None

    def take_fixed(self):
        at, _, kind = self.fixed[self.fixed_index]
        self.fixed_index += 1
        if kind == "row" and at in self.moves and self.deferred is None:
            self.deferred = at
            bisect.insort(self.fixed, (at + 1, 2, "row"), lo=self.fixed_index)
        if kind == "init":
            self.events.append(at)
            self.inits.append(at)
        return kind, at

    def take_row(self, at, reload=lambda clock: 0):
        """The row move applied at clock at, or None when there is none. A
        request deferred past a recentering move is applied one clock
        late, and a ctl_eq_init in the clock of application cancels it."""
        if self.deferred is not None and self.deferred == at:
            return None
        requests = self.row_requests.get(at - 1 if self.deferred == at - 1 else at)
        if self.deferred == at - 1:
            self.deferred = None
        if not requests or at in self.inits or reload(at):
            return None
        row, direction = requests[0]
        self.row_moves.append((at, row, direction))
        self.events.append(at)
        self.settle_end = at + RECENTER_SETTLE + 1
        self.watch.moved(at)
        return row, direction

    def cleared(self, at):
        self.pending = None
        self.settle_end = 0
        self.scanned = max(self.scanned, at)

    def moved(self, at):
        self.pending = None
        self.settle_end = at + RECENTER_SETTLE + 1
        self.events.append(at)
        self.moves.append(at)
        self.watch.moved(at)

    def disturbed(self, select, update):
        """Whether a block with these S1 and S8 clocks is discarded."""
        for at in self.events + self.watch.fired:
            if select <= at <= update:
                return True
        # Blocks filtered with the taps that a pulse or a firing replaced
        if any(select - self.restart_window <= at < select
               for at in self.inits + self.watch.fired + [move[0] for move in self.row_moves]):
            return True
        return any(select - RECENTER_SKIP <= at < select for at in self.moves)

    def scan_requests(self, changes, until):
        items = changes.items
        first_clock = max(self.scanned + 1, self.settle_end)
        if self.pending is not None or first_clock > until:
            self.scanned = max(self.scanned, until)
            return
        begin = max(0, changes.index_at(first_clock - CENT_PIPE))
        for position in range(begin, len(items)):
            start, _, taps = items[position]
            stop = items[position + 1][0] if position + 1 < len(items) else None
            if stop is not None and stop == start:
                continue
            low = max(first_clock, start + CENT_PIPE)
            high = until if stop is None else min(until, stop - 1 + CENT_PIPE)
            if low > high:
                continue
            value = centroid(taps)
            if abs(value) <= RECENTER_LIMIT:
                continue
            for k in range(low, high + 1):
                if int(self.config("ctl_eq_mode", k)) in (MODE_CMA, MODE_RDE, MODE_DD) and \
                        not int(self.config("ctl_eq_init", k)):
                    self.pending = 1 if value > 0 else 0
                    self.requests.append((k + 1, self.pending))
                    self.scanned = until
                    return
        self.scanned = max(self.scanned, until)


def reinit_y(h_int, centre=N_TAP - 1):
    """Y filters as the conjugate orthogonal pair of X, time-reversed about
    tap centre / 2. Taps reversed from outside 0 to 14 load 0."""
    real = h_int.real.astype(np.int64)
    imag = h_int.imag.astype(np.int64)
    out_real, out_imag = real.copy(), imag.copy()
    source = centre - np.arange(N_TAP)
    inside = (source >= 0) & (source < N_TAP)
    index = np.clip(source, 0, N_TAP - 1)

    def pick(values):
        return np.where(inside, values[index], 0)
    out_real[2] = sat(-pick(real[1]), HINT_WIDTH)
    out_imag[2] = pick(imag[1])
    out_real[3] = pick(real[0])
    out_imag[3] = sat(-pick(imag[0]), HINT_WIDTH)
    return out_real + 1j * out_imag


# Shifts of the singularity test in priority order, X row against Y row
SINGULAR_SHIFTS = (0, -2, 2, -4, 4, -6, 6, -8, 8, -10, 10, -12, 12, -14, 14)
SINGULAR_FLOOR  = 16

# Row delay test on the smoothed copy, centroids more than 5/2 taps apart
DELAY_DROP  = 8
DELAY_FLOOR = 256
DELAY_LIMIT = 5
DELAY_SCALE = 2


def row_correlation(bus_taps, shift):
    """Real and imaginary parts of C_s, sum over m of h_X[m + s] conj(h_Y[m])."""
    real = np.asarray(bus_taps.real, dtype=np.int64)
    imag = np.asarray(bus_taps.imag, dtype=np.int64)
    low, high = max(0, -shift), min(N_TAP, N_TAP - shift)
    x_re, x_im = real[:2, low + shift:high + shift], imag[:2, low + shift:high + shift]
    y_re, y_im = real[2:, low:high], imag[2:, low:high]
    c_real = int((x_re * y_re + x_im * y_im).sum())
    c_imag = int((x_im * y_re - x_re * y_im).sum())
    return c_real, c_imag


def singular_shift(bus_taps):
    """Shift of the firing for a bus tap set, or None when no shift fires."""
    real = np.asarray(bus_taps.real, dtype=np.int64)
    imag = np.asarray(bus_taps.imag, dtype=np.int64)
    energy = real * real + imag * imag
    e_x = int(energy[0].sum() + energy[1].sum()) >> 12
    e_y = int(energy[2].sum() + energy[3].sum()) >> 12
    if e_x < SINGULAR_FLOOR or e_y < SINGULAR_FLOOR:
        return None
    for shift in SINGULAR_SHIFTS:
        c_real, c_imag = (part >> 12 for part in row_correlation(bus_taps, shift))
        if 4 * (c_real * c_real + c_imag * c_imag) > 3 * e_x * e_y:
            return shift
    return None


def smooth_taps(bus_taps):
    """Every part of every filter smoothed by (1, 2, 1) / 4, zero outside
    taps 0 to 14, rounded half up."""
    parts = []
    for part in (bus_taps.real, bus_taps.imag):
        padded = np.zeros((N_FILT, N_TAP + 2), dtype=np.int64)
        padded[:, 1:-1] = np.asarray(part, dtype=np.int64)
        parts.append((padded[:, :-2] + 2 * padded[:, 1:-1] + padded[:, 2:] + 2) >> 2)
    return parts[0] + 1j * parts[1]


def smoothed_moments(bus_taps):
    """ex', nx', ey' and ny' of the smoothed rows."""
    smooth = smooth_taps(bus_taps)
    real = smooth.real.astype(np.int64)
    imag = smooth.imag.astype(np.int64)
    energy = real * real + imag * imag
    index = np.arange(N_TAP)
    found = []
    for row in (energy[0] + energy[1], energy[2] + energy[3]):
        found += [int(row.sum()) >> DELAY_DROP, int((row * index).sum()) >> DELAY_DROP]
    return tuple(found)


def row_delay(bus_taps):
    """Whether the smoothed row centroids lie more than DELAY_LIMIT /
    DELAY_SCALE taps apart, with both smoothed rows above the floor."""
    e_x, n_x, e_y, n_y = smoothed_moments(bus_taps)
    if e_x < DELAY_FLOOR or e_y < DELAY_FLOOR:
        return False
    return DELAY_SCALE * abs(n_x * e_y - n_y * e_x) > DELAY_LIMIT * e_x * e_y


def singular_verdict(bus_taps):
    """(shift of the parallel test or None, delay test) of a tap set."""
    return singular_shift(bus_taps), row_delay(bus_taps)


def singular(bus_taps):
    shift, delayed = singular_verdict(bus_taps)
    return shift is not None or delayed


def reload_centre(bus_taps):
    """r, twice the smoothed X row's energy centroid rounded: the count of
    j in 0 to 27 with 4 nx' > (2j + 1) ex'."""
    e_x, n_x, _, _ = smoothed_moments(bus_taps)
    return sum(1 for j in range(2 * N_TAP - 2) if 4 * n_x > (2 * j + 1) * e_x)


class _Changes:
    """Tap bus changes (cycle, priority, taps) kept in time order. At one
    cycle the entry sorted last is the value on the bus."""

    def __init__(self, first):
        self.items = [(0, 0, first)]
        self.keys = [(0, 0)]

    def append(self, item):
        key = (item[0], item[1])
        position = bisect.bisect_right(self.keys, key)
        self.keys.insert(position, key)
        self.items.insert(position, item)

    def index_at(self, cycle):
        """Index of the entry on the bus at a clock."""
        return bisect.bisect_right(self.keys, (cycle, 2)) - 1


class SingularWatch:
    """Firing rule of the singularity detector over a tap bus timeline. A
    copy of the bus taps is taken every SINGULAR_CYCLE clocks, and its
    verdict (the parallel test over all shifts or the delay test) is the
    flag from SINGULAR_VERDICT clocks after the copy until the next
    verdict. A ctl_eq_init or a move at clock e clears the flag and
    restarts the cycle with a copy at e + 1. The first copy is taken in
    the first clock after reset, one clock before the first word, where
    the bus holds the spike. For every firing, shifts holds the parallel
    shift (None when only the delay test fired) and delays the delay test."""

    def __init__(self, config, pulses, first=0):
        self.config = config
        self.first = first
        self.pulses = set(pulses)
        self.restarts = [first - 2] + sorted(self.pulses)
        self.moves = set()
        self.scanned = -1
        self.holdoff_end = 0
        self.fired = []
        self.shifts = []
        self.delays = []
        self.verdicts = {}

    def cleared(self, pulse):
        self.holdoff_end = 0
        self.scanned = max(self.scanned, pulse)

    def moved(self, at):
        self.moves.add(at)
        bisect.insort(self.restarts, at)

    def allowed(self, k):
        if k < self.holdoff_end or k in self.moves:
            return False
        if k in self.pulses:
            return False
        return int(self.config("ctl_eq_mode", k)) in (MODE_CMA, MODE_RDE, MODE_DD)

    def source(self, k):
        """Clock of the copy whose verdict is on the flag at clock k, or None."""
        restart = self.restarts[bisect.bisect_left(self.restarts, k) - 1]
        if k < restart + 1 + SINGULAR_VERDICT:
            return None
        return restart + 1 + SINGULAR_CYCLE * ((k - restart - 1 - SINGULAR_VERDICT) // SINGULAR_CYCLE)

    def verdict(self, changes, copy):
        """Parallel shift, delay test and r of the taps on the bus at clock
        copy."""
        if copy < self.first:
            return None, False, 0
        taps = changes.items[changes.index_at(copy)][2]
        key = id(taps)
        if key not in self.verdicts:
            self.verdicts[key] = (taps, *singular_verdict(taps), reload_centre(taps))
        return self.verdicts[key][1:]

    def next_fire(self, changes, until):
        k = max(self.scanned + 1, self.holdoff_end)
        while k <= until:
            copy = self.source(k)
            if copy is None:
                k = self.restarts[bisect.bisect_left(self.restarts, k) - 1] + 1 + SINGULAR_VERDICT
                continue
            shift, delayed, centre = self.verdict(changes, copy)
            flagged = shift is not None or delayed
            if flagged and self.allowed(k):
                self.scanned = k
                self.holdoff_end = k + SINGULAR_HOLDOFF + 1
                self.fired.append(k)
                self.shifts.append(shift)
                self.delays.append(delayed)
                return k, centre
            if flagged:
                k += 1
                continue
            later = bisect.bisect_left(self.restarts, k)
            k = copy + SINGULAR_VERDICT + SINGULAR_CYCLE
            if later < len(self.restarts):
                k = min(k, self.restarts[later] + 1 + SINGULAR_VERDICT)
        self.scanned = max(self.scanned, until)
        return None


def _bus_timeline(changes):
    changes.sort(key=lambda item: (item[0], item[1]))
    timeline = []
    for cycle, _, taps in changes:
        if timeline and timeline[-1][0] == cycle:
            timeline[-1] = (cycle, taps)
        elif not timeline or not np.array_equal(timeline[-1][1], taps):
            timeline.append((cycle, taps))
    compact = [timeline[0]]
    for cycle, taps in timeline[1:]:
        if not np.array_equal(compact[-1][1], taps):
            compact.append((cycle, taps))
    return compact


class MimoEqa:
    """Closed loop of dt_mimo and dt_eqa on a gap-free word stream. The update
    from word w is first used by word w + 22, so words run in chunks of 22."""

    def __init__(self, P, config=None):
        self.mimo = Mimo(P)
        self.eqa = Eqa(P)
        self.config = config or EqaConfig()
        self.word = 0
        self.pending = []
        self.taps = bus_from_internal(self.eqa.h_int)

    def step(self, tr_x, tr_y):
        tr_x = np.atleast_2d(tr_x)
        tr_y = np.atleast_2d(tr_y)
        out_x, out_y, taps_used = [], [], []
        start = 0
        while start < tr_x.shape[0]:
            while self.pending and self.pending[0][0] <= self.word:
                self.taps = self.pending.pop(0)[1]
            stop = min(tr_x.shape[0], start + self.eqa.loop_words)
            if self.pending:
                stop = min(stop, start + self.pending[0][0] - self.word)
            chunk = slice(start, stop)
            size = stop - start
            mx, my = self.mimo.step(tr_x[chunk], tr_y[chunk], self.taps)
            taps_used.extend([self.taps] * size)
            cycles = self.word + 4 + np.arange(size)
            errors_x, errors_y = blind_errors(mx, my, cycles, self.config)
            grads, energies = self.eqa.gradients(tr_x[chunk], tr_y[chunk], errors_x, errors_y)
            for offset in range(size):
                cycle = int(cycles[offset])
                mode = int(self.config("ctl_eq_mode", cycle + self.eqa.select_at))

                def read_avg_mu(cycle=cycle, mode=mode):
                    mu_name, avg_name = STEP_INPUTS.get(mode, STEP_INPUTS[MODE_CMA])
                    return (int(self.config(avg_name, cycle + self.eqa.average_at)),
                            int(self.config(mu_name, cycle + self.eqa.average_at)))
                self.eqa.update_clock = cycle + self.eqa.update_at
                if self.eqa.block(grads[offset], energies[offset], mode, read_avg_mu):
                    self.pending.append((self.word + offset + self.eqa.loop_words,
                                         bus_from_internal(self.eqa.h_int)))
            out_x.append(mx)
            out_y.append(my)
            self.word += size
            start = stop
        return np.concatenate(out_x), np.concatenate(out_y), np.array(taps_used)
