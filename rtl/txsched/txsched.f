gfh_shaper.sv
gfh_edf_min.sv
gfh_tx_queue.sv
gfh_tx_copy.sv
gfh_tx_sched.sv
