gfh_dl_jb.sv
