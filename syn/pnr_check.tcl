# Release checks of a routed unit: routing, router DRC and timing at both corners
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set unit $::env(DESIGN_NAME)
set out_dir [file dirname [file dirname [file dirname [file dirname $::env(RESULTS_DIR)]]]]
set block [ord::get_db_block]

# Nets that connect two or more pins and carry no wire
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}

# The detailed router writes one entry per violation left after its last iteration
set violations 0
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
if { [file exists $drc_report] } {
  set report [open $drc_report]
  foreach line [split [read $report] "\n"] {
    if { [string match "violation type:*" [string trim $line]] } {
      incr violations
    }
  }
  close $report
}

set cells 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { ![$master isFiller] && ![string match TAPCELL* [$master getName]] } {
    incr cells
  }
}

set tsv [open $out_dir/pnr.tsv w]
puts $tsv "unit\tcheck\tvalue"
puts $tsv "$unit\tcells without fill and taps\t$cells"
puts $tsv "$unit\tsignal nets\t$nets"
puts $tsv "$unit\tunrouted nets\t$unrouted"
puts $tsv "$unit\trouter DRC violations\t$violations"

set text [open $out_dir/pnr_timing.txt w]
set failed [expr { $unrouted > 0 || $violations > 0 || ![file exists $drc_report] }]
foreach check { {setup max WC} {hold min WC} {setup max BC} {hold min BC} } {
  lassign $check name delay corner
  set paths [find_timing_paths -path_delay $delay -scenes $corner \
    -group_path_count 10000000 -endpoint_path_count 1]
  set failing 0
  foreach path $paths {
    if { [$path slack] < 0 } {
      incr failing
    }
  }
  set worst [expr { [llength $paths] > 0 ? [[lindex $paths 0] slack] * 1e12 : 0 }]
  puts $tsv [format "%s\t%s slack at %s (ps)\t%.0f" $unit $name $corner $worst]
  puts $tsv [format "%s\t%s failing endpoints at %s\t%d" $unit $name $corner $failing]
  if { $failing > 0 } {
    set failed 1
  }
  sta::redirect_string_begin
  report_checks -path_delay $delay -scenes $corner -format full_clock_expanded \
    -fields {fanout cap slew} -digits 1
  puts $text "$name at $corner, [llength $paths] endpoints, $failing failing"
  puts $text [sta::redirect_string_end]
}

# Worst paths from the resets, which are timed like every other input
foreach reset {rst_n por_n} {
  if { [llength [get_ports -quiet $reset]] == 0 } {
    continue
  }
  foreach check { {setup max WC} {hold min BC} } {
    lassign $check name delay corner
    set paths [find_timing_paths -from [get_ports $reset] -path_delay $delay -scenes $corner \
      -group_path_count 1 -endpoint_path_count 1]
    if { [llength $paths] > 0 } {
      puts $tsv [format "%s\t%s slack from %s at %s (ps)\t%.0f" $unit $name $reset $corner \
        [expr { [[lindex $paths 0] slack] * 1e12 }]]
    }
  }
}
close $tsv
close $text

if { $failed } {
  puts "pnr_check: $unit fails, see $out_dir/pnr.tsv"
  exit 1
}
