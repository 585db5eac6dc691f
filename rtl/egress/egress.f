gfh_egress.sv
