-F ../../rtl/common/common.f
-F ../../rtl/common/macros/macros.f
-F ../../rtl/common/common_chk.f
-F ../../rtl/pilot/pilot.f
-F ../../rtl/pilot/pilot_chk.f
tb_pilot.sv
