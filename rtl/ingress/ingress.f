gfh_ing_pkg.sv
gfh_ing_mac_side.sv
gfh_ing_store.sv
gfh_ing_fetch.sv
gfh_ing_check.sv
gfh_ing_seq.sv
gfh_ing_parser.sv
gfh_bfp_decomp.sv
gfh_ingress.sv
