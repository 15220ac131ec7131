# Timing of a block assembled from the routed netlists and parasitics of its units

foreach name {DESIGN_NAME CORNER LIB_FILES SDC_FILE REPORTS_DIR ANM_TOP_NETLIST ANM_TOP_UNITS} {
  if {![info exists ::env($name)] || [string trim $::env($name)] eq ""} {
    error "$name is not set"
  }
}
set corner $::env(CORNER)

# Libraries, glue and routed units
foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(ANM_TOP_NETLIST)
set unit_dirs [dict create]
foreach entry $::env(ANM_TOP_UNITS) {
  set split [string first = $entry]
  if {$split < 1} {
    error "unit '$entry' is not MODULE=FOLDER"
  }
  dict set unit_dirs [string range $entry 0 [expr {$split - 1}]] [string range $entry [expr {$split + 1}] end]
  read_verilog [string range $entry [expr {$split + 1}] end]/6_final.v
}
if {![link_design $::env(DESIGN_NAME)]} {
  error "$::env(DESIGN_NAME) does not link from its glue and units"
}
read_sdc $::env(SDC_FILE)

set instances {}
set glue_cells 0
foreach cell [get_cells *] {
  if {![get_property $cell is_hierarchical]} {
    incr glue_cells
    continue
  }
  set module [get_property $cell ref_name]
  if {![dict exists $unit_dirs $module]} {
    error "[get_full_name $cell] is a $module, which is no routed unit"
  }
  lappend instances [get_full_name $cell] $module
}
if {[llength $instances] != 2 * [dict size $unit_dirs]} {
  error "[dict size $unit_dirs] units given, [expr {[llength $instances] / 2}] instantiated"
}

# Each unit's parasitics under its instance. A net that crosses a unit
# boundary stays unannotated, its routed part inside the unit too.
foreach {instance module} $instances {
  read_spef -path $instance [dict get $unit_dirs $module]/6_final.spef
}
set report [open $::env(REPORTS_DIR)/top_timing_$corner.rpt w]
puts $report "block $::env(DESIGN_NAME) corner $corner units [expr {[llength $instances] / 2}] glue_cells $glue_cells"
sta::redirect_string_begin
report_parasitic_annotation
set annotation [sta::redirect_string_end]
set unannotated 0
set partial 0
regexp {Found ([0-9]+) unannotated drivers} $annotation -> unannotated
regexp {Found ([0-9]+) partially unannotated drivers} $annotation -> partial
puts $report "parasitics unannotated $unannotated partial $partial"

# Clock of each unit
# The top-level tree is taken to balance the units: each unit's clock pin gets
# the source latency that brings its latest sink level with the latest sink of
# the block, and the block's own ports are timed from that same level. The
# units keep the skew of their own trees.
foreach {instance module} $instances {
  create_clock -name ck_$instance -period [get_property [get_clocks core_clk] period] [get_pins $instance/clk]
}
set_propagated_clock [all_clocks]
set latest 0.0
set sink_latest [dict create]
foreach {instance module} $instances {
  sta::redirect_string_begin
  report_clock_latency -clock ck_$instance -digits 2
  set text [sta::redirect_string_end]
  set values {}
  foreach line [split $text "\n"] {
    if {[regexp {^\s*([0-9.]+)\s+network latency} $line -> value]} {
      lappend values $value
    }
  }
  if {[llength $values] < 2} {
    error "no clock latency of $instance in: $text"
  }
  set sink_min [tcl::mathfunc::min {*}$values]
  set sink_max [tcl::mathfunc::max {*}$values]
  dict set sink_latest $instance $sink_max
  dict set sink_earliest $instance $sink_min
  set latest [expr {max($latest, $sink_max)}]
}
foreach {instance module} $instances {
  set top_delay [expr {$latest - [dict get $sink_latest $instance]}]
  set_clock_latency -source $top_delay [get_clocks ck_$instance]
  puts $report [format "clock %s sinks %.1f %.1f top %.1f" $instance \
    [dict get $sink_earliest $instance] [dict get $sink_latest $instance] $top_delay]
}
set_clock_latency -source $latest [get_clocks core_clk]

# The unit clocks take the margins that the constraints give the block's clock
set_clock_uncertainty -setup $setup_uncertainty [all_clocks]
set_clock_uncertainty -hold $hold_uncertainty [all_clocks]

# Worst path of the whole block, and of the paths through a unit boundary
# Ports and glue cells count as the top
proc unit_of {pin} {
  global instances
  set name [get_full_name $pin]
  set split [string first / $name]
  if {$split > 0} {
    set prefix [string range $name 0 [expr {$split - 1}]]
    if {[dict exists $instances $prefix]} {
      return $prefix
    }
  }
  return top
}

proc worst_path {args} {
  set worst {}
  foreach path [find_timing_paths {*}$args -group_path_count 1 -endpoint_path_count 1 -sort_by_slack] {
    if {$worst eq "" || [get_property $path slack] < [get_property $worst slack]} {
      set worst $path
    }
  }
  return $worst
}

proc path_line {kind check path} {
  if {$path eq ""} {
    error "no $kind $check path was found"
  }
  set units {}
  set crossings 0
  set last ""
  foreach point [get_property $path points] {
    set unit [unit_of [get_property $point pin]]
    if {$last ne "" && $unit ne $last} {
      incr crossings
    }
    if {$unit ni $units} {
      lappend units $unit
    }
    set last $unit
  }
  return [format "%s %s slack %.1f crossings %d units %s from %s to %s" $kind $check \
    [get_property $path slack] $crossings [join $units ,] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}

set boundary {}
foreach {instance module} $instances {
  foreach pin [get_pins $instance/*] {
    if {[get_name $pin] ne "clk"} {
      lappend boundary $pin
    }
  }
}
puts $report "boundary pins [llength $boundary]"

set paths [open $::env(REPORTS_DIR)/top_paths_$corner.rpt w]
foreach check {max min} {
  set worst [worst_path -path_delay $check]
  puts $report [path_line all $check $worst]
  set crossing [worst_path -path_delay $check -through $boundary]
  puts $report [path_line crossing $check $crossing]
  sta::redirect_string_begin
  report_checks -path_delay $check -through $boundary -fields {fanout cap slew} -digits 1
  puts $paths [sta::redirect_string_end]
}
close $paths
close $report
