# ============================================================================
# kt_pts.sdc : timing constraints for kt_pts_top
# ============================================================================

# ============================================================================
# Clocks
# ============================================================================
# 390.625 MHz, in the picoseconds of the ASAP7 libraries. The register clock
# may run at any rate up to that of the channels, so it is timed at the same
# period.
set clk_period 2560
create_clock -name tx_clk_i -period $clk_period [get_ports tx_clk_i]
create_clock -name rx_clk_i -period $clk_period [get_ports rx_clk_i]
create_clock -name pclk_i   -period $clk_period [get_ports pclk_i]

# ============================================================================
# Port delays
# ============================================================================
# The PCS, the time counter and the APB master sit on the same die, each in
# the clock domain of its ports. Each neighbour is given 40% of the period for
# its own register, logic and wiring, and its fastest path is taken as 5% of
# the period, which is the margin that hold repair must keep at the ports.
set input_max   [expr {0.40 * $clk_period}]
set input_min   [expr {0.05 * $clk_period}]
set output_max  [expr {0.40 * $clk_period}]
set output_min  [expr {0.05 * $clk_period}]

set tx_inputs   [get_ports {tx_time_i* tx_tap_*}]
set tx_outputs  [get_ports {tx_stamp_*}]
set rx_inputs   [get_ports {rx_time_i* rx_tap_*}]
set rx_outputs  [get_ports {rx_stamp_*}]
set apb_inputs  [get_ports {apb_psel_i apb_penable_i apb_pwrite_i apb_paddr_i* apb_pwdata_i*
                            apb_pstrb_i* apb_pprot_i*}]
set apb_outputs [get_ports {apb_prdata_o* apb_pready_o apb_pslverr_o irq_o}]

set_input_delay  -clock tx_clk_i -max $input_max  $tx_inputs
set_input_delay  -clock tx_clk_i -min $input_min  $tx_inputs
set_output_delay -clock tx_clk_i -max $output_max $tx_outputs
set_output_delay -clock tx_clk_i -min $output_min $tx_outputs

set_input_delay  -clock rx_clk_i -max $input_max  $rx_inputs
set_input_delay  -clock rx_clk_i -min $input_min  $rx_inputs
set_output_delay -clock rx_clk_i -max $output_max $rx_outputs
set_output_delay -clock rx_clk_i -min $output_min $rx_outputs

set_input_delay  -clock pclk_i   -max $input_max  $apb_inputs
set_input_delay  -clock pclk_i   -min $input_min  $apb_inputs
set_output_delay -clock pclk_i   -max $output_max $apb_outputs
set_output_delay -clock pclk_i   -min $output_min $apb_outputs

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

set_input_delay -clock tx_clk_i -max $reset_max [get_ports tx_rst_ni]
set_input_delay -clock tx_clk_i -min $reset_min [get_ports tx_rst_ni]
set_input_delay -clock rx_clk_i -max $reset_max [get_ports rx_rst_ni]
set_input_delay -clock rx_clk_i -min $reset_min [get_ports rx_rst_ni]
set_input_delay -clock pclk_i   -max $reset_max [get_ports prst_ni]
set_input_delay -clock pclk_i   -min $reset_min [get_ports prst_ni]

# Each reset port reaches its asynchronous reset pins through one net that has
# no buffer tree before placement, so its recovery and removal arcs are cut
# here and only its paths to data pins are timed. The layout must take this
# exception back at the start of clock tree synthesis, with the same -from and
# -to, once the nets are buffered.
set_false_path -from [get_ports {tx_rst_ni rx_rst_ni prst_ni}] -to [all_registers -async_pins]

# ============================================================================
# Clock crossings
# ============================================================================
# The three clocks have no fixed phase to each other. They are declared
# asynchronous with -allow_paths so that the paths between them stay timed
# against the bounds below instead of being dropped.
set_clock_groups -name pts_async -asynchronous -allow_paths \
  -group [get_clocks tx_clk_i] -group [get_clocks rx_clk_i] -group [get_clocks pclk_i]

# Every path between two clocks ends at a synchronizer's first flop or at a
# state mirror's copy register, which samples the bundle only after its
# request has passed two synchronizer flops, so the bundle has had at least
# two destination periods to settle. A setup check against edges of unrelated
# clocks means nothing, so each crossing is bounded instead to one period of
# data path, without clock latency. This keeps the mirror bundle well ahead of
# its request and the synchronizers out of long wires.
#
# Hold between two of these clocks is not checked, for the same reason. The
# mirror holds its bundle until the copy is acknowledged, and a synchronizer
# flop resolves whatever it samples.
set crossing_clocks {tx_clk_i rx_clk_i pclk_i}
foreach from_clock $crossing_clocks {
  foreach to_clock $crossing_clocks {
    if {$from_clock ne $to_clock} {
      set_max_delay -ignore_clock_latency -from [get_clocks $from_clock] \
        -to [get_clocks $to_clock] $clk_period
      set_false_path -hold -from [get_clocks $from_clock] -to [get_clocks $to_clock]
    }
  }
}

# ============================================================================
# Peer resets
# ============================================================================
# Both ends of every state mirror, and the channel reset levels of the
# register file, take the reset of another domain into a kt_cdc_reset_sync
# on their own clock. That reset is released at any point of the local
# period, so removal at these flops is not checked. A release too close to an
# edge can only leave the first flop metastable, while the second flop is
# still cleared and keeps the synchronized reset low for one more edge.
#
# The path is still bounded to one period, as for the other crossings, so
# that the far end sees an assertion within a period and a release within a
# period less its recovery time. The mirror's reset behaviour counts its
# edges from there. Both exceptions name only the endpoints, so the layout's
# removal of the reset port cut, which names -from and -to, leaves them in
# place.
set peer_reset_pins [get_pins {u_*_mirror.u_*_peer_rst.u_sync.*/RESET*
                               u_*_reset_level.u_sync.*/RESET*}]
set_max_delay -ignore_clock_latency -to $peer_reset_pins $clk_period
set_false_path -hold -to $peer_reset_pins
