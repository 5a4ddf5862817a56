+define+SOL_CFG_LAYOUT
-F sol_tcam_src.f
