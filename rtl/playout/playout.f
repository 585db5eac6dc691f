gfh_playout.sv
