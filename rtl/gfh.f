-F common/common.f
-F time/time.f
-F csr/csr.f
-F ingress/ingress.f
-F sect/sect.f
-F jb/jb.f
-F bf/bf.f
-F playout/playout.f
-F ulcap/ulcap.f
-F txsched/txsched.f
-F egress/egress.f
-F top/top.f
