# Sign-off figures of the routed block, read from the extracted design at the
# end of the flow. Each figure is one "SIGNOFF name value" line in
# 6_signoff.rpt, and the worst paths follow it.
set signoff_file [open $::env(REPORTS_DIR)/6_signoff.rpt w]

proc signoff_figure {channel name value} {
  puts $channel "SIGNOFF $name $value"
  puts "SIGNOFF $name $value"
}

# ROUTING
# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
signoff_figure $signoff_file unrouted_nets $unrouted
signoff_figure $signoff_file design_is_routed [design_is_routed]

# The detailed router's last report, and a check of the final layout, fill
# cells included
proc count_violations {report} {
  set count 0
  set channel [open $report r]
  foreach line [split [read $channel] \n] {
    if {[string match "violation type:*" [string trim $line]]} {
      incr count
    }
  }
  close $channel
  return $count
}

set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_report]} {
  signoff_figure $signoff_file route_drc_violations [count_violations $drc_report]
} else {
  signoff_figure $signoff_file route_drc_violations missing
}

set final_drc_report $::env(REPORTS_DIR)/6_drc.rpt
drt::check_drc -output_file $final_drc_report
signoff_figure $signoff_file final_drc_violations [count_violations $final_drc_report]

# TIMING
# Setup and hold at each corner, on the extracted wires and the propagated
# clock tree.
foreach corner $::env(CORNERS) {
  foreach {check side} {setup -max hold -min} {
    set slack [worst_slack $side -corner $corner]
    signoff_figure $signoff_file ${check}_slack_$corner [format %.1f $slack]
  }
}

# Cells of the netlist, without fillers, taps and other physical-only cells
set physical_only [find_physical_only_masters]
set cells 0
set area 0.0
set dbu [[ord::get_db_block] getDbUnitsPerMicron]
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_only [$master getName]] < 0} {
    incr cells
    set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  }
}
signoff_figure $signoff_file cells $cells
signoff_figure $signoff_file cell_area_um2 [format %.1f $area]
close $signoff_file

sta::redirect_file_append_begin $::env(REPORTS_DIR)/6_signoff.rpt
foreach corner $::env(CORNERS) {
  foreach clock [all_clocks] {
    foreach delay {max min} {
      sta::report_line "\nWorst $delay path to [get_name $clock] at $corner"
      report_checks -path_delay $delay -corner $corner -to $clock -format full -digits 1
    }
  }
}
sta::redirect_file_end
