`verilator_config
hier_block -module "group_node"
lint_off -rule MULTIDRIVEN -file "*/cj_reset_sync.sv" -match "*'sync_q'*"  // group_node sets the synchronizer's power-on state
