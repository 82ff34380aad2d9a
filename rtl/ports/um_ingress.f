../um_pkg.sv
../lib/um_sync.sv
../lib/um_vote_reg.sv
../lib/um_async_fifo.sv
../lib/um_port_flush.sv
um_ingress_crossing.sv
