um_sync.sv
um_port_flush.sv
