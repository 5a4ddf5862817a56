-F ../../rtl/sol_tcam_layout.f
-F ../../rtl/sol_tcam_chk.f
