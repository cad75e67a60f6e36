# Sourced by the flow before clock tree synthesis and before global routing.
source [file join [file dirname [info script]] propagated_clock.tcl]

# A part's inputs are timed from the ideal clock edge while its flops see the latency of the built
# tree, so an input that goes straight into a flop needs a chain of hold buffers. The flow's
# repairs stop at 20% more cells, too few for a part with many such inputs, so they may double it.
if {[info commands orfs_repair_timing_helper] eq ""} {
  rename repair_timing_helper orfs_repair_timing_helper
  proc repair_timing_helper {args} {
    orfs_repair_timing_helper {*}$args -max_buffer_percent 100
  }
}
