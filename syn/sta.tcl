# Post-synthesis timing at the slow corner, data pins only
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Resets are not buffered before placement, so recovery and removal checks
# wait for the routed layout.
set sta_recovery_removal_checks_enabled 0

# STA_BUFFER=1 buffers the nets that break the library's fanout, slew and
# capacitance limits before timing, as placement would, and leaves every
# synthesized cell as it is (dont_touch), so the figures show what fanout costs
# and no sizing for timing. Without it the netlist is timed as synthesized.
set report_name syn_sta.rpt
set method "as synthesized"
if {[info exists ::env(STA_BUFFER)] && $::env(STA_BUFFER)} {
  set_dont_touch [get_cells *]
  repair_design -pre_placement
  set report_name syn_sta_buffered.rpt
  set method "buffered with repair_design -pre_placement, no cell resized"
}

set out [open $::env(REPORTS_DIR)/$report_name w]
puts $out "$::env(DESIGN_NAME): [llength [get_cells *]] cells, $method,\
  worst setup slack [format %.1f [sta::worst_slack -max]] ps,\
  total negative slack [format %.1f [sta::total_negative_slack -max]] ps"
proc report_paths {out title args} {
  puts $out "\n$title\nslack depth startpoint endpoint"
  foreach path_end [find_timing_paths -path_delay max -sort_by_slack {*}$args] {
    set pins [[$path_end path] pins]
    set depth -1
    foreach pin $pins {
      if {[get_property $pin direction] eq "output"} {
        incr depth
      }
    }
    puts $out [format "%8.1f %3d %s %s" [expr {[$path_end slack] * 1e12}] $depth \
                 [get_full_name [[[$path_end path] start_path] pin]] [get_full_name [$path_end pin]]]
  }
}

report_paths $out "worst endpoints" -group_path_count 40 -endpoint_path_count 1
# The ports fall in the path groups that syn/constraint.sdc names, so the
# groups select them. Selecting them by pin lists instead ran for 45 minutes
# without finishing on a unit of 435,000 cells.
report_paths $out "worst register to register" -group_path_count 40 -endpoint_path_count 1 \
  -path_group clk
report_paths $out "worst from inputs" -group_path_count 20 -endpoint_path_count 1 \
  -path_group inputs
report_paths $out "worst to outputs" -group_path_count 20 -endpoint_path_count 1 \
  -path_group outputs
close $out
report_checks -path_delay max -group_path_count 3 -fields {fanout}
report_checks -path_delay max -group_path_count 3 -fields {fanout} -path_group clk
