-F common/common_chk.f
-F ctl/ctl_chk.f
-F ingress/ingress_chk.f
-F sync/sync_chk.f
-F fft/fft_chk.f
-F pilot/pilot_chk.f
-F chest/chest_chk.f
-F eq/eq_chk.f
-F demap/demap_chk.f
-F deint/deint_chk.f
-F ldpc/ldpc_chk.f
-F out/out_chk.f
top/ssn_top_chk.sv
top/ssn_top_bind.sv
