../um_pkg.sv
../lib/um_secded_pkg.sv
../unpacker/um_unpack_pkg.sv
../lib/um_secded_encode.sv
../lib/um_sync.sv
../lib/um_vote_reg.sv
../lib/um_async_fifo.sv
../lib/um_port_flush.sv
../if/um_port_ingress_if.sv
../if/um_port_egress_if.sv
um_ingress_crossing.sv
um_egress_port.sv
um_egress_crossing.sv
um_port_crossings.sv
