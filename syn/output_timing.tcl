proc env_list {name} {
  if {![info exists ::env($name)] || [string trim $::env($name)] eq ""} {
    puts stderr "output timing: $name is not set"
    exit 1
  }
  return $::env($name)
}

set netlist [env_list OUTPUT_TIMING_NETLIST]
set top [env_list OUTPUT_TIMING_TOP]
set sdc [env_list OUTPUT_TIMING_SDC]
set report [env_list OUTPUT_TIMING_REPORT]
set corners {WC BC}
set libraries(WC) [env_list OUTPUT_TIMING_WC_LIBS]
set libraries(BC) [env_list OUTPUT_TIMING_BC_LIBS]

# design at both corners
define_corners {*}$corners
foreach corner $corners {
  foreach library $libraries($corner) {
    read_liberty -corner $corner $library
  }
}
read_verilog $netlist
link_design $top
read_sdc $sdc

# every output bit once
set outputs {}
foreach port [all_outputs] {
  lappend outputs [get_full_name $port]
}
set outputs [lsort -unique $outputs]

# An output that no path reaches is constant when only tie cells lie behind
# it. The walk takes every arc, because the timer stops at a tie's constant.
proc output_source {name} {
  set sources {}
  set ties 0
  foreach pin [get_fanin -to [get_ports $name] -flat -trace_arcs all] {
    if {[get_property $pin is_port]} {
      if {[get_full_name $pin] ne $name} {
        lappend sources port
      }
    } elseif {[get_property $pin is_register_clock]} {
      lappend sources register
    } elseif {[string match TIE* [get_property [get_property $pin instance] ref_name]]} {
      incr ties
    }
  }
  if {$ties && ![llength $sources]} {
    return constant
  }
  return "open [join [lsort -unique $sources] ,]"
}

set handle [open $report w]
puts $handle "netlist $netlist"
puts $handle "sdc $sdc"
puts $handle "outputs [llength $outputs]"

# worst path to each output, per corner and check
foreach corner $corners {
  foreach {check delay} {setup max hold min} {
    set timed {}
    set ends [find_timing_paths -to [all_outputs] -path_delay $delay -corner $corner \
      -group_path_count [expr {[llength $outputs] + 1}] -endpoint_path_count 1 -unique_paths_to_endpoint]
    foreach end $ends {
      set pin [get_property $end endpoint]
      set name [get_full_name $pin]
      if {[dict exists $timed $name]} {
        continue
      }
      dict set timed $name 1
      set slack [format %.1f [get_property $end slack]]
      set start [get_full_name [get_property $end startpoint]]
      puts $handle "path $corner $check $name $slack $start"
    }
    foreach name $outputs {
      if {![dict exists $timed $name]} {
        puts $handle "untimed $corner $check $name [output_source $name]"
      }
    }
  }
}

# the latest and earliest paths in full, to read beside the table
foreach corner $corners {
  foreach delay {min max} {
    puts $handle "report $corner $delay"
    close $handle
    report_checks -to [all_outputs] -path_delay $delay -corner $corner -group_path_count 20 \
      -endpoint_path_count 1 -fields {fanout cap slew} -digits 1 >> $report
    set handle [open $report a]
  }
}
puts $handle "end"
close $handle
