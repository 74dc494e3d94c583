yosys hierarchy -check
yosys proc
yosys opt_clean

# a latch is never intended in this design
set latches [llength [yosys select -list t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr]]
if {$latches != 0} {
  yosys select -list t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  error "elab: $latches latch cells"
}

# loops, undriven and multiply driven nets
yosys check -assert -noinit
