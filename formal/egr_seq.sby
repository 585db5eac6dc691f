[tasks]
seq

[options]
mode prove
depth 12
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -F rtl/common/common.f -F rtl/egress/egress.f egr_seq.sv --top gfh_egr_seq_formal
prep -top gfh_egr_seq_formal

[files]
rtl/common ../rtl/common
rtl/egress ../rtl/egress
egr_seq.sv
