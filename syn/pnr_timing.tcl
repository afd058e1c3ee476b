# Timing of the routed layout at each corner

set corners $::env(TIMING_CORNERS)
set out $::env(TIMING_OUT)

# Read each corner's libraries and the routed design
define_corners {*}$corners
foreach corner $corners {
  foreach lib $::env(TIMING_LIBS_$corner) {
    read_liberty -corner $corner $lib
  }
}
read_db $::env(TIMING_ODB)
read_sdc $::env(TIMING_SDC)
set_propagated_clock [all_clocks]
read_spef $::env(TIMING_SPEF)

# Report setup and hold at each corner
set summary [open $out/timing.tsv w]
puts $summary "corner\tsetup_wns_ps\tsetup_tns_ps\thold_wns_ps\thold_tns_ps"
foreach corner $corners {
  set setup_wns [worst_slack -max -corner $corner]
  set setup_tns [total_negative_slack -max -corner $corner]
  set hold_wns [worst_slack -min -corner $corner]
  set hold_tns [total_negative_slack -min -corner $corner]
  report_checks -corner $corner -path_delay max -group_path_count 10 -endpoint_path_count 1 \
    -fields {fanout capacitance slew net} > $out/setup_$corner.rpt
  report_checks -corner $corner -path_delay min -group_path_count 10 -endpoint_path_count 1 \
    -fields {fanout capacitance slew net} > $out/hold_$corner.rpt
  puts $summary [format "%s\t%.1f\t%.1f\t%.1f\t%.1f" $corner $setup_wns $setup_tns $hold_wns $hold_tns]
  puts "timing: $corner setup WNS $setup_wns TNS $setup_tns, hold WNS $hold_wns TNS $hold_tns"
}
close $summary
report_check_types -max_slew -max_capacitance -violators > $out/limits.rpt
