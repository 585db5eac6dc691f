[gold]
read_slang -DSYNTHESIS gold_rtl/common/gfh_pkg.sv gold_rtl/ulcap/gfh_bfp_comp.sv --top gfh_bfp_comp
prep -top gfh_bfp_comp

[gate]
read_slang -DSYNTHESIS rtl/common/gfh_pkg.sv rtl/ulcap/gfh_bfp_comp.sv --top gfh_bfp_comp
prep -top gfh_bfp_comp

# One partition, because bit-level partitions take ten minutes to prove one by one
[collect *]
join *

[strategy sat]
use sat
depth 5
