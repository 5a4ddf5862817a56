// Bank write decode: the slot writer's write port fanned out to every bank.
module sol_bank_wdec
  import sol_pkg::*;
(
    input  bank_write_t                 writer_bank_write,
    output bank_write_t [NUM_BANKS-1:0] wdec_bank_write
);

  // ENABLE BY BANK
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_bank
    always_comb begin
      wdec_bank_write[bank] = writer_bank_write;
      wdec_bank_write[bank].en = writer_bank_write.en &&
          (writer_bank_write.slot.bank == bank_idx_t'(bank));
    end
  end

endmodule
