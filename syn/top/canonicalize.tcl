# Every unit is kept as a black box under its own module name, so the timing run can link the
# netlist that the unit's own synthesis writes. The frontend cannot leave a module with type
# parameters as a black box, so these units are elaborated and emptied here.
set units {mar_regs u_regs mar_dma u_dma mar_spad u_spad mar_feed u_feed mar_post u_post}
foreach {unit instance} $units {
  set module "${unit}\$mar_top.${instance}"
  blackbox $module
  yosys rename $module $unit
  chtype -map $module $unit
}

