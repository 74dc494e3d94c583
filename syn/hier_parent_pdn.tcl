add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
global_connect
set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# cell rows and stripes, as in the platform's default grid
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M6}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {5.4} -offset {0.300}
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {5.4} -offset {0.513}
add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}

# a block brings its power up on M5 pins under the M6 stripes, and a RAM
# macro on M4 pins under the M5 stripes
set blocks {}
foreach macro [find_macros] {
  set master [[$macro getMaster] getName]
  if {$master in $::env(HIER_BLOCKS) && $master ni $blocks} {
    lappend blocks $master
  }
}
if {[llength $blocks] > 0} {
  define_pdn_grid -name block_grid -voltage_domains {CORE} -macro -cells $blocks \
    -halo {2.0 2.0 2.0 2.0}
  add_pdn_connect -grid block_grid -layers {M5 M6}
}
define_pdn_grid -name ram_grid -voltage_domains {CORE} -macro -default -halo {2.0 2.0 2.0 2.0}
add_pdn_connect -grid ram_grid -layers {M4 M5}
