gfh_egr_pkg.sv
gfh_egr_sym_split.sv
gfh_egr_builder.sv
gfh_egr_store.sv
gfh_egr_mac_side.sv
gfh_egress.sv
