`verilator_config

// Check outputs that the window cases hold for one cycle, as a check that has not yet seen an
// upset landing late in the cycle would
forceable -module "um_ingress_crossing" -var "head_bad"
forceable -module "um_egress_port" -var "syndrome_equal"
