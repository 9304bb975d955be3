# ============================================================================
# synth.tcl : gatesyn synthesis at the slow corner
# ============================================================================
lassign $argv top sdc out_dir

# ============================================================================
# Libraries and design
# ============================================================================
read_liberty {*}$::env(SYNTH_LIBS)
set_dont_use $::env(SYNTH_DONT_USE)

read_rtl -top $top -include $::env(SYNTH_INCLUDE) -define SYNTHESIS {*}$::env(SYNTH_SOURCES)

# Both must be set before the constraints link the design. Without
# same_polarity a register may be built as its complement, which the
# equivalence check cannot match.
set_reset_inputs {*}$::env(SYNTH_RESETS)
set_design_rules -same_polarity

read_sdc $sdc

# ============================================================================
# Build
# ============================================================================
set_thread_count 2

# gatesyn spends on area whatever time its estimate of the layout leaves. The
# slack with ideal clocks, which the summary also reports, ran up to 4% of the
# period behind that estimate on long carry chains, so the build aims at 95%
# of the period and both figures keep a margin.
set_layout_estimate -figures {aim 0.95}

# The inner stages guide the equivalence checker and leave the netlist as it
# would be without them.
synthesize -stages $out_dir/stages
write_netlist $out_dir/$top.v

# ============================================================================
# Reports
# ============================================================================
report_results
report_estimate
report_checks -path_count 10
report_cell_usage

# worst_slack gives 1e30 when no path is timed, which means the clock or the
# port delays did not apply.
set setup_slack [worst_slack -max]
if {$setup_slack > 1e29} {
  puts "ERROR: no path is timed against the constraints"
  exit 1
}

set summary [open $out_dir/summary.txt w]
puts $summary [format "ideal_clock_setup_slack_ps %.1f" $setup_slack]
puts $summary [format "cells %d" [llength [get_cells *]]]
close $summary
