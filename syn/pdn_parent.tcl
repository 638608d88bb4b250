# Power grid of a unit that places its elements as macros.

# NETS
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# CORE GRID
# Rails on M1 and M2, stripes on M5 and M6, a ring on M5 and M6. The M6 stripes run over the elements.
define_pdn_grid -name {core} -voltage_domains {CORE} -pins {M6}
add_pdn_stripe -grid {core} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {core} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_ring -grid {core} -layers {M5 M6} -widths {0.504 0.544} -spacings {0.096} -core_offset {0.504}
add_pdn_stripe -grid {core} -layer {M5} -width {0.12} -spacing {0.072} -pitch {2.16} -offset {1.50} \
  -extend_to_core_ring
add_pdn_stripe -grid {core} -layer {M6} -width {0.288} -spacing {0.096} -pitch {4.32} -offset {1.504} \
  -extend_to_core_ring
add_pdn_connect -grid {core} -layers {M1 M2}
add_pdn_connect -grid {core} -layers {M2 M5}
add_pdn_connect -grid {core} -layers {M5 M6}

# MACROS
# An element carries its own grid up to M5 and joins the M6 stripes above it. A RAM has its supply
# pins on M4, so it gets M5 stripes of its own over it.
set elements [split $::env(LAYOUT_ELEMENT_CELLS)]
set element_masters {}
set other_masters {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [[$inst getMaster] getName]
  if {![[$inst getMaster] isBlock]} continue
  if {[lsearch -exact $elements $master] >= 0} {
    lappend element_masters $master
  } else {
    lappend other_masters $master
  }
}
set halo [list $::env(MACRO_ROWS_HALO_X) $::env(MACRO_ROWS_HALO_Y) $::env(MACRO_ROWS_HALO_X) $::env(MACRO_ROWS_HALO_Y)]

if {[llength $element_masters] > 0} {
  define_pdn_grid -macro -cells [lsort -unique $element_masters] -halo $halo -voltage_domains {CORE} \
    -name {elements}
  add_pdn_connect -grid {elements} -layers {M5 M6}
}

if {[llength $other_masters] > 0} {
  define_pdn_grid -macro -cells [lsort -unique $other_masters] -halo $halo -voltage_domains {CORE} \
    -name {rams}
  add_pdn_stripe -grid {rams} -layer {M5} -width {0.12} -spacing {0.072} -pitch {2.16} -offset {1.50}
  add_pdn_connect -grid {rams} -layers {M4 M5}
  add_pdn_connect -grid {rams} -layers {M5 M6}
}
