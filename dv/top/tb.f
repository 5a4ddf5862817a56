-F ../../rtl/sol_tcam.f
-F ../../rtl/sol_tcam_chk.f
