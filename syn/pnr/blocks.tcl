# The frontend cannot leave a module with type parameters as a black box, so such a block is
# elaborated with its parent and emptied here. Its instances are then moved onto one black box
# with the name of the block, which is the macro that the block's own layout writes.
if {[info exists ::env(MAR_UNIT_CANONICALIZE_TCL)] && $::env(MAR_UNIT_CANONICALIZE_TCL) ne ""} {
  source $::env(MAR_UNIT_CANONICALIZE_TCL)
}

set listing $::env(RESULTS_DIR)/blocks_modules.txt
foreach design $::env(MAR_ELABORATED_BLOCKS) {
  yosys tee -q -o $listing select -list-mod "$design\$*"
  set stream [open $listing]
  set modules [lsort -unique [split [string trim [read $stream]]]]
  close $stream
  if {[llength $modules] == 0} {
    error "no elaborated module of block $design"
  }

  foreach module $modules {
    yosys chtype -map $module $design
  }
  yosys rename [lindex $modules 0] $design
  yosys blackbox $design
}
