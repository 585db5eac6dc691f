gfh_ul_capture.sv
