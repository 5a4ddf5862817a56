-F sol_tcam_src.f
