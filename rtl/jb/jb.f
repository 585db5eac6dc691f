gfh_jb_pkg.sv
gfh_jb_window.sv
gfh_jb_bank.sv
gfh_dl_jb.sv
