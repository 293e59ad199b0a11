# ============================================================================
# check.py : stage-by-stage replay of recorded DUT streams
# ============================================================================
import argparse
import sys

import numpy as np

from . import cdc as cdc_model
from . import cde as cde_model
from . import cdg as cdg_model
from . import eqa as eqa_model
from . import fe as fe_model
from . import mimo as mimo_model
from . import tr as tr_model
from .edge import unpack_edges
from .pack import int_to_hex, pack_cpx, pack_real, signed_int, unpack_cpx, unpack_real
from .params import Params
from .record import RecordError, read_cfg, read_events, read_stream

MAX_REPORT = 5
STAGES = ["fe", "cdc", "cdg", "cde", "tr", "mimo", "eqa",
          "fsync", "foe", "cpr", "dmap", "ctl"]


class Context:
    def __init__(self, rec_dir, params):
        self.rec_dir = rec_dir
        self.params = params
        self._streams = {}
        self._events = None
        self._cfg = None

    def stream(self, name, allow_empty=False):
        if name not in self._streams:
            self._streams[name] = read_stream(self.rec_dir, name, self.params)
        stream = self._streams[name]
        if not len(stream) and not allow_empty:
            raise RecordError("record %s.rec is empty" % name)
        return stream

    @property
    def events(self):
        if self._events is None:
            self._events = read_events(self.rec_dir, self.params)
        return self._events

    @property
    def cfg(self):
        if self._cfg is None:
            self._cfg = read_cfg(self.rec_dir, self.params)
        return self._cfg

    def config(self, name, cycle):
        return self.cfg.value(name, cycle)


class Report:
    def __init__(self, stage):
        self.stage = stage
        self.items = []
        self.counts = {}

    def add(self, cycle, word, field, expected, actual):
        self.counts[field] = self.counts.get(field, 0) + 1
        if self.counts[field] <= MAX_REPORT:
            self.items.append({"stage": self.stage, "cycle": cycle, "word": word,
                               "field": field, "expected": expected, "actual": actual})

    def cycles(self, field, expected, actual):
        """Compare valid clocks. Returns the number of words that line up."""
        expected = np.asarray(expected, dtype=np.int64)
        actual = np.asarray(actual, dtype=np.int64)
        if expected.size != actual.size:
            self.add(int(actual[0]) if actual.size else -1, -1, field + ".count",
                     int(expected.size), int(actual.size))
        common = min(expected.size, actual.size)
        bad = np.nonzero(expected[:common] != actual[:common])[0]
        for index in bad[:MAX_REPORT]:
            self.add(int(actual[index]), int(index), field + ".cycle",
                     int(expected[index]), int(actual[index]))
        self.counts[field + ".cycle"] = bad.size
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
    model = tr_model.Tr(p.P)
    edges = unpack_edges(edge.fields["cdc_cmp_edge"], p.DT_NEDGE)
    out_x, out_y, rho, ack = model.run(_cpx(cdc, "cdc_x", p.DT_SMP_W, 2 * p.P),
                                       _cpx(cdc, "cdc_y", p.DT_SMP_W, 2 * p.P),
                                       cdc.cycles, edges, edge.cycles, shifts)
    common = report.cycles("tr_valid", cdc.cycles + p.DT_LAT_TR, tr.cycles)
    for field, out in (("tr_x", out_x), ("tr_y", out_y)):
        expected = pack_cpx(out.real[:common], out.imag[:common], p.DT_SMP_W)
        report.words(field, tr.cycles, expected, tr.fields[field][:common], p.DT_SMP_W)
    report.words("tr_phase", tr.cycles, pack_real(rho[:common, None], p.DT_TPHASE_W),
                 tr.fields["tr_phase"][:common])
    report.cycles("tr_shift_ack", (cdc.cycles + p.DT_LAT_TR)[ack],
                  ctx.events.cycles("tr_shift_ack"))

    synth = ctx.stream("synth")
    later = synth.cycles >= 1
    expected = [int(ctx.config("ctl_synth_base", int(c) - 1)) for c in synth.cycles[later]]
    report.words("synth_freq", synth.cycles[later],
                 [int_to_hex(v, p.DT_SYNTH_W) for v in expected],
                 [h for h, keep in zip(synth.fields["synth_freq"], later) if keep])


def _taps_at(taps_stream, cycles):
    tap_words = mimo_model.unpack_taps(taps_stream.fields["eqa_taps"])
    position = np.searchsorted(taps_stream.cycles, np.asarray(cycles), side="right") - 1
    if np.any(position < 0):
        raise RecordError("taps record starts after cycle %d" % int(np.asarray(cycles)[0]))
    return tap_words[position]


def check_mimo(ctx, report):
    p = ctx.params
    tr = ctx.stream("tr")
    mimo = ctx.stream("mimo")
    taps = _taps_at(ctx.stream("taps"), tr.cycles + p.DT_LAT_TR_MIMO)
    model = mimo_model.Mimo(p.P)
    out_x, out_y = model.step(_cpx(tr, "tr_x", p.DT_SMP_W, 2 * p.P),
                              _cpx(tr, "tr_y", p.DT_SMP_W, 2 * p.P), taps)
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
                            mimo.cycles, ctx.config, _pulse_cycles(ctx, "ctl_eq_init"))
    model_hex = [(cycle, pack_cpx(t.real.reshape(1, -1), t.imag.reshape(1, -1), p.DT_TAP_W)[0])
                 for cycle, t in timeline]
    _compare_timeline(report, "eqa_taps", model_hex, taps, "eqa_taps", p.DT_TAP_W)


CHECKS = {
    "fe": check_fe,
    "cdc": check_cdc,
    "cdg": check_cdg,
    "cde": check_cde,
    "tr": check_tr,
    "mimo": check_mimo,
    "eqa": check_eqa,
}


def check_stages(rec_dir, P, FRAME_LEN=8192, TRAIN_LEN=64, PILOT_GAP=32, stages=None):
    params = Params(P, FRAME_LEN, TRAIN_LEN, PILOT_GAP)
    ctx = Context(rec_dir, params)
    mismatches = []
    for stage in stages or STAGES:
        report = Report(stage)
        check = CHECKS.get(stage)
        try:
            if check is None:
                raise RecordError("stage %s has no model" % stage)
            check(ctx, report)
        except (RecordError, OSError, ValueError, IndexError) as error:
            report.add(-1, -1, "error", "a complete replay", str(error))
        mismatches.extend(report.items)
    return mismatches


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
    mismatches = check_stages(args.rec_dir, args.P, args.FRAME_LEN, args.TRAIN_LEN,
                              args.PILOT_GAP, stages)
    for stage in stages or STAGES:
        found = [m for m in mismatches if m["stage"] == stage]
        print("%-6s %s" % (stage, "match" if not found else "%d mismatch(es) shown" % len(found)))
        for item in found:
            print("       cycle %(cycle)d word %(word)d %(field)s expected %(expected)s "
                  "actual %(actual)s" % item)
    return 1 if mismatches else 0


if __name__ == "__main__":
    sys.exit(main())
