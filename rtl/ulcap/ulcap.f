gfh_bfp_comp.sv
gfh_ul_capbuf.sv
gfh_ul_capture.sv
