#!/usr/bin/env python3
# ============================================================================
# miter_sby.py : sequential miter proof of a mutated unit
# ============================================================================
"""Usage: miter_sby.py PROOF GOLD_ROOT GATE_ROOT WORK_DIR

Proves by k-induction with SymbiYosys that the unit named by PROOF gives the
same outputs in GOLD_ROOT and GATE_ROOT from one shared state, for every
input sequence with resets. Exit status 0 means every proof passed.

Multipliers and the submodules named by the proof are cut out of both
halves. Their inputs become outputs, which the miter compares, and their
outputs become one free input shared by both halves. Equal inputs give equal
products, and a submodule fed equal inputs from equal state gives equal
outputs, so every trace of the real pair is also a trace of the cut pair.
A multiplier whose operands may differ between the halves is instead given
one free output per half, assumed equal whenever the operands are equal."""
import glob
import os
import re
import shutil
import subprocess
import sys

SIZES = [("P", 4), ("FRAME_LEN", 256), ("TRAIN_LEN", 16), ("PILOT_GAP", 8)]
HERE = os.path.dirname(os.path.abspath(__file__))
LIMIT = int(os.environ.get("MITER_TIMEOUT", "1500"))

# ---- Proofs -------------------------------------------------------------------
# top: unit compared. files: sources read whole. cut: submodules cut out.
# differ: flip-flops that may differ between the halves, every other pair is
# asserted equal. checker: module of miter_checkers.sv bound into the miter,
# with its ports on miter signals and its widths taken from them. discharge:
# top of the check that proves the checker's assumption on the driving units.
# keep: operand names of multipliers that get one free output per half.
# depth: k of the k-induction.
PROOFS = {
    "fsync_ts": {
        "top": "dt_fsync_ts",
        "files": ["rtl/units/dt_fsync_ts.v"],
        "cut": [],
        "differ": ["cap_phase"],
        "checker": ("dt_fsync_ts_miter_inv",
                    {"gold_cap_phase": "\\gold.cap_phase", "gate_cap_phase": "\\gate.cap_phase",
                     "pend": "\\gold.pend"},
                    {"CAP_W": "\\gold.cap_phase", "PEND_W": "\\gold.pend"}),
        "depth": 2,
    },
    "foe": {
        "top": "dt_foe",
        "files": ["rtl/units/dt_foe.v", "rtl/units/dt_foe_lanes.v",
                  "rtl/units/dt_foe_sincos_rom.v"],
        "cut": ["dt_foe_coarse", "dt_foe_fine"],
        "cut_files": ["rtl/units/dt_foe_coarse.v", "rtl/units/dt_foe_fine.v"],
        "differ": ["freq_used", "phase_next"],
        "checker": ("dt_foe_miter_env",
                    {"clk": "\\in_clk", "rst_n": "\\in_rst_n", "fsync_valid": "\\in_fsync_valid",
                     "gold_freq_used": "\\gold.freq_used", "gate_freq_used": "\\gate.freq_used",
                     "gold_phase_next": "\\gold.phase_next",
                     "gate_phase_next": "\\gate.phase_next"},
                    {"NW": "\\gold.freq_used"}),
        "discharge": {
            "top": "dt_fsync_valid_check",
            "files": ["rtl/units/dt_mimo*.v", "rtl/units/dt_fsync*.v"],
            "depth": 4,
        },
        "depth": 3,
    },
    "fsync_quad": {
        "top": "dt_fsync_quad",
        "files": ["rtl/units/dt_fsync_quad.v"],
        "cut": [],
        "differ": ["s2_valid", "s3_valid", "acc"],
        "checker": ("dt_fsync_quad_miter_inv",
                    dict([("clk", "\\in_clk"), ("rst_n", "\\in_rst_n")]
                         + [(half + "_" + name, "\\%s.%s" % (half, name))
                            for half in ("gold", "gate") for name in ("s2_valid", "s3_valid", "acc")]
                         + [(name, "\\gold." + name)
                            for name in ("run", "s1_first", "s2_first", "s3_first", "s1_last",
                                         "s2_last", "s3_last", "acc_ready")]),
                    {"ACC_W": "\\gold.acc"}),
        "depth": 3,
    },
    "cde": {
        "top": "dt_cde",
        "files": ["rtl/units/dt_cde.v"],
        "cut": ["dt_cde_tone", "dt_cde_tree", "dt_cde_ramp_rom"],
        "cut_files": ["rtl/units/dt_cde_tone.v", "rtl/units/dt_cde_tree.v",
                      "rtl/units/dt_cde_ramp_rom.v"],
        # The flat test and the result take the peak and the sum, which may
        # differ, so their multipliers stay.
        "keep": ["best_n_q", "best_m_q", "coarse_sum_q"],
        "differ": ["r2_valid_q", "phase_done_q", "flat_check_q", "best_m_q", "best_n_q",
                   "coarse_sum_q", "flat_lhs_q", "flat_rhs_q"],
        "checker": ("dt_cde_miter_inv",
                    dict([("state", "\\gold.state_q"), ("round", "\\gold.round_q"),
                          ("flags", "{ %s }" % " ".join("\\gold.flag_q[%d]" % stage
                                                        for stage in range(7, -1, -1))),
                          ("acc_flag", "\\gold.acc_flag_q"), ("acc_last", "\\gold.acc_last_q"),
                          ("r1_flag", "\\gold.r1_flag_q"), ("r1_valid", "\\gold.r1_valid_q"),
                          ("r2_flag", "\\gold.r2_flag_q")]
                         + [("%s_%s" % (half, port), "\\%s.%s" % (half, name))
                            for half in ("gold", "gate")
                            for port, name in (("r2_valid", "r2_valid_q"),
                                               ("phase_done", "phase_done_q"),
                                               ("flat_check", "flat_check_q"),
                                               ("best_m", "best_m_q"), ("best_n", "best_n_q"),
                                               ("coarse_sum", "coarse_sum_q"),
                                               ("flat_lhs", "flat_lhs_q"),
                                               ("flat_rhs", "flat_rhs_q"))]),
                    {"FLAG_W": "\\gold.flag_q[0]", "STAGES": 8, "M_W": "\\gold.best_m_q",
                     "N_W": "\\gold.best_n_q", "SUM_W": "\\gold.coarse_sum_q",
                     "LHS_W": "\\gold.flat_lhs_q", "RHS_W": "\\gold.flat_rhs_q"}),
        "depth": 3,
    },
}
CHECKERS = os.path.join(HERE, "miter_checkers.sv")


# ==========================================================================
# Tools
# ==========================================================================
def run(command, cwd, log):
    with open(log, "w") as handle:
        done = subprocess.run(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                              timeout=LIMIT)
    return done.returncode


def expand(root, patterns):
    names = []
    for pattern in patterns:
        matches = sorted(os.path.relpath(path, root) for path in
                         glob.glob(os.path.join(root, pattern)))
        if not matches:
            raise FileNotFoundError("%s: no file %s" % (root, pattern))
        names += matches
    return names


def chparams():
    return " ".join("-chparam %s %d" % (name, value) for name, value in SIZES)


# ==========================================================================
# One half
# ==========================================================================
def elaborate(root, proof, out):
    """The unit at the proof size, flattened, with the cut submodules left as
    black boxes. Paths are read relative to the root, so that both halves
    name their cells alike."""
    files = expand(root, proof["files"] + proof.get("cut_files", []))
    script = ["read_verilog -defer -I rtl/include %s" % " ".join(files),
              "hierarchy -top %s %s" % (proof["top"], chparams())]
    script += ["blackbox *%s*" % name for name in proof["cut"]]
    # Case tables stay logic, because a ROM left as a memory is free state in the
    # induction step.
    script += ["proc -norom", "flatten", "memory", "opt_clean", "write_rtlil %s" % out]
    log = out + ".log"
    if run(["yosys", "-q", "-p", "; ".join(script)], root, log):
        raise RuntimeError("yosys failed on %s, see %s" % (root, log))


def blocks(text):
    """Module name to its body lines, in file order."""
    modules = {}
    name = None
    for line in text.split("\n"):
        head = re.match(r"module (\S+)$", line)
        if head:
            name = head.group(1)
            modules[name] = []
        elif line == "end" and name:
            name = None
        elif name:
            modules[name].append(line)
    return modules


def port_widths(body):
    """Port name to (direction, width) of a black box."""
    ports = {}
    for line in body:
        match = re.match(r"\s*wire (?:width (\d+) )?(input|output|inout) \d+ (\S+)$", line)
        if match:
            ports[match.group(3)] = (match.group(2), int(match.group(1) or 1))
    return ports


def cut(rtlil, top, cut_modules, keep=(), half="gold"):
    """Replace the multipliers and cut submodules of the top module by ports.
    Returns the new RTLIL of the top alone and the list of cuts."""
    modules = blocks(rtlil)
    tops = [name for name in modules if re.search(r"\\%s$" % re.escape(top), name)
            or re.search(r"\\%s\\" % re.escape(top), name)]
    top_name = [name for name in tops if not any(c in name for c in cut_modules)]
    if len(top_name) != 1:
        raise RuntimeError("top module %s not found once in %s" % (top, list(modules)))
    top_name = top_name[0]
    boxes = {name: port_widths(body) for name, body in modules.items()
             if any(name.endswith("\\" + c) or ("\\" + c + "\\") in name for c in cut_modules)}

    body = modules[top_name]
    kept = []
    cells = []
    paired = []
    pending = []
    index = 0
    while index < len(body):
        line = body[index]
        if re.match(r"  attribute ", line):
            pending.append(line)
            index += 1
            continue
        match = re.match(r"  cell (\S+) (\S+)$", line)
        if match and (match.group(1) == "$mul" or match.group(1) in boxes):
            cell_type, cell_name = match.groups()
            start = index
            params = {}
            conns = {}
            index += 1
            while body[index] != "  end":
                inner = body[index].strip()
                if inner.startswith("parameter "):
                    _, key, value = inner.split(" ", 2)
                    params[key] = value
                elif inner.startswith("connect "):
                    _, port, sig = inner.split(" ", 2)
                    conns[port] = sig
                index += 1
            index += 1
            operands = (conns.get("\\A", "") + " " + conns.get("\\B", "")).split()
            if cell_type == "$mul" and any("\\" + name in operands for name in keep):
                paired.append((re.sub(r"\$\d+$", "", cell_name), cell_name, params, conns))
                pending = []
                continue
            pending = []
            if cell_type == "$mul":
                ports = {"\\A": ("input", int(params["\\A_WIDTH"])),
                         "\\B": ("input", int(params["\\B_WIDTH"])),
                         "\\Y": ("output", int(params["\\Y_WIDTH"]))}
            else:
                ports = boxes[cell_type]
            cells.append((re.sub(r"\$\d+$", "", cell_name), cell_name, cell_type, ports, conns))
            continue
        kept += pending + [line]
        pending = []
        index += 1

    # The operands of a paired multiplier are kept, because nothing else may
    # read them once the product is free.
    operand_names = set(name for _, _, _, conns in paired for port in ("\\A", "\\B")
                        for name in re.findall(r"\\\S+", conns[port]))
    kept = [line for wire in kept for line in
            (["  attribute \\keep 1"] if re.match(r"  wire .* (\S+)$", wire)
             and wire.split()[-1] in operand_names else []) + [wire]]

    # The cuts are numbered by cell name, which the source position fixes
    cells.sort(key=lambda cell: (cell[0], int(re.search(r"(\d*)$", cell[1]).group(1) or 0)))
    last_port = max([int(m) for m in re.findall(r" (?:input|output|inout) (\d+) ", "\n".join(kept))]
                    or [0])
    wires = []
    connects = []
    listing = []
    for number, (stem, cell_name, cell_type, ports, conns) in enumerate(cells):
        for port, (direction, width) in sorted(ports.items()):
            if port not in conns:
                continue
            wire = "\\cut%d_%s" % (number, port.lstrip("\\"))
            last_port += 1
            # A cell input is compared between the halves, a cell output is
            # driven from the shared free input.
            flip = "output" if direction == "input" else "input"
            wires.append("  wire width %d %s %d %s" % (width, flip, last_port, wire))
            if direction == "input":
                connects.append("  connect %s %s" % (wire, conns[port]))
            else:
                connects.append("  connect %s %s" % (conns[port], wire))
        # Compared without the counter, which other cells of a mutated line move
        listing.append("%s %s" % (cell_type, stem))

    # A multiplier whose operands may differ gets one free output per half.
    # The gold half takes Y0 and the gate half Y1, and the miter assumes them
    # equal whenever the operands, kept as named wires, are equal.
    paired.sort(key=lambda cell: (cell[0], int(re.search(r"(\d*)$", cell[1]).group(1) or 0)))
    for number, (stem, cell_name, params, conns) in enumerate(paired):
        for choice in ("0", "1"):
            last_port += 1
            wires.append("  wire width %s input %d \\pair%d_Y%s"
                         % (params["\\Y_WIDTH"], last_port, number, choice))
        connects.append("  connect %s \\pair%d_Y%s" % (conns["\\Y"], number,
                                                        "0" if half == "gold" else "1"))
        listing.append("$mul %s paired|%s|%s|%s|%s" % (stem, params["\\A_WIDTH"], conns["\\A"],
                                                      params["\\B_WIDTH"], conns["\\B"]))
    text = "module \\%s\n%s\n%s\n%s\nend\n" % (top, "\n".join(wires), "\n".join(kept),
                                               "\n".join(connects))
    return text, listing


# ==========================================================================
# Miter
# ==========================================================================
def append_to_miter(rtlil, lines):
    """Lines added at the end of the miter module, after its wires."""
    start = rtlil.index("module \\miter\n")
    end = rtlil.index("\nend\n", start)
    return rtlil[:end] + "\n" + "\n".join(lines) + rtlil[end:]


def initial_equal(rtlil, differ):
    """Assume every flip-flop pair of the miter equal in the initial state, and
    assert every pair equal in every state but those named in differ."""
    modules = blocks(rtlil)
    (name, body), = [(n, b) for n, b in modules.items() if n == "\\miter"]
    flops = {}
    current = None
    for line in body:
        match = re.match(r"  cell (\$\w*dff\w*|\$dlatch\w*) (\S+)$", line)
        if match:
            current = match.group(2)
        elif current and line.strip().startswith("connect \\Q "):
            flops[current] = line.strip().split(" ", 2)[2]
        elif current and line.strip().startswith("parameter \\WIDTH "):
            flops[current + "#w"] = int(line.strip().split(" ")[2])
        elif line == "  end":
            current = None
    # Pairs are found by the flip-flop output, whose name only swaps the half
    outputs = {flops[c]: flops[c + "#w"] for c in flops if not c.endswith("#w")}
    gold_q = [q for q in outputs if "gold." in q]
    gate_q = [q for q in outputs if "gate." in q]
    pairs = []
    for q in gold_q:
        partner = q.replace("\\gold.", "\\gate.")
        if partner not in outputs or outputs[partner] != outputs[q]:
            raise RuntimeError("flip-flop %s has no partner" % q)
        base = q.split(" ")[0][len("\\gold."):]
        pairs.append((q, partner, outputs[q], base in differ))
    if len(gold_q) != len(gate_q) or len(gold_q) + len(gate_q) != len(outputs) or not pairs:
        raise RuntimeError("flip-flops differ: %d gold, %d gate, %d in all"
                           % (len(gold_q), len(gate_q), len(outputs)))

    extra = ["  wire \\init_state",
             "  cell $initstate \\init_cell", "    connect \\Y \\init_state", "  end"]
    for number, (gold, gate, width, free) in enumerate(pairs):
        extra += ["  wire \\init_eq%d" % number,
                  "  cell $eq \\init_eq_cell%d" % number,
                  "    parameter \\A_SIGNED 0", "    parameter \\B_SIGNED 0",
                  "    parameter \\A_WIDTH %d" % width, "    parameter \\B_WIDTH %d" % width,
                  "    parameter \\Y_WIDTH 1",
                  "    connect \\A %s" % gold, "    connect \\B %s" % gate,
                  "    connect \\Y \\init_eq%d" % number, "  end",
                  "  cell $assume \\init_assume%d" % number,
                  "    connect \\A \\init_eq%d" % number, "    connect \\EN \\init_state", "  end"]
        if not free:
            extra += ["  cell $assert \\pair_assert%d" % number,
                      "    connect \\A \\init_eq%d" % number, "    connect \\EN 1'1", "  end"]
    missing = [name for name in differ if not any(pair[3] and pair[0].split(" ")[0] == "\\gold." + name
                                                   for pair in pairs)]
    if missing:
        raise RuntimeError("no flip-flop %s" % ", ".join(missing))
    return append_to_miter(rtlil, extra), len(pairs)


def in_half(sig, half):
    """An operand of a half as the miter names it. Only public wires and
    constants are taken, because flattening renames the others."""
    if re.search(r"(^|[\s{])\$", sig):
        raise RuntimeError("operand %s is not a public wire" % sig)
    return re.sub(r"\\(\S+)", lambda match: "\\%s.%s" % (half, match.group(1)), sig)


def pair_assumptions(rtlil, paired):
    """Equal operands in both halves give equal products."""
    extra = []
    for number, cell in enumerate(paired):
        a_width, a_sig, b_width, b_sig = cell.split("|")[1:]
        y_width = int(re.search(r"^  wire width (\d+) input \d+ \\in_pair%d_Y0$" % number,
                                rtlil, re.M).group(1))
        terms = [("A", int(a_width), in_half(a_sig, "gold"), in_half(a_sig, "gate")),
                 ("B", int(b_width), in_half(b_sig, "gold"), in_half(b_sig, "gate")),
                 ("Y", y_width, "\\in_pair%d_Y0" % number, "\\in_pair%d_Y1" % number)]
        for port, width, gold, gate in terms:
            extra += ["  wire \\pair%d_eq_%s" % (number, port),
                      "  cell $eq \\pair%d_eq_cell_%s" % (number, port),
                      "    parameter \\A_SIGNED 0", "    parameter \\B_SIGNED 0",
                      "    parameter \\A_WIDTH %d" % width, "    parameter \\B_WIDTH %d" % width,
                      "    parameter \\Y_WIDTH 1",
                      "    connect \\A %s" % gold, "    connect \\B %s" % gate,
                      "    connect \\Y \\pair%d_eq_%s" % (number, port), "  end"]
        extra += ["  wire \\pair%d_same" % number,
                  "  cell $and \\pair%d_same_cell" % number,
                  "    parameter \\A_SIGNED 0", "    parameter \\B_SIGNED 0",
                  "    parameter \\A_WIDTH 1", "    parameter \\B_WIDTH 1",
                  "    parameter \\Y_WIDTH 1",
                  "    connect \\A \\pair%d_eq_A" % number,
                  "    connect \\B \\pair%d_eq_B" % number,
                  "    connect \\Y \\pair%d_same" % number, "  end",
                  "  cell $assume \\pair%d_assume" % number,
                  "    connect \\A \\pair%d_eq_Y" % number,
                  "    connect \\EN \\pair%d_same" % number, "  end"]
    return append_to_miter(rtlil, extra) if extra else rtlil


def checker_cell(rtlil, checker):
    module, ports, params = checker
    widths = dict((name, int(width or 1)) for width, name in
                  re.findall(r"^  wire (?:width (\d+) )?(?:signed )?(?:(?:input|output) \d+ )?(\S+)$",
                             rtlil, re.M))
    lines = ["  cell \\%s \\checker" % module]
    lines += ["    parameter \\%s %d" % (name, wire if isinstance(wire, int) else widths[wire])
              for name, wire in sorted(params.items())]
    lines += ["    connect \\%s %s" % (port, wire) for port, wire in sorted(ports.items())]
    lines += ["  end"]
    missing = [wire for text in ports.values() for wire in re.findall(r"\\\S+", text)
               if wire not in widths]
    if missing:
        raise RuntimeError("no miter wire %s" % ", ".join(missing))
    return append_to_miter(rtlil, lines)


def sby(work, name, top, files, script, depth):
    config = ["[options]", "mode prove", "depth %d" % depth, "", "[engines]", "smtbmc yices", "",
              "[script]"]
    config += script + ["prep -top %s" % top, "", "[files]"] + files + [""]
    path = os.path.join(work, name + ".sby")
    with open(path, "w") as handle:
        handle.write("\n".join(config))
    code = run(["sby", "-f", name + ".sby"], work, os.path.join(work, name + ".log"))
    with open(os.path.join(work, name + ".log")) as handle:
        log = handle.read()
    passed = code == 0 and re.search(r"DONE \(PASS", log) is not None
    summary = re.findall(r"summary: .*", log)
    print("miter_sby.py: %s %s %s" % (name, "PASS" if passed else "FAIL", "; ".join(summary[-3:])))
    return passed


def main():
    name, gold, gate, work = sys.argv[1:5]
    proof = PROOFS[name]
    gold, gate, work = os.path.abspath(gold), os.path.abspath(gate), os.path.abspath(work)
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)

    halves = {}
    for half, root in (("gold", gold), ("gate", gate)):
        raw = os.path.join(work, half + "_raw.il")
        elaborate(root, proof, raw)
        with open(raw) as handle:
            text, listing = cut(handle.read(), proof["top"], proof["cut"], proof.get("keep", ()),
                                half)
        halves[half] = listing
        with open(os.path.join(work, half + ".il"), "w") as handle:
            handle.write(text.replace("module \\%s\n" % proof["top"], "module \\%s\n" % half, 1))
    if halves["gold"] != halves["gate"]:
        print("miter_sby.py: the halves have different cuts")
        return 1
    print("miter_sby.py: %d cuts: %s" % (len(halves["gold"]), ", ".join(halves["gold"])))

    # Miter of the two halves with the reset made synchronous for the engine
    script = ["read_rtlil gold.il", "read_rtlil gate.il",
              "miter -equiv -flatten -make_assert gold gate miter",
              "hierarchy -top miter", "write_rtlil miter_raw.il"]
    if run(["yosys", "-q", "-p", "; ".join(script)], work, os.path.join(work, "miter.log")):
        print("miter_sby.py: miter failed")
        return 1
    with open(os.path.join(work, "miter_raw.il")) as handle:
        text, count = initial_equal(handle.read(), proof["differ"])
    print("miter_sby.py: %d flip-flop pairs start equal, %s may differ"
          % (count, ", ".join(proof["differ"])))
    text = pair_assumptions(text, [cell for cell in halves["gold"] if " paired|" in cell])
    text = checker_cell(text, proof["checker"])
    with open(os.path.join(work, "miter.il"), "w") as handle:
        handle.write(text)
    shutil.copy(CHECKERS, work)
    read = ["read_rtlil miter.il", "read_verilog -formal miter_checkers.sv"]
    passed = sby(work, "miter", "miter", ["miter.il", "miter_checkers.sv"],
                 read + ["hierarchy -top miter", "proc", "flatten", "chformal -lower", "async2sync",
                         "select -assert-min 2 t:$assert"], proof["depth"])

    # The assumption of the checker, on the unmutated units that drive it
    if passed and "discharge" in proof:
        check = proof["discharge"]
        files = [os.path.join(gold, f) for f in expand(gold, check["files"])] + [CHECKERS]
        script = ["read_verilog -defer -formal -I%s %s" % (os.path.join(gold, "rtl", "include"),
                                                   " ".join(files)),
                  "hierarchy -top %s %s" % (check["top"], chparams()),
                  "proc -norom", "flatten", "memory", "setundef -undriven -anyseq",
                  # Only the input cone of the assertions is kept, because the
                  # feedback loops of the data path survive opt_clean.
                  "chformal -lower", "select -set cone t:$assert t:$assume %u %ci*",
                  "delete @cone %n t:* %i", "opt_clean", "async2sync",
                  "select -assert-min 1 t:$assert"]
        passed = sby(work, "discharge", check["top"], [], script, check["depth"])
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
