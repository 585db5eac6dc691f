gfh_tx_sched.sv
