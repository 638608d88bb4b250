source $::env(SCRIPTS_DIR)/load.tcl

set results $::env(RESULTS_DIR)
set name $::env(DESIGN_NAME)
set out $::env(ABSTRACT_DIR)

# CONSTRAINTS
# The final SDC names the slow library in its set_driving_cell lines, which would time the BC model
# with the slow driver, so the models are written without the port drives. The parent's own cells
# drive the element's pins.
set channel [open $results/6_final.sdc r]
set lines [split [read $channel] "\n"]
close $channel
set channel [open $results/7_abstract.sdc w]
foreach line $lines {
  if {[string match "set_driving_cell *" [string trim $line]]} continue
  puts $channel $line
}
close $channel

load_design 6_final.odb 7_abstract.sdc
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]

# The models carry the tree's insertion delay on their arcs, and the parent's tree counts its own
# latency to the macro's clock pin, so no source latency is added.
set_clock_latency -source 0 [all_clocks]

# TIMING MODELS
foreach corner $::env(CORNERS) {
  write_timing_model -corner $corner -library_name ${name}_$corner -cell_name $name $out/${name}_$corner.lib
}

# LEF AND GDS
write_abstract_lef -bloat_occupied_layers $out/$name.lef
file copy -force $results/6_final.gds $out/$name.gds

foreach file [list $name.lef ${name}_WC.lib ${name}_BC.lib $name.gds] {
  if {![file exists $out/$file]} {
    error "pnr_abstract: $file was not written"
  }
}
puts "pnr_abstract: [llength $::env(CORNERS)] timing models, LEF and GDS of $name in $out"
