gfh_counters.sv
gfh_csr_validate.sv
gfh_csr_cfg.sv
gfh_csr.sv
