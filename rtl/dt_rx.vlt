// ============================================================================
// dt_rx.vlt : Verilator lint waivers, each with its reason
// ============================================================================
`verilator_config

// Every unit takes the four frame parameters so that the top can pass them
// uniformly, and the shared include declares widths that a unit may not use.
lint_off -rule UNUSEDPARAM -file "rtl/*"

// The synchronizer's last stage is the reset of the units it serves, which is
// its purpose, so it is flopped on the reset it releases.
lint_off -rule SYNCASYNCNET -file "rtl/common/dt_rst_sync.v"
