# ============================================================================
# elab.tcl : structural checks after elaboration
# ============================================================================
yosys hierarchy -check -top dt_rx
yosys proc
yosys opt_clean

# Latches
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr

# Undriven and multiply driven nets, combinational loops
yosys flatten
yosys check -assert
yosys stat -top dt_rx
