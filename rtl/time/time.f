gfh_time_base.sv
