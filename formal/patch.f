um_pkg.sv
um_packer_pkg.sv
um_vote_reg.sv
um_packer_ingress.sv
um_packer_arbiter.sv
um_packer_arbiter_mutant.sv
um_packer_flit_buffer.sv
um_packer_patch_miter.sv
