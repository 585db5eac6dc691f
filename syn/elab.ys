read_slang -DSYNTHESIS -F rtl/gfh.f --top gfh_top
hierarchy -check -top gfh_top
proc
opt_clean
check -assert -noinit -nolatches
stat -top gfh_top
