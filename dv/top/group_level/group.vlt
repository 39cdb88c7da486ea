`verilator_config
hier_block -module "group_node"
