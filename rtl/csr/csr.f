gfh_csr.sv
