gfh_playout_fifo.sv
gfh_playout_fetch.sv
gfh_playout_timeline.sv
gfh_playout.sv
