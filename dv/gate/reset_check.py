#!/usr/bin/env python3
# ============================================================================
# reset_check.py : gate-level reset check of a routed netlist in Icarus
# ============================================================================
import re
import subprocess
import sys
from pathlib import Path

FLOW_HOME = Path("/opt/orfs/flow")
CELL_DIR = Path("platforms/asap7/verilog/stdcell")
CELL_MODELS = ["asap7sc7p5t_AO_RVT_TT_201020.v", "asap7sc7p5t_INVBUF_RVT_TT_201020.v",
               "asap7sc7p5t_OA_RVT_TT_201020.v", "asap7sc7p5t_SEQ_RVT_TT_220101.v",
               "asap7sc7p5t_SIMPLE_RVT_TT_201020.v", "empty.v"]

# ============================================================================
# Control outputs
# ============================================================================
# Control outputs must be known as reset is released and one clock after it.
# Every other output is data and is listed if still unknown after the flush.
# An empty list marks a datapath stage without reset. Such a stage has
# nothing that must be known at the release, so every one of its outputs
# must be known after the flush instead, which fails on state that never
# clears.
CONTROL = {
    # Laid out at the product size
    "dt_cdg":           ["cdg_bank_we", "cdg_bank_addr", "cdg_swap_req", "cdg_busy"],
    "dt_ctl_snap":      ["snap_busy", "snap_done", "snap_triggered", "snap_first",
                         "snap_evt_done"],
    "dt_fsync_heap":    [],
    "dt_tr_loop":       ["loop_centre", "synth_freq"],
    "dt_eqa_energy":    [],
    "dt_dmap_noise":    ["noise_scale_x", "noise_scale_y", "noise_scale16_x",
                         "noise_scale16_y", "noise_inner_x", "noise_inner_y",
                         "noise_bias_x", "noise_bias_y", "dmap_noise_var_x",
                         "dmap_noise_var_y", "dmap_amp_x", "dmap_amp_y",
                         "dmap_pilot_err_x", "dmap_pilot_err_y"],
    "dt_cde_tree":      [],
    "dt_foe_lanes":     ["lanes_phase"],
    "dt_cpr_slip":      ["slip_off_prev", "slip_hold", "slip_decided"],
    "dt_cpr_confirm":   ["confirm_slip_count"],
    "dt_cpr_unwrap":    ["unwrap_rough", "unwrap_rough_many"],
    "dt_cpr_pilot":     ["pilot_lane", "pilot_present"],
    "dt_ctl_mon":       ["mon_snr_x", "mon_snr_y", "mon_cd_channel", "mon_freq_offset"],

    # Front end
    "dt_fe_lane":       ["lane_raw"],
    "dt_fe_loop":       ["loop_dc", "loop_gain", "loop_cross"],
    "dt_fe_los":        ["fe_los", "fe_power"],

    # CD compensation and estimation
    "dt_cdc_rot":       [],
    "dt_cdc_bfly":      [],
    "dt_cdc_bank":      ["bank_coef", "bank_sel", "swap_ack"],
    "dt_cde_tone":      [],

    # Timing recovery
    "dt_tr_det":        ["det_valid", "det_weak"],
    "dt_tr_tone":       [],
    "dt_tr_farrow":     [],

    # Equalizer
    "dt_eqa_tap":       [],
    "dt_eqa_cma":       ["cma_valid", "cma_pow_valid"],
    "dt_eqa_dd":        [],
    "dt_eqa_ctr":       ["eqa_shift_req", "eqa_shift_dir", "shift_apply", "shift_skip",
                         "row_apply", "row_sel", "row_dir"],

    # Frame sync and frequency offset
    "dt_fsync_quad":    ["quad_done", "quad_value", "quad_match", "quad_early", "quad_late"],
    "dt_fsync_ts":      ["fsync_ts", "fsync_ts_valid"],
    "dt_foe":           ["foe_valid", "foe_tag", "foe_nco_freq", "foe_coarse_done",
                         "foe_lock"],

    # Carrier recovery
    "dt_cpr_vv":        [],
    "dt_cpr_bps_grid":  [],
    "dt_cpr_bps_phase": [],
    "dt_cpr_bps_min":   [],
    "dt_cpr_perr":      ["perr_out_valid"],

    # Demapper
    "dt_dmap":          ["m_axis_tvalid", "m_axis_tuser", "m_axis_tlast", "dmap_sf_open",
                         "dmap_drop_count", "dmap_drop_evt", "dmap_noise_var_x",
                         "dmap_noise_var_y", "dmap_amp_x", "dmap_amp_y",
                         "dmap_pilot_err_x", "dmap_pilot_err_y"],

    # Control
    "dt_ctl_regs":      ["pready", "pslverr", "irq", "reg_run", "reg_dp_hold",
                         "reg_mode_change", "reg_cd_fixed", "reg_tr_loop", "reg_timeouts",
                         "reg_cd_set", "reg_miss_limit", "reg_slip_limit",
                         "reg_slip_window", "reg_sing_en", "reg_eq_init", "reg_snap_start",
                         "reg_snap_tap", "reg_snap_lane", "reg_snap_decim",
                         "reg_snap_on_lost", "reg_snap_rd_en", "reg_snap_rd_addr",
                         "ctl_mod16", "ctl_fe_skew", "ctl_fe_loop_en", "ctl_fe_loop_shift",
                         "ctl_fe_gain_target", "ctl_fe_los_thresh", "ctl_cde_blocks",
                         "ctl_cde_flat_ratio", "ctl_synth_base", "ctl_tr_kp", "ctl_tr_ki",
                         "ctl_tr_synth_lat", "ctl_tr_rail", "ctl_eq_mu", "ctl_eq_avg",
                         "ctl_eq_cma_r2", "ctl_eq_rde_mu", "ctl_eq_rde_avg", "ctl_eq_dd_mu",
                         "ctl_eq_dd_avg", "ctl_eq_dd_level", "ctl_eq_dd_limit",
                         "ctl_foe_kp", "ctl_foe_ki", "ctl_drop_clear"],
    "dt_ctl_seq":       ["seq_state", "seq_eq_init", "seq_evt_fail", "seq_evt_lost",
                         "seq_evt_locked", "seq_retry_count", "seq_acq_fail",
                         "seq_fail_state", "seq_lost_cause", "seq_cd_done", "seq_eq_lock",
                         "ctl_cde_start", "ctl_cd_value", "ctl_cd_load", "ctl_cd_applied",
                         "ctl_tr_loop_en", "ctl_eq_mode", "ctl_fsync_en", "ctl_foe_en",
                         "ctl_foe_pll_en", "ctl_cpr_en", "ctl_quad_en", "ctl_llr_en"],

    # Whole units
    "dt_fe":            ["fe_valid", "fe_los", "fe_power"],
    "dt_cdc":           ["cdc_valid", "cdc_edge_valid", "cdc_bank_sel", "cdc_swap_ack"],
    "dt_cde":           ["cde_busy", "cde_done", "cde_fail", "cde_cd_value"],
    "dt_tr":            ["tr_valid", "tr_phase", "tr_shift_ack", "tr_shift_dir", "tr_lock",
                         "synth_freq"],
    "dt_mimo":          ["mimo_valid"],
    "dt_eqa":           ["eqa_taps", "eqa_shift_req", "eqa_shift_dir", "eqa_centroid",
                         "eqa_delay", "eqa_delay_valid", "eqa_curv", "eqa_curv_valid",
                         "eqa_reload", "eqa_singular", "eqa_err_power", "eqa_out_power"],
    "dt_fsync":         ["fsync_valid", "fsync_tag", "fsync_swap", "fsync_conj",
                         "fsync_quad", "fsync_quad_valid", "fsync_move", "fsync_move_row",
                         "fsync_move_dir", "fsync_ts", "fsync_ts_valid", "fsync_found",
                         "fsync_lagged", "fsync_lock", "fsync_miss_count"],
    "dt_cpr":           ["cpr_valid", "cpr_tag", "cpr_eq_valid", "cpr_pilot_valid",
                         "cpr_lock", "cpr_slip_count", "cpr_err_power_x", "cpr_err_power_y"],
    "dt_ctl":           ["pready", "pslverr", "irq", "ctl_dp_reset", "ctl_symtime",
                         "ctl_mod16", "ctl_fe_skew", "ctl_fe_loop_en", "ctl_fe_loop_shift",
                         "ctl_fe_gain_target", "ctl_fe_los_thresh", "ctl_cd_value",
                         "ctl_cd_load", "ctl_cd_applied", "ctl_cde_start", "ctl_cde_blocks",
                         "ctl_cde_flat_ratio", "ctl_synth_base", "ctl_tr_loop_en",
                         "ctl_tr_kp", "ctl_tr_ki", "ctl_tr_synth_lat", "ctl_tr_rail",
                         "ctl_eq_mode", "ctl_eq_mu", "ctl_eq_avg", "ctl_eq_cma_r2",
                         "ctl_eq_rde_mu", "ctl_eq_rde_avg", "ctl_eq_dd_mu", "ctl_eq_dd_avg",
                         "ctl_eq_dd_level", "ctl_eq_dd_limit", "ctl_eq_init",
                         "ctl_fsync_en", "ctl_quad_en", "ctl_foe_en", "ctl_foe_pll_en",
                         "ctl_foe_kp", "ctl_foe_ki", "ctl_cpr_en", "ctl_llr_en",
                         "ctl_drop_clear"],
}
RESET_CLOCKS = 4
FLUSH_CLOCKS = 64
SIM_TIMEOUT = 3600
CHECKS = ["release", "clock", "flush"]


# ============================================================================
# Netlist ports
# ============================================================================
def ports(netlist, module):
    text = Path(netlist).read_text()
    body = re.search(r"^module\s+%s\s*\((.*?)\);(.*?)^endmodule" % re.escape(module), text,
                     re.S | re.M)
    if not body:
        sys.exit(f"module {module} not found in {netlist}")
    header = [name.strip() for name in body.group(1).split(",") if name.strip()]
    found = re.findall(r"^\s*(input|output|inout)\s+(\[\d+:\d+\])?\s*(\S+)\s*;",
                       body.group(2), re.M)
    declared = {name: (direction, width or "") for direction, width, name in found}

    # Every name of the header needs its own plain declaration
    unparsed = [name for name in header if name not in declared]
    if not header or unparsed:
        sys.exit(f"ports of {module} not parsed from {netlist}: {unparsed or 'empty list'}")
    odd = [name for name in header
           if declared[name][0] == "inout" or not re.fullmatch(r"[A-Za-z_]\w*", name)]
    if odd:
        sys.exit(f"ports of {module} that the testbench cannot drive: {odd}")
    return [(declared[name][0], declared[name][1], name) for name in header]


# ============================================================================
# Testbench
# ============================================================================
def testbench(module, port_list):
    inputs = [p for p in port_list if p[0] == "input" and p[2] not in ("clk", "rst_n")]
    outputs = [p for p in port_list if p[0] == "output"]
    control = CONTROL[module]
    lines = ["`timescale 1ns / 10ps", "module tb;", "  reg clk = 1'b0;", "  reg rst_n;"]
    lines += [f"  reg {w} {n};" for _, w, n in inputs]
    lines += [f"  wire {w} {n};" for _, w, n in outputs]
    lines += [f"  {module} dut ("]
    lines += [",\n".join(f"    .{n}({n})" for _, _, n in port_list)]
    lines += ["  );", "", "  always #1.25 clk = ~clk;", "",
              "  task check;", "    input integer control_only;", "    begin"]
    for _, _, n in outputs:
        guard = "" if n in control else "if (!control_only) "
        kind = "control" if n in control else "data"
        lines.append(f"      {guard}if (^{n} === 1'bx) "
                     f"$display(\"unknown {kind} %0t {n} %b\", $time, {n});")
    lines += ["    end", "  endtask", "",
              "  // Flops and inputs unknown while reset is asserted, inputs known from its release",
              "  initial begin", "    rst_n = 1'b0;",
              f"    repeat ({RESET_CLOCKS}) @(posedge clk);", "    #0.5;"]
    lines += [f"    {n} = 0;" for _, _, n in inputs]
    lines += ["    rst_n = 1'b1;",
              "    #0.1 check(1);", f"    $display(\"checked {CHECKS[0]}\");",
              "    @(posedge clk);",
              "    #0.5 check(1);", f"    $display(\"checked {CHECKS[1]}\");",
              f"    repeat ({FLUSH_CLOCKS}) @(posedge clk);",
              "    #0.5 check(0);", f"    $display(\"checked {CHECKS[2]}\");",
              "    $display(\"reset check done\");", "    $finish;", "  end", "", "endmodule"]
    return "\n".join(lines) + "\n"


# ============================================================================
# Build, run and verdict
# ============================================================================
def main():
    if len(sys.argv) != 4:
        sys.exit("usage: reset_check.py MODULE NETLIST WORKDIR")
    module, netlist, work = sys.argv[1], sys.argv[2], Path(sys.argv[3])
    if module not in CONTROL:
        sys.exit(f"{module} has no entry in CONTROL")
    port_list = ports(netlist, module)
    names = {n for _, _, n in port_list}
    outputs = [n for direction, _, n in port_list if direction == "output"]
    control = CONTROL[module]

    # A listed name must be an output of the netlist, and control outputs
    # need a clock and a reset to be checked at all
    missing = [n for n in control if n not in outputs]
    if missing:
        sys.exit(f"control outputs of {module} not found in the netlist: {missing}")
    absent = [n for n in ("clk", "rst_n") if n not in names]
    if control and absent:
        sys.exit(f"{module} has control outputs but no {' or '.join(absent)} port, "
                 "so reset is never asserted")

    work.mkdir(parents=True, exist_ok=True)
    bench = work / "tb_reset.v"
    bench.write_text(testbench(module, port_list))
    models = [str(FLOW_HOME / CELL_DIR / m) for m in CELL_MODELS]
    models.append(str(Path(__file__).with_name("fakeram7_256x32.v")))
    image = work / "tb_reset.vvp"

    # The delayed copies of the cells' timing checks need -gspecify
    build = subprocess.run(["iverilog", "-g2005", "-gspecify", "-o", str(image), str(bench),
                            netlist] + models, capture_output=True, text=True)
    (work / "iverilog.log").write_text(build.stdout + build.stderr)
    if build.returncode != 0:
        sys.exit(f"iverilog failed, see {work / 'iverilog.log'}")
    try:
        run = subprocess.run(["vvp", "-n", str(image)], capture_output=True, text=True,
                             timeout=SIM_TIMEOUT)
    except subprocess.TimeoutExpired:
        sys.exit(f"simulation of {module} did not finish within {SIM_TIMEOUT} s")
    (work / "tb_reset.log").write_text(run.stdout + run.stderr)
    lines = run.stdout.splitlines()
    skipped = [name for name in CHECKS if f"checked {name}" not in lines]
    if run.returncode != 0 or skipped or "reset check done" not in lines:
        sys.exit(f"simulation failed, see {work / 'tb_reset.log'}")

    unknown_control = [line for line in lines if line.startswith("unknown control")]
    unknown_data = [line for line in lines if line.startswith("unknown data")]
    if control:
        print(f"{module}: {len(control)} control outputs, {len(unknown_control)} unknown "
              f"after reset; {len(unknown_data)} data outputs unknown after "
              f"{FLUSH_CLOCKS} clocks")
        failed = bool(unknown_control)
    else:
        print(f"{module}: no control outputs, {len(unknown_data)} of {len(outputs)} outputs "
              f"unknown after {FLUSH_CLOCKS} clocks")
        failed = bool(unknown_data)
    for line in unknown_control + unknown_data:
        print("  " + line)
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
