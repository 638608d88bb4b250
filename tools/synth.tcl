# ARGUMENTS
array set opt {
  params {} defines {} sdc {} lefs {} dont_use {} tie_low {} tie_high {}
  threads 1 effort medium stages {} paths 40 mem_max_bits 4096 keep {} include {} blackbox {}
  endpoints 100000 aim 1 keep_style ports
}
foreach word $argv {
  set split [string first = $word]
  if {$split < 1} {
    error "synth.tcl: expected key=value, got '$word'"
  }
  set opt([string range $word 0 [expr {$split - 1}]]) [string range $word [expr {$split + 1}] end]
}
foreach key {top flist out libs} {
  if {![info exists opt($key)] || $opt($key) eq ""} {
    error "synth.tcl: $key= is required"
  }
}
file mkdir $opt(out)

# FILE LIST
# Paths in a list count from the folder make runs in, as for the simulators.
proc read_file_list {path sources includes} {
  upvar $sources source_list
  upvar $includes include_list
  set channel [open $path r]
  set text [read $channel]
  close $channel
  foreach line [split $text "\n"] {
    set line [string trim [regsub {//.*$} $line ""]]
    if {$line eq "" || [string index $line 0] eq "#"} continue
    if {[regexp {^\+incdir\+(.*)$} $line -> dirs]} {
      foreach dir [split [string trimright $dirs +] +] {
        lappend include_list $dir
      }
    } elseif {[regexp {^-f\s+(\S+)$} $line -> nested]} {
      read_file_list $nested source_list include_list
    } else {
      lappend source_list $line
    }
  }
}

set sources {}
set includes $opt(include)
foreach list $opt(flist) {
  read_file_list $list sources includes
}

# LIBRARIES
# The first Liberty file sets the time unit, so standard cells go ahead of the macros.
set_thread_count $opt(threads)
foreach lib $opt(libs) {
  read_liberty $lib
}
if {[llength $opt(dont_use)] > 0} {
  set_dont_use $opt(dont_use)
}
foreach lef $opt(lefs) {
  read_lef $lef
}
if {$opt(tie_low) ne "" && $opt(tie_high) ne ""} {
  set_tie_cells -low $opt(tie_low) -high $opt(tie_high)
}

# DESIGN
set read_args [list -top $opt(top)]
foreach dir $includes {
  lappend read_args -include $dir
}
foreach define $opt(defines) {
  lappend read_args -define $define
}
foreach param $opt(params) {
  lappend read_args -parameter $param
}
foreach box $opt(blackbox) {
  lappend read_args -blackbox $box
}

# Registers keep their polarity so that equivalence checking can pair them.
set_design_rules -same_polarity
set_memory_limit $opt(mem_max_bits)

# Modules named in keep= are built once for all their places, which saves time and memory on
# the repeated processing elements of the full-size build.
# Names that the sources do not declare are dropped, so that one list serves every unit.
set keep_modules {}
foreach source $sources {
  set channel [open $source r]
  set text [read $channel]
  close $channel
  foreach name $opt(keep) {
    if {[regexp "\\ymodule\\s+$name\\y" $text]} {
      lappend keep_modules $name
    }
  }
}
# keep_style=in_place builds each kept module where it stands, with the times of the whole design,
# for a layout whose equivalence proof goes module by module. Built once, the kept modules of the
# Gaussian pipeline missed the clock by up to 138 ps at their borders.
if {[llength $keep_modules] > 0} {
  set_keep_hierarchy -$opt(keep_style) {*}[lsort -unique $keep_modules]
}
read_rtl {*}$read_args {*}$sources

if {$opt(sdc) ne ""} {
  read_sdc $opt(sdc)
}

# SYNTHESIS
# The netlist is built for aim= of the period (0.88 from the Makefile), because the tool judges a path by
# its own layout estimate and left chained adders that the report then timed as misses at the full period.
# The reports below still time every path against the period of the constraints.
set_layout_estimate -figures [list aim $opt(aim)]
set synth_args [list -effort $opt(effort)]
if {$opt(stages) ne ""} {
  lappend synth_args -stages $opt(stages)
}
synthesize {*}$synth_args

# RESULTS
write_netlist $opt(out)/$opt(top).v
report_results > $opt(out)/results.rpt
report_cell_usage > $opt(out)/cells.rpt
report_design_area > $opt(out)/area.rpt
report_memories > $opt(out)/memories.rpt
report_estimate -path_count 4 > $opt(out)/estimate.rpt

# TIMING BY PATH GROUP
set registers [all_registers]
set groups [list \
  reg_to_reg [list -from $registers -to $registers] \
  in_to_reg [list -from [all_inputs] -to $registers] \
  reg_to_out [list -from $registers -to [all_outputs]] \
  in_to_out [list -from [all_inputs] -to [all_outputs]]]

set summary [open $opt(out)/slack.rpt w]
puts $summary [format "%-12s %12s" group worst_ps]
foreach {name filter} $groups {
  if {[catch {report_checks {*}$filter -format end -path_count 1 > $opt(out)/group_$name.rpt} message]} {
    puts $summary [format "%-12s %12s" $name "not timed"]
    continue
  }
  set worst "none"
  set channel [open $opt(out)/group_$name.rpt r]
  regexp {slack (-?[0-9.]+)} [read $channel] -> worst
  close $channel
  puts $summary [format "%-12s %12s" $name $worst]
}
close $summary

# WORST PATHS
report_checks -format end -path_count $opt(paths) > $opt(out)/paths_end.rpt

# FAILING ENDPOINTS BY UNIT
# The listing of a part with a million registers outgrows the memory of a shared machine, so
# endpoints= can cut it short, and failing_by_unit.rpt then counts only the worst.
report_checks -format end -slack_max 0 -path_count $opt(endpoints) > $opt(out)/failing_end.rpt
array set unit_worst {}
array set unit_count {}
set channel [open $opt(out)/failing_end.rpt r]
foreach line [split [read $channel] "\n"] {
  if {![regexp {^Endpoint (\S+), slack (-?[0-9.]+)} $line -> endpoint slack]} continue
  set unit [lindex [split $endpoint "./"] 0]
  if {![string match u_* $unit]} {
    set unit top
  }
  if {![info exists unit_worst($unit)] || $slack < $unit_worst($unit)} {
    set unit_worst($unit) $slack
  }
  incr unit_count($unit)
}
close $channel
set summary [open $opt(out)/failing_by_unit.rpt w]
puts $summary [format "%-16s %12s %10s" unit worst_ps endpoints]
foreach unit [lsort [array names unit_worst]] {
  puts $summary [format "%-16s %12s %10d" $unit $unit_worst($unit) $unit_count($unit)]
}
close $summary
report_checks -path_count 10 > $opt(out)/paths_full.rpt
report_wns > $opt(out)/wns.rpt
report_tns > $opt(out)/tns.rpt
