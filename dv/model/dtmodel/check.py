# ============================================================================
# check.py : stage-by-stage replay of recorded DUT streams
# ============================================================================
import argparse
import os
import sys

import numpy as np

from . import cdc as cdc_model
from . import cde as cde_model
from . import cdg as cdg_model
from . import eqa as eqa_model
from . import fe as fe_model
from . import mimo as mimo_model
from . import cpr as cpr_model
from . import dmap as dmap_model
from . import foe as foe_model
from . import fsync as fsync_model
from . import eqdet as eqdet_model
from . import tr as tr_model
from .edge import unpack_edges
from .pack import int_to_hex, pack_cpx, pack_real, signed_int, unpack_cpx, unpack_real
from .params import Params
from .record import Events, RecordError, Signal, read_cfg, read_events, read_stream

MAX_REPORT = 5
STAGES = ["fe", "cdc", "cdg", "cde", "tr", "mimo", "eqa",
          "fsync", "foe", "cpr", "dmap", "ctl"]


# The hard reset reaches the register file and the datapath through one
# synchronizer of two stages each (dt_rst_sync), both fed by rst_n, so the
# units take their first word at cycle 2. A soft reset released at cycle r
# lets them take words from r + 2.
SYNC_STAGES = 2
FIRST_WORD = SYNC_STAGES
CHANGE_ONLY = ("taps",)


def last_recorded_cycle(rec_dir):
    """Latest cycle on the last line of any record, read from the file tails."""
    last = -1
    for name in os.listdir(rec_dir):
        if not name.endswith(".rec"):
            continue
        with open(os.path.join(rec_dir, name), "rb") as handle:
            handle.seek(0, os.SEEK_END)
            size = handle.tell()
            handle.seek(max(0, size - 65536))
            lines = handle.read().split(b"\n")
        for line in reversed(lines):
            if line.strip():
                last = max(last, int(line.split()[0]))
                break
    if last < 0:
        raise RecordError("no record in %s" % rec_dir)
    return last


class Context:
    def __init__(self, rec_dir, params):
        self.rec_dir = rec_dir
        self.params = params
        self._streams = {}
        self._events = None
        self._cfg = None
        self.start = 0
        self.end = None

    def window(self, start, end):
        """The same records seen between two datapath resets."""
        view = Context(self.rec_dir, self.params)
        view._streams = self._streams
        view._events = self._events
        view._cfg = self._cfg
        view.start = start
        view.end = end
        view.parent = self
        return view

    def _full_stream(self, name):
        owner = getattr(self, "parent", self)
        if name not in owner._streams:
            owner._streams[name] = read_stream(self.rec_dir, name, self.params)
        return owner._streams[name]

    def stream(self, name, allow_empty=False):
        stream = self._full_stream(name)
        inside = (stream.cycles >= self.start) & (stream.cycles < self.end)
        if name in CHANGE_ONLY:
            before = np.nonzero(stream.cycles < self.start)[0]
            if before.size:
                inside[before[-1]] = True
        stream = stream.select(inside)
        if name in CHANGE_ONLY and len(stream) and stream.cycles[0] < self.start:
            stream.cycles = stream.cycles.copy()
            stream.cycles[0] = self.start
        if not len(stream) and not allow_empty:
            raise RecordError("record %s.rec is empty between cycles %d and %d"
                              % (name, self.start, self.end))
        return stream

    @property
    def events(self):
        owner = getattr(self, "parent", self)
        if owner._events is None:
            owner._events = read_events(self.rec_dir, self.params)
        return Events([entry for entry in owner._events.entries
                       if self.start <= entry[0] < self.end])

    @property
    def cfg(self):
        owner = getattr(self, "parent", self)
        if owner._cfg is None:
            owner._cfg = read_cfg(self.rec_dir, self.params)
        return owner._cfg

    def config(self, name, cycle):
        return self.cfg.value(name, cycle)

    def epochs(self):
        """(first cycle, end cycle) of each stretch without a datapath reset."""
        cfg = self.cfg
        end = last_recorded_cycle(self.rec_dir) + 1
        spans = []
        start = FIRST_WORD
        if cfg.has("ctl_dp_reset"):
            cycles, values = cfg.changes["ctl_dp_reset"]
            asserted = None
            for cycle, value in zip(cycles, values):
                cycle = int(cycle)
                if value and asserted is None:
                    asserted = cycle
                    if cycle > start:
                        spans.append((start, cycle))
                elif not value and asserted is not None:
                    start = max(cycle + SYNC_STAGES, FIRST_WORD)
                    asserted = None
            if asserted is not None:
                return spans
        spans.append((start, end))
        return spans


class Report:
    def __init__(self, stage, end=None):
        self.stage = stage
        self.items = []
        self.counts = {}
        self.compared = {}
        self.end = end

    def add(self, cycle, word, field, expected, actual):
        self.counts[field] = self.counts.get(field, 0) + 1
        if self.counts[field] <= MAX_REPORT:
            self.items.append({"stage": self.stage, "cycle": cycle, "word": word,
                               "field": field, "expected": expected, "actual": actual})

    def cycles(self, field, expected, actual):
        """Compare valid clocks. Returns the number of words that line up."""
        expected = np.asarray(expected, dtype=np.int64)
        actual = np.asarray(actual, dtype=np.int64)
        if self.end is not None:
            # Words whose output would come after the record ends are not expected
            expected = expected[expected < self.end]
        if expected.size != actual.size:
            self.add(int(actual[0]) if actual.size else -1, -1, field + ".count",
                     int(expected.size), int(actual.size))
        common = min(expected.size, actual.size)
        bad = np.nonzero(expected[:common] != actual[:common])[0]
        for index in bad[:MAX_REPORT]:
            self.add(int(actual[index]), int(index), field + ".cycle",
                     int(expected[index]), int(actual[index]))
        self.counts[field + ".cycle"] = bad.size
        self.compared[field] = self.compared.get(field, 0) + common
        return common

    def words(self, field, cycles, expected_hex, actual_hex, element_width=None):
        for index, (want, got) in enumerate(zip(expected_hex, actual_hex)):
            if want.lower() == got.lower():
                continue
            name = field
            if element_width:
                want_bits = int(want, 16)
                got_bits = int(got, 16)
                mask = (1 << element_width) - 1
                element = 0
                while ((want_bits >> (element * element_width)) & mask) == \
                        ((got_bits >> (element * element_width)) & mask):
                    element += 1
                name = "%s[%d]" % (field, element)
                want = signed_int(want_bits >> (element * element_width), element_width)
                got = signed_int(got_bits >> (element * element_width), element_width)
            self.add(int(cycles[index]), index, name, want, got)


def _lanes_from_adc(hex_words, P):
    flat = unpack_real(hex_words, 8, 4 * 2 * P)
    return flat.reshape(-1, 4, 2 * P)


def _cpx(stream, field, part_width, count):
    real, imag = unpack_cpx(stream.fields[field], part_width, count)
    return real + 1j * imag


# ---- Stages ---------------------------------------------------------------------
def check_fe(ctx, report):
    p = ctx.params
    adc = ctx.stream("adc")
    fe = ctx.stream("fe")
    model = fe_model.Fe(p.P)
    out_x, out_y = model.step(_lanes_from_adc(adc.fields["adc_data"], p.P), adc.cycles, ctx.config)
    common = report.cycles("fe_valid", adc.cycles + p.DT_LAT_FE, fe.cycles)
    for field, out in (("fe_x", out_x), ("fe_y", out_y)):
        expected = pack_cpx(out.real[:common], out.imag[:common], p.DT_SMP_W)
        report.words(field, fe.cycles, expected, fe.fields[field][:common], p.DT_SMP_W)


def _bank_timeline(ctx):
    p = ctx.params
    cdg = ctx.stream("cdg", allow_empty=True)
    writes = [(int(c), int(a, 16), int(d, 16)) for c, a, d in
              zip(cdg.cycles, cdg.fields["cdg_bank_addr"], cdg.fields["cdg_bank_data"])]
    requests = ctx.events.cycles("cdg_swap_req")
    return cdc_model.BankTimeline(p.DT_NFFT, writes, requests)


def check_cdc(ctx, report):
    p = ctx.params
    fe = ctx.stream("fe")
    cdc = ctx.stream("cdc")
    edge = ctx.stream("cdc_edge")
    model = cdc_model.Cdc(p.P)
    banks = _bank_timeline(ctx)
    fe_x = _cpx(fe, "fe_x", p.DT_SMP_W, 2 * p.P)
    fe_y = _cpx(fe, "fe_y", p.DT_SMP_W, 2 * p.P)
    out_x, out_y, raw, cmp = model.step(fe_x, fe_y, fe.cycles, banks)

    common = report.cycles("cdc_valid", fe.cycles + p.DT_LAT_CDC, cdc.cycles)
    for field, out in (("cdc_x", out_x), ("cdc_y", out_y)):
        expected = pack_cpx(out.real[:common], out.imag[:common], p.DT_SMP_W)
        report.words(field, cdc.cycles, expected, cdc.fields[field][:common], p.DT_SMP_W)

    common = report.cycles("cdc_edge_valid", fe.cycles + model.geometry.F + 1, edge.cycles)
    for field, out in (("cdc_raw_edge", raw), ("cdc_cmp_edge", cmp)):
        expected = pack_cpx(out.real[:common], out.imag[:common], p.DT_BIN_W)
        report.words(field, edge.cycles, expected, edge.fields[field][:common], p.DT_BIN_W)

    acks = ctx.events.cycles("cdc_swap_ack")
    report.cycles("cdc_swap_ack", banks.swap_acks(), acks)


def check_cdg(ctx, report):
    p = ctx.params
    loads = [(cycle, signed_int(values[0], p.DT_CD_W))
             for cycle, values in ctx.events.of("ctl_cd_load")]
    if not loads:
        raise RecordError("no ctl_cd_load event, so dt_cdg was never exercised")
    model = cdg_model.Cdg(p.P)
    writes, requests = model.run(loads)
    cdg = ctx.stream("cdg")
    common = report.cycles("cdg_bank_we", [w[0] for w in writes], cdg.cycles)
    report.words("cdg_bank_addr", cdg.cycles,
                 [int_to_hex(w[1], p.DT_BANK_ADDR_W) for w in writes[:common]],
                 cdg.fields["cdg_bank_addr"][:common])
    report.words("cdg_bank_data", cdg.cycles,
                 [int_to_hex(w[2], p.DT_BANK_DATA_W) for w in writes[:common]],
                 cdg.fields["cdg_bank_data"][:common], 12)
    report.cycles("cdg_swap_req", requests, ctx.events.cycles("cdg_swap_req"))


def check_cde(ctx, report):
    p = ctx.params
    starts = ctx.events.cycles("ctl_cde_start")
    if not starts.size:
        raise RecordError("no ctl_cde_start event, so dt_cde was never exercised")
    edge = ctx.stream("cdc_edge")
    edges = unpack_edges(edge.fields["cdc_raw_edge"], p.DT_NEDGE)
    results = cde_model.Cde(p.P).run(edges, edge.cycles, starts, ctx.config)
    done = ctx.events.of("cde_done")
    report.cycles("cde_done", [r[0] for r in results], [c for c, _ in done])
    for index, (result, (cycle, values)) in enumerate(zip(results, done)):
        value, fail = _cde_values(values, p)
        if value != result[2]:
            report.add(cycle, index, "cde_cd_value", result[2], value)
        if fail != result[1]:
            report.add(cycle, index, "cde_fail", result[1], fail)


def _cde_values(values, p):
    if len(values) == 2:
        return signed_int(values[0], p.DT_CD_W), values[1] & 1
    packed = values[0]
    return signed_int(packed, p.DT_CD_W), (packed >> p.DT_CD_W) & 1


def check_tr(ctx, report):
    p = ctx.params
    cdc = ctx.stream("cdc")
    edge = ctx.stream("cdc_edge")
    tr = ctx.stream("tr")
    shift_events = ctx.events.of("eqa_shift_req")
    shifts = []
    for cycle, values in shift_events:
        if not values:
            raise RecordError("eqa_shift_req at %d has no direction" % cycle)
        shifts.append((cycle, values[0] & 1))
    # A build whose register map has no TR_RAIL ties the rail to its reset value
    def config(name, cycle):
        if name == "ctl_tr_rail" and not ctx.cfg.has(name):
            return tr_model.RAIL_RESET
        return ctx.config(name, cycle)

    model = tr_model.Tr(p.P)
    edges = unpack_edges(edge.fields["cdc_cmp_edge"], p.DT_NEDGE)
    synth = ctx.stream("synth")
    last = int(max(synth.cycles[-1], cdc.cycles[-1]))
    out_x, out_y, rho, ack = model.run(
        _cpx(cdc, "cdc_x", p.DT_SMP_W, 2 * p.P), _cpx(cdc, "cdc_y", p.DT_SMP_W, 2 * p.P),
        cdc.cycles, edges, edge.cycles, shifts, config, last, ctx.start)
    direction, seam_x, seam_y = model.direction, model.seam_x, model.seam_y
    common = report.cycles("tr_valid", cdc.cycles + p.DT_LAT_TR, tr.cycles)
    for field, out in (("tr_x", out_x), ("tr_y", out_y)):
        expected = pack_cpx(out.real[:common], out.imag[:common], p.DT_SMP_W)
        report.words(field, tr.cycles, expected, tr.fields[field][:common], p.DT_SMP_W)
    report.words("tr_phase", tr.cycles, pack_real(rho[:common, None], p.DT_TPHASE_W),
                 tr.fields["tr_phase"][:common])

    # Acknowledge, with the direction and seam samples where the record has them
    acks = ctx.events.of("tr_shift_ack")
    report.cycles("tr_shift_ack", (cdc.cycles + p.DT_LAT_TR)[ack],
                  [cycle for cycle, _ in acks])
    acked = np.nonzero(ack)[0]
    for index, (cycle, values) in zip(acked, acks):
        if not values:
            continue
        seam = pack_cpx(np.array([[seam_x[index].real], [seam_y[index].real]]),
                        np.array([[seam_x[index].imag], [seam_y[index].imag]]), p.DT_SMP_W)
        for field, want, got in (("tr_shift_dir", int(direction[index]), values[0]),
                                 ("tr_seam_x", int(seam[0], 16), values[1]),
                                 ("tr_seam_y", int(seam[1], 16), values[2])):
            if want != got:
                report.add(cycle, int(index), field, want, got)

    # Every change of tr_lock
    recorded = ctx.events.of("tr_lock")
    changes = [(cycle, value) for cycle, value in model.walk.lock_changes()
               if ctx.start <= cycle < (ctx.end if ctx.end is not None else last + 1)]
    report.cycles("tr_lock", [cycle for cycle, _ in changes], [cycle for cycle, _ in recorded])
    for (cycle, want), (_, values) in zip(changes, recorded):
        if want != values[0]:
            report.add(cycle, -1, "tr_lock", want, values[0])

    words = model.walk.synth
    expected = [int_to_hex(int(words[c]), p.DT_SYNTH_W) for c in synth.cycles]
    report.compared["synth_freq"] = len(expected)
    report.words("synth_freq", synth.cycles, expected, synth.fields["synth_freq"])


def _taps_at(taps_stream, cycles):
    tap_words = mimo_model.unpack_taps(taps_stream.fields["eqa_taps"])
    position = np.searchsorted(taps_stream.cycles, np.asarray(cycles), side="right") - 1
    if np.any(position < 0):
        raise RecordError("taps record starts after cycle %d" % int(np.asarray(cycles)[0]))
    return tap_words[position]


def _seam_inputs(ctx, tr):
    """tr_shift_ack, tr_shift_dir and the seam samples per tr word, from the
    tr_shift_ack events."""
    p = ctx.params
    count = len(tr)
    ack = np.zeros(count, dtype=bool)
    direction = np.zeros(count, dtype=np.int64)
    seam_x = np.zeros(count, dtype=complex)
    seam_y = np.zeros(count, dtype=complex)
    for cycle, values in ctx.events.of("tr_shift_ack"):
        if not values:
            raise RecordError("tr_shift_ack at %d carries no direction or seam sample" % cycle)
        index = int(np.searchsorted(tr.cycles, cycle))
        if index >= count or tr.cycles[index] != cycle:
            raise RecordError("tr_shift_ack at %d without a tr word" % cycle)
        ack[index] = True
        direction[index] = values[0] & 1
        for seam, packed in ((seam_x, values[1]), (seam_y, values[2])):
            seam[index] = (signed_int(packed, p.DT_SMP_W)
                           + 1j * signed_int(packed >> p.DT_SMP_W, p.DT_SMP_W))
    return ack, direction, seam_x, seam_y


def check_mimo(ctx, report):
    p = ctx.params
    tr = ctx.stream("tr")
    mimo = ctx.stream("mimo")
    taps = _taps_at(ctx.stream("taps"), tr.cycles + p.DT_LAT_TR_MIMO)
    model = mimo_model.Mimo(p.P)
    ack, direction, seam_x, seam_y = _seam_inputs(ctx, tr)
    out_x, out_y = model.step(_cpx(tr, "tr_x", p.DT_SMP_W, 2 * p.P),
                              _cpx(tr, "tr_y", p.DT_SMP_W, 2 * p.P), taps,
                              ack, direction, seam_x, seam_y)
    common = report.cycles("mimo_valid", tr.cycles + p.DT_LAT_MIMO, mimo.cycles)
    for field, out in (("mimo_x", out_x), ("mimo_y", out_y)):
        expected = pack_cpx(out.real[:common], out.imag[:common], p.DT_SYM_W)
        report.words(field, mimo.cycles, expected, mimo.fields[field][:common], p.DT_SYM_W)


def _pulse_cycles(ctx, name):
    if not ctx.cfg.has(name):
        return []
    cycles, values = ctx.cfg.changes[name]
    pulses = []
    for index, (cycle, value) in enumerate(zip(cycles, values)):
        if value:
            end = cycles[index + 1] if index + 1 < len(cycles) else cycle + 1
            pulses.extend(range(int(cycle), int(end)))
    return pulses


def _compare_timeline(report, field, model, stream, hex_field, element_width):
    """Compare a change-only record with the model's (cycle, hex) changes."""
    first = int(stream.cycles[0])
    model_cycles = np.array([cycle for cycle, _ in model], dtype=np.int64)
    position = int(np.searchsorted(model_cycles, first, side="right")) - 1
    if position < 0:
        raise RecordError("%s record starts before the model has a value" % field)
    expected = [(first, model[position][1])] + [item for item in model if item[0] > first]
    common = report.cycles(field, [c for c, _ in expected], stream.cycles)
    report.words(field, stream.cycles, [h for _, h in expected[:common]],
                 stream.fields[hex_field][:common], element_width)


def _dd_inputs(ctx):
    """Decision-error inputs of dt_eqa, read only when the record holds DD mode."""
    p = ctx.params
    if eqa_model.MODE_DD not in [int(v) for v in ctx.cfg.changes.get("ctl_eq_mode", ((), ()))[1]]:
        return None
    cpr_eq = ctx.stream("cpr_eq", allow_empty=True)
    foe = ctx.stream("foe", allow_empty=True)
    fsync = ctx.stream("fsync", allow_empty=True)
    if not len(cpr_eq) or not len(foe) or not len(fsync):
        return eqa_model.DdInputs([], None, None, [], None, [], None, None)
    count = 2 * p.P
    err_real, err_imag = unpack_cpx(cpr_eq.fields["cpr_dec_err"], p.DT_ERR_W, count)
    phases = unpack_real(cpr_eq.fields["cpr_test_phase"], p.DT_TPI_W, count)
    ph_real, ph_imag = unpack_cpx(foe.fields["foe_phasor"], p.DT_PHASOR_W, p.P)
    return eqa_model.DdInputs(
        cpr_eq.cycles, (err_real + 1j * err_imag).reshape(-1, 2, p.P),
        phases.reshape(-1, 2, p.P), foe.cycles, ph_real + 1j * ph_imag, fsync.cycles,
        _hex_ints(fsync.fields["fsync_swap"]), _hex_ints(fsync.fields["fsync_conj"]))


def check_eqa(ctx, report):
    p = ctx.params
    tr = ctx.stream("tr")
    mimo = ctx.stream("mimo")
    taps = ctx.stream("taps")
    model = eqa_model.Eqa(p.P)
    timeline, _ = model.run(_cpx(tr, "tr_x", p.DT_SMP_W, 2 * p.P),
                            _cpx(tr, "tr_y", p.DT_SMP_W, 2 * p.P),
                            _cpx(mimo, "mimo_x", p.DT_SYM_W, p.P),
                            _cpx(mimo, "mimo_y", p.DT_SYM_W, p.P),
                            mimo.cycles, ctx.config, _pulse_cycles(ctx, "ctl_eq_init"),
                            end=ctx.end, acks=ctx.events.cycles("tr_shift_ack"),
                            dd=_dd_inputs(ctx), row_moves=_row_requests(ctx),
                            reload=_reload(ctx), first=ctx.start)
    recorded = ctx.events.of("eqa_shift_req")
    report.cycles("eqa_shift_req", [c for c, _ in model.requests], [c for c, _ in recorded])
    for index, ((_, want), (cycle, values)) in enumerate(zip(model.requests, recorded)):
        if not values or want != values[0]:
            report.add(cycle, index, "eqa_shift_dir", want, values[0] if values else None)
    model_hex = [(cycle, pack_cpx(t.real.reshape(1, -1), t.imag.reshape(1, -1), p.DT_TAP_W)[0])
                 for cycle, t in timeline]
    _compare_timeline(report, "eqa_taps", model_hex, taps, "eqa_taps", p.DT_TAP_W)


def _step_changes(changes):
    """A (clock, value) step list with repeated values and superseded clocks
    dropped."""
    out = []
    for cycle, value in sorted(changes, key=lambda item: item[0]):
        if out and out[-1][0] == cycle:
            out[-1] = (cycle, value)
        elif not out or out[-1][1] != value:
            out.append((cycle, value))
    return out


def _change_events(ctx, name):
    """An event written at every change from a reset value of 0, as the
    value at the window's first clock and the changes inside it."""
    owner = getattr(ctx, "parent", ctx)
    ctx.events
    every = [(cycle, values) for cycle, event, values in owner._events.entries if event == name]
    before = [values for cycle, values in every if cycle < ctx.start]
    inside = [item for item in every if ctx.start <= item[0] < (ctx.end or 1 << 62)]
    return [(ctx.start, before[-1] if before else [0])] + inside


def _compare_events(report, field, model, recorded, width):
    """Compare a change-only event record, whose first entry is the first
    recorded clock, with the model's (cycle, hex) steps."""
    first = int(recorded[0][0])
    cycles = np.array([cycle for cycle, _ in model], dtype=np.int64)
    position = int(np.searchsorted(cycles, first, side="right")) - 1
    expected = ([(first, model[position][1])] if position >= 0 else []) + \
        [item for item in model if item[0] > first]
    report.cycles(field, [c for c, _ in expected], [c for c, _ in recorded])
    report.words(field, [c for c, _ in recorded], [h for _, h in expected[:len(recorded)]],
                 [int_to_hex(values[0], width) for _, values in recorded[:len(expected)]])


def _row_requests(ctx):
    """fsync_move pulses as (clock, row, direction)."""
    requests = []
    for cycle, values in ctx.events.of("fsync_move"):
        if len(values) != 2:
            raise RecordError("fsync_move at %d has no row and direction" % cycle)
        requests.append((cycle, values[0] & 1, values[1] & 1))
    return requests


def _training_words(ctx):
    """Clocks of dt_fsync's training words with ctl_eq_init low."""
    p = ctx.params
    fsync = ctx.stream("fsync", allow_empty=True)
    index_bits, lane_bits = _tag_layout(p)
    valid_bit = index_bits + lane_bits
    init_set = set(_pulse_cycles(ctx, "ctl_eq_init"))
    return [int(cycle) for cycle, tag in zip(fsync.cycles, _hex_ints(fsync.fields["fsync_tag"]))
            if (tag >> valid_bit) & 1 and tag & ((1 << index_bits) - 1) == 0
            and int(cycle) not in init_set]


def _firings(ctx):
    """Singular firing clocks, one before each eqa_singular pulse."""
    return [int(cycle) - 1 for cycle in ctx.events.cycles("eqa_singular")]


def _engine_starts(ctx):
    """Training words at which the delay engine starts: the reload hold of a
    firing keeps it idle for 16,384 symbols, and ctl_eq_init clears the hold."""
    hold = eqa_model.RELOAD_SYMBOLS // ctx.params.P
    inits = _pulse_cycles(ctx, "ctl_eq_init")
    starts = []
    for clock in _training_words(ctx):
        held = any(fire + 1 <= clock <= fire + hold
                   and not any(fire <= init < clock for init in inits)
                   for fire in _firings(ctx))
        if not held:
            starts.append(clock)
    return starts


def _reload(ctx):
    """eqa_reload by clock, set by the datapath reset, the ctl_eq_init
    pulses and the singular firings. The training words are read at the
    first call, so a stage without row moves needs no fsync record."""
    built = []

    def reload(clock):
        if not built:
            built.append(eqa_model.reload_function(
                _firings(ctx), _engine_starts(ctx), _pulse_cycles(ctx, "ctl_eq_init"),
                ctx.params.P, ctx.start))
        return built[0](clock)
    return reload


def _eqa_delay(ctx):
    """eqa_delay and eqa_delay_valid of dt_eqa by clock, from the tap bus,
    dt_fsync's training words, the acknowledged moves and row moves, the
    singular firings and the ctl_eq_init pulses."""
    taps = ctx.stream("taps")
    inits = _pulse_cycles(ctx, "ctl_eq_init")
    starts = _engine_starts(ctx)
    moves = []
    for cycle, values in ctx.events.of("tr_shift_ack"):
        if not values:
            raise RecordError("tr_shift_ack at %d has no direction" % cycle)
        moves.append((cycle, values[0] & 1))
    reload = _reload(ctx)
    rows = eqa_model.row_move_clocks(_row_requests(ctx), ctx.events.cycles("tr_shift_ack"),
                                     inits, reload)
    moves += [(cycle, direction) for cycle, _, direction in rows]
    firings = _firings(ctx)
    replacements = firings + [cycle for cycle, _, _ in rows]
    return eqdet_model.DelayTimeline(taps.cycles, mimo_model.unpack_taps(taps.fields["eqa_taps"]),
                                     starts, moves, inits, ctx.start, reload, replacements,
                                     firings)


def _tag_layout(p):
    return p.DT_WIDX_W, p.DT_LANE_W


def _hex_ints(values):
    return np.array([int(v, 16) for v in values], dtype=np.int64)


def _pilot_errors(ctx):
    """cpr_pilot_valid events as (clock, slots), each slot [(eI, eQ) per polarization]."""
    slots = ctx.params.DT_PERR_BUS_W // 40
    out = []
    for cycle, values in ctx.events.of("cpr_pilot_valid"):
        packed = values[0]
        out.append((cycle, [[(signed_int(packed >> (20 * element), 10),
                              signed_int(packed >> (20 * element + 10), 10))
                             for element in (2 * slot, 2 * slot + 1)]
                            for slot in range(slots)]))
    return out


def _fsync_lagged(ctx):
    """The recorded fsync_lagged by clock, an input of dt_foe."""
    return foe_model.step_function([(cycle, values[0] & 1)
                                    for cycle, values in _change_events(ctx, "fsync_lagged")])


def _foe_model(ctx):
    """dt_foe's estimates and frequency word from its recorded inputs."""
    p = ctx.params
    fsync = ctx.stream("fsync")
    model = foe_model.Foe(p.P, p.FRAME_LEN, p.TRAIN_LEN, p.PILOT_GAP)
    words_x = _cpx(fsync, "fsync_x", p.DT_SYM_W, p.P)
    words_y = _cpx(fsync, "fsync_y", p.DT_SYM_W, p.P)
    tags = _hex_ints(fsync.fields["fsync_tag"])
    enable = Signal(ctx.cfg, "ctl_foe_en")
    estimates = model.estimates(words_x, words_y, tags, fsync.cycles, enable, _tag_layout(p),
                                _fsync_lagged(ctx))
    changes, done = model.frequency(estimates, _pilot_errors(ctx), enable,
                                    Signal(ctx.cfg, "ctl_foe_pll_en"), ctx.config)
    return model, fsync, words_x, words_y, done, foe_model.step_function(changes)


def _foe_frequency(ctx):
    return _foe_model(ctx)[5]


def check_fsync(ctx, report):
    p = ctx.params
    mimo = ctx.stream("mimo")
    fsync = ctx.stream("fsync")
    model = fsync_model.Fsync(p.P, p.FRAME_LEN, p.TRAIN_LEN, p.PILOT_GAP)
    words_x = _cpx(mimo, "mimo_x", p.DT_SYM_W, p.P)
    words_y = _cpx(mimo, "mimo_y", p.DT_SYM_W, p.P)
    per_output = fsync_model.output_metrics(model.fp, words_x, words_y)
    metrics = fsync_model.search_metrics(model.fp, words_x, words_y)
    timeline = model.frame_state(metrics, mimo.cycles, Signal(ctx.cfg, "ctl_fsync_en"),
                                 per_output, Signal(ctx.cfg, "ctl_quad_en"), _reload(ctx))
    out_x, out_y, tag, swap, conj, found, lane, tag_index = model.inline(
        words_x, words_y, mimo.cycles, timeline)

    common = report.cycles("fsync_valid", mimo.cycles + p.DT_LAT_FSYNC, fsync.cycles)
    for field, out in (("fsync_x", out_x), ("fsync_y", out_y)):
        expected = pack_cpx(out.real[:common], out.imag[:common], p.DT_SYM_W)
        report.words(field, fsync.cycles, expected, fsync.fields[field][:common], p.DT_SYM_W)
    for field, values, width in (("fsync_tag", tag, p.DT_TAG_W), ("fsync_swap", swap, 1),
                                 ("fsync_conj", conj, 1)):
        report.words(field, fsync.cycles, [int_to_hex(int(v), width) for v in values[:common]],
                     fsync.fields[field][:common])

    cpr = ctx.stream("cpr", allow_empty=True)
    checks = model.training_checks(_cpx(cpr, "cpr_x", p.DT_SYM_W, p.P),
                                   _cpx(cpr, "cpr_y", p.DT_SYM_W, p.P),
                                   _hex_ints(cpr.fields["cpr_tag"]), cpr.cycles, timeline,
                                   Signal(ctx.cfg, "ctl_quad_en"), _tag_layout(p), _reload(ctx))
    quads = [(check["at"], check["quad"]) for check in checks if check["quad"] is not None]
    recorded = ctx.events.of("fsync_quad_valid")
    report.cycles("fsync_quad_valid", [c for c, _ in quads], [c for c, _ in recorded])
    for index, ((_, want), (cycle, values)) in enumerate(zip(quads, recorded)):
        if want != values[0]:
            report.add(cycle, index, "fsync_quad", want, values[0])

    moves = [(check["at"], check["move"]) for check in checks + model.lag_checks
             if check["move"] is not None]
    moves.sort(key=lambda item: item[0])
    recorded = ctx.events.of("fsync_move")
    report.cycles("fsync_move", [c for c, _ in moves], [c for c, _ in recorded])
    for index, ((_, want), (cycle, values)) in enumerate(zip(moves, recorded)):
        if list(want) != list(values):
            report.add(cycle, index, "fsync_move_row_dir", want, tuple(values))

    recorded = _change_events(ctx, "fsync_lagged")
    model_lagged = [(cycle, int_to_hex(int(value), 1))
                    for cycle, value in _step_changes(model.lagged)]
    _compare_events(report, "fsync_lagged", model_lagged, recorded, 1)

    misses = model.miss_count(checks, timeline, Signal(ctx.cfg, "ctl_fsync_en"))
    recorded = _change_events(ctx, "fsync_miss_count")
    model_misses = [(cycle, int_to_hex(value, 8)) for cycle, value in _step_changes(misses)]
    _compare_events(report, "fsync_miss_count", model_misses, recorded, 8)

    lock_at = fsync_model.lock_function(checks, timeline)

    tr = ctx.stream("tr")
    phases = unpack_real(tr.fields["tr_phase"], p.DT_TPHASE_W, 1)[:, 0]
    frequency = _foe_frequency(ctx)
    equalizer_delay = _eqa_delay(ctx)

    def terms(cycle):
        position = int(np.searchsorted(tr.cycles, cycle - p.DT_LAT_MIMO, side="right")) - 1
        phi = int(phases[position]) if position >= 0 else 0
        cent = equalizer_delay(cycle + fsync_model.CENT_DELAY)
        curv, curv_valid = equalizer_delay.curv(cycle)
        return (int(ctx.config("ctl_symtime", cycle)), phi, cent,
                signed_int(int(ctx.config("ctl_cd_applied", cycle)), p.DT_CD_W),
                frequency(cycle), curv, curv_valid,
                equalizer_delay.valid(cycle + fsync_model.CENT_DELAY))
    terms.k0 = fsync_model.k0_constant(p)
    stamps = model.timestamps(mimo.cycles, found, lane, tag_index, conj, lock_at, terms)
    recorded = ctx.events.of("fsync_ts_valid")
    report.cycles("fsync_ts_valid", [c for c, _ in stamps], [c for c, _ in recorded])
    for index, ((_, want), (cycle, values)) in enumerate(zip(stamps, recorded)):
        if want != values[0]:
            report.add(cycle, index, "fsync_ts", want, values[0])


def check_foe(ctx, report):
    p = ctx.params
    foe = ctx.stream("foe")
    model, fsync, words_x, words_y, done, frequency = _foe_model(ctx)
    recorded = ctx.events.of("foe_coarse_done")
    report.cycles("foe_coarse_done", [c for c, _ in done], [c for c, _ in recorded])
    for index, ((_, want), (cycle, values)) in enumerate(zip(done, recorded)):
        if want != signed_int(values[0], p.DT_NCO_W):
            report.add(cycle, index, "foe_nco_freq", want, signed_int(values[0], p.DT_NCO_W))

    out_x, out_y, e_real, e_imag = model.rotator(words_x, words_y, fsync.cycles, frequency)
    common = report.cycles("foe_valid", fsync.cycles + p.DT_LAT_FOE, foe.cycles)
    for field, out in (("foe_x", out_x), ("foe_y", out_y)):
        expected = pack_cpx(out.real[:common], out.imag[:common], p.DT_SYM_W)
        report.words(field, foe.cycles, expected, foe.fields[field][:common], p.DT_SYM_W)
    report.words("foe_tag", foe.cycles, fsync.fields["fsync_tag"][:common],
                 foe.fields["foe_tag"][:common])
    report.words("foe_phasor", foe.cycles,
                 pack_cpx(e_real[:common], e_imag[:common], p.DT_PHASOR_W),
                 foe.fields["foe_phasor"][:common], p.DT_PHASOR_W)


def _clock_indexed(stream, field, width, count, clocks):
    values = np.zeros((clocks, count), dtype=complex)
    values[stream.cycles] = _cpx(stream, field, width, count)
    return values


def check_cpr(ctx, report):
    p = ctx.params
    foe = ctx.stream("foe")
    cpr = ctx.stream("cpr")
    clocks = int(foe.cycles[-1]) + 1
    valid = np.zeros(clocks, dtype=bool)
    valid[foe.cycles] = True
    tags = np.zeros(clocks, dtype=np.int64)
    tags[foe.cycles] = _hex_ints(foe.fields["foe_tag"])
    model = cpr_model.Cpr(p.P, p.FRAME_LEN, p.TRAIN_LEN, p.PILOT_GAP)
    quads = [(cycle, values[0]) for cycle, values in ctx.events.of("fsync_quad_valid")]
    out_x, out_y, pilot_errors = model.run(
        _clock_indexed(foe, "foe_x", p.DT_SYM_W, p.P, clocks),
        _clock_indexed(foe, "foe_y", p.DT_SYM_W, p.P, clocks),
        tags, valid, Signal(ctx.cfg, "ctl_cpr_en"), quads, _tag_layout(p),
        Signal(ctx.cfg, "ctl_mod16"), Signal(ctx.cfg, "ctl_eq_dd_level"))

    common = report.cycles("cpr_valid", foe.cycles + p.DT_LAT_CPR, cpr.cycles)
    for field, out in (("cpr_x", out_x), ("cpr_y", out_y)):
        rows = out[foe.cycles[:common]]
        report.words(field, cpr.cycles, pack_cpx(rows.real, rows.imag, p.DT_SYM_W),
                     cpr.fields[field][:common], p.DT_SYM_W)
    report.words("cpr_tag", cpr.cycles, foe.fields["foe_tag"][:common],
                 cpr.fields["cpr_tag"][:common])

    # ---- Decision errors to dt_eqa ----------------------------------------------
    cpr_eq = ctx.stream("cpr_eq", allow_empty=True)
    eq_words = model.eq_words
    common = report.cycles("cpr_eq_valid", [cycle for cycle, _, _ in eq_words], cpr_eq.cycles)
    report.words("cpr_test_phase", cpr_eq.cycles,
                 [pack_real(phases.reshape(1, -1), p.DT_TPI_W)[0]
                  for _, phases, _ in eq_words[:common]],
                 cpr_eq.fields["cpr_test_phase"][:common], p.DT_TPI_W)
    report.words("cpr_dec_err", cpr_eq.cycles,
                 [pack_cpx(errors.real.reshape(1, -1), errors.imag.reshape(1, -1),
                           p.DT_ERR_W)[0] for _, _, errors in eq_words[:common]],
                 cpr_eq.fields["cpr_dec_err"][:common], p.DT_ERR_W)

    # ---- Decision-error power to dt_ctl -----------------------------------------
    end = ctx.end if ctx.end is not None else clocks
    cycles, values = ctx.cfg.changes["ctl_cpr_en"]
    enable = [(ctx.start, int(ctx.config("ctl_cpr_en", ctx.start)))] + [
        (int(cycle), int(value)) for cycle, value in zip(cycles, values)
        if ctx.start < cycle < end]
    expected = [item for item in cpr_model.error_power_changes(eq_words, enable, p.P)
                if item[0] < end]
    recorded = ctx.events.of("cpr_err_power")
    report.cycles("cpr_err_power", [cycle for cycle, _, _ in expected],
                  [cycle for cycle, _ in recorded])
    for index, ((_, power_x, power_y), (cycle, values)) in enumerate(zip(expected, recorded)):
        if [power_x, power_y] != list(values):
            report.add(cycle, index, "cpr_err_power", "%d %d" % (power_x, power_y),
                       " ".join("%d" % value for value in values))

    expected = sorted(pilot_errors.items())
    recorded = ctx.events.of("cpr_pilot_valid")
    report.cycles("cpr_pilot_valid", [c + 3 for c, _ in expected], [c for c, _ in recorded])
    for index, ((_, errors), (cycle, values)) in enumerate(zip(expected, recorded)):
        packed = 0
        for element, (e_i, e_q) in enumerate(errors):
            packed |= (((e_q & 0x3FF) << 10) | (e_i & 0x3FF)) << (20 * element)
        if packed != values[0]:
            report.add(cycle, index, "cpr_pilot_err", int_to_hex(packed, p.DT_PERR_BUS_W),
                       int_to_hex(values[0], p.DT_PERR_BUS_W))


def check_dmap(ctx, report):
    p = ctx.params
    cpr = ctx.stream("cpr")
    axis = ctx.stream("axis", allow_empty=True)
    model = dmap_model.Dmap(p)
    stamps = [(cycle, values[0]) for cycle, values in ctx.events.of("fsync_ts_valid")]
    beats = model.run(_cpx(cpr, "cpr_x", p.DT_SYM_W, p.P), _cpx(cpr, "cpr_y", p.DT_SYM_W, p.P),
                      _hex_ints(cpr.fields["cpr_tag"]), cpr.cycles, _tag_layout(p),
                      Signal(ctx.cfg, "ctl_llr_en"), stamps, Signal(ctx.cfg, "ctl_mod16"),
                      first_cycle=ctx.start)
    if not beats and not len(axis):
        raise RecordError("no beat expected or recorded, so dt_dmap was not exercised")
    common = report.cycles("m_axis_tvalid", [b.cycle for b in beats], axis.cycles)
    data = [pack_real(b.data.reshape(1, -1), p.DT_LLR_W)[0] for b in beats[:common]]
    report.words("m_axis_tdata", axis.cycles, data, axis.fields["m_axis_tdata"][:common],
                 p.DT_LLR_W)
    report.words("m_axis_tuser", axis.cycles,
                 [int_to_hex(model.tuser(b), p.DT_TUSER_W) for b in beats[:common]],
                 axis.fields["m_axis_tuser"][:common])
    report.words("m_axis_tlast", axis.cycles, [int_to_hex(int(b.last), 1) for b in beats[:common]],
                 axis.fields["m_axis_tlast"][:common])


def check_ctl(ctx, report):
    """ctl_symtime adds P every clock. Its value at cycle 0 depends on the
    reset synchronizer, so the first value sets the offset."""
    p = ctx.params
    if not ctx.cfg.has("ctl_symtime"):
        raise RecordError("no cfg record for ctl_symtime")
    cycles, values = ctx.cfg.changes["ctl_symtime"]
    cycles = np.asarray(cycles, dtype=np.int64)
    values = np.array([int(v) for v in values], dtype=np.int64)
    running = values[0] != 0
    start = 0
    if not running:
        start = 1
    if start >= len(cycles):
        raise RecordError("ctl_symtime never advanced")
    origin_cycle, origin = int(cycles[start]), int(values[start])
    expected = (origin + p.P * (cycles[start:] - origin_cycle)) % (1 << p.DT_TIME_W)
    for index, (cycle, want, got) in enumerate(zip(cycles[start:], expected, values[start:])):
        if int(want) != int(got):
            report.add(int(cycle), index, "ctl_symtime", int(want), int(got))
    report.compared["ctl_symtime"] = len(cycles) - start
    if len(cycles) > start + 1 and int(cycles[-1]) - origin_cycle != len(cycles) - 1 - start:
        report.add(int(cycles[-1]), len(cycles) - 1, "ctl_symtime.changes",
                   int(cycles[-1]) - origin_cycle + 1, len(cycles) - start)


# Records each stage reads. A record that no later stage reads is dropped
# after a stage, to keep the replay of a long P = 64 run in memory. A stage
# that reads one not listed here reads it again from the file.
READS = {
    "fe":    ("adc", "fe"),
    "cdc":   ("fe", "cdc", "cdc_edge", "cdg"),
    "cdg":   ("cdg",),
    "cde":   ("cdc_edge",),
    "tr":    ("cdc", "cdc_edge", "tr", "synth"),
    "mimo":  ("tr", "mimo", "taps"),
    "eqa":   ("tr", "mimo", "taps", "cpr_eq", "foe", "fsync"),
    "fsync": ("mimo", "fsync", "cpr", "tr", "taps"),
    "foe":   ("foe", "fsync"),
    "cpr":   ("foe", "cpr", "cpr_eq"),
    "dmap":  ("cpr", "axis"),
    "ctl":   (),
}

CHECKS = {
    "fe": check_fe,
    "cdc": check_cdc,
    "cdg": check_cdg,
    "cde": check_cde,
    "tr": check_tr,
    "mimo": check_mimo,
    "eqa": check_eqa,
    "fsync": check_fsync,
    "foe": check_foe,
    "cpr": check_cpr,
    "dmap": check_dmap,
    "ctl": check_ctl,
}


def check_stages(rec_dir, P, FRAME_LEN=8192, TRAIN_LEN=64, PILOT_GAP=32, stages=None):
    return check_stages_detail(rec_dir, P, FRAME_LEN, TRAIN_LEN, PILOT_GAP, stages)[0]


def check_stages_detail(rec_dir, P, FRAME_LEN=8192, TRAIN_LEN=64, PILOT_GAP=32, stages=None):
    """Mismatches, and per stage the number of words or events compared."""
    params = Params(P, FRAME_LEN, TRAIN_LEN, PILOT_GAP)
    ctx = Context(rec_dir, params)
    mismatches = []
    compared = {}
    try:
        epochs = ctx.epochs()
    except (RecordError, OSError, ValueError) as error:
        return [{"stage": stage, "cycle": -1, "word": -1, "field": "error",
                 "expected": "a complete replay", "actual": str(error)}
                for stage in stages or STAGES], compared
    order = list(stages or STAGES)
    for position, stage in enumerate(order):
        check = CHECKS.get(stage)
        compared[stage] = {}
        for start, end in epochs:
            report = Report(stage, end)
            try:
                if check is None:
                    raise RecordError("stage %s has no model" % stage)
                check(ctx.window(start, end), report)
            except (RecordError, OSError, ValueError, IndexError, KeyError) as error:
                report.add(-1, -1, "error", "a complete replay", str(error))
            mismatches.extend(report.items)
            for field, count in report.compared.items():
                compared[stage][field] = compared[stage].get(field, 0) + count
        later = {name for following in order[position + 1:] for name in READS.get(following, ())}
        for name in [name for name in ctx._streams if name not in later]:
            del ctx._streams[name]
    return mismatches, compared


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m dtmodel.check")
    parser.add_argument("rec_dir")
    parser.add_argument("--P", type=int, default=16)
    parser.add_argument("--FRAME_LEN", type=int, default=8192)
    parser.add_argument("--TRAIN_LEN", type=int, default=64)
    parser.add_argument("--PILOT_GAP", type=int, default=32)
    parser.add_argument("--stages", default=None, help="comma-separated list")
    args = parser.parse_args(argv)
    stages = args.stages.split(",") if args.stages else None
    mismatches, compared = check_stages_detail(args.rec_dir, args.P, args.FRAME_LEN,
                                               args.TRAIN_LEN, args.PILOT_GAP, stages)
    for stage in stages or STAGES:
        found = [m for m in mismatches if m["stage"] == stage]
        counts = ", ".join("%s %d" % item for item in compared.get(stage, {}).items())
        print("%-6s %-24s %s" % (stage, "match" if not found else
                                 "%d mismatch(es) shown" % len(found), counts))
        for item in found:
            print("       cycle %(cycle)d word %(word)d %(field)s expected %(expected)s "
                  "actual %(actual)s" % item)
    return 1 if mismatches else 0


if __name__ == "__main__":
    sys.exit(main())
