# Block synthesis at the slow corner

# Read the cell and macro libraries
# Standard cells come first because the first library sets the time unit.
foreach liberty_file $env(SYN_LIBS) {
  read_liberty $liberty_file
}
set_dont_use $env(SYN_DONT_USE)
set_tie_cells -high $env(SYN_TIE_HIGH) -low $env(SYN_TIE_LOW)
set_port_buffer $env(SYN_PORT_BUFFER)

# Read the layout views for wire estimates
read_lef -tech $env(SYN_TECH_LEF)
foreach lef_file $env(SYN_LEFS) {
  read_lef $lef_file
}
flow_source $env(SYN_WIRE_RC)

# Set the design rules
# Registers keep their polarity so that equivalence checks pair them.
set_design_rules -same_polarity
set_reset_inputs $env(SYN_RESET)
set_thread_count $env(SYN_THREADS)

# Read the design and constraints
# SYN_PARAMS sets parameters of the top, for the reduced layout builds.
# SYN_BLACKBOXES names modules laid out apart, whose timing models are read
# with the libraries.
set read_args {}
if {[info exists env(SYN_PARAMS)]} {
  foreach setting $env(SYN_PARAMS) {
    lappend read_args -parameter $setting
  }
}
if {[info exists env(SYN_BLACKBOXES)]} {
  foreach module $env(SYN_BLACKBOXES) {
    lappend read_args -blackbox $module
  }
}
read_rtl -top $env(SYN_TOP) -include $env(SYN_INCLUDE) {*}$read_args {*}$env(SYN_FILES)
read_sdc $env(SYN_SDC)

# Write the equivalence reference
if {[info exists env(SYN_REFERENCE)]} {
  write_reference -findings $env(SYN_REFERENCE).found $env(SYN_REFERENCE)
}

# Synthesize
synthesize -effort $env(SYN_EFFORT) -stages $env(SYN_OUT)/stages

# Write the netlist and reports
set out_dir $env(SYN_OUT)
write_netlist $out_dir/$env(SYN_TOP).v
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_estimate -path_count 10 > $out_dir/estimate.txt
report_checks -path_count 20 -format end > $out_dir/endpoints.txt
report_checks -path_count 5 > $out_dir/paths.txt
report_memories > $out_dir/memories.txt
report_worst_slack -max > $out_dir/worst_slack.txt
