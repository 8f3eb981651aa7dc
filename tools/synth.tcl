# Full-design synthesis and timing report

# Read key=value words
foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> key value]} {
    error "synth.tcl: expected key=value, got $word"
  }
  set setting($key) $value
}
foreach key {top file_list sdc groups netlist libs lefs dont_use threads} {
  if {![info exists setting($key)]} {
    error "synth.tcl: $key is not set"
  }
}

# Expand the file list, whose entries count from its own folder
set sources {}
set list_dir [file dirname $setting(file_list)]
set list_handle [open $setting(file_list)]
foreach line [split [read $list_handle] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
    continue
  }
  if {[string match "-*" $line] || [string match "+*" $line]} {
    error "synth.tcl: option $line in $setting(file_list) is not handled"
  }
  lappend sources [file join $list_dir $line]
}
close $list_handle

# Read the cells and the design
set_thread_count $setting(threads)
read_liberty -dont_use $setting(dont_use) $setting(libs)
set lefs $setting(lefs)
read_lef -tech [lindex $lefs 0]
foreach lef [lrange $lefs 1 end] {
  read_lef -library $lef
}
# Group the cells by module, still optimised across the borders, so that a flat netlist can name
# each cell by the instance it came from
set_keep_hierarchy -all -across
set defines {}
if {[info exists setting(defines)]} {
  foreach name $setting(defines) {
    lappend defines -define $name
  }
}
read_rtl -top $setting(top) {*}$defines $sources

# Keep every register in its own polarity so that the netlist can be proved equal to the RTL
set_design_rules -same_polarity
set_reset_inputs rst_n
read_sdc $setting(sdc)

# Build and write the netlist
set options {}
if {[info exists setting(effort)]} {
  lappend options -effort $setting(effort)
}
if {[info exists setting(stages)]} {
  lappend options -stages $setting(stages)
}
synthesize {*}$options
write_netlist -flat -paths $setting(netlist)

# Report the whole design
puts "== results"
report_results
puts "== estimate"
report_estimate -path_count 2

# Turn one side of a group into pins or ports
proc group_points {kind patterns side} {
  switch -- $kind {
    registers {
      if {$side eq "from"} {
        return [all_registers -clock_pins]
      }
      return [all_registers -data_pins]
    }
    outputs {
      return [all_outputs]
    }
    ports {
      set points {}
      foreach pattern $patterns {
        set found [get_ports -quiet $pattern]
        if {[llength $found] == 0} {
          puts "unmatched: port $pattern"
        }
        set points [concat $points $found]
      }
      return $points
    }
    cells {
      set points {}
      foreach pattern $patterns {
        set found [get_cells -quiet $pattern]
        if {[llength $found] == 0} {
          puts "unmatched: cell $pattern"
        }
        set points [concat $points $found]
      }
      return $points
    }
    pins {
      set points {}
      foreach pattern $patterns {
        set found [get_pins -quiet $pattern]
        if {[llength $found] == 0} {
          puts "unmatched: pin $pattern"
        }
        set points [concat $points $found]
      }
      return $points
    }
  }
  error "synth.tcl: unknown kind $kind"
}

# Report each group of paths
source $setting(groups)
foreach group $timing_groups {
  lassign $group name from_kind from_patterns to_kind to_patterns
  puts "== group $name"
  set from_points [group_points $from_kind $from_patterns from]
  set to_points [group_points $to_kind $to_patterns to]
  if {[llength $from_points] == 0 || [llength $to_points] == 0} {
    puts "unmatched: group $name is empty"
    continue
  }
  report_checks -from $from_points -to $to_points -path_count 1 -format full
  puts "-- endpoints $name"
  report_checks -from $from_points -to $to_points -path_count 10 -format end
}
puts "== end"
