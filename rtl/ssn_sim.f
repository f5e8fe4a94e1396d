-F ssn.f
-F common/macros/macros.f
-F ssn_chk.f
