# ============================================================================
# tr_wander.py : detector error and true-phase wander of a timing run
# ============================================================================
import os
import sys

import numpy as np

ROOT = os.path.normpath(os.path.join(os.path.dirname(__file__), "..", ".."))
sys.path[:0] = [os.path.join(ROOT, "dv"), os.path.join(ROOT, "dv", "model"),
                os.path.join(ROOT, "dv", "tb")]
import tbcheck
from dtmodel import tr as tr_model
from dtmodel.check import Context
from dtmodel.edge import unpack_edges, tree_stages
from dtmodel.params import Params
from dtmodel.tr_float import FFT_STAGES, wrap
from emu.transmitter import SYMBOL_RATE
from emu.channel import LIGHT_SPEED, WAVELENGTH

# Run folder, ADC start phase, clock offset in ppm, CD in ps/nm, carrier
# offset in Hz and the first measured clock, as the test ran them
run_dir = sys.argv[1]
phase0, ppm, cd, carrier = (float(value) for value in sys.argv[2:6])
first = int(sys.argv[6])
P = 16
params = Params(P, 8192, 64, 32)
rec = os.path.join(run_dir, "rec")
sizes = tbcheck.Sizes(P)
times, step = tbcheck.sampling_times(rec, sizes, tbcheck.FIELD_GUARD + phase0, 4, ppm, (), 8)
shift_c = -WAVELENGTH ** 2 * cd * 1e-3 * carrier / LIGHT_SPEED * 2.0 * SYMBOL_RATE
ctx = Context(rec, params)
ctx = ctx.window(*ctx.epochs()[0])
tr = ctx.stream("tr")
cycles = tr.cycles.astype(np.int64)
delay = params.DT_LAT_FE + params.DT_LAT_CDC + params.DT_LAT_TR
stream = params.DT_FE_DLY_SMP + params.DT_CDC_DLY_SMP
truth = tbcheck.symbol_phase(times[cycles - delay], step[cycles - delay], 8) + 512.0 * (stream - shift_c)
truth = np.unwrap(truth, period=1024.0)
phase = np.array([int(v, 16) for v in tr.fields["tr_phase"]], dtype=np.int64)
phase = np.where(phase >= 1 << 15, phase - (1 << 16), phase).astype(float)
shifts = [(c, v[0] & 1) for c, v in ctx.events.of("eqa_shift_req")]
acks = [c for c, _ in ctx.events.of("tr_shift_ack")]
moves = np.zeros(cycles.size)
for a in acks:
    before = [d for c, d in shifts if c < a]
    if before:
        moves[cycles >= a] += 512.0 if before[-1] else -512.0
applied = phase + moves
E = wrap(applied - truth, 512.0)
keep = cycles >= first
print("words %d from %d: total RMS %.2f mean %.2f" % (keep.sum(), first, np.sqrt(np.mean(E[keep] ** 2)), E[keep].mean()))

# Detector error of every block after the first measured clock

edge = ctx.stream("cdc_edge")
edges = unpack_edges(edge.fields["cdc_cmp_edge"], params.DT_NEDGE)
m, weak = tr_model.measured_phase(edges, P)
m = m / 256.0
ecyc = edge.cycles.astype(np.int64)
present = ecyc + 27 + tree_stages(params.DT_NEDGE) - 1
print("blocks %d, weak after first %d of %d" % (len(m), weak[present >= first].sum(), (present >= first).sum()))

# Block truth as the split of make tr-split takes it
word_of_block = (ecyc - FFT_STAGES[P] - 1) + params.DT_LAT_CDC + params.DT_LAT_TR
btruth = np.interp(word_of_block - 0.5, cycles, truth)
det = wrap(m - btruth, 512.0)
sel = (present >= first) & ~weak
bias = det[sel].mean()
print("detector bias %.2f, noise RMS %.2f, lag-1 corr %.3f" % (bias, det[sel].std(), np.corrcoef(det[sel][:-1], det[sel][1:])[0, 1]))

# Means of n blocks against white noise of the same power
dn = det[sel] - bias
for n in (8, 32, 128, 512):
    c = dn.size // n
    means = dn[:c * n].reshape(c, n).mean(1)
    print("  mean of %4d blocks: RMS %.2f, white would be %.2f" % (n, means.std(), dn.std() / np.sqrt(n)))

rms_of = lambda x: float(np.sqrt(np.mean(np.square(x))))

# True phase of the measured words about its linear trend, and the part of
# it slower than n words
tw = truth[keep]
x = np.arange(tw.size)
fit = np.polyval(np.polyfit(x, tw, 1), x)
print("true phase about its trend: RMS %.2f; word-to-word step RMS %.3f" % (rms_of(tw - fit), rms_of(np.diff(tw))))
for n in (16, 64, 256, 1024):
    sm = np.convolve(tw, np.ones(n) / n, mode="same")
    print("  true phase minus its %4d-word mean: RMS %.2f" % (n, rms_of((tw - sm)[n:-n])))
