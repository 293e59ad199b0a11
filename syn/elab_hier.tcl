# ============================================================================
# elab_hier.tcl : per-module structural checks without flattening
# ============================================================================
yosys hierarchy -check -top dt_rx
yosys proc
yosys opt_clean

# Latches
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr

# Undriven and multiply driven nets within each module
yosys check -assert
