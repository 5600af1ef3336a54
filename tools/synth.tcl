lassign $argv top out_dir file_list sdc_file threads
set libs [lrange $argv 5 end]

proc list_files {file_list} {
  set files {}
  set handle [open $file_list]
  foreach word [regexp -all -inline {\S+} [read $handle]] {
    if {$word eq "-f"} {
      set nested 1
    } elseif {[info exists nested]} {
      unset nested
      lappend files {*}[list_files $word]
    } else {
      lappend files $word
    }
  }
  close $handle
  return $files
}

# LIBRARIES AND SOURCES
set_thread_count $threads
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {*}$libs
set_reset_inputs i_rst_n
set_design_rules -same_polarity
read_rtl -top $top {*}[list_files $file_list]
link_design $top
read_sdc $sdc_file

# BUILD
# The build aims at a setup uncertainty of 300 ps, the constraints' 50 ps and a guard band of
# 250 ps, because its area recovery leaves adder paths up to about 250 ps later in the timing
# report than in its own layout estimate (a ripple chain in the hash round at 200 ps). The
# constraints are then read again, so the reports time against them alone.
set_clock_uncertainty -setup 300 [all_clocks]
synthesize -stages $out_dir/stages
read_sdc $sdc_file

# REPORTS
report_cell_usage
report_design_area
report_wns -max
report_wns -min
report_tns -max
# report_wns prints 0 for a positive slack and for no timed path alike, so synth_slack.sh reads
# the figure of this line instead
report_worst_slack -max
report_checks -path_delay max -group_path_count 10 -format end
report_checks -path_delay max -path_count 3
report_checks -path_delay min -path_count 1
report_estimate -path_count 4

write_netlist $out_dir/$top.v
