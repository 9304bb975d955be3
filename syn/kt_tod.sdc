# ============================================================================
# kt_tod.sdc : timing constraints for kt_tod_top
# ============================================================================

# ============================================================================
# Clocks
# ============================================================================
# 390.625 MHz, in the picoseconds of the ASAP7 libraries. The register clock
# may run at any rate up to that of the time clock, so it is timed at the same
# period.
set clk_period 2560
create_clock -name clk_i  -period $clk_period [get_ports clk_i]
create_clock -name pclk_i -period $clk_period [get_ports pclk_i]

# ============================================================================
# Port delays
# ============================================================================
# The consumers of the time, the pad logic of the 1PPS pins and the APB master
# sit on the same die, each in the clock domain of its ports. Each neighbour is
# given 40% of the period for its own register, logic and wiring, and its
# fastest path is taken as 5% of the period, which is the margin that hold
# repair must keep at the ports.
set input_max   [expr {0.40 * $clk_period}]
set input_min   [expr {0.05 * $clk_period}]
set output_max  [expr {0.40 * $clk_period}]
set output_min  [expr {0.05 * $clk_period}]

set time_outputs [get_ports {tod_o* time_o* pps_o}]
set apb_inputs   [get_ports {apb_psel_i apb_penable_i apb_pwrite_i apb_paddr_i* apb_pwdata_i*
                             apb_pstrb_i* apb_pprot_i*}]
set apb_outputs  [get_ports {apb_prdata_o* apb_pready_o apb_pslverr_o irq_o}]

# pps_i has no clock of its own. It is given the delays of a clk_i input so
# that the wire to the synchronizer's first flop stays short, and that flop
# resolves whatever it samples.
set_input_delay  -clock clk_i  -max $input_max  [get_ports pps_i]
set_input_delay  -clock clk_i  -min $input_min  [get_ports pps_i]
set_output_delay -clock clk_i  -max $output_max $time_outputs
set_output_delay -clock clk_i  -min $output_min $time_outputs

set_input_delay  -clock pclk_i -max $input_max  $apb_inputs
set_input_delay  -clock pclk_i -min $input_min  $apb_inputs
set_output_delay -clock pclk_i -max $output_max $apb_outputs
set_output_delay -clock pclk_i -min $output_min $apb_outputs

# ============================================================================
# Resets
# ============================================================================
# The integrator asserts and releases each reset from a register on its own
# clock, so it arrives like the output of such a register: within 10% of the
# period for its clock-to-output delay and the wire to the block, and no sooner
# than 5%. The rest of the period belongs to the reset buffer tree that layout
# builds.
set reset_max [expr {0.10 * $clk_period}]
set reset_min [expr {0.05 * $clk_period}]

set_input_delay -clock clk_i  -max $reset_max [get_ports rst_ni]
set_input_delay -clock clk_i  -min $reset_min [get_ports rst_ni]
set_input_delay -clock pclk_i -max $reset_max [get_ports prst_ni]
set_input_delay -clock pclk_i -min $reset_min [get_ports prst_ni]

# Each reset port reaches its asynchronous reset pins through one net that has
# no buffer tree before placement, so its recovery and removal arcs are cut
# here and only its paths to data pins are timed. The layout must take this
# exception back at the start of clock tree synthesis, with the same -from and
# -to, once the nets are buffered.
set_false_path -from [get_ports {rst_ni prst_ni}] -to [all_registers -async_pins]

# ============================================================================
# Clock crossings
# ============================================================================
# The two clocks have no fixed phase to each other. They are declared
# asynchronous with -allow_paths so that the paths between them stay timed
# against the bounds below instead of being dropped.
set_clock_groups -name tod_async -asynchronous -allow_paths \
  -group [get_clocks clk_i] -group [get_clocks pclk_i]

# Every path between the clocks ends at a synchronizer's first flop or at a
# state mirror's copy register, which samples the bundle only after its
# request has passed two synchronizer flops. A setup check against edges of an
# unrelated clock means nothing, so each crossing is bounded to one period of
# data path, without clock latency, which keeps the mirror bundle well ahead of
# its request. Hold between the clocks is not checked, for the same reason.
foreach {from_clock to_clock} {clk_i pclk_i pclk_i clk_i} {
  set_max_delay -ignore_clock_latency -from [get_clocks $from_clock] \
    -to [get_clocks $to_clock] $clk_period
  set_false_path -hold -from [get_clocks $from_clock] -to [get_clocks $to_clock]
}
