-F ../../rtl/common/common.f
-F ../../rtl/common/macros/macros.f
-F ../../rtl/common/common_chk.f
-F ../../rtl/ingress/ingress.f
-F ../../rtl/ingress/ingress_chk.f
tb_ingress.sv
tb_ingress_4ant.sv
