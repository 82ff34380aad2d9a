um_sync.sv
um_async_fifo.sv
um_async_fifo_formal.sv
