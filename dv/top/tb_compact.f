+define+SOL_CFG_COMPACT
-F ../../rtl/sol_tcam_src.f
-F ../../rtl/sol_tcam_chk.f
