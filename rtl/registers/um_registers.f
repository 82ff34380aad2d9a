um_counter.sv
um_irq.sv
um_registers.sv
