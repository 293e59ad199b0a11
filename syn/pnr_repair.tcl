# ============================================================================
# pnr_repair.tcl : buffer limit of the flow's timing repair
# ============================================================================
# Sourced before clock-tree synthesis and global routing. An input port that
# feeds a register directly meets the 50 ps minimum input delay behind up to
# 200 ps of clock insertion delay at WC, so a module whose inputs are all
# registered needs several hold buffers per input bit. The flow stops at a
# repair of 20% of its instances, which a wide registered input exceeds, so
# the limit is raised to the most that repair_timing allows.
if {[info commands flow_repair_timing_helper] eq ""} {
  rename repair_timing_helper flow_repair_timing_helper
  proc repair_timing_helper {args} {
    flow_repair_timing_helper {*}$args -max_buffer_percent 100
  }
}
