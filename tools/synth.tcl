# Synthesis at the slow corner

set defines {}
set parameters {}
set kept {}
set write_stages 0
set words {}
foreach word $argv {
  if {[string match "-D*" $word]} {
    lappend defines [string range $word 2 end]
  } elseif {[string match "-P*" $word]} {
    lappend parameters [string range $word 2 end]
  } elseif {[string match "-K*" $word]} {
    lappend kept [string range $word 2 end]
  } elseif {$word eq "-stages"} {
    set write_stages 1
  } else {
    lappend words $word
  }
}
if {[llength $words] < 4} {
  puts stderr "usage: gatesyn synth.tcl \[-DNAME..\] \[-PNAME=VALUE..\] \[-KMODULE..\] \[-stages\] TOP FILE_LIST SDC OUT_DIR UNIT.."
  exit 2
}
lassign $words top file_list sdc out_dir
set units [lrange $words 4 end]
file mkdir $out_dir

# Read the ASAP7 RVT cells and the fakeram macros at the slow corner
set lib_dir $env(FLOW_HOME)/platforms/asap7/lib/NLDM
set cell_libs {}
foreach group {AO INVBUF OA SIMPLE} {
  lappend cell_libs {*}[glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib.gz]
}
lappend cell_libs {*}[glob $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib]
set macro_libs [lsort [glob $lib_dir/fakeram7_*.lib]]
puts "synth: reading [llength $cell_libs] cell and [llength $macro_libs] macro libraries"
read_liberty {*}$cell_libs {*}$macro_libs

# Bar the cells that the platform bars
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Read the design
set sources {}
proc read_list {path sources_name} {
  upvar $sources_name sources
  set channel [open $path]
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    if {[lindex $line 0] eq "-f"} {
      read_list [lindex $line 1] sources
    } else {
      lappend sources $line
    }
  }
  close $channel
}
read_list $file_list sources
puts "synth: reading [llength $sources] sources for $top with defines {$defines} and parameters {$parameters}"
set define_options {}
foreach define $defines {
  lappend define_options -define $define
}
foreach parameter $parameters {
  lappend define_options -parameter $parameter
}
read_rtl -top $top -ignore_assertions {*}$define_options {*}$sources

# Allow the reorder buffer's tag arrays as registers. They are compared in
# full every cycle, so they cannot be RAMs, and they hold 12,288 bits each.
set_memory_limit 16384

# Keep registers as written, so that equivalence needs no inverted pairs
set_design_rules -same_polarity

# Optimise across the module borders, then group the cells back into their
# modules, so that each unit's cells can be counted
set_keep_hierarchy -all -across

# Keep the modules given with -K whole, with the ports of the text, so that
# each can be laid out alone
if {[llength $kept] > 0} {
  set_keep_hierarchy -in_place {*}$kept
}

# Take the thread count from SYNTH_THREADS where it is set
set threads 8
if {[info exists env(SYNTH_THREADS)]} {
  set threads $env(SYNTH_THREADS)
}
set_thread_count $threads
link_design $top
read_sdc $sdc

# Keep the inner stages for the equivalence checker where asked
puts "synth: synthesizing"
set stage_options {}
if {$write_stages} {
  file delete -force $out_dir/stages
  lappend stage_options -stages $out_dir/stages
}
synthesize -effort medium {*}$stage_options

# Write the netlist and the whole-design reports
write_netlist $out_dir/$top.v
report_results > $out_dir/results.rpt
report_cell_usage -flat > $out_dir/cells.rpt
report_checks -path_count 50 > $out_dir/timing.rpt
report_checks -path_count 100000 -format end > $out_dir/endpoints.rpt
report_wns -max > $out_dir/wns.rpt
report_tns -max > $out_dir/tns.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt

# List every path from an input port to an output port, one line for each pair. The
# first report gives each output's worst input; each output is then asked again
# without the inputs found so far, until no path is left.
proc port_pairs {path} {
  set pairs {}
  set channel [open $path]
  foreach line [split [read $channel] "\n"] {
    if {[regexp {^Endpoint (\S+), slack \S+, from (\S+)$} $line -> end start]} {
      lappend pairs [list $end $start]
    }
  }
  close $channel
  return $pairs
}
set scratch $out_dir/port_paths.tmp
set report [open $out_dir/port_paths.rpt w]
set pair_count 0
report_checks -from [all_inputs -no_clocks] -to [all_outputs] -path_count 100000 -format end > $scratch
foreach pair [port_pairs $scratch] {
  set output_port {}
  foreach port [all_outputs] {
    if {[get_full_name $port] eq [lindex $pair 0]} {
      set output_port $port
    }
  }
  set starts [all_inputs -no_clocks]
  while {[llength $starts] > 0} {
    report_checks -from $starts -to $output_port -format end > $scratch
    set found [port_pairs $scratch]
    if {[llength $found] == 0} {
      break
    }
    set channel [open $scratch]
    puts -nonewline $report [read $channel]
    close $channel
    incr pair_count [llength $found]
    set kept {}
    foreach port $starts {
      if {[get_full_name $port] ne [lindex [lindex $found 0] 1]} {
        lappend kept $port
      }
    }
    set starts $kept
  }
}
# Close the list with its count, so that a list cut short is found
puts $report "pairs $pair_count"
close $report
file delete $scratch
puts "synth: $pair_count pairs of input and output ports with a path between them"

# Write one summary and one path report per unit
set summary [open $out_dir/units.rpt w]
puts $summary [format "%-12s %10s %10s %8s" unit cells registers macros]
set all_cells [get_cells *]
foreach cell [all_registers -cells] {
  set is_register([get_full_name $cell]) 1
}
set register_pins [all_registers -data_pins]
foreach unit $units {
  set cell_count 0
  set register_count 0
  set macro_count 0
  foreach cell $all_cells {
    if {[string match "$unit/*" [get_full_name $cell]]} {
      incr cell_count
      if {[get_property $cell is_memory] || [get_property $cell is_macro]} {
        incr macro_count
      } elseif {[info exists is_register([get_full_name $cell])]} {
        incr register_count
      }
    }
  }
  set endpoints {}
  foreach pin $register_pins {
    if {[string match "$unit/*" [get_full_name $pin]]} {
      lappend endpoints $pin
    }
  }
  puts $summary [format "%-12s %10d %10d %8d" $unit $cell_count $register_count $macro_count]
  puts "synth: $unit has $cell_count cells and $register_count registers"
  if {[llength $endpoints] > 0} {
    report_checks -to $endpoints -path_count 5 > $out_dir/timing_$unit.rpt
  }
}
close $summary
puts "synth: reports in $out_dir"
