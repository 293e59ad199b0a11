# ============================================================================
# record.py : reader for the testbench stream records
# ============================================================================
import os

import numpy as np

from .pack import hex_digits


class RecordError(Exception):
    pass


def stream_fields(params):
    """Field names and widths of every recorded stream, as the top carries them."""
    p = params
    smp = p.DT_SMP_BUS_W
    sym = p.DT_SYM_BUS_W
    return {
        "adc":      [("adc_data", p.DT_ADC_BUS_W)],
        "fe":       [("fe_x", smp), ("fe_y", smp)],
        "cdc":      [("cdc_x", smp), ("cdc_y", smp)],
        "cdc_edge": [("cdc_raw_edge", p.DT_EDGE_BUS_W), ("cdc_cmp_edge", p.DT_EDGE_BUS_W)],
        "cdg":      [("cdg_bank_addr", p.DT_BANK_ADDR_W), ("cdg_bank_data", p.DT_BANK_DATA_W)],
        "tr":       [("tr_x", smp), ("tr_y", smp), ("tr_phase", p.DT_TPHASE_W)],
        "synth":    [("synth_freq", p.DT_SYNTH_W)],
        "mimo":     [("mimo_x", sym), ("mimo_y", sym)],
        "taps":     [("eqa_taps", p.DT_TAPS_BUS_W)],
        "fsync":    [("fsync_x", sym), ("fsync_y", sym), ("fsync_tag", p.DT_TAG_W),
                     ("fsync_swap", 1), ("fsync_conj", 1)],
        "foe":      [("foe_x", sym), ("foe_y", sym), ("foe_tag", p.DT_TAG_W),
                     ("foe_phasor", p.DT_PHASOR_BUS_W)],
        "cpr":      [("cpr_x", sym), ("cpr_y", sym), ("cpr_tag", p.DT_TAG_W)],
        "cpr_eq":   [("cpr_test_phase", p.DT_TPI_BUS_W), ("cpr_dec_err", p.DT_DERR_BUS_W)],
        "axis":     [("m_axis_tdata", p.DT_TDATA_W), ("m_axis_tuser", p.DT_TUSER_W),
                     ("m_axis_tlast", 1), ("m_axis_tready", 1)],
    }


OPTIONAL_PAYLOAD = ("tr_shift_ack",)


def event_widths(params):
    p = params
    return {
        "cdg_swap_req":     [],
        "cdc_swap_ack":     [],
        "ctl_cd_load":      [p.DT_CD_W],
        "ctl_cde_start":    [],
        "cde_done":         [p.DT_CD_W, 1],
        "fsync_ts_valid":   [p.DT_TS_W],
        "fsync_quad_valid": [4],
        "fsync_move":       [1, 1],
        "fsync_miss_count": [8],
        "fsync_lagged":     [1],
        "foe_coarse_done":  [p.DT_NCO_W],
        "eqa_shift_req":    [1],
        "tr_shift_ack":     [1, p.DT_CPX_W, p.DT_CPX_W],
        "tr_lock":          [1],
        "eqa_singular":     [],
        "eqa_out_power":    [p.DT_CNT16_W],
        "cpr_err_power":    [p.DT_CNT16_W, p.DT_CNT16_W],
        "cpr_pilot_valid":  [p.DT_PERR_BUS_W],
    }


def cfg_widths(params):
    p = params
    return {
        "ctl_dp_reset": 1, "ctl_symtime": p.DT_TIME_W, "ctl_mod16": 1,
        "ctl_fe_skew": 4 * p.DT_SKEW_W, "ctl_fe_loop_en": 3, "ctl_fe_loop_shift": 12,
        "ctl_fe_gain_target": p.DT_SMP_W, "ctl_fe_los_thresh": p.DT_PWR_W,
        "ctl_cd_value": p.DT_CD_W, "ctl_cd_load": 1, "ctl_cd_applied": p.DT_CD_W,
        "ctl_cde_start": 1, "ctl_cde_blocks": 4, "ctl_cde_flat_ratio": 8,
        "ctl_synth_base": p.DT_SYNTH_W, "ctl_tr_loop_en": 1, "ctl_tr_kp": 4,
        "ctl_tr_ki": 4, "ctl_tr_synth_lat": 6, "ctl_tr_rail": 23, "ctl_eq_mode": 2, "ctl_eq_mu": 4,
        "ctl_eq_avg": 3, "ctl_eq_cma_r2": 16, "ctl_eq_init": 1, "ctl_fsync_en": 1,
        "ctl_quad_en": 1, "ctl_foe_en": 1, "ctl_foe_pll_en": 1, "ctl_foe_kp": 4,
        "ctl_foe_ki": 4, "ctl_cpr_en": 1, "ctl_llr_en": 1, "ctl_drop_clear": 1,
        "ctl_eq_rde_mu": 4, "ctl_eq_rde_avg": 3, "ctl_eq_dd_mu": 4, "ctl_eq_dd_avg": 3,
        "ctl_eq_dd_limit": 8, "ctl_eq_dd_level": 8,
    }


def _lines(path):
    if not os.path.isfile(path):
        raise RecordError("missing record %s" % path)
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if text:
                yield number, text.split()


def _check_hex(path, number, token, width):
    if len(token) != hex_digits(width):
        raise RecordError("%s:%d: field %r has %d digits, expected %d"
                          % (path, number, token, len(token), hex_digits(width)))
    try:
        value = int(token, 16)
    except ValueError:
        raise RecordError("%s:%d: field %r is not hex" % (path, number, token))
    if value >> width:
        raise RecordError("%s:%d: field %r exceeds %d bits" % (path, number, token, width))


class Stream:
    def __init__(self, name, cycles, fields):
        self.name = name
        self.cycles = cycles
        self.fields = fields

    def __len__(self):
        return self.cycles.size

    def select(self, mask):
        mask = np.asarray(mask)
        return Stream(self.name, self.cycles[mask],
                      {key: [value for value, keep in zip(values, mask) if keep]
                       for key, values in self.fields.items()})


def read_stream(rec_dir, name, params, verify_hex=True):
    layout = stream_fields(params)[name]
    path = os.path.join(rec_dir, name + ".rec")
    cycles = []
    fields = {field: [] for field, _ in layout}
    previous = -1
    for number, tokens in _lines(path):
        if len(tokens) != 1 + len(layout):
            raise RecordError("%s:%d: %d tokens, expected %d"
                              % (path, number, len(tokens), 1 + len(layout)))
        try:
            cycle = int(tokens[0], 10)
        except ValueError:
            raise RecordError("%s:%d: bad cycle %r" % (path, number, tokens[0]))
        if cycle <= previous:
            raise RecordError("%s:%d: cycle %d does not advance" % (path, number, cycle))
        previous = cycle
        cycles.append(cycle)
        for (field, width), token in zip(layout, tokens[1:]):
            if verify_hex:
                _check_hex(path, number, token, width)
            fields[field].append(token)
    return Stream(name, np.array(cycles, dtype=np.int64), fields)


class Events:
    """One-clock events as (cycle, name, values) in record order."""

    def __init__(self, entries):
        self.entries = entries

    def of(self, name):
        return [(cycle, values) for cycle, event, values in self.entries if event == name]

    def cycles(self, name):
        return np.array([cycle for cycle, _ in self.of(name)], dtype=np.int64)


def read_events(rec_dir, params):
    widths = event_widths(params)
    path = os.path.join(rec_dir, "events.rec")
    entries = []
    for number, tokens in _lines(path):
        if len(tokens) < 2:
            raise RecordError("%s:%d: short event line" % (path, number))
        cycle, name, values = tokens[0], tokens[1], tokens[2:]
        if name not in widths:
            raise RecordError("%s:%d: unknown event %r" % (path, number, name))
        expected = widths[name]
        # An event without a payload may still carry a 1 bit value. Records of
        # a design without the recentering seam carry tr_shift_ack alone.
        if not expected and len(values) <= 1:
            values = []
        elif name in OPTIONAL_PAYLOAD and len(values) <= 1:
            values = []
        elif len(values) != len(expected):
            raise RecordError("%s:%d: event %s has %d values, expected %d"
                              % (path, number, name, len(values), len(expected)))
        for token, width in zip(values, expected):
            _check_hex(path, number, token, width)
        entries.append((int(cycle, 10), name, [int(token, 16) for token in values]))
    return Events(entries)


class Config:
    """Value of every ctl_* net as a step function of the cycle."""

    def __init__(self, changes):
        self.changes = changes

    def value(self, name, cycle):
        cycles, values = self.changes.get(name, ((), ()))
        if not len(cycles):
            raise RecordError("no cfg record for %s" % name)
        position = np.searchsorted(cycles, cycle, side="right") - 1
        if position < 0:
            raise RecordError("cfg %s has no value at cycle %d" % (name, cycle))
        return values[position]

    def values(self, name, cycles):
        known, values = self.changes.get(name, ((), ()))
        if not len(known):
            raise RecordError("no cfg record for %s" % name)
        position = np.searchsorted(known, np.asarray(cycles), side="right") - 1
        if np.any(position < 0):
            raise RecordError("cfg %s has no value before cycle %d"
                              % (name, int(np.asarray(cycles)[position < 0][0])))
        return np.asarray(values, dtype=object)[position]

    def has(self, name):
        return name in self.changes


def read_cfg(rec_dir, params):
    widths = cfg_widths(params)
    path = os.path.join(rec_dir, "cfg.rec")
    raw = {}
    for number, tokens in _lines(path):
        if len(tokens) != 3:
            raise RecordError("%s:%d: cfg line needs cycle, name and value" % (path, number))
        cycle, name, token = tokens
        if name not in widths:
            raise RecordError("%s:%d: unknown cfg net %r" % (path, number, name))
        _check_hex(path, number, token, widths[name])
        raw.setdefault(name, []).append((int(cycle, 10), int(token, 16)))
    changes = {}
    for name, items in raw.items():
        items.sort(key=lambda item: item[0])
        changes[name] = (np.array([c for c, _ in items], dtype=np.int64),
                         [v for _, v in items])
    return Config(changes)


class Signal:
    """One cfg net as a step function, with interval queries."""

    def __init__(self, config, name):
        if not config.has(name):
            raise RecordError("no cfg record for %s" % name)
        cycles, values = config.changes[name]
        self.cycles = np.asarray(cycles, dtype=np.int64)
        self.values = np.array([int(v) for v in values], dtype=np.int64)

    def __call__(self, cycle):
        position = int(np.searchsorted(self.cycles, cycle, side="right")) - 1
        if position < 0:
            raise RecordError("cfg has no value at cycle %d" % cycle)
        return int(self.values[position])

    def first_low(self, after, upto=None):
        """First clock c with after < c <= upto at which the value is 0."""
        start = after + 1
        if upto is not None and start > upto:
            return None
        if self(start) == 0:
            return start
        later = np.nonzero((self.cycles > start) & (self.values == 0))[0]
        if not later.size:
            return None
        cycle = int(self.cycles[later[0]])
        return cycle if upto is None or cycle <= upto else None

    def low_between(self, after, before):
        """Whether the value is 0 at any clock c with after < c < before."""
        if before - after < 2 or after + 1 < int(self.cycles[0]):
            return False
        return self.first_low(after, before - 1) is not None

    def high_through(self, first, last):
        return self(first) != 0 and self.first_low(first, last) is None
