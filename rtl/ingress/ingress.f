gfh_ingress.sv
gfh_bfp_decomp.sv
