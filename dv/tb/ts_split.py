# ============================================================================
# ts_split.py : training timestamps of a run split into their terms
# ============================================================================
import os
import sys

import numpy as np

ROOT = os.path.normpath(os.path.join(os.path.dirname(__file__), "..", ".."))
sys.path[:0] = [os.path.join(ROOT, "dv"), os.path.join(ROOT, "dv", "model"),
                os.path.join(ROOT, "dv", "tb")]
import tbcheck
from dtmodel import check as check_model
from dtmodel import eqdet as eqdet_model
from dtmodel import fsync as fsync_model
from dtmodel.pack import signed_int, unpack_real
from dtmodel.params import Params
from dtmodel.record import Signal

FIELD_OVERSAMPLE = 8
SYNTH_LATENCY    = 4


# ============================================================================
# Channel truth
# ============================================================================

def grid_phase(run_dir, sizes):
    """Position of the transmit symbol clock on the receive grid at the first
    sample of every ADC word, in symbols, from the ADC model's clock. Its
    change between two words is the change of a training arrival's grid
    position, so the truth of the ADC model follows it exactly."""
    rec_dir = os.path.join(run_dir, "rec")
    with open(os.path.join(run_dir, "adc.cfg")) as handle:
        start = [float(line.split()[1]) for line in handle if line.startswith("start_time")][0]
    times, step = tbcheck.sampling_times(rec_dir, sizes, start, SYNTH_LATENCY, 0.0, (),
                                         FIELD_OVERSAMPLE)
    with open(os.path.join(run_dir, "field", "arrivals.txt")) as handle:
        reference = float(handle.readline().split()[1])
    words = np.arange(times.size)
    symbols = np.round((times - reference) / FIELD_OVERSAMPLE)
    return (words * sizes.P - symbols
            + (reference + FIELD_OVERSAMPLE * symbols - times) / (2 * step))


# ============================================================================
# Model terms
# ============================================================================

class Replay:
    """dt_fsync's timestamp terms by clock, replayed by the model from the
    records of one run without a datapath reset."""

    def __init__(self, run_dir, sizes):
        p = Params(*sizes.args())
        self.params = p
        whole = check_model.Context(os.path.join(run_dir, "rec"), p)
        epochs = whole.epochs()
        if len(epochs) != 1:
            raise ValueError("%s has %d stretches between resets" % (run_dir, len(epochs)))
        ctx = whole.window(*epochs[0])
        self.ctx = ctx

        mimo = ctx.stream("mimo")
        model = fsync_model.Fsync(*sizes.args())
        self.words = model.fp.words
        words_x = check_model._cpx(mimo, "mimo_x", p.DT_SYM_W, p.P)
        words_y = check_model._cpx(mimo, "mimo_y", p.DT_SYM_W, p.P)
        metrics = fsync_model.search_metrics(model.fp, words_x, words_y)
        timeline = model.frame_state(metrics, mimo.cycles, Signal(ctx.cfg, "ctl_fsync_en"))
        inline = model.inline(words_x, words_y, mimo.cycles, timeline)
        self.cycles = mimo.cycles
        self.conj, self.found, self.lane, self.tag_index = inline[4:8]
        cpr = ctx.stream("cpr", allow_empty=True)
        checks = model.training_checks(
            check_model._cpx(cpr, "cpr_x", p.DT_SYM_W, p.P),
            check_model._cpx(cpr, "cpr_y", p.DT_SYM_W, p.P),
            check_model._hex_ints(cpr.fields["cpr_tag"]), cpr.cycles, timeline,
            Signal(ctx.cfg, "ctl_quad_en"), check_model._tag_layout(p), check_model._reload(ctx))
        self.lock_at = fsync_model.lock_function(checks, timeline)

        tr = ctx.stream("tr")
        self.tr_cycles = tr.cycles
        self.phases = unpack_real(tr.fields["tr_phase"], p.DT_TPHASE_W, 1)[:, 0]
        self.frequency = check_model._foe_frequency(ctx)
        self.delay = check_model._eqa_delay(ctx)
        self.results = dict(self.delay.results)

    def phase(self, clock):
        position = int(np.searchsorted(self.tr_cycles, clock - self.params.DT_LAT_MIMO,
                                       side="right")) - 1
        return int(self.phases[position]) if position >= 0 else 0

    def equalizer_delay(self, clock):
        return self.delay(clock + fsync_model.CENT_DELAY)

    def stamps(self):
        """Clock, lane, symbol count, g, q and conjugation of every training
        word that the model stamps, and whether its timing term is averaged."""
        p = self.params
        out = []
        previous = None
        for row, cycle in enumerate(self.cycles):
            cycle = int(cycle)
            if not (self.found[row] and self.tag_index[row] == 0 and self.lock_at(cycle)):
                continue
            curv, curv_valid = self.delay.curv(cycle)
            if not curv_valid:
                continue
            frequency = self.frequency(cycle)
            carrier = -frequency if self.conj[row] else frequency
            applied = signed_int(int(self.ctx.config("ctl_cd_applied", cycle)), p.DT_CD_W)
            g = ((((applied * carrier) >> 14) * fsync_model.GROUP_DELAY_SCALE)
                 + (1 << 25)) >> 26
            q = (curv * (carrier >> fsync_model.CURV_CARRIER_SHIFT) + (1 << 15)) >> 16
            out.append({"t0": cycle, "lane": int(self.lane[row]), "g": g, "q": q,
                        "curv": curv, "symtime": int(self.ctx.config("ctl_symtime", cycle)),
                        "averaged": previous is not None and cycle - previous == self.words})
            previous = cycle
        return out


# ============================================================================
# Split
# ============================================================================

def split_run(run_dir, sizes):
    """Every stamp of a run with its terms and its error split three ways,
    in 1/1024 symbol: wander (the true arrival's movement over the averaged
    clocks), delay age (the equalizer delay used against the engine's result
    on the training word's own taps) and the rest, which holds the errors
    of the timing phase, the engine, g and q."""
    p = Params(*sizes.args())
    replay = Replay(run_dir, sizes)
    grid = grid_phase(run_dir, sizes)
    latency = p.DT_LAT_FE + p.DT_LAT_CDC + p.DT_LAT_TR + p.DT_LAT_MIMO
    truth = tbcheck.read_truth(run_dir)
    offset = tbcheck.time_base_offset(os.path.join(run_dir, "rec"), p.P)
    k0 = fsync_model.k0_constant(p)
    words = replay.words

    rows = []
    for stamp in replay.stamps():
        t0 = stamp["t0"]
        fixed = 1024 * stamp["symtime"] + k0 + 1024 * stamp["lane"] + stamp["g"] + stamp["q"]
        clocks = np.arange(t0 - words + 1, t0 + 1) if stamp["averaged"] else np.array([t0])
        phase = np.array([replay.phase(clock) for clock in clocks], dtype=float)
        delay = np.array([replay.equalizer_delay(clock) for clock in clocks], dtype=float)

        estimate = 2.0 * ((fixed + phase.mean() - delay.mean()) / 1024.0 - offset)
        index = min(truth, key=lambda frame: abs(truth[frame] - estimate))
        needed = 1024.0 * (truth[index] / 2.0 + offset) - fixed
        needed_by_clock = needed + 1024.0 * (grid[clocks - latency] - grid[t0 - latency])

        own = replay.results.get(t0 + 1)
        recorded = [values[0] for clock, values in replay.ctx.events.of("fsync_ts_valid")
                    if clock == t0 + fsync_model.TS_DELAY]
        output = None
        if recorded:
            output = (recorded[0] - 64.0 * (truth[index] / 2.0 + offset) + 2.0 ** 47) \
                % 2.0 ** 48 - 2.0 ** 47
        error = phase.mean() - delay.mean() - needed
        wander = needed_by_clock.mean() - needed
        age = own - delay.mean() if own is not None else float("nan")
        rows.append(dict(stamp, frame=index, phase=phase.mean(), delay=delay.mean(),
                         own_delay=own, needed=needed, error=error, wander=wander,
                         age=age, rest=error - wander - age, output=output))
    return rows


def report(run_dirs, sizes):
    rows = []
    print("%-36s %5s %6s %4s %5s %4s %5s %7s %7s %6s %7s | %7s %7s %7s %7s %7s" % (
        "run", "frame", "t0", "avg", "g", "q", "lane", "phase", "delay", "own E",
        "needed", "output", "error", "wander", "age", "rest"))
    for run_dir in run_dirs:
        for row in split_run(run_dir, sizes):
            row["run"] = os.path.basename(os.path.normpath(run_dir))
            rows.append(row)
            print("%-36s %5d %6d %4s %5d %4d %5d %7.1f %7.1f %6s %7.1f | %7s %7.2f %7.2f %7.2f %7.2f"
                  % (row["run"], row["frame"], row["t0"], "yes" if row["averaged"] else "no",
                     row["g"], row["q"], row["lane"], row["phase"], row["delay"],
                     "-" if row["own_delay"] is None else "%d" % row["own_delay"],
                     row["needed"], "-" if row["output"] is None else "%.2f" % row["output"],
                     row["error"] / 16, row["wander"] / 16, row["age"] / 16,
                     row["rest"] / 16))
    print("in 1/1024 symbol left of the bar and 1/64 symbol right of it, over %d stamps:"
          % len(rows))
    for name in ("output", "error", "wander", "age", "rest"):
        values = np.array([row[name] for row in rows if row[name] is not None], dtype=float)
        values = values if name == "output" else values / 16
        values = values[np.isfinite(values)]
        print("  %-7s RMS %.2f, mean %+.2f, worst %.2f/64 symbol" % (
            name, np.sqrt(np.mean(values ** 2)), values.mean(), np.abs(values).max()))
    missing = sum(1 for row in rows if row["own_delay"] is None)
    if missing:
        print("  %d stamps have no engine result on their own taps in the records and no age"
              % missing)
    first = np.array([row["output"] for row in rows
                      if not row["averaged"] and row["output"] is not None])
    later = np.array([row["output"] for row in rows
                      if row["averaged"] and row["output"] is not None])
    if first.size and later.size:
        print("  first stamps of a lock RMS %.2f over %d, averaged stamps %.2f over %d" % (
            np.sqrt(np.mean(first ** 2)), first.size, np.sqrt(np.mean(later ** 2)), later.size))
    return rows


if __name__ == "__main__":
    report(sys.argv[2:], tbcheck.Sizes(int(sys.argv[1])))
