# ============================================================================
# gate.tcl : generic gate netlist of the P = 4 top
# ============================================================================
# Environment: GATE_STEP (read, unit or top) and, for a unit, GATE_UNIT
set work build/gate
set step $::env(GATE_STEP)

# ---- Elaboration ---------------------------------------------------------------
# Every instance is elaborated to its own module. The RAM wrappers are
# synthesized to flops with the rest. As black boxes they would share one set
# of port widths across all their sizes, and Yosys would resize the
# connections of every other instance to fit.
if {$step eq "read"} {
  yosys read_slang -f rtl/dt_rx_p4.f --top dt_rx --keep-hierarchy
  yosys hierarchy -check -top dt_rx
  yosys write_rtlil $work/elab.il
  yosys tee -q -o $work/units.txt select -list-mod dt_rx/t:* %M
  return
}

# ---- One unit, or the top with its units as black boxes ----------------------------
yosys read_rtlil $work/elab.il
if {$step eq "top"} {
  set top dt_rx
  set handle [open $work/units.txt]
  foreach unit [split [string trim [read $handle]] "\n"] {
    yosys blackbox $unit
  }
  close $handle
} else {
  set top $::env(GATE_UNIT)
}
yosys hierarchy -check -top $top

# ---- Generic synthesis -----------------------------------------------------------
# Kogge-Stone carry trees, as in the module runs, and Booth multipliers. ABC
# runs a short script on the generic gates, because the default one sweeps
# with SAT for far too long on the search blocks.
yosys synth -top $top -booth -noabc -extra-map +/choices/kogge-stone.v
yosys abc -script "+strash;dc2;&get,-n;&nf;&put"
yosys opt -fast
yosys setundef -zero
yosys opt_clean
yosys check -assert

# ---- Results ---------------------------------------------------------------------
set name [regsub {.*\.} $top ""]
yosys tee -q -o $work/units/$name.json stat -json -top $top
set out $work/units/$name.v
yosys write_verilog -noattr $out
if {$step ne "top"} {
  return
}

# The netlist keeps the top's parameters, set to the synthesized sizes, so
# that the testbench and its bound recorder elaborate on it unchanged. Any
# other size stops the simulation at time zero.
set handle [open rtl/dt_rx_p4.f]
set sizes [regexp -all -inline -- {-G(\w+)=(\d+)} [read $handle]]
close $handle
if {$sizes eq ""} {
  error "no parameters found in rtl/dt_rx_p4.f"
}
set text ""
set check {}
foreach {match name value} $sizes {
  append text "  parameter integer $name = $value;\n"
  lappend check "$name != $value"
}
append text "  initial if ([join $check { || }])\n"
append text "    \$fatal(1, \"dt_rx netlist is synthesized for [join [lmap {match name value} $sizes {string cat $name = $value}] {, }]\");\n"

set handle [open $out]
set netlist [read $handle]
close $handle
if {![regexp -indices {\nmodule dt_rx\([^;]*\);\n} $netlist header]} {
  error "module dt_rx not found in $out"
}
set at [expr {[lindex $header 1] + 1}]
set handle [open $out w]
puts -nonewline $handle "[string range $netlist 0 [expr {$at - 1}]]$text[string range $netlist $at end]"
close $handle
