gfh_sect_pkg.sv
gfh_sect_queue.sv
gfh_sect_admit.sv
gfh_sect_lane.sv
gfh_sect_table.sv
