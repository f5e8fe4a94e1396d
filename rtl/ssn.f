-F common/common.f
-F ctl/ctl.f
-F ingress/ingress.f
-F sync/sync.f
-F fft/fft.f
-F pilot/pilot.f
-F chest/chest.f
-F eq/eq.f
-F demap/demap.f
-F deint/deint.f
-F ldpc/ldpc.f
-F out/out.f
top/ssn_top.sv
