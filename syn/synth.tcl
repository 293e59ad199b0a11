# ============================================================================
# synth.tcl : Yosys synthesis of one module for ASAP7
# ============================================================================
# Environment: SYN_TOP (module), SYN_P (lanes), SYN_OUT (netlist), SYN_LIBS
# (liberty files, space separated)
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
# The RAM wrappers become PDK macros, so they stay black boxes here
yosys read_slang -f rtl/dt_rx.f --top $top -G P=$lanes \
  --keep-hierarchy --blackboxed-module dt_ram_1p --blackboxed-module dt_ram_1r1w
yosys hierarchy -check -top $top

# ---- Generic synthesis -----------------------------------------------------------
# The hierarchy is kept because repeated lanes are then mapped once, which
# keeps the P = 64 units within the memory of one run.
yosys synth -top $top -noabc
yosys opt -purge

# ---- Technology mapping --------------------------------------------------------
yosys dfflibmap {*}$lib_args {*}$dont_use
yosys opt_clean
yosys abc -D 2500 {*}$lib_args {*}$dont_use
yosys setundef -zero
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys splitnets
yosys opt_clean -purge
yosys tee -o [file rootname $out].stat stat -top $top {*}$lib_args
yosys write_verilog -noexpr -nohex -nodec $out
