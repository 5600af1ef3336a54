# Reads a routed block at both corners and prints its sign-off figures.
set results $::env(LAYOUT_RESULTS)

# DESIGN AND CORNERS
define_corners WC BC
foreach lib $::env(LAYOUT_WC_LIBS) { read_liberty -corner WC $lib }
foreach lib $::env(LAYOUT_BC_LIBS) { read_liberty -corner BC $lib }
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
set_propagated_clock [all_clocks]
foreach corner {WC BC} { read_spef -corner $corner $results/6_final.spef }

# ROUTED NETS
set signal_nets 0
set open_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND} || [llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL" || [$net getWire] eq ""} { incr open_nets }
}
puts "result nets $signal_nets unrouted $open_nets"

# SLACK PER CORNER
foreach corner {WC BC} {
  puts "corner $corner"
  report_checks -path_delay max -corner $corner -format end -group_path_count 1 -digits 1
  report_checks -path_delay min -corner $corner -format end -group_path_count 1 -digits 1
}
report_checks -path_delay max -corner WC -format full_clock_expanded -digits 1
report_checks -path_delay min -corner BC -format full_clock_expanded -digits 1
report_check_types -max_slew -max_capacitance -violators
