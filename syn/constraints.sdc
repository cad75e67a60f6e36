current_design tul_sched_top

# CLOCK
set clk_period 3200
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# PORT GROUPS
set fabric_in  [get_ports {s_axis_tvalid_i s_axis_tdata_i* s_axis_tkeep_i* s_axis_tlast_i s_axis_tuser_i*}]
set time_in    [get_ports {ptp_sec_i* ptp_nsec_i* ptp_frac_i*}]
set apb_in     [get_ports {psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i*}]
set mac_in     [get_ports {mac_link_rate_i* mac_verified_i}]
set ready_in   [get_ports tx_ready_i]
set reset_in   [get_ports rst_ni]

set fabric_out [get_ports s_axis_tready_o]
set apb_out    [get_ports {pready_o prdata_o* pslverr_o}]
set tx_out     [get_ports {tx_valid_o tx_data_o* tx_keep_o* tx_last_o tx_express_o tx_start_o \
                           tx_frame_cnt_o* tx_frag_cnt_o* tx_final_o}]
set irq_out    [get_ports irq_o]

# INPUT DELAYS
# Every partner sits on clk_i and launches from a flop. The maximum is its clock to output plus
# the route across the core, budgeted at 30% of the period. The minimum is the fastest clock to
# output of an ASAP7 flop at the fast corner with no route, so that hold is checked.
set input_max [expr {0.30 * $clk_period}]
set input_min 35

set_input_delay -clock clk_i -max $input_max [concat $fabric_in $time_in $mac_in $reset_in]
set_input_delay -clock clk_i -min $input_min [concat $fabric_in $time_in $mac_in $reset_in]

# The APB bridge decodes psel and steers the transfer fields in the same cycle, and the merge
# encoder derives tx_ready_i from its own FIFO level, so both arrive later than a flop output.
set_input_delay -clock clk_i -max [expr {0.50 * $clk_period}] [concat $apb_in $ready_in]
set_input_delay -clock clk_i -min $input_min [concat $apb_in $ready_in]

# OUTPUT DELAYS
# Every output is captured by a partner flop on clk_i. The maximum is its setup plus the route,
# budgeted at 30% of the period. The minimum is minus a hold time of 20 ps with no route.
set output_max [expr {0.30 * $clk_period}]
set output_min -20

set_output_delay -clock clk_i -max $output_max [concat $fabric_out $apb_out $tx_out $irq_out]
set_output_delay -clock clk_i -min $output_min [concat $fabric_out $apb_out $tx_out $irq_out]

# RESET
# rst_ni only clears the two synchronizer flops, whose first stage may go metastable on release
# by design, so its recovery and removal checks are not wanted.
set_false_path -from $reset_in
