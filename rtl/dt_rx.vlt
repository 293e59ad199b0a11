// ============================================================================
// dt_rx.vlt : Verilator lint waivers, each with its reason
// ============================================================================
`verilator_config

// Every unit takes the four frame parameters so that the top can pass them
// uniformly, and the shared include declares widths that a unit may not use.
lint_off -rule UNUSEDPARAM -file "rtl/*"

// The hard reset's synchronizer is a shift register whose last stage is the
// reset of the units it serves, which is its purpose. pready also takes that
// stage, so that no transfer completes while the register file is in reset.
lint_off -rule SYNCASYNCNET -file "rtl/common/dt_rst_sync.v" -match "*'dt_rx.u_rst_sync.sync_q'*"

// The datapath synchronizer is the same shift register, and dt_ctl also reads
// its output as data (STATUS.DP_RESET, the sequencer and the monitors). It is
// released on a clock edge. Its assertion by the soft reset reaches those
// registers through the synchronizer's clear, a path that no timing run
// checks, and a reader that sees it one clock late clears on the next clock.
lint_off -rule SYNCASYNCNET -file "rtl/common/dt_rst_sync.v" -match "*'dt_rx.u_dp_rst_sync.sync_q'*"
