gfh_pkg.sv
gfh_ram_pkg.sv
gfh_ram_sp.sv
gfh_ram_1r1w.sv
gfh_sync2.sv
gfh_sync2_bus.sv
gfh_pulse_sync.sv
gfh_bus_capture.sv
gfh_async_fifo.sv
