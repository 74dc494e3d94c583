# The slang front end elaborates every instance into a module of its own, so
# each of the 64 adders of a dequantizer pipe would be optimized and mapped by
# ABC on its own. Copies whose netlists match apart from their names are
# replaced here by the first copy, bottom up, so each is mapped once.

# the Tcl rename command hides the yosys one
proc module_body {module} {
  yosys rename -enumerate -pattern _%_ $module
  set text [tee -q -s result.string dump $module]
  regsub -line {^module .*$} $text {} text
  regsub -line {^autoidx .*$} $text {} text
  return $text
}

set shared 0
set pass 1
while {$pass} {
  set pass 0
  array unset copies
  foreach module [tee -q -s result.string select -list-mod *] {
    set split [string first {$} $module]
    if {$split > 0} {
      lappend copies([string range $module 0 [expr {$split - 1}]]) $module
    }
  }

  foreach base [array names copies] {
    if {[llength $copies($base)] < 2} {
      continue
    }
    array unset first
    foreach module [lsort $copies($base)] {
      set body [module_body $module]
      if {[info exists first($body)]} {
        chtype -map $module $first($body)
        incr shared
        set pass 1
      } else {
        set first($body) $module
      }
    }
  }

  # drop the copies that no instance uses any more
  hierarchy -top $::env(DESIGN_NAME)
}
puts "share_modules: $shared instances moved to a shared module"
