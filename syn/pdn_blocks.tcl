# GLOBAL CONNECTIONS
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDPE$}
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDDCE$}
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSSE$}
global_connect

# VOLTAGE DOMAINS
set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# STANDARD CELL GRID
# The platform's default grid, with M7 stripes above it that cross the
# blocks. A block is a unit laid out with that same default grid, so its
# power pins are its M6 stripes, and M7 is the lowest layer that reaches them.
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M6}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.300}
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
add_pdn_stripe -grid {top} -layer {M7} -width {0.288} -spacing {0.096} -pitch {10.8} -offset {1.5}
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}
add_pdn_connect -grid {top} -layers {M6 M7}

# MACRO GRIDS
# A macro is a memory if its power pins are on M4 and a block if they are on
# M6. A block that has any shape on M7 is refused, because its abstract then
# covers M7 and the stripes above its pins would short its own wires.
proc master_layers { boxes } {
  set layers {}
  foreach box $boxes {
    set layer [$box getTechLayer]
    if { $layer != "NULL" } {
      lappend layers [$layer getName]
    }
  }
  return [lsort -unique $layers]
}

set memories {}
set blocks {}
foreach inst [find_macros] {
  set master [$inst getMaster]
  set name [$master getName]
  if { $name in $memories || $name in $blocks } {
    continue
  }
  set pin_boxes {}
  foreach mterm [$master getMTerms] {
    if { [$mterm getSigType] in {POWER GROUND} } {
      foreach mpin [$mterm getMPins] {
        lappend pin_boxes {*}[$mpin getGeometry]
      }
    }
  }
  set pin_layers [master_layers $pin_boxes]
  if { $pin_layers == {M4} } {
    lappend memories $name
  } elseif { $pin_layers == {M6} } {
    if { "M7" in [master_layers [$master getObstructions]] } {
      error "block $name has shapes on M7, so no M7 stripe can reach its M6 power pins"
    }
    lappend blocks $name
  } else {
    error "macro $name has its power pins on [expr {$pin_layers == {} ? {no layer} : $pin_layers}]"
  }
}

if { [llength $memories] > 0 } {
  define_pdn_grid -name {memories} -voltage_domains {CORE} -macro -cells $memories \
    -halo {2.0 2.0 2.0 2.0}
  add_pdn_connect -grid {memories} -layers {M4 M5}
}
if { [llength $blocks] > 0 } {
  define_pdn_grid -name {blocks} -voltage_domains {CORE} -macro -cells $blocks \
    -halo {2.0 2.0 2.0 2.0}
  add_pdn_connect -grid {blocks} -layers {M6 M7}
}
