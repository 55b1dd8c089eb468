`verilator_config
// the array builds compile the cell once and link it to every instance
hier_block -module "mar_cell"
