# Worst setup path per unit of the synthesized netlist, slow corner, ideal clocks
if { ![info exists ::timing_loaded] } {
  source $::env(SCRIPTS_DIR)/load.tcl
  load_design 1_synth.odb 1_synth.sdc
  set out_dir [file dirname [file dirname [file dirname [file dirname $::env(RESULTS_DIR)]]]]
}

set units {u_host u_ctx u_sq u_tx u_link u_rx u_tpt u_place u_reseq u_rel u_cq}

proc unit_of { name } {
  set first [lindex [split $name /] 0]
  if { [lsearch -exact $::units $first] >= 0 } {
    return $first
  }
  return top
}

proc pin_or_port { name } {
  if { [string first / $name] >= 0 } {
    return [get_pins $name]
  }
  return [get_ports $name]
}

# Paths come sorted by slack, so the first path seen for a unit is its worst. The path objects
# give seconds.
set worst [dict create]
set failing [dict create]
foreach path [find_timing_paths -path_delay max -group_path_count 10000000 -endpoint_path_count 1] {
  set end [get_full_name [$path pin]]
  set start [get_full_name [[[$path path] start_path] pin]]
  set unit [unit_of $end]
  if { $unit == "top" } {
    set unit [unit_of $start]
  }
  set slack [expr { [$path slack] * 1e12 }]
  if { $slack < 0 } {
    dict incr failing $unit
  }
  if { ![dict exists $worst $unit] } {
    dict set worst $unit [list $start $end [expr { [$path data_arrival_time] * 1e12 }] $slack]
  }
}

set tsv [open $out_dir/paths.tsv w]
puts $tsv "unit\tstart\tend\tarrival_ps\tslack_ps\tfailing_endpoints"
set text [open $out_dir/timing.txt w]
foreach unit [concat $units top] {
  if { ![dict exists $worst $unit] } {
    continue
  }
  lassign [dict get $worst $unit] start end arrival slack
  set count 0
  if { [dict exists $failing $unit] } {
    set count [dict get $failing $unit]
  }
  puts $tsv [format "%s\t%s\t%s\t%.0f\t%.0f\t%d" $unit $start $end $arrival $slack $count]
  puts $text "== $unit"
  sta::redirect_string_begin
  report_checks -path_delay max -through [pin_or_port $start] -to [pin_or_port $end] \
    -format full_clock_expanded -fields {fanout cap slew} -digits 1
  puts $text [sta::redirect_string_end]
}
close $tsv
close $text
