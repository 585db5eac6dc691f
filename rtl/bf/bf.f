gfh_cmac.sv
gfh_bf_chain.sv
gfh_comb_chain.sv
gfh_dl_beamformer.sv
gfh_ul_combiner.sv
gfh_weight_store.sv
