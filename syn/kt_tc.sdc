# ============================================================================
# kt_tc.sdc : timing constraints for kt_tc_top
# ============================================================================

# ============================================================================
# Clock
# ============================================================================
# 390.625 MHz, in the picoseconds of the ASAP7 libraries
set clk_period 2560
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# ============================================================================
# Port delays
# ============================================================================
# The MAC, the fabric, the time counter and the APB master sit on the same die
# in this clock domain. Each neighbour is given 40% of the period for its own
# register, logic and wiring, and its fastest path is taken as 5% of the period,
# which is the margin that hold repair must keep at the ports.
set input_max   [expr {0.40 * $clk_period}]
set input_min   [expr {0.05 * $clk_period}]
set output_max  [expr {0.40 * $clk_period}]
set output_min  [expr {0.05 * $clk_period}]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]

set_input_delay  -clock clk_i -max $input_max  $data_inputs
set_input_delay  -clock clk_i -min $input_min  $data_inputs
set_output_delay -clock clk_i -max $output_max [all_outputs]
set_output_delay -clock clk_i -min $output_min [all_outputs]

# ============================================================================
# Reset
# ============================================================================
# The integrator asserts and releases rst_ni from a register on clk_i, so it
# arrives like the output of such a register: within 10% of the period for its
# clock-to-output delay and the wire to the block, and no sooner than 5%. The
# rest of the period belongs to the reset buffer tree that layout builds.
set reset_max [expr {0.10 * $clk_period}]
set reset_min [expr {0.05 * $clk_period}]

set_input_delay -clock clk_i -max $reset_max [get_ports rst_ni]
set_input_delay -clock clk_i -min $reset_min [get_ports rst_ni]

# rst_ni reaches every asynchronous reset pin through one net that has no
# buffer tree before placement, so its recovery and removal arcs are cut here
# and only its paths to data pins are timed. The placement stage of the layout
# buffers the net, and syn/pnr_reset.tcl removes this exception at the start
# of clock tree synthesis (unset_path_exceptions with the same -from and -to),
# so recovery, removal and the clear-to-output paths are timed from there on.
set_false_path -from [get_ports rst_ni] -to [all_registers -async_pins]
