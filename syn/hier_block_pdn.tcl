source $::env(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl

# RAM macros inside a block take their power from its M5 stripes
if {[llength [find_macros]] > 0} {
  define_pdn_grid -name ram_grid -voltage_domains {CORE} -macro -default \
    -halo {2.0 2.0 2.0 2.0}
  add_pdn_connect -grid ram_grid -layers {M4 M5}
}
