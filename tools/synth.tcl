# Synthesis of one module at the ASAP7 slow corner, from key=value arguments

set top ""
set files ""
set sdc ""
set out ""
set threads 1
set reset rst_n
set stages ""
set params {}
set blackboxes {}
foreach word $argv {
  set split [string first = $word]
  if {$split < 1} {
    error "argument '$word' is not key=value"
  }
  set key [string range $word 0 [expr {$split - 1}]]
  set value [string range $word [expr {$split + 1}] end]
  switch -- $key {
    top -
    files -
    sdc -
    out -
    threads -
    stages -
    reset {
      set $key $value
    }
    param {
      lappend params $value
    }
    blackbox {
      lappend blackboxes $value
    }
    default {
      error "unknown argument '$key'"
    }
  }
}
foreach key {top files sdc out} {
  if {[set $key] eq ""} {
    error "missing argument $key="
  }
}
if {![info exists env(FLOW_HOME)]} {
  error "FLOW_HOME is not set"
}

# Libraries
# The first file sets the time unit, so the standard cells (ps) come before
# the macros (ns).
set platform $env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
set cell_libs {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
}
foreach lib $cell_libs {
  read_liberty $lib_dir/$lib
}
set macro_libs [lsort [concat [glob $lib_dir/fakeram7_*.lib] [glob $lib_dir/fakeregfile_*.lib]]]
foreach lib $macro_libs {
  read_liberty $lib
}
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach lef [lsort [concat [glob $platform/lef/fakeram7_*.lef] [glob $platform/lef/fakeregfile_*.lef]]] {
  read_lef $lef
}

# Same cell choices as the layout flow of the platform
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L} -per_port
set_port_buffer BUFx2_ASAP7_75t_R
set_design_rules -same_polarity
set_thread_count $threads
if {$reset ne ""} {
  set_reset_inputs $reset
}

# Sources from the file list
set includes {}
set sources {}
set list_file [open $files r]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  if {[string match "+incdir+*" $line]} {
    foreach dir [split [string range $line 8 end] +] {
      if {$dir ne ""} {
        lappend includes $dir
      }
    }
  } elseif {[string match "-*" $line] || [string match "+*" $line]} {
    error "file list $files: option '$line' is not understood"
  } else {
    lappend sources $line
  }
}
close $list_file

set read_args [list -top $top -ignore_assertions]
foreach dir $includes {
  lappend read_args -include $dir
}
foreach param $params {
  lappend read_args -parameter $param
}
foreach module $blackboxes {
  lappend read_args -blackbox $module
}
read_rtl {*}$read_args {*}$sources

read_sdc $sdc

# Inner stages guide the equivalence check of the netlist
if {$stages ne ""} {
  synthesize -stages $stages
} else {
  synthesize
}

# Reports
file mkdir $out
write_netlist $out/$top.v
report_results > $out/results.rpt
report_design_area > $out/area.rpt
report_cell_usage >> $out/area.rpt
report_estimate -path_count 4 > $out/estimate.rpt

# Slack at the period of the constraints, also where synthesis found the
# clock out of reach and aimed at a longer one
set timing [open $out/timing.rpt w]
foreach clock [all_clocks] {
  puts $timing "clock [get_full_name $clock] period [get_property $clock period]"
}
close $timing
report_worst_slack -max -as_given >> $out/timing.rpt
report_checks -path_count 10 -as_given >> $out/timing.rpt
report_checks -path_count 100 -format end -as_given > $out/endpoints.rpt
