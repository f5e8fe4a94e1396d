-F ../../rtl/common/common.f
-F ../../rtl/common/macros/macros.f
-F ../../rtl/common/common_chk.f
-F ../../rtl/sync/sync.f
-F ../../rtl/sync/sync_chk.f
tb_sync.sv
tb_sync_1ant.sv
tb_sync_4ant.sv
