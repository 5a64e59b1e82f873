# Parameters off the black-box instances of a split unit's top level

# The Verilog readers of OpenSTA and OpenROAD take no parameter list on a cell,
# and a black box needs none, so each parameter that the dump shows is unset.
foreach module $::env(SYNTH_BLACKBOXES) {
  set dump_file $::env(OBJECTS_DIR)/blackbox_$module.txt
  yosys tee -q -o $dump_file dump t:$module
  set handle [open $dump_file r]
  set names {}
  foreach {match name} [regexp -all -inline -line {^\s*parameter \\(\S+) } [read $handle]] {
    lappend names $name
  }
  close $handle
  foreach name [lsort -unique $names] {
    yosys setparam -unset $name t:$module
  }
}
