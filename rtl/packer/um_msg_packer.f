../um_pkg.sv
../lib/um_vote_reg.sv
../if/um_axis_bank_if.sv
../if/um_credit_if.sv
../if/um_flit_if.sv
../if/um_link_status_if.sv
um_packer_pkg.sv
um_packer_ingress.sv
um_packer_arbiter.sv
um_packer_flit_buffer.sv
um_msg_packer.sv
