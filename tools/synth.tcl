# Synthesis of one build or unit

proc need_env { name } {
  if { ![info exists ::env($name)] || $::env($name) eq "" } {
    error "synth.tcl: $name is not set"
  }
  return $::env($name)
}

lassign $argv top out sdc threads memory_bits
set rest [lrange $argv 5 end]
set split [lsearch -exact $rest --]
if { $split < 0 } { error "synth.tcl: no -- before the source files" }
set params [lrange $rest 0 [expr { $split - 1 }]]
set sources [lrange $rest [expr { $split + 1 }] end]
set platform [need_env FLOW_HOME]/platforms/asap7
set nldm $platform/lib/NLDM

# Read the slow corner, then the macros, because the first library sets the
# time unit (ps)
puts "synth: reading the slow-corner libraries"
foreach group { AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz
                SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz } {
  read_liberty $nldm/asap7sc7p5t_$group
}
foreach lib [lsort [glob $nldm/fakeram7_*.lib]] {
  read_liberty $lib
}

# Read the technology, cell and macro LEF for wire estimates
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach lef [lsort [glob $platform/lef/fakeram7_*.lef]] {
  read_lef $lef
}
flow_source $platform/setRC.tcl

# Keep to the cells that the layout flow allows
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_tie_cells -per_port -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}
set_port_buffer BUFx2_ASAP7_75t_R
set_thread_count $threads
set_memory_limit $memory_bits

# Keep register polarity and tap names for the equivalence check
set_design_rules -same_polarity -keep_tap_names

# Read the sources
set options [list -top $top -ignore_assertions]
foreach param $params {
  lappend options -parameter $param
}
puts "synth: reading [llength $sources] source files, top $top, parameters {$params}"
read_rtl {*}$options {*}$sources

# Name the synchronous reset
set_reset_inputs i_rst_n

read_sdc $sdc
puts "synth: synthesizing"
synthesize -stages $out/stages

# Write the reports and the netlist
report_results > $out/results.txt
report_results
report_checks -path_count 20 -format end > $out/endpoints.txt
report_checks -path_count 20 > $out/paths.txt
# Every endpoint within 150 ps of the clock
report_checks -slack_max 150 -path_count 100000000 -format end > $out/near.txt
report_cell_usage > $out/cells.txt
report_design_area > $out/area.txt
report_estimate -path_count 4 > $out/estimate.txt
report_memories > $out/memories.txt
report_worst_slack -max > $out/wns.txt
write_netlist $out/net.v
puts "synth: netlist written to $out/net.v"
