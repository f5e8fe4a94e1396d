-F ../../rtl/common/common.f
-F ../../rtl/common/macros/macros.f
-F ../../rtl/common/common_chk.f
-F ../../rtl/chest/chest.f
-F ../../rtl/chest/chest_chk.f
tb_chest.sv
