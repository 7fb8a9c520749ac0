# Synthesis of the top level

# Take the settings from the command line as option and value pairs
array set setting {-param {} -lib {} -lef {} -dont_use {} -threads 1}
foreach {option value} $argv {
  if {$option in {-param -lib -lef -dont_use}} {
    lappend setting($option) $value
  } else {
    set setting($option) $value
  }
}
foreach option {-top -filelist -sdc -out} {
  if {![info exists setting($option)]} {
    error "synth.tcl: $option is missing"
  }
}
set out $setting(-out)
puts "synth: top $setting(-top), parameters $setting(-param)"

# Read the libraries, standard cells first because they give the units
foreach library $setting(-lib) {
  read_liberty -dont_use $setting(-dont_use) $library
}
foreach lef $setting(-lef) {
  read_lef $lef
}

# Read the sources of the file list
set sources {}
set channel [open $setting(-filelist) r]
foreach line [split [read $channel] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  lappend sources $line
}
close $channel

set parameters {}
foreach parameter $setting(-param) {
  lappend parameters -parameter $parameter
}
read_rtl -top $setting(-top) {*}$parameters {*}$sources

# Keep the units of the top level apart so that their area can be reported. A
# single unit given as the top is built whole.
if {$setting(-top) eq "mz_top"} {
  set_keep_hierarchy mz_pair mz_tx mz_shp mz_ec mz_nlms mz_rx mz_dac_fifo mz_adc_fifo mz_ctl
}
set_design_rules -same_polarity
set_thread_count $setting(-threads)

# Lengthen register-to-register paths by 15 % in the estimate. Each kept
# module is otherwise built to just meet its own estimate, which the timing of
# the whole design, with longer wires, then misses.
set_layout_estimate -figures {derate 0.15}

# Build against the constraints
read_sdc $setting(-sdc)
puts "synth: synthesizing"
synthesize -stages $out/stages

# Write the netlist and the reports
puts "synth: writing the netlist and reports to $out"
write_netlist $out/mz_top.v
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count 10 > $out/paths.txt
report_checks -path_count 10 -no_wires > $out/paths_no_wires.txt

# Time the worst path once more from its cells alone, to split its delay
set channel [open $out/paths.txt r]
set worst_text [read $channel]
close $channel
if {![regexp {Startpoint (\S+),} $worst_text -> worst_start] ||
    ![regexp {Endpoint (\S+),} $worst_text -> worst_end]} {
  error "synth.tcl: paths.txt names no worst path"
}
report_checks -from [list $worst_start] -to [list $worst_end] -no_wires > $out/worst_no_wires.txt
report_check_types > $out/limits.txt
report_memories > $out/memories.txt
