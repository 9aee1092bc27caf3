# Synthesis of the whole block, called through SYNTH_BLOCK in tools.mk

lassign $argv top file_list include_dir sdc_file out_dir threads dont_use lef_files defines extra_sources
set lib_files [lrange $argv 10 end]

# Libraries, the standard cells first because the first file sets the time unit
foreach lib $lib_files {
  read_liberty $lib
}
foreach lef $lef_files {
  read_lef $lef
}
set_dont_use $dont_use

# Sources from the file list, one word a line
set sources {}
set handle [open $file_list r]
foreach line [split [read $handle] "\n"] {
  set word [string trim $line]
  if {$word eq "" || [string match "+incdir+*" $word] || [string match "#*" $word] || [string match "//*" $word]} {
    continue
  }
  lappend sources $word
}
close $handle
lappend sources {*}$extra_sources
set define_options {}
foreach name $defines {
  lappend define_options -define $name
}
read_rtl -top $top -include $include_dir {*}$define_options {*}$sources

# Settings: registers hold the source value, and the hardened cells stay as
# their own modules through the attributes in the RTL
set_design_rules -same_polarity
set_thread_count $threads

# Build for 85% of the clock period. At the full period the netlist met the
# layout estimate by a few ps but missed in report_checks (wires by fan-out) by
# up to 135 ps, so we leave that room here rather than in the SDC.
set_layout_estimate -figures {aim 0.85}

read_sdc $sdc_file
# Stage files let the equivalence check follow each step of the build
synthesize -stages $out_dir/stages

# Reports for syn/ scripts
report_results > $out_dir/results.txt
report_design_area > $out_dir/area.txt
report_cell_usage > $out_dir/cells.txt
report_worst_slack -max > $out_dir/worst_slack.txt
report_checks -path_count 1000000 -format end > $out_dir/endpoints.txt
report_checks -path_count 500 > $out_dir/paths.txt
write_netlist $out_dir/${top}_net.v
