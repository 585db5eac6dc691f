gfh_const_mult.sv
gfh_time_base.sv
