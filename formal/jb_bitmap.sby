[tasks]
ring
bitmap

[options]
mode prove
ring: depth 4
bitmap: depth 8
timeout 900

[engines]
smtbmc bitwuzla

[script]
ring: read_slang -D GFH_RING_TASK -F rtl/common/common.f -F rtl/jb/jb.f jb_bitmap.sv --top gfh_jb_formal
bitmap: read_slang -F rtl/common/common.f -F rtl/jb/jb.f jb_bitmap.sv --top gfh_jb_formal
prep -top gfh_jb_formal
cutpoint w:u_jb.win_valid w:u_jb.win_word w:u_jb.win_early w:u_jb.win_late w:u_jb.win_prb_bit
cutpoint w:u_jb.g_bank?[0123467]?.u_bank.o_*
opt_clean

[files]
rtl/common ../rtl/common
rtl/jb ../rtl/jb
jb_bitmap.sv
