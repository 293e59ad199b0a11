# ============================================================================
# test_cdc_unit.py : dt_cdc and dt_cdg unit tests
# ============================================================================
import os
import sys
from pathlib import Path

import numpy as np
import pytest

REPO = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO / "dv" / "model"))

from dtmodel.cdc import BankTimeline, Cdc  # noqa: E402
from dtmodel.cdg import Cdg  # noqa: E402
import unitrun  # noqa: E402
from unitrun import pack, unpack  # noqa: E402

# The harness builds of this file share folders, so one worker runs them all
pytestmark = pytest.mark.xdist_group("cdc_unit")

BUILD = Path(os.environ.get("DT_CDC_BUILD", REPO / "build" / "cdc_unit"))
UNIT = REPO / "dv" / "unit" / "cdc"
RTL = sorted((REPO / "rtl" / "units").glob("dt_cdc*.v"))
CDG_RTL = sorted((REPO / "rtl" / "units").glob("dt_cdg*.v"))
CHECKERS = [REPO / "dv" / "checkers" / "dt_cdc_chk.sv", REPO / "dv" / "checkers" / "dt_cdc_sat_chk.sv"]
CDG_CHECKERS = [REPO / "dv" / "checkers" / "dt_cdg_chk.sv"]
INCLUDES = [REPO / "rtl" / "include" / name for name in ("dt_params.vh", "dt_cdc.vh", "dt_cdc_twiddle.vh")]

RUN_TIMEOUT = 120
BUILD_TIMEOUT = 600
SETTLE = 40


# ==========================================================================
# Build and run
# ==========================================================================
def build(top, params, sources):
    tag = "_".join("%s%d" % (key.lower(), value) for key, value in sorted(params.items()))
    options = ["-G%s=%d" % (key, value) for key, value in params.items()]
    return unitrun.build(BUILD / ("%s_%s" % (top, tag)), top, sources, INCLUDES, options,
                         jobs=os.cpu_count() or 4, timeout=BUILD_TIMEOUT)


def run(exe, lines, tmp_path, name, seed=1):
    return unitrun.run(exe, lines, tmp_path, name, seed, RUN_TIMEOUT)


# ==========================================================================
# Transform order
# ==========================================================================
def bitrev(value, bits):
    return int(format(value, "0%db" % bits)[::-1], 2)


def shape(P):
    n = int(np.log2(4 * P))
    groups = (n + 1) // 2
    stages = n + groups - 1
    return n, groups, stages


# ==========================================================================
# FFT and IFFT alone against numpy
# ==========================================================================
TW_ERR = np.sqrt(2) * 0.5 / 4096
RND_ERR = np.sqrt(2) * 0.5


def fft_vectors(N, rng):
    vectors = []
    for pos in (0, 1, N // 2 - 1, N - 1):
        v = np.zeros(N, complex)
        v[pos] = 16000 - 9000j
        vectors.append(v)
    n = np.arange(N)
    for k in (0, 1, N // 4, N // 2 - 3, N - 1):
        vectors.append(np.round(16000 * np.exp(2j * np.pi * k * n / N)))
    for _ in range(6):
        vectors.append(rng.integers(-16384, 16384, N) + 1j * rng.integers(-16384, 16384, N))
    return vectors


@pytest.mark.parametrize("P", [8])
def test_fft_alone_against_numpy(P, tmp_path):
    N = 4 * P
    n, groups, stages = shape(P)
    shift = 2 - n % 2
    exe = build("tb_cdc_xform", {"P": P, "INVERSE": 0}, [UNIT / "tb_cdc_xform.sv"] + RTL)
    vectors = fft_vectors(N, np.random.default_rng(1))
    lines = ["1 " + pack(v, 16) for v in vectors] + ["0 0"] * SETTLE
    rows = run(exe, lines, tmp_path, "fft")
    outputs = [unpack(row[2], 18 - n % 2, N) for row in rows if row[1] == "1"]
    assert len(outputs) == len(vectors)
    order = [bitrev(p, n) for p in range(N)]
    for v, out in zip(vectors, outputs):
        expected = np.fft.fft(v)[order] / N
        # Every twiddle stage rounds once and its table error scales with the
        # peak magnitude, which the 1/2 per level scaling never increases.
        bound = (groups - 1) * (RND_ERR + TW_ERR * np.max(np.abs(v))) + 1e-9
        error = np.max(np.abs(out / 2 ** shift - expected))
        assert error <= bound, (error, bound)


@pytest.mark.parametrize("P", [8])
def test_ifft_alone_against_numpy(P, tmp_path):
    N = 4 * P
    n, groups, stages = shape(P)
    exe = build("tb_cdc_xform", {"P": P, "INVERSE": 1}, [UNIT / "tb_cdc_xform.sv"] + RTL)
    rng = np.random.default_rng(2)
    naturals = []
    for k in (0, 3, N // 2, N - 1):
        c = np.zeros(N, complex)
        c[k] = 700 + 300j
        naturals.append(c)
    naturals.append(np.full(N, 500 - 200j))
    amp = int(8192 / np.sqrt(N))
    for _ in range(6):
        naturals.append(rng.integers(-amp, amp, N) + 1j * rng.integers(-amp, amp, N))
    order = [bitrev(p, n) for p in range(N)]
    lines = ["1 " + pack(c[order], 16) for c in naturals] + ["0 0"] * SETTLE
    rows = run(exe, lines, tmp_path, "ifft")
    outputs = [unpack(row[2], 18, N) for row in rows if row[1] == "1"]
    assert len(outputs) == len(naturals)
    for c, out in zip(naturals, outputs):
        expected = np.fft.ifft(c) * N
        # The rotation before group step s rounds once, sees at most the input
        # peak grown by the levels before it, and its error can double at each
        # later level.
        peak = np.max(np.abs(c))
        levels_before = 2 - n % 2
        bound = 1e-9
        for step in range(1, groups):
            levels_after = n - levels_before
            bound += (RND_ERR + TW_ERR * peak * 2 ** levels_before) * 2 ** levels_after
            levels_before += 2
        error = np.max(np.abs(out - expected))
        assert error <= bound, (error, bound)
        assert np.sqrt(np.mean(np.abs(out - expected) ** 2)) <= 2.0


# ==========================================================================
# Whole unit
# ==========================================================================
LAT_CDC = 24


def random_words(rng, count, P, amp=400):
    shape_ = (count, 2 * P)
    x = rng.integers(-amp, amp, shape_) + 1j * rng.integers(-amp, amp, shape_)
    y = rng.integers(-amp, amp, shape_) + 1j * rng.integers(-amp, amp, shape_)
    return x, y


def unit_lines(x, y, P, events=None, lead=0, tail=LAT_CDC + 8, resets=()):
    """One line per clock. events maps a clock to (we, addr, data, req), and
    the datapath reset is asserted at the clocks in resets."""
    events = events or {}
    zero = pack(np.zeros(2 * P), 10)
    total = lead + len(x) + tail
    lines = []
    for clock in range(total):
        word = clock - lead
        if 0 <= word < len(x):
            head = "1 %s %s" % (pack(x[word], 10), pack(y[word], 10))
        else:
            head = "0 %s %s" % (zero, zero)
        we, addr, data, req = events.get(clock, (0, 0, 0, 0))
        lines.append("%s %x %x %x %x %d" % (head, we, addr, data, req, clock in resets))
    return lines


def parse_unit(rows, P):
    nedge = (3 * P) // 4
    out = {"valid": [], "x": [], "y": [], "edge_valid": [], "raw": [], "cmp": [], "sel": [], "ack": []}
    for row in rows:
        out["valid"].append(int(row[1], 16))
        out["x"].append(row[2])
        out["y"].append(row[3])
        out["edge_valid"].append(int(row[4], 16))
        out["raw"].append(row[5])
        out["cmp"].append(row[6])
        out["sel"].append(int(row[7], 16))
        out["ack"].append(int(row[8], 16))
    out["nedge"] = nedge
    return out


def valid_blocks(out, P):
    cycles = [c for c, v in enumerate(out["valid"]) if v]
    x = np.array([unpack(out["x"][c], 10, 2 * P) for c in cycles])
    y = np.array([unpack(out["y"][c], 10, 2 * P) for c in cycles])
    return cycles, x, y


def edge_blocks(out, P):
    nedge = out["nedge"]
    cycles = [c for c, v in enumerate(out["edge_valid"]) if v]
    raw = np.array([unpack(out["raw"][c], 16, 4 * nedge) for c in cycles])
    cmp = np.array([unpack(out["cmp"][c], 16, 4 * nedge) for c in cycles])
    return cycles, raw, cmp


def coefficient_word(low, high):
    word = 0
    for index, value in enumerate((low, high)):
        word |= (int(value.real) & 0xFFF) << (24 * index)
        word |= (int(value.imag) & 0xFFF) << (24 * index + 12)
    return word


def fill_events(bank_slots, start, P, req_at=None):
    """Contiguous writes of a bank given by slot, from clock start, and a swap
    request at req_at (default: the clock after the last write)."""
    events = {}
    for pair in range(2 * P):
        events[start + pair] = (1, pair, coefficient_word(bank_slots[2 * pair], bank_slots[2 * pair + 1]), 0)
    req_at = start + 2 * P if req_at is None else req_at
    we, addr, data, _ = events.get(req_at, (0, 0, 0, 0))
    events[req_at] = (we, addr, data, 1)
    return events


def model_timeline(events, N):
    writes = [(c, e[1], e[2]) for c, e in sorted(events.items()) if e[0]]
    requests = [c for c, e in sorted(events.items()) if e[3]]
    return BankTimeline(N, writes, requests)


def check_against_model(out, x, y, P, lead, events):
    """Compare every valid output and edge word with the model's dt_cdc."""
    timeline = model_timeline(events, 4 * P)
    model = Cdc(P)
    cycles = np.arange(len(x)) + lead
    mx, my, mraw, mcmp = model.step(x, y, cycles=cycles, banks=timeline)
    out_cycles, ox, oy = valid_blocks(out, P)
    assert out_cycles == list(cycles + LAT_CDC)
    assert np.array_equal(ox, mx) and np.array_equal(oy, my)
    edge_cycles, raw, cmp = edge_blocks(out, P)
    edge_lat = shape(P)[2] + 1
    assert edge_cycles == list(cycles + edge_lat)
    assert np.array_equal(raw, mraw) and np.array_equal(cmp, mcmp)
    acks = [c for c, a in enumerate(out["ack"]) if a]
    assert acks == [a for a in timeline.swap_acks() if a < len(out["ack"])]


def random_bank(rng, N):
    return rng.integers(-1500, 1500, N) + 1j * rng.integers(-1500, 1500, N)


def test_unit_against_model(tmp_path):
    P = 8
    N = 4 * P
    rng = np.random.default_rng(3)
    exe = build("tb_cdc", {"P": P}, [UNIT / "tb_cdc.sv"] + RTL + CHECKERS)
    x, y = random_words(rng, 120, P)
    # Full-scale corners as well, to reach the saturating stages
    x[50:54] = 511 + 511j
    y[50:54] = -512 - 512j
    x[60] = -512 + 511j
    events = fill_events(random_bank(rng, N), 30, P)
    events.update(fill_events(random_bank(rng, N), 80, P, req_at=80 + 2 * P + 3))
    lead = 5
    rows = run(exe, unit_lines(x, y, P, events, lead=lead), tmp_path, "unit")
    check_against_model(parse_unit(rows, P), x, y, P, lead, events)


@pytest.mark.parametrize("P", [4, 16])
def test_unit_against_model_short(P, tmp_path):
    N = 4 * P
    rng = np.random.default_rng(4)
    exe = build("tb_cdc", {"P": P}, [UNIT / "tb_cdc.sv"] + RTL + CHECKERS)
    x, y = random_words(rng, 60, P)
    events = fill_events(random_bank(rng, N), 10, P)
    lead = 3
    rows = run(exe, unit_lines(x, y, P, events, lead=lead), tmp_path, "short")
    check_against_model(parse_unit(rows, P), x, y, P, lead, events)


def test_unity_bank_is_a_delay(tmp_path):
    """At reset both banks are unity, so the output is the input P samples
    late, which numpy's float view of overlap-save predicts independently."""
    P = 8
    rng = np.random.default_rng(5)
    exe = build("tb_cdc", {"P": P}, [UNIT / "tb_cdc.sv"] + RTL + CHECKERS)
    x, y = random_words(rng, 40, P)
    rows = run(exe, unit_lines(x, y, P), tmp_path, "unity")
    _, ox, oy = valid_blocks(parse_unit(rows, P), P)
    stream_x = np.concatenate([np.zeros(2 * P), x.ravel()])
    stream_y = np.concatenate([np.zeros(2 * P), y.ravel()])
    for word in range(len(x)):
        start = 2 * P * word + P
        assert np.max(np.abs(ox[word] - stream_x[start:start + 2 * P])) <= 1
        assert np.max(np.abs(oy[word] - stream_y[start:start + 2 * P])) <= 1


def delay_bank(P, delay):
    N = 4 * P
    n = int(np.log2(N))
    bins = np.array([bitrev(p, n) for p in range(N)])
    h = 1024 * np.exp(-2j * np.pi * bins * delay / N)
    return np.floor(h.real + 0.5) + 1j * np.floor(h.imag + 0.5)


def test_swap_in_traffic_has_no_mixed_block(tmp_path):
    P = 8
    delay = 3
    stages = shape(P)[2]
    rng = np.random.default_rng(6)
    exe = build("tb_cdc", {"P": P}, [UNIT / "tb_cdc.sv"] + RTL + CHECKERS)
    x, y = random_words(rng, 80, P)
    lead = 2 * P + 5
    bank = delay_bank(P, delay)

    runs = {}
    for name, events in (("allpass", {}), ("delay", fill_events(bank, 0, P)),
                         ("swap", fill_events(bank, lead + 30, P))):
        rows = run(exe, unit_lines(x, y, P, events, lead=lead), tmp_path, name)
        out = parse_unit(rows, P)
        runs[name] = (out,) + valid_blocks(out, P)

    # The delay bank alone against numpy: input P + delay samples late
    _, _, dx, _ = runs["delay"]
    stream = np.concatenate([np.zeros(2 * P), x.ravel()])
    for word in range(1, len(x)):
        start = 2 * P * word + P - delay
        assert np.max(np.abs(dx[word] - stream[start:start + 2 * P])) <= 2

    # Every block of the swap run equals one bank's result exactly
    out, cycles, sx, sy = runs["swap"]
    ax, ay = runs["allpass"][2:]
    bx, by = runs["delay"][2:]
    acks = [c for c, a in enumerate(out["ack"]) if a]
    assert len(acks) == 1
    first_new = acks[0] - stages - lead
    kinds = []
    for word in range(len(x)):
        is_a = np.array_equal(sx[word], ax[word]) and np.array_equal(sy[word], ay[word])
        is_b = np.array_equal(sx[word], bx[word]) and np.array_equal(sy[word], by[word])
        assert is_a or is_b, "block %d mixes banks" % word
        if not (is_a and is_b):
            kinds.append((word, "a" if is_a else "b"))
    assert all(kind == "a" for word, kind in kinds if word < first_new)
    assert all(kind == "b" for word, kind in kinds if word >= first_new)
    assert any(word == first_new for word, _ in kinds)


def test_swap_requested_during_fill(tmp_path):
    P = 8
    N = 4 * P
    rng = np.random.default_rng(7)
    exe = build("tb_cdc", {"P": P}, [UNIT / "tb_cdc.sv"] + RTL + CHECKERS)
    x, y = random_words(rng, 70, P)
    start = 20
    events = fill_events(random_bank(rng, N), start, P, req_at=start + 3)
    # A second request in the last write clock is held as well
    events.update(fill_events(random_bank(rng, N), start + 40, P, req_at=start + 40 + 2 * P - 1))
    lead = 4
    rows = run(exe, unit_lines(x, y, P, events, lead=lead), tmp_path, "fill")
    out = parse_unit(rows, P)
    acks = [c for c, a in enumerate(out["ack"]) if a]
    last_writes = [start + 2 * P - 1, start + 40 + 2 * P - 1]
    assert acks == [w + 2 for w in last_writes]
    sel = out["sel"]
    assert sel[acks[0] - 1] == 0 and sel[acks[0]] == 1 and sel[acks[1]] == 0
    check_against_model(out, x, y, P, lead, events)


# ==========================================================================
# dt_cdg
# ==========================================================================
CDG_WRITE_DELAY = 21
WAVELENGTH = 1550e-9
LIGHT = 299792458.0
SAMPLE_RATE = 51.2e9


def cdg_lines(loads, total, resets=()):
    lines = []
    for clock in range(total):
        reset = int(clock in resets)
        if clock in loads:
            lines.append("1 %x %d" % (loads[clock] & 0xFFFF, reset))
        else:
            lines.append("0 0 %d" % reset)
    return lines


def parse_cdg(rows):
    return [dict(we=int(r[1], 16), addr=int(r[2], 16), data=int(r[3], 16), req=int(r[4], 16),
                 busy=int(r[5], 16), ack=int(r[6], 16)) for r in rows]


def split_pair(word):
    parts = []
    for k in range(4):
        v = (word >> (12 * k)) & 0xFFF
        parts.append(v - 4096 if v >> 11 else v)
    return parts[0] + 1j * parts[1], parts[2] + 1j * parts[3]


def float_bank(P, cd_value):
    """Coefficients by slot from the float formula, independent of the model,
    and the inverse of the emulator's fiber at the bin frequencies."""
    from emu.channel import cd_response
    N = 4 * P
    n = int(np.log2(N))
    k_turns = WAVELENGTH ** 2 * 1e-3 * (SAMPLE_RATE / N) ** 2 / (2 * LIGHT)
    slots = np.zeros(N, complex)
    for slot in range(N):
        k = bitrev(slot, n)
        f = k if k < 2 * P else k - N
        slots[slot] = 1024 * np.exp(-2j * np.pi * k_turns * cd_value * f * f)
        fiber = cd_response(f * SAMPLE_RATE / N, cd_value)
        assert abs(slots[slot] * fiber - 1024) < 1e-6 * 1024
    return slots


@pytest.mark.parametrize("P", [8, 64])
def test_cdg_fill_against_formula_and_model(P, tmp_path):
    exe = build("tb_cdg", {"P": P}, [UNIT / "tb_cdg.sv"] + CDG_RTL + [REPO / "rtl" / "units" / "dt_cdc_bank.v"]
                + CDG_CHECKERS + [REPO / "dv" / "checkers" / "dt_cdc_sat_chk.sv"])
    fill = CDG_WRITE_DELAY + 2 * P
    values = [0, 8000 * P // 64, -8000 * P // 64, 32767, -32768]
    loads = {}
    clock = 3
    for value in values:
        loads[clock] = value
        clock += fill + 6
    rows = parse_cdg(run(exe, cdg_lines(loads, clock + 4), tmp_path, "cdg"))
    model = Cdg(P)
    for start, value in loads.items():
        writes = [(c, r) for c, r in enumerate(rows) if r["we"] and start < c <= start + fill]
        assert [c for c, _ in writes] == [start + CDG_WRITE_DELAY + a for a in range(2 * P)]
        assert [r["addr"] for _, r in writes] == list(range(2 * P))
        assert [r["data"] for _, r in writes] == model.bank_pairs(value)
        assert rows[start + fill]["req"] == 1 and fill <= 256
        assert rows[start + fill + 1]["ack"] == 1
        busy = [rows[c]["busy"] for c in range(start, start + fill + 4)]
        assert busy == [0] + [1] * (fill + 1) + [0, 0]
        slots = np.concatenate([split_pair(r["data"]) for _, r in writes])
        # Phase truncation, CORDIC residual and rounding stay below 2 LSB
        assert np.max(np.abs(slots - float_bank(P, value))) <= 2.0


def test_cdg_load_while_busy_restarts(tmp_path):
    P = 8
    exe = build("tb_cdg", {"P": P}, [UNIT / "tb_cdg.sv"] + CDG_RTL + [REPO / "rtl" / "units" / "dt_cdc_bank.v"]
                + CDG_CHECKERS + [REPO / "dv" / "checkers" / "dt_cdc_sat_chk.sv"])
    fill = CDG_WRITE_DELAY + 2 * P
    first, second = 2, 2 + CDG_WRITE_DELAY + 5
    loads = {first: 3000, second: -2500}
    rows = parse_cdg(run(exe, cdg_lines(loads, second + fill + 8), tmp_path, "restart"))
    writes = [(c, r) for c, r in enumerate(rows) if r["we"]]
    early = [r["addr"] for c, r in writes if c <= second]
    assert early == list(range(second - first - CDG_WRITE_DELAY + 1))
    late = [(c, r) for c, r in writes if c > second]
    assert [c for c, _ in late] == [second + CDG_WRITE_DELAY + a for a in range(2 * P)]
    assert [r["data"] for _, r in late] == Cdg(P).bank_pairs(-2500)
    reqs = [c for c, r in enumerate(rows) if r["req"]]
    assert reqs == [second + fill]
    assert all(rows[c]["busy"] for c in range(first + 1, second + fill + 2))
    assert rows[second + fill + 2]["busy"] == 0


# ==========================================================================
# Reset in traffic
# ==========================================================================
def test_unit_reset_in_traffic(tmp_path):
    P = 8
    N = 4 * P
    rng = np.random.default_rng(8)
    exe = build("tb_cdc", {"P": P}, [UNIT / "tb_cdc.sv"] + RTL + CHECKERS)
    lead = 2
    x, y = random_words(rng, 110, P)
    reset_at, reset_len = 60, 3
    release = reset_at + reset_len
    events = fill_events(random_bank(rng, N), 5, P)
    partial = random_bank(rng, N)
    for pair in range(4):
        events[reset_at - 4 + pair] = (1, pair, coefficient_word(partial[2 * pair], partial[2 * pair + 1]), 0)
    # A write in the first clock after the reset ends
    after = fill_events(random_bank(rng, N), release, P)
    events.update(after)
    resets = set(range(reset_at, release))
    rows = run(exe, unit_lines(x, y, P, events, lead=lead, resets=resets), tmp_path, "reset", seed=5)
    out = parse_unit(rows, P)
    cycles, ox, oy = valid_blocks(out, P)

    inputs = np.arange(len(x)) + lead
    before = [t for t in inputs if t + LAT_CDC <= reset_at]
    later = [t for t in inputs if t >= release]
    assert cycles == [t + LAT_CDC for t in before + later]
    assert all(s == 0 for s in out["sel"][reset_at + 1:release + 2 * P + 1])

    model = Cdc(P)
    timeline = model_timeline({c: e for c, e in events.items() if c < reset_at}, N)
    words = np.array(before) - lead
    mx, my, _, _ = model.step(x[words], y[words], cycles=np.array(before), banks=timeline)
    assert np.array_equal(ox[:len(before)], mx) and np.array_equal(oy[:len(before)], my)

    model = Cdc(P)
    timeline = model_timeline(after, N)
    words = np.array(later) - lead
    mx, my, _, _ = model.step(x[words], y[words], cycles=np.array(later), banks=timeline)
    assert np.array_equal(ox[len(before):], mx) and np.array_equal(oy[len(before):], my)
    acks = [c for c, a in enumerate(out["ack"]) if a]
    assert acks == [5 + 2 * P + 1, release + 2 * P + 1]


def test_cdg_reset_in_fill(tmp_path):
    P = 8
    exe = build("tb_cdg", {"P": P}, [UNIT / "tb_cdg.sv"] + CDG_RTL + [REPO / "rtl" / "units" / "dt_cdc_bank.v"]
                + CDG_CHECKERS + [REPO / "dv" / "checkers" / "dt_cdc_sat_chk.sv"])
    fill = CDG_WRITE_DELAY + 2 * P
    first = 2
    reset_at = first + CDG_WRITE_DELAY + 3
    release = reset_at + 2
    loads = {first: 4000, release: -1234}
    rows = parse_cdg(run(exe, cdg_lines(loads, release + fill + 6, resets={reset_at, reset_at + 1}),
                         tmp_path, "cdg_reset", seed=3))
    assert all(r["we"] == 0 and r["req"] == 0 and r["busy"] == 0 for r in rows[reset_at + 1:release + 1])
    late = [(c, r) for c, r in enumerate(rows) if r["we"] and c > release]
    assert [c for c, _ in late] == [release + CDG_WRITE_DELAY + a for a in range(2 * P)]
    assert [r["data"] for _, r in late] == Cdg(P).bank_pairs(-1234)
    assert [c for c, r in enumerate(rows) if r["req"]] == [release + fill]


@pytest.mark.sweep
def test_unit_against_model_p64(tmp_path):
    """The product size, outside per-landing CI because the build takes
    several minutes."""
    P = 64
    N = 4 * P
    rng = np.random.default_rng(11)
    exe = build("tb_cdc", {"P": P}, [UNIT / "tb_cdc.sv"] + RTL + CHECKERS)
    x, y = random_words(rng, 40, P)
    x[20] = 511 + 511j
    events = fill_events(random_bank(rng, N), 3, P)
    lead = 2
    rows = run(exe, unit_lines(x, y, P, events, lead=lead), tmp_path, "p64", seed=7)
    check_against_model(parse_unit(rows, P), x, y, P, lead, events)
