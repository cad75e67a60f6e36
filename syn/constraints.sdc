# The same file constrains the whole block (make synth) and every part laid out as its own top
# (make pnr), so ports are found by name and a part without them skips them.
set raw_reset [expr {[current_design] in {tul_sched_top tul_reset_sync}}]

# CLOCK
set clk_period 3200
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# CLOCK UNCERTAINTY
# Setup takes 50 ps of cycle-to-cycle jitter from the clock source plus 100 ps for the skew of a
# clock tree that is still ideal. Hold compares launch and capture on the same edge, so it takes
# no jitter, only 30 ps of that skew and a 10 ps margin. From clock tree synthesis on, the layout
# flow drops the skew share of both (syn/propagated_clock.tcl).
set_clock_uncertainty -setup 150 [get_clocks clk_i]
set_clock_uncertainty -hold 40 [get_clocks clk_i]

# PORT GROUPS
set data_in {}
foreach port [all_inputs] {
  if {[get_name $port] ne "clk_i"} {
    lappend data_in $port
  }
}
set apb_in    [get_ports -quiet {psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i*}]
set ready_in  [get_ports -quiet tx_ready_i]
set reset_in  [get_ports rst_ni]
set data_out  [all_outputs]

# INPUT DELAYS
# Every partner sits on clk_i and launches from a flop. The maximum is its clock to output plus
# the route across the core, budgeted at 30% of the period. The minimum is the fastest clock to
# output of an ASAP7 flop at the fast corner with no route, so that hold is checked.
set input_max [expr {0.30 * $clk_period}]
set input_min 35

set_input_delay -clock clk_i -max $input_max $data_in
set_input_delay -clock clk_i -min $input_min $data_in

# The APB bridge decodes psel and steers the transfer fields in the same cycle, and the merge
# encoder derives tx_ready_i from its own FIFO level, so both arrive later than a flop output.
# A part that takes them straight from the block's ports gets the same budget.
set late_in [concat $apb_in $ready_in]
if {[llength $late_in] > 0} {
  set_input_delay -clock clk_i -max [expr {0.50 * $clk_period}] $late_in
  set_input_delay -clock clk_i -min $input_min $late_in
}

# OUTPUT DELAYS
# Every output is captured by a partner flop on clk_i. The maximum is its setup plus the route,
# budgeted at 30% of the period. The minimum is minus a hold time of 20 ps with no route.
# Between two parts the 30% budgets assume that each side keeps its logic near its flops, so a
# path that crosses parts through logic on both sides is timed whole only on the netlist of
# make synth.
set output_max [expr {0.30 * $clk_period}]
set output_min -20

set_output_delay -clock clk_i -max $output_max $data_out
set_output_delay -clock clk_i -min $output_min $data_out

# DRIVE AND LOAD
# Every input but the clock and the reset is driven by a small ASAP7 buffer, as a partner flop or
# its repeater would, so the input nets have a real slew. Every output drives 4 fF, a few partner
# inputs of about 0.5 fF plus the route to them.
set driven_in {}
foreach port $data_in {
  if {[get_name $port] ne "rst_ni"} {
    lappend driven_in $port
  }
}
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $driven_in
set_load 4 $data_out

# RESET
# The block's rst_ni only clears the two synchronizer flops, whose first stage may go metastable
# on release by design, so its recovery and removal checks are not wanted. The synchronizer
# output is a flop on clk_i. It is the rst_ni of every other part, timed like data, and every
# flop behind it is checked for recovery and removal after placement.
if {$raw_reset} {
  set_false_path -from $reset_in
}
