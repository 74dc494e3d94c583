source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# a block built at other parameters than its instance would leave pins open,
# so every signal input of every block instance must have a net
set block [ord::get_db_block]
set instances 0
set open_inputs {}
set open_outputs 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getName] ni $::env(HIER_BLOCKS)} {
    continue
  }
  incr instances
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] in {POWER GROUND}} {
      continue
    }
    if {[$iterm getNet] ne "NULL"} {
      continue
    }
    if {[$iterm isInputSignal]} {
      lappend open_inputs "[$inst getName]/[[$iterm getMTerm] getName]"
    } else {
      incr open_outputs
    }
  }
}

set channel [open $::env(HIER_CHECK) w]
puts $channel "block_instances $instances"
puts $channel "open_block_inputs [llength $open_inputs] [lrange $open_inputs 0 9]"
puts $channel "open_block_outputs $open_outputs"
close $channel
