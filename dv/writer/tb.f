../../rtl/sol_pkg.sv
../../rtl/sol_ram_1p.sv
../../rtl/sol_ram_1r1w.sv
../../rtl/sol_secded_enc.sv
../../rtl/sol_secded_dec.sv
../../rtl/sol_writer_stage.sv
../../rtl/sol_shadow.sv
../../rtl/sol_slot_writer_issue.sv
../../rtl/sol_writer_lost.sv
../../rtl/sol_slot_writer_commit.sv
../../rtl/sol_slot_writer.sv
../../rtl/sol_slot_writer_chk.sv
../../rtl/sol_slot_writer_commit_chk.sv
sol_slot_writer_tb.sv
