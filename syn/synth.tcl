# ============================================================================
# synth.tcl : Yosys synthesis of one module for ASAP7
# ============================================================================
# Environment: SYN_TOP (module), SYN_P (lanes), SYN_OUT (netlist), SYN_LIBS
# (liberty files, space separated), optional SYN_RAM (register file Liberty),
# SYN_BLACKBOX (modules left out, space separated) and SYN_PARAMS (NAME=VALUE
# parameter overrides, space separated)
set top  $::env(SYN_TOP)
set lanes $::env(SYN_P)
set out  $::env(SYN_OUT)
set libs $::env(SYN_LIBS)

set lib_args ""
foreach lib $libs {
  append lib_args " -liberty $lib"
}
set dont_use ""
foreach cell {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  append dont_use " -dont_use $cell"
}

# ---- Read and elaborate --------------------------------------------------------
# The RAM wrappers stay black boxes. Their arrays stand for PDK macros, which
# the wrappers do not instantiate yet. With SYN_RAM set, the one-read
# one-write wrapper is replaced by syn/dt_ram_1r1w_macro.v, whose register
# file macros stay in the netlist and are timed from their Liberty model.
set ram_macro [expr {[info exists ::env(SYN_RAM)] && $::env(SYN_RAM) ne ""}]
set file_list rtl/dt_rx.f
set black_boxes {dt_ram_1p dt_ram_1r1w}
if {$ram_macro} {
  set file_list [file dirname $out]/ram_macro.f
  set source [open rtl/dt_rx.f]
  set sink [open $file_list w]
  foreach line [split [read $source] "\n"] {
    if {$line ne "rtl/common/dt_ram_1r1w.v"} {
      puts $sink $line
    }
  }
  puts $sink syn/dt_ram_1r1w_macro.v
  close $source
  close $sink
  yosys read_liberty -lib $::env(SYN_RAM)
  set black_boxes {dt_ram_1p}
}
# Submodules timed in their own runs can be left out of a unit's run
if {[info exists ::env(SYN_BLACKBOX)]} {
  lappend black_boxes {*}$::env(SYN_BLACKBOX)
}
set black_box_args ""
foreach module $black_boxes {
  append black_box_args " --blackboxed-module $module"
}
set param_args "-G P=$lanes"
if {[info exists ::env(SYN_PARAMS)]} {
  foreach param $::env(SYN_PARAMS) {
    append param_args " -G $param"
  }
}
# Timing harnesses in syn/ wrap product modules and are read beside them
yosys read_slang -f $file_list {*}[glob -nocomplain syn/*_path.v] --top $top {*}$param_args \
  --keep-hierarchy {*}$black_box_args
yosys hierarchy -check -top $top

# ---- Generic synthesis -----------------------------------------------------------
# The hierarchy is kept because repeated lanes are then mapped once, which
# keeps the P = 64 units within the memory of one run. Carry chains become
# Kogge-Stone prefix trees, as in the stock flow, because ripple chains of the
# 50-bit accumulators exceed the clock period at the slow corner. Multipliers
# are Booth encoded with a carry-save tree, because the default array
# multiplier sums its partial products in a chain of adders, and the twiddle
# stages of the 256-point transforms missed the clock by up to 144 ps with it.
yosys synth -top $top -noabc -booth -extra-map +/choices/kogge-stone.v
yosys opt -purge

# ---- Technology mapping --------------------------------------------------------
yosys dfflibmap {*}$lib_args {*}$dont_use
yosys opt_clean

# A short ABC script (balancing, then delay-driven mapping) replaces the
# default one, whose SAT sweeping and choice computation ran for over
# 20 minutes on one search block. Its slacks are expected to be pessimistic.
yosys abc -script "+strash;dc2;&get,-n;&nf,-D,2500;&put" {*}$lib_args {*}$dont_use
yosys setundef -zero
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys splitnets
yosys opt_clean -purge

# Flip-flops take the names of their nets, so that timing reports name the
# registers at each end of a path. Other cells keep short generated names.
yosys autoname t:DFF*

# The black boxes are left out of the netlist, because OpenROAD needs a LEF
# master for every instance. Their pins stay untimed.
foreach module $black_boxes {
  yosys delete t:$module
}

# ---- Results ---------------------------------------------------------------------
yosys tee -o [file rootname $out].stat stat -top $top {*}$lib_args
yosys write_verilog -noexpr -nohex -nodec $out
