gfh_top.sv
