# arguments: file list, top, output folder, library folder, constraint files, macro names, threads,
# then optionally top parameters (name=value) and a folder for the equivalence stages
lassign $argv file_list top out_dir lib_dir sdc_files macros threads parameters stages_dir

proc read_file_list {path sources_var includes_var} {
  upvar $sources_var sources
  upvar $includes_var includes
  set base [file dirname [file normalize $path]]
  set handle [open $path r]
  set lines [split [read $handle] "\n"]
  close $handle
  foreach line $lines {
    set line [string trim [regsub {//.*$} $line ""]]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^-[Ff]\s+(\S+)$} $line -> nested]} {
      read_file_list [file join $base $nested] sources includes
    } elseif {[regexp {^\+incdir\+(\S+)$} $line -> dir]} {
      lappend includes [file join $base $dir]
    } else {
      lappend sources [file join $base $line]
    }
  }
}

# slow corner cells, then the macros
set cell_libs {}
foreach group {AO INVBUF OA SIMPLE} {
  lappend cell_libs {*}[glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib.gz]
}
lappend cell_libs {*}[glob $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib]
foreach macro $macros {
  lappend cell_libs $lib_dir/$macro.lib
}
set_thread_count $threads
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $cell_libs

set sources {}
set includes {}
read_file_list $file_list sources includes
set rtl_options [list -top $top -define SYNTHESIS=1]
foreach dir $includes {
  lappend rtl_options -include $dir
}
foreach parameter $parameters {
  lappend rtl_options -parameter $parameter
}
set_design_rules -same_polarity
read_rtl {*}$rtl_options $sources
link_design $top

# later files override earlier ones
foreach sdc_file $sdc_files {
  read_sdc $sdc_file
}

# the product and sum stages of cbm_mul_pipe and cbm_add_pipe (and the sums of the channelizer's
# window and FFT, which share the names) may move into the arithmetic. The clock is met by the
# estimate, so moves are judged by area, and they are kept where they save area. The reset passes
# the two flops of the reset synchronizer in a whole build, hence three edges.
set_retiming -reset {rst_ni 0} -reset_edges 3 -area_power 2 {*.product_q* *.sum_q*}

if {$stages_dir ne ""} {
  file delete -force $stages_dir
  synthesize -effort high -stages $stages_dir
} else {
  synthesize -effort high
}

file mkdir $out_dir
write_netlist $out_dir/$top.v
if {$stages_dir ne ""} {
  file delete -force $stages_dir/../hints
  write_hints $stages_dir/../hints
}

report_results > $out_dir/results.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_cell_usage > $out_dir/cells.rpt
report_checks -path_count 20 -format full > $out_dir/paths.rpt
report_checks -path_count 1000000 -slack_max 0 -format end > $out_dir/failing.rpt

# timing summary for the project's own scripts, one failing endpoint a line
set failing [open $out_dir/failing.rpt r]
set lines [split [read $failing] "\n"]
close $failing
set summary [open $out_dir/timing.txt w]
puts $summary "period_ps [get_property [get_clocks clk] period]"
puts $summary "worst_slack_ps [worst_slack -max]"
puts $summary "total_negative_slack_ps [total_negative_slack -max]"
set count 0
foreach line $lines {
  if {[regexp {^Endpoint (\S+), slack (\S+), from (\S+)$} $line -> end_pin slack start_pin]} {
    puts $summary "path $slack $start_pin $end_pin"
    incr count
  } elseif {[string trim $line] ni {"" "no path is found"} && ![string match "#*" $line]} {
    error "unparsed line in failing.rpt: $line"
  }
}
puts $summary "failing_endpoints $count"

# the layout estimate, latest paths of each kind
set estimate [open $out_dir/estimate.rpt r]
set lines [split [read $estimate] "\n"]
close $estimate
set estimate_worst ""
foreach line $lines {
  if {[regexp {^Path from (\S+) to (\S+): .*, slack (\S+)$} $line -> start_pin end_pin slack]} {
    puts $summary "estimate_path $slack $start_pin $end_pin"
    if {$estimate_worst eq "" || $slack < $estimate_worst} {
      set estimate_worst $slack
    }
  }
}
if {$estimate_worst eq ""} {
  error "no timed path in estimate.rpt"
}
puts $summary "estimate_worst_slack_ps $estimate_worst"
close $summary
